import numpy as np

from gen_case import RGBA8, client_bytes

import skf_model as model

NOISE_SEED = 0x5EED
SOLID_FIRST_SEED = 0x5CA7


# FRAMES


def short_first_frame(size=256):
    """Shaded colour bars over 96 rows, a grey ramp below, then gradients with flat boxes.

    Every row of a bar holds one colour, so the first SBs of the scan code to bodies of a few beats.
    """
    y, x = np.mgrid[0:size, 0:size]
    frame = np.zeros((size, size, 4), np.int64)
    frame[..., 3] = 255

    bars = np.array([[192, 192, 192], [192, 192, 0], [0, 192, 192], [0, 192, 0], [192, 0, 192], [192, 0, 0],
                     [0, 0, 192]])
    top = y < 96
    shade = 255 - y
    bar = bars[np.minimum(x * len(bars) // size, len(bars) - 1)]
    frame[top, :3] = (bar[top] * shade[top, None]) // 255

    ramp = (y >= 96) & (y < 128)
    frame[ramp, :3] = x[ramp, None]

    low = y >= 128
    frame[low, 0] = x[low]
    frame[low, 1] = 2 * (y[low] - 128)
    frame[low, 2] = (x[low] + y[low]) // 2
    for left, top_row, colour in ((16, 144, (255, 255, 255)), (96, 160, (0, 0, 0)), (176, 200, (255, 64, 0))):
        frame[top_row:top_row + 40, left:left + 48, :3] = colour
    return frame.astype(np.uint8)


# CASES


def scan_cold(case, d, data, name):
    """Full-SB writes and commit, INVALIDATE, then the measured scan in one read per SB."""
    case.frame()
    case.count_reset()
    assert set(case.write(d.base, data, RGBA8.sb_bytes)) == {"written"}
    case.idle()
    case.count_surface(d)
    case.check()
    case.comment("cold header cache, one read per SB")
    case.inval(1)
    case.measure("scan", name)
    back, resp = case.read(d.base, len(data), RGBA8.sb_bytes)
    assert resp == 0 and back == data


def scan_short_first(case, rng):
    data = client_bytes(short_first_frame())
    first = [model.encode_sb(RGBA8, data[j * RGBA8.sb_bytes:(j + 1) * RGBA8.sb_bytes]) for j in range(3)]
    assert all(0 < code.body_beats < 16 for code in first)
    d = case.surface(0, RGBA8, len(data) // 4096)
    scan_cold(case, d, data, "short_first")


def scan_noise_cold(case, rng):
    data = np.random.default_rng(NOISE_SEED).integers(0, 256, 64 * 4096, dtype=np.uint8).tobytes()
    d = case.surface(0, RGBA8, 64)
    scan_cold(case, d, data, "noise_cold")


def scan_solid_first(case, rng):
    """Three solid SBs open the scan, so their jobs start the idle decoder ahead of a full body."""
    local = np.random.default_rng(SOLID_FIRST_SEED)
    sb_bytes = RGBA8.sb_bytes
    sbs = [np.tile(local.integers(0, 256, 4, dtype=np.uint8), sb_bytes // 4).tobytes() for _ in range(3)]
    sbs += [local.integers(0, 256, sb_bytes, dtype=np.uint8).tobytes() for _ in range(61)]
    data = b"".join(sbs)
    codes = [model.encode_sb(RGBA8, sb) for sb in sbs[:4]]
    assert all(code.mode == model.MODE_SOLID for code in codes[:3])
    assert codes[3].mode == model.MODE_COMPRESSED and codes[3].body_beats == 32
    d = case.surface(0, RGBA8, len(data) // 4096)
    scan_cold(case, d, data, "solid_first")


CASES = {
    "scan_short_first": scan_short_first,
    "scan_noise_cold": scan_noise_cold,
    "scan_solid_first": scan_solid_first,
}
