import shutil
import subprocess
import sys
from functools import lru_cache

import numpy as np

from error_cases import DISPLAY_HDR_IDS
from gen_case import RGBA8, client_bytes
from partial_cases import header_of, nudge_tiles
from pool_cases import carve, class_counts

import skf_model as model

SIZE = 256
SB_COUNT = SIZE * SIZE * 4 // RGBA8.sb_bytes
ROW_SBS = SIZE // 16
WARM_SBS = 64  # entries of the display header cache
MIX_SEED = 0x5CA9

# lavfi graphs of 256x256 RGBA frames at one frame a second. The gradients source ignores its seed for colours, so
# they are given. geq draws the same random stream for every plane, so each channel takes other bits of one draw.
GRAPHS = {
    "testsrc": "testsrc=size=256x256:rate=1",
    "testsrc2": "testsrc2=size=256x256:rate=1",
    "smptebars": "smptebars=size=256x256:rate=1",
    "smptehdbars": "smptehdbars=size=256x256:rate=1",
    "rgbtestsrc": "rgbtestsrc=size=256x256:rate=1",
    "pal75bars": "pal75bars=size=360x256:rate=1,crop=256:256:0:0",
    "mandelbrot": "mandelbrot=size=256x256:rate=1",
    "cellauto": "cellauto=size=256x256:rate=1:seed=1",
    "life": "life=size=256x256:rate=1:seed=1",
    "gradients": "gradients=size=256x256:rate=1:c0=red:c1=blue:c2=green:c3=white:nb_colors=4:x0=0:y0=0:x1=255:y1=255"
                 ":type=spiral",
    "zoneplate": "zoneplate=size=256x256:rate=1:kx2=64:ky2=64:kt2=16",
    "colorspectrum": "colorspectrum=size=256x256:rate=1",
    "allrgb": "allrgb=rate=1,crop=256:256:1024:2048",
    "geqnoise": "nullsrc=size=256x256:rate=1,format=rgba,geq=r='floor(random(1)*256)'"
                ":g='mod(floor(random(1)*65536),256)':b='mod(floor(random(1)*16777216),256)'"
                ":a='mod(floor(random(1)*4294967296),256)'",
}


# FRAMES


@lru_cache(maxsize=None)
def graph_frame(name, index):
    if shutil.which("ffmpeg") is None:
        sys.exit("scan_probe_cases: ffmpeg is not installed, and the lavfi test frames need it")
    command = ["ffmpeg", "-v", "error", "-f", "lavfi", "-i", GRAPHS[name], "-frames:v", str(index + 1),
               "-pix_fmt", "rgba", "-f", "rawvideo", "-"]
    raw = subprocess.run(command, check=True, capture_output=True).stdout
    frame = SIZE * SIZE * 4
    if len(raw) != frame * (index + 1):
        sys.exit(f"scan_probe_cases: ffmpeg returned {len(raw)} bytes for {name}")
    return client_bytes(np.frombuffer(raw[frame * index:], np.uint8).reshape(SIZE, SIZE, 4))


def solid_sb(rng):
    return rng.integers(0, 256, 4, dtype=np.uint8).tobytes() * (RGBA8.sb_bytes // 4)


def noise_sb(rng):
    return rng.integers(0, 256, RGBA8.sb_bytes, dtype=np.uint8).tobytes()


def short_sb(rng, raw_tiles=0):
    """Flat tiles of random colours with raw_tiles noise tiles among them. With none the body is 4 beats."""
    tiles = [rng.integers(0, 256, RGBA8.tile_bytes, dtype=np.uint8).tobytes() for _ in range(raw_tiles)]
    tiles += [rng.integers(0, 256, 4, dtype=np.uint8).tobytes() * 16 for _ in range(16 - raw_tiles)]
    return b"".join(tiles[k] for k in rng.permutation(16))


def random_sb(rng):
    kind = rng.integers(0, 3)
    if kind == 0:
        return solid_sb(rng)
    if kind == 1:
        return short_sb(rng, int(rng.integers(0, 16)))
    return noise_sb(rng)


MIXES = {
    "solid_then_noise": lambda rng: [solid_sb(rng) if j < ROW_SBS else noise_sb(rng) for j in range(SB_COUNT)],
    "short_then_full": lambda rng: [short_sb(rng) if j < ROW_SBS else noise_sb(rng) for j in range(SB_COUNT)],
    "alt_solid_noise": lambda rng: [noise_sb(rng) if j % 2 else solid_sb(rng) for j in range(SB_COUNT)],
    "solid_row_short": lambda rng: [solid_sb(rng) if j < ROW_SBS else short_sb(rng) for j in range(SB_COUNT)],
    "alt_solid_short": lambda rng: [short_sb(rng) if j % 2 else solid_sb(rng) for j in range(SB_COUNT)],
    "random_mix": lambda rng: [random_sb(rng) for _ in range(SB_COUNT)],
}


def content(name, index):
    """Client bytes of frame index. A tile surface holds frame 1 before frame 0, which is scanned."""
    if name in GRAPHS:
        return graph_frame(name, index)
    rng = np.random.default_rng(MIX_SEED + index)
    return b"".join(MIXES[name](rng))


def body_beats(data):
    beats = []
    for j in range(len(data) // RGBA8.sb_bytes):
        code = model.encode_sb(RGBA8, data[j * RGBA8.sb_bytes:(j + 1) * RGBA8.sb_bytes])
        beats.append(code.body_beats if code.mode == model.MODE_COMPRESSED else 0)
    return beats


def nudged_frame(case, d, data, rng):
    """Tiles 3 and 15 of every compressed SB changed within their reservations, so each body reads in four runs."""
    frame = bytearray(data)
    size = RGBA8.sb_bytes
    for j in range(d.sb_count):
        header = header_of(case, d, j)
        if header.mode != model.MODE_COMPRESSED or header.delta:
            continue
        try:
            frame[j * size:(j + 1) * size] = nudge_tiles(case, d, j, bytes(frame[j * size:(j + 1) * size]), [3, 15],
                                                         rng)
        except RuntimeError:
            continue  # a flat tile grows with any change
    return bytes(frame)


# CASES


def measured_scan(case, addr, data, label):
    """The measured scan, one read per SB, and its header ARs, which are reported only."""
    case.ops.append("tex_count_reset")
    case.measure("scan", label)
    back, resp = case.read(addr, len(data), RGBA8.sb_bytes)
    assert resp == 0 and back == data
    case.ops.append(f"tex_count_ar {DISPLAY_HDR_IDS[0]:x} {DISPLAY_HDR_IDS[1]:x} ffff")


def probe(name, kind):
    """Frame 0 written to a plain, tile or pool surface, INVALIDATE, a cold scan and a rescan of its last SBs.

    A tile surface holds frame 1 first, so moving content leaves partial commits. A rescan surface is a tile
    surface whose frame is written a second time with tiles 3 and 15 of its SBs changed in place.
    """
    def run(case, rng):
        data = content(name, 0)
        tile_elim = int(kind in ("tile", "rescan"))
        d = case.surface(0, RGBA8, len(data) // 4096, tile_elim=tile_elim, compact=int(kind == "pool"))
        if kind == "pool":
            carve(case, class_counts((d, data)))
        case.frame()
        if kind == "tile":
            assert set(case.write(d.base, content(name, 1), RGBA8.sb_bytes)) == {"written"}
            case.idle()
        outcomes = case.write(d.base, data, RGBA8.sb_bytes)
        case.idle()
        if kind == "rescan":
            data = nudged_frame(case, d, data, rng)
            outcomes = case.write(d.base, data, RGBA8.sb_bytes)
            case.idle()
            assert outcomes.count("partial") >= 32
        case.check()

        beats = body_beats(data)
        kinds = {outcome: outcomes.count(outcome) for outcome in sorted(set(outcomes))}
        print(f"{case.out.name}: {beats.count(0)} solid SBs, body beats {min(b for b in beats if b)} to "
              f"{max(beats)}, mean {np.mean(beats):.1f}, first SBs {beats[:8]}, writes {kinds}")

        label = f"{name}_{kind}"
        case.comment("cold header cache")
        case.inval(1)
        measured_scan(case, d.base, data, label)

        case.comment(f"rescan of the last {WARM_SBS} SBs")
        tail = len(data) - WARM_SBS * RGBA8.sb_bytes
        measured_scan(case, d.base + tail, data[tail:], f"{label}_warm")
    return run


CASES = {f"probe_{name}_{kind}": probe(name, kind)
         for name in list(GRAPHS) + list(MIXES) for kind in ("plain", "tile", "pool")}
CASES.update({f"probe_{name}_rescan": probe(name, "rescan")
              for name in ("testsrc", "mandelbrot", "colorspectrum", "random_mix")})
