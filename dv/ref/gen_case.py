#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from functools import lru_cache
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import skf_model as model  # noqa: E402
from gen_vectors import (  # noqa: E402
    FP16_SPECIALS,
    beat_lines,
    boundary_lengths,
    boundary_sb,
    flat_tiles_sb,
    from_float,
    smooth_sb,
    tuned_tile,
)

CLIENT_BASE = 0x10_0000_0000
HDR_BASE = 0x00_8000_0000
BODY_BASE = 0x00_9000_0000
SIG_BASE = 0x00_A000_0000
CLIENT_STRIDE = 0x100_0000
HDR_STRIDE = 0x10_0000
BODY_STRIDE = 0x100_0000
SIG_STRIDE = 0x10_0000

RGBA8 = model.BY_NAME["RGBA8"]


# FRAME SOURCES


@lru_cache(maxsize=None)
def lavfi_frame(source, size=256):
    """One RGBA8 raster frame (size, size, 4) from an ffmpeg lavfi source."""
    if shutil.which("ffmpeg") is None:
        sys.exit("gen_case: ffmpeg is not installed, and the lavfi test frames need it")
    command = [
        "ffmpeg", "-v", "error", "-f", "lavfi", "-i", f"{source}=size={size}x{size}:rate=1",
        "-frames:v", "1", "-pix_fmt", "rgba", "-f", "rawvideo", "-",
    ]
    raw = subprocess.run(command, check=True, capture_output=True).stdout
    if len(raw) != size * size * 4:
        sys.exit(f"gen_case: ffmpeg returned {len(raw)} bytes for {source}")
    return np.frombuffer(raw, np.uint8).reshape(size, size, 4)


def client_bytes(raster):
    return model.raster_to_block_linear(raster).tobytes()


def frame_in(fmt, source="testsrc2"):
    fmt = model.fmt_of(fmt)
    rgba = lavfi_frame(source)
    if fmt.code == 3:
        return client_bytes(rgba)
    return client_bytes(from_float(fmt, rgba / 255.0))


# CASE WRITER


class Case:
    def __init__(self, out):
        self.out = Path(out)
        self.out.mkdir(parents=True, exist_ok=True)
        self.fbc = model.Fbc()
        self.ops = []
        self.files = 0
        self.listed = set()
        self.mark = 0
        self.client_written = 0

    def file(self, suffix, lines):
        name = f"{self.files:03d}.{suffix}"
        self.files += 1
        (self.out / name).write_text("\n".join(lines) + "\n")
        return name

    def comment(self, text):
        self.ops.append(f"# {text}")

    def surface(self, s, fmt, pages, elim=1):
        fmt = model.fmt_of(fmt)
        d = model.Descriptor(
            fmt.code, elim, CLIENT_BASE + s * CLIENT_STRIDE, pages,
            HDR_BASE + s * HDR_STRIDE, BODY_BASE + s * BODY_STRIDE, SIG_BASE + s * SIG_STRIDE,
        )
        return self.program(s, d)

    def program(self, s, d):
        self.fbc.program(s, d)
        self.ops.append(f"desc {s:x} {d.fmt:x} {d.elim:x} {d.base:x} {d.pages:x} {d.hdr:x} {d.body:x} {d.sig:x}")
        if s not in self.listed:
            self.listed.add(s)
            for lo, span in ((d.hdr, HDR_STRIDE), (d.body, BODY_STRIDE), (d.sig, SIG_STRIDE)):
                self.ops.append(f"region {lo:x} {lo + span:x}")
        return d

    def frame(self):
        self.fbc.frame()
        self.ops.append("frame")

    def inval(self, mask):
        self.fbc.invalidate(mask)
        self.ops.append(f"inval {mask:x}")

    def write(self, addr, data, burst=1024):
        outcomes = self.fbc.write(addr, data)
        self.client_written += len(data)
        self.ops.append(f"write {addr:x} {len(data):x} {burst:x} {self.file('hex', beat_lines(data))}")
        return outcomes

    def read(self, addr, size, burst=1024):
        data, resp = self.fbc.read(addr, size)
        self.ops.append(f"read {addr:x} {size:x} {burst:x} {self.file('hex', beat_lines(data))} {resp:x}")
        return data, resp

    def idle(self):
        self.ops.append("idle")

    def check(self):
        regions = []
        for s in self.listed:
            regions += [(HDR_BASE + s * HDR_STRIDE, HDR_BASE + (s + 1) * HDR_STRIDE),
                        (BODY_BASE + s * BODY_STRIDE, BODY_BASE + (s + 1) * BODY_STRIDE),
                        (SIG_BASE + s * SIG_STRIDE, SIG_BASE + (s + 1) * SIG_STRIDE)]
        lines = [f"{addr:010x} {data[::-1].hex()}" for addr, data in self.fbc.dram.image(regions)]
        self.ops.append(f"check {self.file('img', lines)}")

    def poke(self, addr, data):
        self.fbc.dram.write(addr, data, poke=True)
        self.ops.append(f"poke {addr:x} {beat_lines(data)[0]}")

    def expect_irq(self, mask):
        if self.fbc.irq & mask != mask:
            raise AssertionError(f"model raised interrupts {self.fbc.irq:#x}, case expects {mask:#x}")
        self.fbc.irq &= ~mask
        self.ops.append(f"expect_irq {mask:x}")

    def count_reset(self):
        self.mark = len(self.fbc.dram.log)
        self.ops.append("count_reset")

    def count_writes(self, lo, hi, expected=None):
        beats = self.fbc.dram.count(lo, hi, self.mark)
        if expected is not None and beats != expected:
            raise AssertionError(f"model wrote {beats} beats into [{lo:#x}, {hi:#x}), case expects {expected}")
        self.ops.append(f"count_writes {lo:x} {hi:x} {beats:x}")
        return beats

    def count_surface(self, d, expected=None):
        total = 0
        for lo, span in ((d.hdr, HDR_STRIDE), (d.body, BODY_STRIDE), (d.sig, SIG_STRIDE)):
            total += self.count_writes(lo, lo + span, expected)
        return total

    def save(self):
        (self.out / "ops.txt").write_text("\n".join(self.ops) + "\n")
        written = len(self.fbc.dram.log) * model.BEAT
        print(f"{self.out.name}: dram_write_bytes {written} client_bytes {self.client_written}")


# CASES


def write_frame(case, d, data, burst=1024, read_burst=2048):
    case.count_reset()
    case.write(d.base, data, burst)
    case.idle()
    case.count_surface(d)
    case.check()
    case.read(d.base, len(data), read_burst)


def frame_case(fmt, source="testsrc2", burst=1024):
    def run(case, rng):
        data = frame_in(fmt, source)
        d = case.surface(0, fmt, len(data) // 4096)
        case.frame()
        write_frame(case, d, data, burst)
    return run


def frame_rgba16f(case, rng):
    rgba = lavfi_frame("testsrc2") / 255.0
    exposure = np.geomspace(0.25, 64.0, 256)[None, :, None]
    hdr = np.concatenate([rgba[..., :3] * exposure, np.ones((256, 256, 1))], axis=-1)
    data = client_bytes(hdr.astype(np.float16).view(np.uint8).reshape(256, 256, 8))
    d = case.surface(0, "RGBA16F", len(data) // 4096)
    case.frame()
    write_frame(case, d, data, 2048)


def elim_second_frame(case, rng):
    data = frame_in(RGBA8)
    d = case.surface(0, RGBA8, len(data) // 4096)
    case.frame()
    write_frame(case, d, data)
    case.comment("identical second frame")
    case.count_reset()
    outcomes = case.write(d.base, data, 512)
    assert set(outcomes) == {"eliminated"}
    case.idle()
    case.count_surface(d, 0)
    case.check()
    case.read(d.base, len(data), 4096)


def noise_rgba8(case, rng):
    data = rng.integers(0, 256, 16 * 4096, dtype=np.uint8).tobytes()
    d = case.surface(0, RGBA8, 16)
    case.frame()
    write_frame(case, d, data, 256)


def raw_boundary(case, rng):
    # RGBA8 cannot code to exactly T bytes, so RG8 carries the length T tiles.
    for s, name, pages in ((0, "RGBA8", 2), (1, "RG8", 1), (2, "RGBA16F", 2)):
        fmt = model.BY_NAME[name]
        count = pages * 4096 // fmt.sb_bytes
        sbs = [boundary_sb(fmt, rng) for _ in range(count - 1)]
        edge = smooth_sb(fmt, rng).reshape(16, fmt.tile_bytes)
        lengths = boundary_lengths(fmt)
        for t in range(0, 16, 2):
            edge[t] = tuned_tile(fmt, lengths[(t // 2) % len(lengths)], rng)
        sbs.append(edge.reshape(-1))
        data = np.concatenate(sbs).tobytes()
        d = case.surface(s, fmt, pages)
        case.frame()
        write_frame(case, d, data, 512, 1024)


def solid_pixel(fmt, pixel):
    return np.tile(np.asarray(pixel, np.uint8), 256)


def solid_sbs(case, rng):
    fmt = RGBA8
    sbs = [solid_pixel(fmt, rng.integers(0, 256, 4)) for _ in range(10)]
    sbs += [solid_pixel(fmt, [0, 0, 0, 0]), solid_pixel(fmt, [0, 0, 0, 0])]
    for _ in range(2):
        nearly = solid_pixel(fmt, rng.integers(0, 256, 4))
        nearly[rng.integers(0, fmt.sb_bytes)] ^= 0x01
        sbs.append(nearly)
    sbs += [flat_tiles_sb(fmt, rng) for _ in range(2)]
    first = np.concatenate(sbs)
    d0 = case.surface(0, fmt, 4)

    r8 = np.concatenate([solid_pixel("R8", [rng.integers(0, 256)]) for _ in range(16)])
    d1 = case.surface(1, "R8", 1)
    specials = FP16_SPECIALS.astype("<u2").view(np.uint8)
    nan_pixel = np.array([0x7E55, 0x7C01, 0xFE00, 0x3C00], "<u2").view(np.uint8)
    fp16 = np.concatenate([solid_pixel("RGBA16F", nan_pixel), solid_pixel("RGBA16F", specials[10:18])])
    d2 = case.surface(2, "RGBA16F", 1)
    case.frame()

    for d, data in ((d0, first), (d1, r8), (d2, fp16)):
        write_frame(case, d, data.tobytes(), 1024, 1024)

    case.comment("new colours, solid and compressed swapped")
    second = first.reshape(16, -1).copy()
    for k in (0, 1, 2, 3):
        second[k] = solid_pixel(fmt, rng.integers(0, 256, 4))
    second[4] = flat_tiles_sb(fmt, rng)
    second[12] = solid_pixel(fmt, [9, 8, 7, 6])
    second = second.reshape(-1).tobytes()
    write_frame(case, d0, second, 256, 1024)

    case.comment("same data again")
    case.count_reset()
    assert set(case.write(d0.base, second, 1024)) == {"eliminated"}
    case.idle()
    case.count_surface(d0, 0)

    case.comment("partial write over a solid SB")
    addr = d0.base + 5 * fmt.sb_bytes + 256
    assert case.write(addr, rng.integers(0, 256, 256, dtype=np.uint8).tobytes(), 256) == ["merged"]
    case.frame()
    case.idle()
    case.check()
    case.read(d0.base, 4 * 4096, 1024)


def fp16_specials(case, rng):
    fmt = model.BY_NAME["RGBA16F"]
    numpy_values = np.array(
        [np.nan, -np.nan, np.inf, -np.inf, 0.0, -0.0, 2.0**-24, -(2.0**-24), 2.0**-14 - 2.0**-24, 65504.0,
         -65504.0, 1.0, 2.0**-20, -(2.0**-17), 0.5, -2.0], np.float16,
    ).view(np.uint16)
    tile = np.concatenate([numpy_values, FP16_SPECIALS, rng.permutation(numpy_values), FP16_SPECIALS[::-1]])
    tile = tile.astype("<u2").view(np.uint8)

    sb0 = smooth_sb(fmt, rng).reshape(16, -1)
    sb0[5] = tile
    y, x = np.mgrid[0:16, 0:16] / 15.0
    signed = np.stack([x - 0.5, 0.5 - y, (x - y) * 2.0**-13, np.ones_like(x)], axis=-1)
    sb2 = model.raster_to_block_linear(signed.astype(np.float16).view(np.uint8).reshape(16, 16, 8))
    sb1 = rng.choice(FP16_SPECIALS, 1024).astype("<u2").view(np.uint8)
    sb3 = solid_pixel(fmt, np.array([0x7D23, 0xFC01, 0x8000, 0x0001], "<u2").view(np.uint8))
    data = np.concatenate([sb0.reshape(-1), sb1, sb2, sb3]).tobytes()

    d = case.surface(0, fmt, 2)
    case.frame()
    write_frame(case, d, data, 2048, 512)
    case.read(d.base + 5 * fmt.tile_bytes, fmt.tile_bytes, 128)


def frame_format_change(case, rng):
    case.comment("RGBA8 frame, then R8 on the same buffers")
    data = frame_in(RGBA8)
    pages = len(data) // 4096
    d0 = case.surface(0, RGBA8, pages)
    case.frame()
    write_frame(case, d0, data)
    d0 = case.surface(0, "R8", pages)
    case.frame()
    case.count_reset()
    assert "eliminated" not in case.write(d0.base, data, 1024)
    case.idle()
    case.count_writes(d0.hdr, d0.hdr + HDR_STRIDE, d0.sb_count)
    case.check()
    case.read(d0.base, len(data), 1024)

    # 256 descriptor changes bring the epoch back to its old value, so only the
    # format differs when the solid SBs are written again.
    case.comment("RGBA8 to RGB10A2 with the epoch wrapped")
    bars = frame_in(RGBA8, "smptebars")
    d1 = case.surface(1, RGBA8, pages)
    case.frame()
    write_frame(case, d1, bars)
    epoch = case.fbc.epoch[1]
    step = model.Descriptor(4, d1.elim, d1.base, pages, d1.hdr, d1.body, d1.sig)
    case.program(1, step)
    case.frame()
    for i in range(255):
        case.program(1, model.Descriptor(4, d1.elim, d1.base, pages + (1, 2, 0)[i % 3], d1.hdr, d1.body, d1.sig))
        case.frame()
    assert case.fbc.epoch[1] == epoch and case.fbc.active[1] == step
    solid = [k for k in range(d1.sb_count)
             if model.parse_header(case.fbc.dram.read(d1.hdr + 32 * k, 32)).mode == model.MODE_SOLID]
    assert solid, "smptebars gave no solid SB"
    case.count_reset()
    assert set(case.write(d1.base, bars, 1024)) == {"written"}
    case.idle()
    case.count_writes(d1.hdr, d1.hdr + HDR_STRIDE, d1.sb_count)
    case.check()
    case.read(d1.base, len(bars), 1024)


def corrupt_header(case, rng):
    data = frame_in(RGBA8)[:16 * 1024]
    d = case.surface(0, RGBA8, 4)
    case.frame()
    write_frame(case, d, data)

    headers = [case.fbc.dram.read(d.hdr + 32 * k, 32) for k in range(16)]
    compressed = [k for k in range(16) if model.parse_header(headers[k]).mode == model.MODE_COMPRESSED]
    solid = [k for k in range(16) if model.parse_header(headers[k]).mode == model.MODE_SOLID]
    bad_check, reserved_mode, bad_format, zero_length, harmless = compressed[:5]

    case.comment("faulty headers, one per fault")
    raw = bytearray(headers[bad_check])
    raw[20] ^= 0x10
    case.poke(d.hdr + 32 * bad_check, bytes(raw))
    for k, change in ((reserved_mode, dict(mode=3)), (bad_format, dict(format=0))):
        header = model.parse_header(headers[k])
        for field, value in change.items():
            setattr(header, field, value)
        case.poke(d.hdr + 32 * k, model.build_header(header))
    header = model.parse_header(headers[zero_length])
    header.lens = header.lens[:4] + (0,) + header.lens[5:]
    case.poke(d.hdr + 32 * zero_length, model.build_header(header))

    case.comment("reserved bits, sig_valid, epoch and body_page never fault")
    header = model.parse_header(headers[harmless])
    header.reserved, header.sig_valid, header.epoch, header.body_page = 0x1F, 0, header.epoch ^ 0x5A, 0x1234567
    case.poke(d.hdr + 32 * harmless, model.build_header(header))
    if solid:
        header = model.parse_header(headers[solid[0]])
        header.format, header.reserved = 5, 0x1F
        case.poke(d.hdr + 32 * solid[0], model.build_header(header))
    case.inval(0x1)

    faulty = {bad_check, reserved_mode, bad_format, zero_length}
    for k in range(16):
        _, resp = case.read(d.base + k * 1024, 1024, 512)
        assert resp == (2 if k in faulty else 0)
    case.expect_irq(model.IRQ_RD_HDR_ERR)

    case.comment("full rewrite and partial merge over faulty headers")
    fresh = smooth_sb(RGBA8, rng).tobytes()
    case.write(d.base + bad_check * 1024, fresh, 1024)
    assert case.write(d.base + reserved_mode * 1024 + 512, fresh[:256], 256) == ["merged"]
    case.frame()
    case.idle()
    case.expect_irq(model.IRQ_MERGE_HDR_ERR)
    case.check()
    for k in (bad_check, reserved_mode):
        case.read(d.base + k * 1024, 1024, 1024)


def invalidate_clear(case, rng):
    data = frame_in(RGBA8)[:64 * 1024]
    d = case.surface(0, RGBA8, 16)
    case.frame()
    write_frame(case, d, data)

    case.comment("clear the header buffer behind the block")
    for k in range(d.sb_count):
        case.poke(d.hdr + 32 * k, bytes(32))
    case.inval(0x1)
    cleared, resp = case.read(d.base, len(data), 1024)
    assert resp == 0 and not any(cleared)

    case.comment("same frame again")
    case.count_reset()
    assert "eliminated" not in case.write(d.base, data, 1024)
    case.idle()
    case.count_writes(d.hdr, d.hdr + HDR_STRIDE, d.sb_count)
    case.check()
    back, _ = case.read(d.base, len(data), 2048)
    assert back == data


CASES = {
    "frame_rgba8_testsrc2": frame_case(RGBA8, "testsrc2"),
    "frame_rgba8_smptebars": frame_case(RGBA8, "smptebars"),
    "elim_second_frame": elim_second_frame,
    "noise_rgba8": noise_rgba8,
    "raw_boundary": raw_boundary,
    "solid_sbs": solid_sbs,
    "fp16_specials": fp16_specials,
    "frame_r8": frame_case("R8", burst=256),
    "frame_rg8": frame_case("RG8", burst=512),
    "frame_rgb565": frame_case("RGB565", burst=512),
    "frame_rgb10a2": frame_case("RGB10A2"),
    "frame_rgba16f": frame_rgba16f,
    "frame_format_change": frame_format_change,
    "corrupt_header": corrupt_header,
    "invalidate_clear": invalidate_clear,
}


def main():
    parser = argparse.ArgumentParser(description="Write a top-level test case folder.")
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    case = Case(args.outdir)
    CASES[args.case](case, np.random.default_rng(args.seed))
    case.save()


if __name__ == "__main__":
    main()
