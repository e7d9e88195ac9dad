import copy
import itertools
import sys
import zlib
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen_case  # noqa: E402
import gen_vectors as vectors  # noqa: E402
import skf_model as model  # noqa: E402

SURFACE = 0x10_0000_0000


def round_trip(fmt, data):
    code = model.encode_sb(fmt, bytes(data))
    if code.mode == model.MODE_SOLID:
        return model.decode_solid(fmt, code.colour)
    assert all(0 < n <= model.fmt_of(fmt).tile_bytes for n in code.lens)
    assert len(code.body) == (sum(code.lens) + 31) // 32 * 32
    return model.decode_body(fmt, code.lens, code.body)


# ROUND TRIP


@pytest.mark.parametrize("fmt", model.FORMATS, ids=lambda f: f.name)
def test_round_trip_kinds(fmt):
    rng = np.random.default_rng(fmt.code)
    for kind in vectors.kinds_of(fmt):
        for _ in range(2):
            data = kind(fmt, rng).tobytes()
            assert round_trip(fmt, data) == data, kind.__name__


@pytest.mark.parametrize("fmt", model.FORMATS, ids=lambda f: f.name)
def test_round_trip_random_tiles(fmt):
    rng = np.random.default_rng(100 + fmt.code)
    for amplitude in range(1, 9):
        base = rng.integers(0, 256, (16, 1, fmt.bpp))
        noise = rng.integers(0, 1 << amplitude, (16, 16, fmt.bpp))
        data = ((base + noise) & 0xFF).astype(np.uint8).tobytes()
        assert round_trip(fmt, data) == data


def test_rgb565_every_word():
    fmt = model.BY_NAME["RGB565"]
    words = np.arange(65536, dtype="<u2").view(np.uint8).reshape(-1, fmt.tile_bytes)
    assert np.array_equal(model.pack_channels(fmt, model.unpack_channels(fmt, words)), words)


def test_fp16_map_every_code():
    codes = np.arange(65536)
    mapped = model.fp16_to_ordered(codes)
    assert len(np.unique(mapped)) == 65536
    assert np.array_equal(model.ordered_to_fp16(mapped), codes)
    floats = codes.astype(np.uint16).view(np.float16).astype(np.float64)
    order = np.argsort(mapped)
    ordered = floats[order][~np.isnan(floats[order])]
    assert np.all(np.diff(ordered) >= 0)


def test_fp16_special_tile():
    fmt = model.BY_NAME["RGBA16F"]
    tile = np.concatenate([vectors.FP16_SPECIALS] * 4).astype("<u2").view(np.uint8)
    data = np.concatenate([tile, np.zeros(15 * fmt.tile_bytes, np.uint8)]).tobytes()
    assert round_trip(fmt, data) == data


def test_zigzag_matches_hardware_form():
    for n in (2, 6, 7, 8, 9, 10, 11, 16, 17):
        r = np.arange(1 << n) if n <= 11 else np.random.default_rng(n).integers(0, 1 << n, 5000)
        mask = (1 << n) - 1
        hardware = ((r << 1) & mask) ^ np.where(r >> (n - 1) & 1, mask, 0)
        assert np.array_equal(model.zigzag(r, n), hardware)
        z = model.zigzag(r, n)
        assert np.all(z < 1 << n)
        assert np.array_equal(((z >> 1) ^ -(z & 1)) & mask, r)


# KNOWN ANSWERS


def r8_tile(values):
    return np.array(values, np.uint8).reshape(1, 16)


def test_known_r8_flat():
    assert model.encode_tiles("R8", r8_tile([0x5A] * 16)) == [bytes([0xA0, 0x05])]


def test_known_r8_ramp():
    tile = r8_tile([10 + (p % 4) for p in range(16)])
    record = bytes([0xA2, 0xA0, 0xA2, 0xA2, 0xA2, 0x02])
    assert model.encode_tiles("R8", tile) == [record]
    assert model.decode_body("R8", (6,) + (16,) * 15, record + bytes(240))[:16] == tile.tobytes()


def test_known_r8_raw_edge():
    steep = r8_tile([40 * (p % 4) for p in range(16)])
    steeper = r8_tile([70 * (p % 4) for p in range(16)])
    assert len(model.encode_tiles("R8", steep)[0]) == 15
    assert model.encode_tiles("R8", steeper) == [steeper.tobytes()]


def test_known_rgba8_flat():
    tile = np.tile(np.array([200, 100, 50, 255], np.uint8), 16).reshape(1, 64)
    record = bytes([0x00, 0x00, 0x70, 0x96, 0xCE, 0xFF, 0x03])
    assert model.encode_tiles("RGBA8", tile) == [record]
    assert model.decode_body("RGBA8", (7,) + (64,) * 15, record + bytes(1017))[:64] == tile.tobytes()


def test_known_rgb565_magenta():
    tile = np.tile(np.array([0x1F, 0xF8], np.uint8), 16).reshape(1, 32)
    assert model.encode_tiles("RGB565", tile) == [bytes([0x00, 0xF0, 0x01, 0x84])]


def test_known_fp16_map():
    pairs = {0x0000: 0x8000, 0x8000: 0x7FFF, 0x3C00: 0xBC00, 0xBC00: 0x43FF, 0x7E00: 0xFE00, 0xFFFF: 0x0000}
    for half, mapped in pairs.items():
        assert model.fp16_to_ordered(half) == mapped


def test_known_shortest_records():
    table = {"R8": 2, "RG8": 3, "RGB565": 4, "RGBA8": 7, "RGB10A2": 7, "RGBA16F": 11, "Y10": 2, "UV10": 4}
    for name, shortest in table.items():
        fmt = model.BY_NAME[name]
        tile = np.zeros((1, fmt.tile_bytes), np.uint8)
        assert len(model.encode_tiles(fmt, tile)[0]) == shortest


def test_client_layout():
    frame = np.arange(32 * 32, dtype=np.uint32).reshape(32, 32, 1)
    blocks = model.raster_to_block_linear(frame)
    x, y = 5, 17
    assert blocks[2 * 256 + 1 * 16 + 5] == y * 32 + x
    assert np.array_equal(model.block_linear_to_raster(blocks.astype(np.uint8), 32, 32, 1),
                          frame.astype(np.uint8))


# CHECK CODES


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def crc16_bitwise(data):
    crc = 0
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021 if crc & 0x8000 else crc << 1) & 0xFFFF
    return crc


def test_crc_cross_checks():
    assert zlib.crc32(b"123456789") == crc32_bitwise(b"123456789") == 0xCBF43926
    assert model.check_code(b"123456789" + bytes(21)) == crc16_bitwise(b"123456789" + bytes(21))
    assert crc16_bitwise(b"123456789") == 0x31C3
    rng = np.random.default_rng(7)
    for size in (30, 64, 128):
        data = rng.integers(0, 256, size, dtype=np.uint8).tobytes()
        assert zlib.crc32(data) == crc32_bitwise(data)
        assert model.check_code(data) == crc16_bitwise(data[:30])


def test_signatures():
    fmt = model.BY_NAME["RGBA8"]
    data = np.random.default_rng(3).integers(0, 256, fmt.sb_bytes, dtype=np.uint8).tobytes()
    block = model.sig_block(model.tile_crcs(fmt, data))
    assert block[8:12] == crc32_bitwise(data[128:192]).to_bytes(4, "little")
    assert model.digest(block) == crc32_bitwise(block)


# HEADER


def compressed_header(**fields):
    header = model.Header(mode=1, format=3, sig_valid=1, half=1, epoch=7, lens=tuple(range(10, 26)),
                          digest=0xDEADBEEF, body_page=0xABCDEF1)
    return replace(header, **fields)


def test_header_bytes():
    raw = model.build_header(model.Header(mode=0, format=3, sig_valid=1, half=1, epoch=5, colour=0x11223344,
                                          digest=0xA1B2C3D4, body_page=0x9000123))
    assert raw[0] == 0x6C and raw[1] == 5
    assert raw[2:6] == bytes([0xD4, 0xC3, 0xB2, 0xA1]) and raw[6:18] == bytes(12)
    assert raw[18:26] == bytes([0x44, 0x33, 0x22, 0x11, 0, 0, 0, 0])
    assert raw[26:30] == bytes([0x23, 0x01, 0x00, 0x09])
    assert raw[30:32] == crc16_bitwise(raw[:30]).to_bytes(2, "little")
    raw = model.build_header(compressed_header())
    assert raw[2:18] == bytes(range(10, 26)) and raw[18:26] == bytes([0xEF, 0xBE, 0xAD, 0xDE, 0, 0, 0, 0])
    assert model.parse_header(raw) == replace(compressed_header(), check=int.from_bytes(raw[30:], "little"))


def surface_planes():
    """Every (surface format, plane) pair that an SB can have."""
    return [(fmt, plane) for fmt in range(8) for plane in ((0, 1) if model.is_video(fmt) else (0,))]


def test_zero_header_is_cleared_sb():
    for fmt, plane in surface_planes():
        assert model.header_faults(bytes(32), fmt, plane) == []
        coding = model.sb_code(fmt, plane)
        assert model.decode_solid(coding, model.parse_header(bytes(32)).colour) == bytes(coding.sb_bytes)


def test_header_faults():
    good = model.build_header(compressed_header())
    assert model.header_faults(good, 3) == []
    flipped = bytearray(good)
    flipped[21] ^= 1
    assert model.header_faults(flipped, 3) == [1]
    assert model.header_faults(model.build_header(compressed_header(mode=2)), 3) == [2]
    assert model.header_faults(model.build_header(compressed_header(mode=3)), 3) == [2]
    assert model.header_faults(good, 4) == [3]
    assert model.header_faults(good, 0) == [3, 4]
    for bad in (0, 65):
        lens = (bad,) + (64,) * 15
        assert model.header_faults(model.build_header(compressed_header(lens=lens)), 3) == [4]
    assert model.header_faults(model.build_header(compressed_header(lens=(64,) * 16)), 3) == []
    harmless = compressed_header(reserved=2, sig_valid=0, epoch=200, body_page=1)
    assert model.header_faults(model.build_header(harmless), 3) == []
    solid = model.Header(mode=0, format=5, colour=0xFFFF_FFFF_FFFF_FFFF, plane=1)
    for fmt, plane in surface_planes():
        assert model.header_faults(model.build_header(solid), fmt, plane) == []


def test_plane_bit():
    raw = model.build_header(compressed_header(plane=1))
    assert raw[0] & 0x80 and model.parse_header(raw).plane == 1
    assert model.header_faults(raw, 3) == [3]
    assert model.parse_header(model.build_header(compressed_header(reserved=2))).reserved == 2

    uv = compressed_header(format=7, plane=1, lens=(41,) * 15 + (64,))
    y = compressed_header(format=7, plane=0, lens=(21,) * 15 + (32,))
    assert model.header_faults(model.build_header(uv), 7, 1) == []
    assert model.header_faults(model.build_header(uv), 7, 0) == [3, 4]
    assert model.header_faults(model.build_header(y), 7, 0) == []
    assert model.header_faults(model.build_header(y), 7, 1) == [3]
    assert model.header_faults(model.build_header(y), 6, 0) == [3, 4]
    assert model.header_faults(model.build_header(replace(y, format=6, lens=(16,) * 16)), 6, 0) == []
    with pytest.raises(ValueError):
        model.header_faults(model.build_header(y), 3, 1)


# MEMORY MAP


def make_fbc(fmt="RGBA8", pages=1, elim=1, body=0x9000_0000):
    fbc = model.Fbc()
    fbc.program(0, descriptor(fmt, pages, elim, body))
    fbc.frame()
    return fbc


def descriptor(fmt="RGBA8", pages=1, elim=1, body=0x9000_0000):
    return model.Descriptor(model.fmt_of(fmt).code, elim, SURFACE, pages, 0x8000_0000, body, 0xA000_0000)


def header_of(fbc, k=0):
    return model.parse_header(fbc.dram.read(fbc.header_addr(0, k), 32))


def sb_data(seed, fmt="RGBA8"):
    return vectors.smooth_sb(model.fmt_of(fmt), np.random.default_rng(seed)).tobytes()


def wrap_epoch(fbc, final):
    """Change surface 0 256 times so its epoch returns, ending at descriptor final."""
    for i in range(255):
        fbc.program(0, replace(final, pages=final.pages + 1 + i % 2))
        fbc.frame()
    fbc.program(0, final)
    fbc.frame()


def test_epochs():
    fbc = model.Fbc()
    assert fbc.epoch == [0] * 16
    fbc.program(0, descriptor())
    fbc.frame()
    fbc.frame()
    assert fbc.epoch[0] == 1 and fbc.epoch[1] == 0
    wrap_epoch(fbc, descriptor())
    assert fbc.epoch[0] == 1


def test_identical_rewrite_eliminated():
    fbc = make_fbc()
    data = sb_data(1)
    assert fbc.write(SURFACE, data) == ["written"]
    beats = len(fbc.dram.log)
    assert fbc.write(SURFACE, data) == ["eliminated"]
    assert len(fbc.dram.log) == beats and fbc.eliminated[0] == 1 and fbc.read(SURFACE, 1024) == (data, 0)
    solid = bytes([1, 2, 3, 4]) * 256
    assert fbc.write(SURFACE, solid) == ["written"]
    assert fbc.write(SURFACE, solid) == ["eliminated"]


def test_counters():
    fbc = make_fbc(pages=2)
    data = sb_data(5)
    beats = model.encode_sb("RGBA8", data).body_beats
    assert fbc.write(SURFACE, data) == ["written"]
    assert fbc.counters(0) == (1024 - 32 * beats, 0)
    assert fbc.write(SURFACE, data) == ["eliminated"]
    assert fbc.counters(0) == (2048 - 32 * beats, 1)
    assert fbc.write(SURFACE + 1024, bytes([7, 8, 9, 10]) * 256) == ["written"]
    assert fbc.counters(0) == (3072 - 32 * beats, 1) and fbc.counters(1) == (0, 0)

    fbc.write_errors.append([0x9000_0000, 0x9000_1000, 1])
    assert fbc.write(SURFACE, sb_data(6)) == ["error"]
    assert fbc.counters(0) == (3072 - 32 * beats, 1)

    fbc.saved[0] += (1 << 48) - 1024
    fbc.eliminated[0] += (1 << 32) - 1
    assert fbc.counters(0) == (2048 - 32 * beats, 0)
    fbc.reset()
    assert fbc.counters(0) == (0, 0)


def test_elimination_blocked():
    data = sb_data(2)

    fbc = make_fbc(elim=0)
    fbc.write(SURFACE, data)
    assert fbc.write(SURFACE, data) == ["written"]

    fbc = make_fbc()
    fbc.write(SURFACE, data)
    fbc.program(0, descriptor(pages=2))
    fbc.frame()
    assert fbc.write(SURFACE, data) == ["written"]

    fbc = make_fbc()
    fbc.write(SURFACE, data)
    mask = np.ones(1024, bool)
    mask[:32] = False
    assert fbc.write_sb(0, 0, data, mask) == "merged"

    fbc = make_fbc()
    fbc.write(SURFACE, data)
    header = header_of(fbc)
    header.sig_valid = 0
    fbc.dram.write(fbc.header_addr(0, 0), model.build_header(header), poke=True)
    assert fbc.write(SURFACE, data) == ["written"]


def test_digest_rule():
    fbc = make_fbc()
    old, new = sb_data(3), sb_data(4)
    fbc.write(SURFACE, old)
    fbc.dram.write(fbc.sig_addr(0, 0), model.sig_block(model.tile_crcs("RGBA8", new)), poke=True)
    assert fbc.write(SURFACE, new) == ["written"]
    assert fbc.read(SURFACE, 1024) == (new, 0)


def test_format_change_same_tile_size():
    solid = bytes([5, 6, 7, 0xC0]) * 256
    fbc = make_fbc()
    fbc.write(SURFACE, solid)
    wrap_epoch(fbc, descriptor())
    assert fbc.write(SURFACE, solid) == ["eliminated"]

    fbc = make_fbc()
    fbc.write(SURFACE, solid)
    wrap_epoch(fbc, descriptor("RGB10A2"))
    assert fbc.epoch[0] == header_of(fbc).epoch
    assert fbc.write(SURFACE, solid) == ["written"]
    assert header_of(fbc).format == 4

    fbc = make_fbc()
    data = sb_data(5)
    fbc.write(SURFACE, data)
    fbc.program(0, descriptor("R8"))
    fbc.frame()
    assert fbc.write(SURFACE, data) == ["written"] * 4
    assert [header_of(fbc, k).half for k in range(4)] == [0, 1, 1, 1]
    assert fbc.read(SURFACE, 1024) == (data, 0)


def test_body_page_rule():
    solid = bytes([9, 9, 9, 9]) * 256
    fbc = make_fbc()
    fbc.write(SURFACE, solid)
    wrap_epoch(fbc, descriptor(body=0x9100_0000))
    assert header_of(fbc).epoch == fbc.epoch[0]
    assert fbc.write(SURFACE, solid) == ["written"]


def test_halves_alternate():
    fbc = make_fbc()
    halves = []
    for seed in range(4):
        data = sb_data(10 + seed) if seed != 2 else bytes(1024)
        fbc.write(SURFACE, data)
        halves.append(header_of(fbc).half)
        assert fbc.read(SURFACE, 1024) == (data, 0)
    assert halves == [1, 0, 1, 0]
    header = header_of(fbc)
    body = fbc.dram.read(0x9000_0000 + 1024 * header.half, 32 * -(-sum(header.lens) // 32))
    assert model.decode_body("RGBA8", header.lens, body) == sb_data(13)


def test_faulty_old_header():
    fbc = make_fbc()
    fbc.write(SURFACE, sb_data(20))
    fbc.dram.write(fbc.header_addr(0, 0), bytes(31) + b"\x01", poke=True)
    assert fbc.read(SURFACE, 1024) == (bytes(1024), 2)
    assert fbc.irq == model.IRQ_RD_HDR_ERR
    fbc.write(SURFACE, sb_data(21))
    assert header_of(fbc).half == 0 and fbc.read(SURFACE, 1024) == (sb_data(21), 0)


def test_merges():
    fbc = make_fbc()
    fill = np.arange(256, dtype=np.uint8).tobytes()
    fbc.write(SURFACE, bytes([1, 2, 3, 4]) * 256)
    assert fbc.write(SURFACE + 256, fill) == ["merged"]
    assert fbc.read(SURFACE, 1024)[0] == bytes([1, 2, 3, 4]) * 64 + fill + bytes([1, 2, 3, 4]) * 128

    old = sb_data(30)
    fbc.write(SURFACE + 1024, old)
    fbc.write(SURFACE + 1024 + 768, fill)
    assert fbc.read(SURFACE + 1024, 1024)[0] == old[:768] + fill

    fbc.dram.write(fbc.header_addr(0, 2), model.build_header(compressed_header(mode=2)), poke=True)
    fbc.write(SURFACE + 2048, fill)
    assert fbc.irq == model.IRQ_MERGE_HDR_ERR
    assert fbc.read(SURFACE + 2048, 1024)[0] == fill + bytes(768)


def test_old_header_read_errors():
    fbc = make_fbc()
    fbc.write(SURFACE, sb_data(40))
    fbc.write(SURFACE, sb_data(41))
    assert header_of(fbc).half == 0

    # one error: the retry reads the header, and the commit goes on as usual
    fbc.read_errors.append([fbc.header_addr(0, 0), fbc.header_addr(0, 0) + 32, 1])
    assert fbc.write(SURFACE, sb_data(42)) == ["written"]
    assert fbc.irq == model.IRQ_MST_RD_ERR and header_of(fbc).half == 1
    assert fbc.read(SURFACE, 1024) == (sb_data(42), 0)

    # two errors: a failing header goes out first, the body takes half 0 and elimination is off
    fbc.irq = 0
    fbc.read_errors.append([fbc.header_addr(0, 0), fbc.header_addr(0, 0) + 32, 2])
    mark = len(fbc.dram.log)
    assert fbc.write(SURFACE, sb_data(42)) == ["written"]
    assert fbc.dram.count(fbc.header_addr(0, 0), fbc.header_addr(0, 0) + 32, mark) == 2
    assert header_of(fbc).half == 0 and fbc.read(SURFACE, 1024) == (sb_data(42), 0)

    # two errors and a failed body write leave the failing header
    fbc.read_errors.append([fbc.header_addr(0, 0), fbc.header_addr(0, 0) + 32, 2])
    fbc.write_errors.append([0x9000_0000, 0x9000_0800, 1])
    assert fbc.write(SURFACE, sb_data(43)) == ["error"]
    assert fbc.irq == model.IRQ_MST_RD_ERR | model.IRQ_MST_WR_ERR
    assert fbc.read(SURFACE, 1024) == (bytes(1024), 2)

    # two errors and a failed poisoned header end the commit there
    fbc.irq = 0
    fbc.read_errors.append([fbc.header_addr(0, 0), fbc.header_addr(0, 0) + 32, 2])
    fbc.write_errors.append([fbc.header_addr(0, 0), fbc.header_addr(0, 0) + 32, 1])
    mark = len(fbc.dram.log)
    assert fbc.write(SURFACE, sb_data(44)) == ["error"] and len(fbc.dram.log) == mark
    assert fbc.irq == model.IRQ_MST_RD_ERR | model.IRQ_MST_WR_ERR

    # two errors on a partial write fill the holes with zeros
    fbc = make_fbc()
    fbc.write(SURFACE, sb_data(44))
    fbc.read_errors.append([fbc.header_addr(0, 0), fbc.header_addr(0, 0) + 32, 2])
    fill = np.arange(256, dtype=np.uint8).tobytes()
    assert fbc.write(SURFACE + 256, fill) == ["merged"]
    assert fbc.irq == model.IRQ_MST_RD_ERR
    assert fbc.read(SURFACE, 1024) == (bytes(256) + fill + bytes(512), 0)


# VIDEO PLANES


def test_sb_code():
    names = {(6, 0): "R8", (6, 1): "RG8", (7, 0): "Y10", (7, 1): "UV10"}
    for (fmt, plane), name in names.items():
        assert model.sb_code(fmt, plane).name == name
    for fmt in range(6):
        assert model.sb_code(fmt) is model.FORMATS[fmt]
    assert [model.sb_code(7, p).sb_bytes for p in (0, 1)] == [512, 1024]
    assert [model.sb_code(7, p).tile_bytes for p in (0, 1)] == [32, 64]
    assert model.fmt_of("Y10").code == 6 and model.fmt_of(7).name == "UV10"
    assert model.surface_code("YUV420_10") == 7


def word_tile(words):
    return np.asarray(words, "<u2").view(np.uint8).reshape(1, -1)


def test_known_y10_uv10():
    assert model.encode_tiles("Y10", word_tile([0x5A << 6] * 16)) == [bytes([0xA0, 0x05])]
    assert model.encode_tiles("UV10", word_tile([0x155 << 6, 0x2AA << 6] * 16)) == [bytes([0x00, 0x55, 0xA9, 0x0A])]
    ramp = word_tile([(100 + p % 4) << 6 for p in range(16)])
    record = model.encode_tiles("Y10", ramp)[0]
    assert record[0] & 0xF == 2 and (int.from_bytes(record, "little") >> 4) & 0x3FF == 100
    assert model.decode_body("Y10", (len(record),) + (32,) * 15, record + bytes(480))[:32] == ramp.tobytes()


def channel_values(rng, fmt, widths):
    values = np.stack([vectors.channel_with_width(rng, n, w) for n, w in zip(fmt.widths, widths)], axis=-1)
    return values[None]


@pytest.mark.parametrize("name", ["R8", "RG8", "Y10", "UV10"])
def test_round_trip_every_width(name):
    fmt = model.BY_NAME[name]
    rng = np.random.default_rng(200 + fmt.code)
    for c, n in enumerate(fmt.widths):
        for w in range(n + 1):
            for _ in range(3):
                widths = [w if i == c else int(rng.integers(0, m + 1)) for i, m in enumerate(fmt.widths)]
                tile = model.pack_channels(fmt, channel_values(rng, fmt, widths))
                assert list(model.tile_codes(fmt, tile)[2][0]) == widths
                length = (fmt.fixed_bits + 15 * sum(widths) + 7) // 8
                record = model.encode_tiles(fmt, tile)[0]
                assert len(record) == (length if length < fmt.tile_bytes else fmt.tile_bytes)
                lens = (len(record),) + (fmt.tile_bytes,) * 15
                body = record + bytes(15 * fmt.tile_bytes)
                assert model.decode_body(fmt, lens, body)[:fmt.tile_bytes] == tile.tobytes()


def test_ten_bit_length_limits():
    rng = np.random.default_rng(17)
    for name, longest, size in (("Y10", 21, 32), ("UV10", 41, 64)):
        fmt = model.BY_NAME[name]
        tiles = (rng.integers(0, 1024, (200, size // 2)) << 6).astype("<u2").view(np.uint8)
        lengths = [len(r) for r in model.encode_tiles(fmt, tiles)]
        assert max(lengths) == longest < size
        assert max(vectors.coded_lengths(fmt)) == longest


@pytest.mark.parametrize("name", ["Y10", "UV10"])
def test_low_bit_raw_rule(name):
    fmt = model.BY_NAME[name]
    flat = word_tile([0x200 << 6] * (fmt.tile_bytes // 2))[0]
    assert len(model.encode_tiles(fmt, flat[None])[0]) in (2, 4)
    for word in range(fmt.tile_bytes // 2):
        for bit in range(16):
            tile = flat.copy()
            tile[2 * word + bit // 8] ^= np.uint8(1 << bit % 8)
            record = model.encode_tiles(fmt, tile[None])[0]
            if bit < 6:
                assert record == tile.tobytes()
            else:
                assert len(record) < fmt.tile_bytes
            lens = (len(record),) + (fmt.tile_bytes,) * 15
            assert model.decode_body(fmt, lens, record + bytes(15 * fmt.tile_bytes))[:fmt.tile_bytes] == tile.tobytes()


def test_low_bit_solid_sb():
    fmt = model.BY_NAME["UV10"]
    data = bytes([0x41, 0x80, 0x00, 0xFF]) * 256
    code = model.encode_sb(fmt, data)
    assert code.mode == model.MODE_SOLID and code.colour == 0xFF008041
    assert model.decode_solid(fmt, code.colour) == data
    data = bytearray(data)
    data[4] ^= 1
    code = model.encode_sb(fmt, bytes(data))
    assert code.mode == model.MODE_COMPRESSED and code.lens[0] == 64
    assert model.decode_body(fmt, code.lens, code.body) == bytes(data)


def video(fmt=6, pages=4, plane=1, elim=1):
    return model.Descriptor(fmt, elim, SURFACE, pages, 0x8000_0000, 0x9000_0000, 0xA000_0000, plane=plane)


def package_form(d, addr):
    """Header index and body slot as the precomputed plane pages give them."""
    page = addr >> 12
    uv = d.video and page >= (d.base >> 12) + d.plane
    shift = d.coding(int(uv)).sb_bytes.bit_length() - 1
    if uv:
        j = (addr - 4096 * ((d.base >> 12) - d.plane)) >> shift
        return j, 4096 * ((d.body >> 12) - 2 * d.plane) + (2 << shift) * j
    j = (addr - d.base) >> shift
    return j, d.body + (2 << shift) * j


@pytest.mark.parametrize("fmt", [6, 7])
def test_video_memory_map(fmt):
    luma, chroma = model.sb_code(fmt, 0).sb_bytes, model.sb_code(fmt, 1).sb_bytes
    d = video(fmt, pages=5, plane=2)
    n0, n1 = 2 * 4096 // luma, 3 * 4096 // chroma
    assert (d.plane_sbs(0), d.plane_sbs(1), d.first_j(1), d.sb_count) == (n0, n1, n0, n0 + n1)
    assert d.buffer_sizes() == (32 * (n0 + n1), 2 * 4096 * 5, 64 * (n0 + n1))
    assert d.resolve(SURFACE + luma + 3) == (0, 1, 3)
    assert d.resolve(SURFACE + 8192) == (1, n0, 0)
    assert d.resolve(SURFACE + 8192 + chroma + 5) == (1, n0 + 1, 5)
    assert d.body_addr(n0 + 1, 1) == d.body + 2 * (8192 + chroma) + chroma

    slots = []
    for j in range(d.sb_count):
        addr = d.base + d.sb_offset(j)
        plane, index, offset = d.resolve(addr)
        assert (index, offset, plane) == (j, 0, int(j >= n0))
        assert package_form(d, addr) == (j, d.body_addr(j, 0))
        size = d.sb_format(j).sb_bytes
        slots.append((d.body_addr(j, 0), d.body_addr(j, 1) + size))
    slots.sort()
    assert slots[0][0] == d.body and slots[-1][1] == d.body + d.buffer_sizes()[1]
    assert all(a[1] == b[0] for a, b in zip(slots, slots[1:]))

    rng = np.random.default_rng(fmt)
    for addr in rng.integers(d.base, d.base + 5 * 4096, 200):
        plane, j, offset = d.resolve(int(addr))
        assert package_form(d, int(addr)) == (j, d.body_addr(j, 0))
        assert d.base + d.sb_offset(j) + offset == addr


def test_empty_planes():
    for plane, n0, n1 in ((0, 0, 32), (4, 64, 0), (9, 64, 0)):
        d = video(6, pages=4, plane=plane)
        assert (d.plane_sbs(0), d.plane_sbs(1)) == (n0, n1)
        assert d.buffer_sizes() == (32 * (n0 + n1), 32768, 64 * (n0 + n1))
        assert d.resolve(SURFACE)[:2] == ((1, 0) if plane == 0 else (0, 0))
        assert d.resolve(SURFACE + 4 * 4096 - 1)[1] == n0 + n1 - 1
    single = video(3, pages=4, plane=2)
    assert single.split == 4 and single.sb_count == 16 and single.resolve(SURFACE + 3 * 4096) == (0, 12, 0)


def test_video_writes_and_counters():
    fbc = model.Fbc()
    d = video(6, pages=2, plane=1)
    fbc.program(0, d)
    fbc.frame()
    y = vectors.smooth_sb(model.BY_NAME["R8"], np.random.default_rng(1)).tobytes()
    uv = vectors.smooth_sb(model.BY_NAME["RG8"], np.random.default_rng(2)).tobytes()
    assert fbc.write(SURFACE + 256, y) == ["written"]
    assert fbc.write(SURFACE + 4096 + 512, uv) == ["written"]
    beats = model.encode_sb("R8", y).body_beats + model.encode_sb("RG8", uv).body_beats
    assert fbc.counters(0) == (768 - 32 * beats, 0)
    header = model.parse_header(fbc.dram.read(d.hdr_addr(17), 32))
    assert (header.format, header.plane, header.epoch) == (6, 1, 1)
    assert model.parse_header(fbc.dram.read(d.hdr_addr(1), 32)).plane == 0
    assert fbc.dram.read(d.sig_addr(17), 64) == model.sig_block([zlib.crc32(uv[32 * t:32 * t + 32]) for t in range(16)])

    assert fbc.write(SURFACE + 256, y) == ["eliminated"]
    assert fbc.write(SURFACE + 4096 + 512, uv) == ["eliminated"]
    assert fbc.counters(0) == (1536 - 32 * beats, 2)
    assert fbc.read(SURFACE + 4096 + 512, 512) == (uv, 0)

    assert fbc.write(SURFACE + 4096 + 512 + 64, uv[:32]) == ["merged"]
    assert fbc.read(SURFACE + 4096 + 512, 512) == (uv[:64] + uv[:32] + uv[96:], 0)

    # a solid header whose plane bit is flipped is valid but no longer eliminates
    solid = bytes([3, 4]) * 256
    fbc.write(SURFACE + 4096, solid)
    header = model.parse_header(fbc.dram.read(d.hdr_addr(16), 32))
    header.plane = 0
    fbc.dram.write(d.hdr_addr(16), model.build_header(header), poke=True)
    assert fbc.read(SURFACE + 4096, 512) == (solid, 0)
    assert fbc.write(SURFACE + 4096, solid) == ["written"]


def test_plane_change_frames():
    fbc = model.Fbc()
    fbc.program(0, video(3, plane=1))
    fbc.frame()
    fbc.program(0, video(3, plane=3))
    fbc.frame()
    assert fbc.epoch[0] == 1 and fbc.active[0].plane == 3
    fbc.program(0, video(6, plane=3))
    fbc.frame()
    fbc.program(0, video(6, plane=2))
    fbc.frame()
    assert fbc.epoch[0] == 3


def test_r8_image_read_as_yuv420_8():
    fbc = make_fbc("R8", pages=1)
    data = sb_data(50, "R8") + bytes([7]) * 256 + bytes(3584 - 256)
    fbc.write(SURFACE, data)
    fbc.program(0, video(6, pages=1, plane=1))
    fbc.frame()
    assert fbc.read(SURFACE, 256) == (bytes(256), 2)
    assert fbc.read(SURFACE + 256, 256) == (bytes([7]) * 256, 0)
    assert fbc.irq == model.IRQ_RD_HDR_ERR


def raster_tile_crcs(raster, s_rows, s_cols):
    """CRC-32 of every tile of a raster plane, in SB order, straight from the raster."""
    crcs = []
    for row in range(s_rows):
        for col in range(s_cols):
            for tile in range(16):
                y, x = 16 * row + 4 * (tile // 4), 16 * col + 4 * (tile % 4)
                crcs.append(zlib.crc32(raster[y:y + 4, x:x + 4].tobytes()))
    return crcs


@pytest.mark.parametrize("fmt, zero_low_bits", [(6, False), (7, False), (7, True)],
                         ids=["nv12", "p010", "p010_zero_low_bits"])
def test_testsrc2_video_frame(fmt, zero_low_bits):
    raw = model.lavfi_video("testsrc2", 256, fmt, zero_low_bits)
    y, uv = model.split_video(raw, 256, 256, fmt)
    client, plane, pages = model.video_client(fmt, y, uv)
    assert (plane, pages) == ((16, 24) if fmt == 6 else (32, 48))
    d = video(fmt, pages=pages, plane=plane)
    fbc = model.frame_image(d, client)
    assert d.sb_count == 320 and d.buffer_sizes() == (10240, 2 * 4096 * pages, 20480)

    # signatures and headers against zlib over the raster planes
    expected = raster_tile_crcs(y, 16, 16) + raster_tile_crcs(uv, 8, 8)
    lens = []
    for j in range(d.sb_count):
        plane_bit = int(j >= 256)
        block = fbc.dram.read(d.sig_addr(j), 64)
        assert [int.from_bytes(block[4 * t:4 * t + 4], "little") for t in range(16)] == expected[16 * j:16 * j + 16]
        raw_header = fbc.dram.read(d.hdr_addr(j), 32)
        header = model.parse_header(raw_header)
        assert model.header_faults(raw_header, fmt, plane_bit) == []
        assert (header.format, header.plane, header.sig_valid, header.epoch) == (fmt, plane_bit, 1, 1)
        assert header.digest == zlib.crc32(block)
        if header.mode == model.MODE_COMPRESSED:
            size = d.sb_format(j).tile_bytes
            first = d.base + d.sb_offset(j) - SURFACE
            for t, length in enumerate(header.lens):
                tile = np.frombuffer(client[first + t * size:first + (t + 1) * size], "<u2")
                lens.append((length == size, fmt == 7 and bool((tile & 0x3F).any())))
    assert fbc.read(d.base, len(client)) == (client, 0)

    # 8-bit to P010 conversion fills the low bits, so nearly every coded tile goes raw
    assert all(stored_raw for stored_raw, low in lens if low)
    forced = sum(low for _, low in lens)
    if fmt == 7 and not zero_low_bits:
        assert forced > 0.99 * len(lens)
    else:
        assert forced == 0 and sum(stored_raw for stored_raw, _ in lens) < len(lens) // 4

    mark = len(fbc.dram.log)
    saved = fbc.counters(0)[0]
    assert set(fbc.write(d.base, client)) == {"eliminated"}
    assert len(fbc.dram.log) == mark
    assert fbc.counters(0) == (saved + len(client), 320)


# THREE-REGION LAYOUT


def tile_fbc(fmt="RGBA8", pages=1, elim=1, max_runs=4):
    fbc = model.Fbc(max_runs)
    fbc.program(0, replace(descriptor(fmt, pages, elim), tile_elim=1))
    fbc.frame()
    return fbc


def hdr_raw(fbc, j=0):
    return fbc.dram.read(fbc.header_addr(0, j), 32)


def region_field(raw):
    """Region {bit 236, bit 6} read from the header bytes."""
    return (raw[0] >> 6 & 1) | (raw[29] >> 4 & 1) << 1


def delta_field(raw):
    return int.from_bytes(raw[22:24], "little")


def raw_field(raw):
    return int.from_bytes(raw[24:26], "little")


def live_ranges(fbc, j=0):
    """(address, bytes) of the reservations that the header in memory makes live, from its bytes alone."""
    d = fbc.active[0]
    raw = hdr_raw(fbc, j)
    if raw[0] & 3 != 1 or model.check_code(raw) != int.from_bytes(raw[30:], "little"):
        return []
    size = d.sb_format(j).sb_bytes
    slot = d.body + 3 * d.sb_offset(j)
    base, delta, offset, ranges = region_field(raw), delta_field(raw), 0, []
    for t, length in enumerate(raw[2:18]):
        region = (base + 1) % 3 if delta >> t & 1 else base
        ranges.append((slot + region * size + offset, length))
        offset += length
    return ranges


def expected_runs(d, j, raw):
    """(address, beats) of the body reads of a three-region header, worked out with groupby."""
    size = d.sb_format(j).sb_bytes
    slot = d.body + 3 * d.sb_offset(j)
    lens, base, delta = list(raw[2:18]), region_field(raw), delta_field(raw)
    reads, tile = [], 0
    for bit, group in itertools.groupby(range(16), key=lambda t: delta >> t & 1):
        count = len(list(group))
        lo, hi = sum(lens[:tile]), sum(lens[:tile + count])
        region = (base + 1) % 3 if bit else base
        reads.append((slot + region * size + lo // 32 * 32, (hi + 31) // 32 - lo // 32))
        tile += count
    return reads


def peek(dram, addr, length):
    lo = addr // 32 * 32
    return dram.read(lo, (addr + length + 31) // 32 * 32 - lo)[addr - lo:addr - lo + length]


def flat_tile(fmt, value):
    fmt = model.fmt_of(fmt)
    if fmt.code in (model.CODE_Y10, model.CODE_UV10):
        pixel = ((np.arange(fmt.bpp // 2) * 37 + value) & 0x3FF) << 6
        return np.tile(pixel.astype("<u2").view(np.uint8), 16)
    pixel = (np.arange(fmt.bpp) * 37 + value) & 0xFF
    return np.tile(pixel.astype(np.uint8), 16)


def noise_tile(fmt, rng):
    fmt = model.fmt_of(fmt)
    tile = rng.integers(0, 256, fmt.tile_bytes, dtype=np.uint8)
    assert len(model.encode_tiles(fmt, tile[None])[0]) == fmt.tile_bytes
    return tile


def with_tiles(fmt, data, tiles):
    """data with tile t replaced by tiles[t]."""
    size = model.fmt_of(fmt).tile_bytes
    out = bytearray(data)
    for t, tile in tiles.items():
        out[t * size:(t + 1) * size] = bytes(tile)
    return bytes(out)


def flat_sb(fmt, first=0):
    return b"".join(flat_tile(fmt, first + 5 * t).tobytes() for t in range(16))


def committed(fbc, addr, data, outcome):
    assert fbc.write(addr, data) == [outcome]
    return fbc.last_commit


def test_three_region_header_bytes():
    lens = (10, 64) + tuple(range(12, 26))
    header = compressed_header(layout=1, delta=0x8001, raw=0x0002, lens=lens, reserved=2)
    header.region = 2
    raw = model.build_header(header)
    assert raw[0] >> 6 & 1 == 0 and raw[29] >> 4 & 1 == 1 and region_field(raw) == 2
    assert raw[29] >> 5 & 1 == 1 and raw[29] >> 6 == 2
    assert raw[22:26] == bytes([0x01, 0x80, 0x02, 0x00]) and raw[18:22] == bytes([0xEF, 0xBE, 0xAD, 0xDE])
    assert int.from_bytes(raw[26:30], "little") & 0xFFFFFFF == 0xABCDEF1
    parsed = model.parse_header(raw)
    assert parsed == replace(header, check=int.from_bytes(raw[30:], "little"))
    assert (parsed.region, parsed.half, parsed.region_hi) == (2, 0, 1)
    parsed.region = 1
    assert region_field(model.build_header(parsed)) == 1 and model.build_header(parsed)[0] & 0x40

    # a solid header keeps its colour in bytes 18 to 25 and its region and layout bits
    solid = model.Header(mode=0, format=3, colour=0x8877665544332211, layout=1, region_hi=1)
    raw = model.build_header(solid)
    assert raw[18:26] == bytes(range(0x11, 0x99, 0x11)) and raw[29] >> 4 == 3
    assert model.parse_header(raw).delta == 0 and model.parse_header(raw).colour == solid.colour


def faults(header, fmt=3, plane=0, tile_elim=1):
    return model.header_faults(model.build_header(header), fmt, plane, tile_elim)


def test_three_region_faults():
    lens = (10, 64) + tuple(range(12, 26))
    good = compressed_header(layout=1, lens=lens, delta=0x00F0, raw=0x0002)
    good.region = 2
    assert faults(good) == []
    assert faults(good, tile_elim=0) == [3, 5, 6]
    assert faults(replace(good, delta=0x5555)) == [] and faults(replace(good, delta=0xFFFF, reserved=2)) == []
    assert faults(replace(good, raw=0)) == []  # coded record in a raw-size reservation
    assert faults(replace(good, raw=0x0003)) == [7]
    assert faults(replace(good, raw=0x8000, lens=lens[:15] + (0,))) == [4, 7]
    assert faults(replace(good, half=1, region_hi=1)) == [5]
    assert faults(replace(good, format=4)) == [3]
    assert faults(replace(good, mode=2)) == [2]
    assert faults(replace(good, layout=0, delta=0, raw=0, region_hi=0)) == [3]

    two = compressed_header(half=1)
    assert faults(two, tile_elim=0) == [] and faults(two) == [3]
    assert faults(replace(two, raw=0xFFFF), tile_elim=0) == []  # raw mask never read
    assert faults(replace(two, delta=0x0001), tile_elim=0) == [6]
    assert faults(replace(two, region_hi=1), tile_elim=0) == [5]
    assert faults(replace(two, lens=(64,) * 16), tile_elim=0) == []

    # regions of solid headers, and the layout bit that a solid header does not check
    solid = model.Header(mode=0, format=5, colour=0x1234, layout=1)
    assert faults(solid, tile_elim=0) == [] and faults(solid) == []
    assert faults(replace(solid, region_hi=1), tile_elim=0) == [5] and faults(replace(solid, region_hi=1)) == []
    assert faults(replace(solid, region_hi=1, half=1)) == [5]

    for fmt, plane in surface_planes():
        assert model.header_faults(bytes(32), fmt, plane, 1) == []
        assert model.header_faults(model.POISONED_HEADER, fmt, plane, 1) == [1]
    flipped = bytearray(model.build_header(good))
    flipped[23] ^= 0x40
    assert model.header_faults(flipped, 3, 0, 1) == [1]


def test_mask_runs():
    rng = np.random.default_rng(4)
    for mask in [0, 0xFFFF, 0x5555, 0x0F0F, 0x0001, 0x0002, 0x8000] + list(rng.integers(0, 1 << 16, 200)):
        bits = [int(mask) >> t & 1 for t in range(16)]
        assert model.mask_runs(int(mask)) == len(list(itertools.groupby(bits)))
    assert [model.mask_runs(m) for m in (0, 0x5555, 0x0F0F, 0x0002)] == [1, 16, 4, 3]
    assert [model.region_next(r) for r in range(3)] == [1, 2, 0]
    assert [model.region_free(r) for r in range(3)] == [2, 0, 1]


def test_three_region_memory_map():
    d = replace(descriptor("RGBA8", pages=2), tile_elim=1)
    assert d.buffer_sizes() == (256, 3 * 8192, 512)
    addresses = [d.body_addr(j, r) for j, r in ((0, 0), (0, 2), (5, 1))]
    assert addresses == [d.body, d.body + 2048, d.body + 15 * 1024 + 1024]
    spans = sorted((d.body_addr(j, r), d.body_addr(j, r) + 1024) for j in range(8) for r in range(3))
    assert spans[0][0] == d.body and spans[-1][1] == d.body + 3 * 8192
    assert all(a[1] == b[0] for a, b in zip(spans, spans[1:]))

    for fmt in (6, 7):
        v = replace(video(fmt, pages=5, plane=2), tile_elim=1)
        assert v.buffer_sizes()[1] == 3 * 4096 * 5
        assert v.plane_body_page(1) == (v.body >> 12) - 6 and v.plane_body_page(0) == v.body >> 12
        spans = []
        for j in range(v.sb_count):
            size = v.sb_format(j).sb_bytes
            folded = (v.body >> 12) - (3 * v.plane if j >= v.plane_sbs(0) else 0)
            assert v.body_addr(j, 0) == 4096 * folded + 3 * size * j
            spans += [(v.body_addr(j, r), v.body_addr(j, r) + size) for r in range(3)]
        spans.sort()
        assert spans[0][0] == v.body and spans[-1][1] == v.body + 3 * 4096 * 5
        assert all(a[1] == b[0] for a, b in zip(spans, spans[1:]))
    low = replace(video(6, pages=4, plane=2, elim=1), body=0x1000, tile_elim=1)
    assert low.plane_body_page(1) == (1 - 6) & 0xFFFFFFF


@pytest.mark.parametrize("fmt, plane", surface_planes(), ids=lambda x: str(x))
def test_three_region_round_trip(fmt, plane):
    rng = np.random.default_rng(300 + 2 * fmt + plane)
    fbc = model.Fbc()
    d = model.Descriptor(fmt, 1, SURFACE, 2, 0x8000_0000, 0x9000_0000, 0xA000_0000, plane=1, tile_elim=1)
    fbc.program(0, d)
    fbc.frame()
    j = d.first_j(plane)
    coding = d.coding(plane)
    size = coding.tile_bytes
    kinds = [k for k in vectors.kinds_of(coding) if k is not vectors.solid_sb]
    for trial in range(8):
        data = kinds[trial % len(kinds)](coding, rng).tobytes()
        code = model.encode_sb(coding, data)
        if code.mode != model.MODE_COMPRESSED:
            continue
        if trial % 3 == 0:
            reserve = code.lens
        else:
            reserve = tuple(length if length == size else int(rng.integers(length, size + 1)) for length in code.lens)
        delta = (0x5555, 0xAAAA, 0xFFFF)[trial] if trial < 3 else int(rng.integers(0, 1 << 16))
        base = trial % 3
        fbc.craft_sb(0, j, data, base, delta, reserve, pad=int(rng.integers(0, 256)), fill=int(rng.integers(0, 256)))
        raw = hdr_raw(fbc, j)
        assert model.header_faults(raw, fmt, plane, 1) == []
        assert tuple(raw[2:18]) == reserve and delta_field(raw) == delta and region_field(raw) == base
        assert raw_field(raw) == sum(1 << t for t, length in enumerate(code.lens) if length == size)
        reads = fbc.body_reads(0, j)
        assert reads == expected_runs(d, j, raw)
        assert max(beats for _, beats in reads) <= coding.sb_bytes // 32
        assert sum(beats for _, beats in reads) <= coding.sb_bytes // 32 + model.mask_runs(delta) - 1
        records = model.encode_tiles(coding, np.frombuffer(data, np.uint8).reshape(16, size))
        slot = d.body + 3 * d.sb_offset(j)
        for t, record in enumerate(records):
            region = (base + 1) % 3 if delta >> t & 1 else base
            assert peek(fbc.dram, slot + region * coding.sb_bytes + sum(reserve[:t]), len(record)) == record
        assert fbc.read(d.base + d.sb_offset(j), coding.sb_bytes) == (data, 0)


def test_partial_commit_sixteen_runs_fetch():
    fmt = model.BY_NAME["RGBA16F"]
    rng = np.random.default_rng(9)
    tiles = vectors.random_sb(fmt, rng).reshape(16, fmt.tile_bytes)
    tiles[0] = vectors.tuned_tile(fmt, 101, rng)
    data = tiles.tobytes()
    fbc = tile_fbc("RGBA16F")
    fbc.craft_sb(0, 0, data)
    assert [beats for _, beats in fbc.body_reads(0, 0)] == [64]

    # the review's case: tiles 4-7 and 12-15 change and stay raw, four runs over 67 beats
    changed = with_tiles(fmt, data, {t: noise_tile(fmt, rng) for t in (4, 5, 6, 7, 12, 13, 14, 15)})
    commit = committed(fbc, SURFACE, changed, "partial")
    assert commit.changed == 0xF0F0 and delta_field(hdr_raw(fbc)) == 0xF0F0
    assert [beats for _, beats in fbc.body_reads(0, 0)] == [16, 17, 17, 17]
    assert fbc.read(SURFACE, 2048) == (changed, 0)

    fbc.craft_sb(0, 0, data, base=1, delta=0x5555, fill=0xA5)
    reads = fbc.body_reads(0, 0)
    assert len(reads) == 16 and sum(beats for _, beats in reads) == 79
    assert reads == expected_runs(fbc.active[0], 0, hdr_raw(fbc))
    assert fbc.read(SURFACE, 2048) == (data, 0)


@pytest.mark.parametrize("t", [0, 7, 15])
def test_partial_commit_bytes(t):
    fmt = model.BY_NAME["RGBA8"]
    fbc = tile_fbc()
    old = sb_data(60)
    assert committed(fbc, SURFACE, old, "written").region == 2
    before = copy.deepcopy(fbc.dram)
    hdr_before = hdr_raw(fbc)
    saved = fbc.counters(0)
    live = live_ranges(fbc)

    tile = flat_tile(fmt, 200)
    new = with_tiles(fmt, old, {t: tile})
    commit = committed(fbc, SURFACE, new, "partial")
    assert commit.kind == "partial" and commit.changed == 1 << t
    assert [b.kind for b in commit.bursts] == ["tile", "sig", "header"]

    # the tile burst, from the reservations of the old header
    reserve = list(hdr_before[2:18])
    offset = sum(reserve[:t])
    region = (region_field(hdr_before) + 1) % 3
    lo = 0x9000_0000 + region * 1024 + offset
    first = offset // 32
    beats = (offset + reserve[t] + 31) // 32 - first
    assert commit.body_bursts() == [(0x9000_0000 + region * 1024 + 32 * first, beats)]
    record = model.encode_tiles(fmt, tile[None])[0]
    assert fbc.dram.read(lo - offset, 1024)[offset:offset + reserve[t]] == record + bytes(reserve[t] - len(record))
    strobe = np.asarray(commit.bursts[0].strobe)
    assert strobe.sum() == reserve[t] and strobe[offset - 32 * first]

    # nothing else of the body changed, and no live byte at all
    body = np.frombuffer(fbc.dram.read(0x9000_0000, 3072), np.uint8)
    changed = (body != np.frombuffer(before.read(0x9000_0000, 3072), np.uint8)).nonzero()[0] + 0x9000_0000
    assert changed.size and changed.min() >= lo and changed.max() < lo + reserve[t]
    for addr, length in live:
        assert peek(fbc.dram, addr, length) == peek(before, addr, length)

    # signature words: only word t, with zlib's CRC-32 of the new tile
    sigs = fbc.dram.read(0xA000_0000, 64)
    old_sigs = before.read(0xA000_0000, 64)
    for u in range(16):
        word = int.from_bytes(sigs[4 * u:4 * u + 4], "little")
        assert word == (zlib.crc32(new[64 * u:64 * u + 64]) if u == t else int.from_bytes(old_sigs[4 * u:4 * u + 4],
                                                                                          "little"))
    sig_burst = commit.bursts[1]
    assert (sig_burst.addr, sig_burst.beats) == (0xA000_0000 + 32 * (t >= 8), 1)
    assert np.asarray(sig_burst.strobe).nonzero()[0].tolist() == [4 * (t % 8) + i for i in range(4)]

    # the new header
    raw = hdr_raw(fbc)
    assert model.header_faults(raw, 3, 0, 1) == []
    assert raw[2:18] == hdr_before[2:18] and region_field(raw) == region_field(hdr_before)
    assert delta_field(raw) == 1 << t and raw_field(raw) == raw_field(hdr_before)
    assert int.from_bytes(raw[18:22], "little") == zlib.crc32(sigs) and raw[29] >> 5 & 1 and raw[0] >> 5 & 1

    assert fbc.counters(0) == (saved[0] + 1024 - 32 * beats, 0) and fbc.tile_elim_count(0) == 15
    assert fbc.read(SURFACE, 1024) == (new, 0)

    # the same tile again goes back into the base region and clears its delta bit
    newer = with_tiles(fmt, old, {t: flat_tile(fmt, 100)})
    commit = committed(fbc, SURFACE, newer, "partial")
    assert commit.body_bursts()[0][0] == 0x9000_0000 + region_field(raw) * 1024 + 32 * first
    assert delta_field(hdr_raw(fbc)) == 0 and fbc.tile_elim_count(0) == 30
    assert fbc.read(SURFACE, 1024) == (newer, 0)


def signature_bursts(commit):
    return [(b.addr - 0xA000_0000, b.beats) for b in commit.bursts if b.kind == "sig"]


def test_partial_signature_bursts():
    fmt = model.BY_NAME["RGBA8"]
    old = sb_data(61)
    for tiles, expected in (((7, 8), [(0, 2)]), ((0, 2), [(0, 1)]), ((9, 10), [(32, 1)])):
        fbc = tile_fbc()
        fbc.write(SURFACE, old)
        commit = committed(fbc, SURFACE, with_tiles(fmt, old, {t: flat_tile(fmt, t) for t in tiles}), "partial")
        assert signature_bursts(commit) == expected
        strobe = np.asarray(commit.bursts[-2].strobe).reshape(-1, 4)
        words = [t - 8 * (expected[0][0] // 32) for t in tiles]
        assert strobe.all(axis=1).nonzero()[0].tolist() == words and strobe.sum() == 4 * len(tiles)


@pytest.mark.parametrize("name", ["R8", "RGBA8", "RGBA16F"])
def test_beat_rule(name):
    fmt = model.BY_NAME[name]
    fbc = tile_fbc(name)
    old = flat_sb(fmt)
    shortest = len(model.encode_tiles(fmt, flat_tile(fmt, 0)[None])[0])
    full_beats = (16 * shortest + 31) // 32
    assert committed(fbc, SURFACE, old, "written").body_bursts()[0][1] == full_beats

    # every tile changes and fits: a full commit in one burst
    new = flat_sb(fmt, 1)
    saved = fbc.counters(0)[0]
    commit = committed(fbc, SURFACE, new, "written")
    assert (commit.kind, commit.reason, commit.changed) == ("full", "beats", 0xFFFF)
    assert len(commit.body_bursts()) == 1 and commit.body_bursts()[0][1] == full_beats
    assert fbc.counters(0)[0] == saved + fmt.sb_bytes - 32 * full_beats

    # one changed tile: partial when its burst is shorter than the full body
    one = with_tiles(fmt, new, {5: flat_tile(fmt, 250)})
    commit = committed(fbc, SURFACE, one, "written" if name == "R8" else "partial")
    if name == "R8":
        assert (commit.kind, commit.reason) == ("full", "beats") and full_beats == 1
    else:
        assert len(commit.body_bursts()) == 1 and commit.body_bursts()[0][1] <= 2
    assert fbc.read(SURFACE, fmt.sb_bytes) == (one, 0)

    # with a longer body, one R8 tile is rewritten alone
    if name == "R8":
        old = sb_data(62, "R8")
        fbc.write(SURFACE, old)
        commit = committed(fbc, SURFACE, with_tiles(fmt, old, {5: flat_tile(fmt, 9)}), "partial")
        assert len(commit.body_bursts()) == 1


def test_run_limit():
    fmt = model.BY_NAME["RGBA8"]
    old = sb_data(63)
    fbc = tile_fbc()
    fbc.write(SURFACE, old)
    five = with_tiles(fmt, old, {1: flat_tile(fmt, 1), 3: flat_tile(fmt, 3)})
    commit = committed(fbc, SURFACE, five, "written")
    assert (commit.kind, commit.reason, model.mask_runs(commit.changed)) == ("full", "runs", 5)
    assert delta_field(hdr_raw(fbc)) == 0

    fbc = tile_fbc(max_runs=5)
    fbc.write(SURFACE, old)
    assert committed(fbc, SURFACE, five, "partial").changed == 0x000A

    fbc = tile_fbc()
    fbc.write(SURFACE, old)
    four = with_tiles(fmt, old, {0: flat_tile(fmt, 1), 2: flat_tile(fmt, 3)})
    assert committed(fbc, SURFACE, four, "partial").changed == 0x0005
    base = region_field(hdr_raw(fbc))

    # a later tile adds two runs to the mask in memory
    six = with_tiles(fmt, four, {9: flat_tile(fmt, 9)})
    commit = committed(fbc, SURFACE, six, "written")
    assert (commit.reason, commit.changed, commit.region) == ("runs", 0x0200, (base + 2) % 3)
    assert delta_field(hdr_raw(fbc)) == 0 and fbc.read(SURFACE, 1024) == (six, 0)


def test_fit_rules():
    fmt = model.BY_NAME["RGBA8"]
    rng = np.random.default_rng(64)
    old = with_tiles(fmt, sb_data(64), {t: noise_tile(fmt, rng) for t in range(4)})
    fbc = tile_fbc()
    fbc.write(SURFACE, old)
    hdr = hdr_raw(fbc)
    assert raw_field(hdr) == 0x000F and list(hdr[2:6]) == [64] * 4

    # coded into a raw-size reservation: written coded, padded with zeros, raw bit cleared
    coded = with_tiles(fmt, old, {1: flat_tile(fmt, 7)})
    commit = committed(fbc, SURFACE, coded, "partial")
    record = model.encode_tiles(fmt, flat_tile(fmt, 7)[None])[0]
    burst = commit.bursts[0]
    start = 64 % 32
    assert bytes(burst.data[start:start + 64]) == record + bytes(64 - len(record))
    hdr = hdr_raw(fbc)
    assert raw_field(hdr) == 0x000D and hdr[3] == 64
    assert model.header_faults(hdr, 3, 0, 1) == [] and fbc.read(SURFACE, 1024) == (coded, 0)

    # raw into raw, and raw back into the coded one's raw-size reservation
    raw_into_raw = with_tiles(fmt, coded, {2: noise_tile(fmt, rng), 1: noise_tile(fmt, rng)})
    commit = committed(fbc, SURFACE, raw_into_raw, "partial")
    assert commit.changed == 0x0006 and raw_field(hdr_raw(fbc)) == 0x000F
    assert fbc.read(SURFACE, 1024) == (raw_into_raw, 0)

    # raw into a coded reservation does not fit
    commit = committed(fbc, SURFACE, with_tiles(fmt, raw_into_raw, {8: noise_tile(fmt, rng)}), "written")
    assert (commit.kind, commit.reason) == ("full", "no_fit")
    assert raw_field(hdr_raw(fbc)) == 0x010F and delta_field(hdr_raw(fbc)) == 0

    # a longer coded record does not fit either
    old = sb_data(65)
    fbc = tile_fbc()
    fbc.write(SURFACE, old)
    reserve = hdr_raw(fbc)[2 + 6]
    lengths = sorted(set(vectors.coded_lengths(fmt)))
    longer = vectors.tuned_tile(fmt, min(n for n in lengths if n > reserve), rng)
    commit = committed(fbc, SURFACE, with_tiles(fmt, old, {6: longer}), "written")
    assert commit.reason == "no_fit"
    shorter = vectors.tuned_tile(fmt, max(n for n in lengths if n < reserve), rng)
    fbc.write(SURFACE, old)
    assert committed(fbc, SURFACE, with_tiles(fmt, old, {6: shorter}), "partial").changed == 1 << 6


def test_region_rotation():
    fmt = model.BY_NAME["RGBA8"]
    fbc = tile_fbc()
    regions = []
    for seed in range(4):
        data = sb_data(70 + seed)
        commit = committed(fbc, SURFACE, data, "written")
        regions.append(commit.region)
        assert region_field(hdr_raw(fbc)) == commit.region
        assert commit.body_bursts()[0][0] == 0x9000_0000 + 1024 * commit.region
        assert fbc.read(SURFACE, 1024) == (data, 0)
    assert regions == [2, 1, 0, 2]

    # a partial commit keeps the base, the next full commit takes the region that holds no live byte
    data = with_tiles(fmt, sb_data(73), {4: flat_tile(fmt, 4)})
    assert committed(fbc, SURFACE, data, "partial").body_bursts()[0][0] // 1024 * 1024 == 0x9000_0000
    assert region_field(hdr_raw(fbc)) == 2 and delta_field(hdr_raw(fbc)) == 0x0010
    data = sb_data(74)
    assert committed(fbc, SURFACE, data, "written").region == 1

    # a solid commit names the region a full commit would have written
    solid = bytes([1, 2, 3, 4]) * 256
    commit = committed(fbc, SURFACE, solid, "written")
    assert (commit.kind, commit.region, commit.body_bursts()) == ("solid", 0, [])
    assert region_field(hdr_raw(fbc)) == 0 and hdr_raw(fbc)[29] >> 5 & 1
    assert committed(fbc, SURFACE, data, "written").region == 2
    assert committed(fbc, SURFACE, data, "eliminated").kind == "eliminated"


def partial_setup(seed=80, tiles=(0, 1, 12)):
    fmt = model.BY_NAME["RGBA8"]
    fbc = tile_fbc()
    old = sb_data(seed)
    fbc.write(SURFACE, old)
    new = with_tiles(fmt, old, {t: flat_tile(fmt, 3 * t) for t in tiles})
    return fbc, old, new


def test_cut_between_writes():
    fbc, old, new = partial_setup()
    trial = copy.deepcopy(fbc)
    bursts = len(committed(trial, SURFACE, new, "partial").bursts)
    assert bursts == 5
    for n in range(bursts):
        trial = copy.deepcopy(fbc)
        trial.cut_after = n
        live = live_ranges(trial)
        assert trial.write(SURFACE, new) == ["cut"] and trial.last_commit.result == "cut"
        assert trial.read(SURFACE, 1024) == (old, 0) and live_ranges(trial) == live
        assert trial.counters(0) == fbc.counters(0) and trial.tile_elim_count(0) == 0
        # signature words without their header break the digest, so the retry is written in full
        retry = committed(trial, SURFACE, new, "written" if n == 4 else "partial")
        assert retry.reason == ("trust" if n == 4 else None)
        assert trial.read(SURFACE, 1024) == (new, 0)

    # a full commit out of a spread layout
    fmt = model.BY_NAME["RGBA8"]
    fbc = tile_fbc()
    old = sb_data(81)
    fbc.craft_sb(0, 0, old, base=1, delta=0x0F0F)
    new = sb_data(82)
    for n in range(3):
        trial = copy.deepcopy(fbc)
        trial.cut_after = n
        assert trial.write(SURFACE, new) == ["cut"]
        assert trial.read(SURFACE, 1024) == (old, 0)
    commit = committed(fbc, SURFACE, new, "written")
    assert commit.region == 0 and fmt.sb_bytes == 1024


def test_tile_write_error():
    fbc, old, new = partial_setup()
    trial = copy.deepcopy(fbc)
    target = committed(trial, SURFACE, new, "partial").body_bursts()[2][0]
    fbc.write_errors.append([target, target + 32, 1])
    saved = fbc.counters(0)
    assert fbc.write(SURFACE, new) == ["error"]
    assert [b.kind for b in fbc.last_commit.bursts] == ["tile", "tile", "tile", "sig"]
    assert [b.ok for b in fbc.last_commit.bursts] == [True, True, False, True]
    assert fbc.irq == model.IRQ_MST_WR_ERR and fbc.counters(0) == saved and fbc.tile_elim_count(0) == 0
    assert fbc.read(SURFACE, 1024) == (old, 0)
    commit = committed(fbc, SURFACE, new, "written")
    assert (commit.kind, commit.reason) == ("full", "trust") and fbc.read(SURFACE, 1024) == (new, 0)


def test_double_header_error_three_region():
    fmt = model.BY_NAME["RGBA8"]
    old, new = sb_data(83), sb_data(84)

    def spread():
        fbc = tile_fbc()
        fbc.craft_sb(0, 0, old, base=1, delta=0x0F0F)
        fbc.read_errors.append([0x8000_0000, 0x8000_0020, 2])
        return fbc

    fbc = spread()
    commit = committed(fbc, SURFACE, new, "written")
    assert [b.kind for b in commit.bursts] == ["poison", "body", "sig", "header"]
    assert (commit.reason, commit.region, commit.body_bursts()[0][0]) == ("trust", 0, 0x9000_0000)
    assert fbc.irq == model.IRQ_MST_RD_ERR and fbc.read(SURFACE, 1024) == (new, 0)

    # a signature write error or a reset before the header leaves the poisoned header
    fbc = spread()
    fbc.write_errors.append([0xA000_0000, 0xA000_0040, 1])
    assert fbc.write(SURFACE, new) == ["error"]
    assert fbc.read(SURFACE, 1024) == (bytes(1024), 2)
    fbc = spread()
    fbc.cut_after = 3
    assert fbc.write(SURFACE, new) == ["cut"] and fbc.read(SURFACE, 1024) == (bytes(1024), 2)
    assert committed(fbc, SURFACE, new, "written").region == 0 and fmt.code == 3


def test_merges_three_region():
    fmt = model.BY_NAME["RGBA8"]
    fbc = tile_fbc()
    old = sb_data(85)
    fbc.write(SURFACE, old)

    # a client write of one tile rewrites that tile alone
    tile = flat_tile(fmt, 42).tobytes()
    assert fbc.write(SURFACE + 5 * 64, tile) == ["merged"]
    commit = fbc.last_commit
    assert (commit.merged, commit.kind, commit.changed) == (True, "partial", 1 << 5)
    merged = with_tiles(fmt, old, {5: tile})
    assert fbc.read(SURFACE, 1024) == (merged, 0) and fbc.tile_elim_count(0) == 15

    # bytes equal to memory change no tile, and a merge is never eliminated
    assert fbc.write(SURFACE + 100, merged[100:140]) == ["merged"]
    assert (fbc.last_commit.kind, fbc.last_commit.reason) == ("full", "unchanged")

    # merges over the four-run and sixteen-run RGBA16F layouts
    big = model.BY_NAME["RGBA16F"]
    rng = np.random.default_rng(86)
    tiles = vectors.random_sb(big, rng).reshape(16, 128)
    tiles[0] = vectors.tuned_tile(big, 101, rng)
    data = tiles.tobytes()
    fbc = tile_fbc("RGBA16F")
    fbc.craft_sb(0, 0, data, delta=0xF0F0)
    patch = noise_tile(big, rng).tobytes()
    assert fbc.write(SURFACE + 4 * 128, patch) == ["merged"]
    assert fbc.last_commit.kind == "partial" and delta_field(hdr_raw(fbc)) == 0xF0E0
    data = with_tiles(big, data, {4: patch})
    assert fbc.read(SURFACE, 2048) == (data, 0)

    fbc.craft_sb(0, 0, data, base=2, delta=0x5555, fill=0x5A)
    assert fbc.write(SURFACE + 2 * 128 + 8, bytes(16)) == ["merged"]
    assert (fbc.last_commit.kind, fbc.last_commit.reason, fbc.last_commit.region) == ("full", "runs", 1)
    data = data[:264] + bytes(16) + data[280:]
    assert fbc.read(SURFACE, 2048) == (data, 0)

    # a spread R8 layout, read and merged
    small = model.BY_NAME["R8"]
    fbc = tile_fbc("R8")
    r8 = sb_data(87, "R8")
    fbc.craft_sb(0, 0, r8, base=1, delta=0xAAAA, fill=0xFF)
    assert len(fbc.body_reads(0, 0)) == 16 and fbc.read(SURFACE, 256) == (r8, 0)
    assert fbc.write(SURFACE + 16, flat_tile(small, 1).tobytes()) == ["merged"]
    assert fbc.read(SURFACE, 256) == (with_tiles(small, r8, {1: flat_tile(small, 1)}), 0)


def test_tile_elim_toggle():
    fbc = make_fbc(pages=2)
    data = sb_data(88) + bytes([9, 8, 7, 6]) * 256
    fbc.write(SURFACE, data)
    fbc.program(0, replace(descriptor(pages=2), tile_elim=1))
    fbc.frame()
    assert fbc.epoch[0] == 2
    assert fbc.read(SURFACE, 1024) == (bytes(1024), 2)
    assert fbc.read(SURFACE + 1024, 1024) == (bytes([9, 8, 7, 6]) * 256, 0)

    # software clears the surface
    for k in range(8):
        fbc.dram.write(fbc.header_addr(0, k), bytes(32), poke=True)
    fbc.invalidate(0x1)
    assert fbc.read(SURFACE, 2048) == (bytes(2048), 0)
    commit = committed(fbc, SURFACE, sb_data(89), "written")
    assert commit.region == 2 and fbc.read(SURFACE, 1024) == (sb_data(89), 0)

    fbc.program(0, descriptor(pages=2))
    fbc.frame()
    assert fbc.read(SURFACE, 1024) == (bytes(1024), 2)


def test_three_region_counters():
    fmt = model.BY_NAME["RGBA8"]
    fbc = tile_fbc(pages=2)
    old = sb_data(90)
    beats = model.encode_sb(fmt, old).body_beats
    fbc.write(SURFACE, old)
    assert fbc.counters(0) == (1024 - 32 * beats, 0)
    fbc.write(SURFACE, old)
    assert fbc.counters(0) == (2048 - 32 * beats, 1) and fbc.tile_elim_count(0) == 0

    new = with_tiles(fmt, old, {3: flat_tile(fmt, 3), 4: flat_tile(fmt, 4)})
    commit = committed(fbc, SURFACE, new, "partial")
    partial = sum(b for _, b in commit.body_bursts())
    assert commit.saved == 1024 - 32 * partial
    assert fbc.counters(0) == (3072 - 32 * (beats + partial), 1) and fbc.tile_elim_count(0) == 14

    fbc.write(SURFACE + 1024, bytes(1024))
    assert fbc.counters(0)[0] == 4096 - 32 * (beats + partial)

    fbc.write_errors.append([0xA000_0000, 0xA000_0040, 1])
    assert fbc.write(SURFACE, with_tiles(fmt, new, {5: flat_tile(fmt, 5)})) == ["error"]
    assert fbc.tile_elim_count(0) == 14
    fbc.tiles_kept[0] += (1 << 32) - 14
    assert fbc.tile_elim_count(0) == 0
    fbc.reset()
    assert fbc.tile_elim_count(0) == 0 and fbc.counters(0) == (0, 0)


@pytest.mark.parametrize("fmt", [6, 7])
def test_video_three_region(fmt):
    fbc = model.Fbc()
    d = replace(video(fmt, pages=4, plane=2), tile_elim=1)
    fbc.program(0, d)
    fbc.frame()
    uv_fmt = d.coding(1)
    j = d.first_j(1) + 1
    addr = d.base + d.sb_offset(j)
    old = vectors.smooth_sb(uv_fmt, np.random.default_rng(fmt)).tobytes()
    commit = committed(fbc, addr, old, "written")
    assert commit.body_bursts()[0][0] == d.body + 3 * d.sb_offset(j) + 2 * uv_fmt.sb_bytes
    raw = fbc.dram.read(d.hdr_addr(j), 32)
    assert int.from_bytes(raw[26:30], "little") & 0xFFFFFFF == (d.body >> 12) - 6 and raw[0] >> 7
    new = with_tiles(uv_fmt, old, {9: flat_tile(uv_fmt, 9)})
    assert committed(fbc, addr, new, "partial").changed == 1 << 9
    assert fbc.read(addr, uv_fmt.sb_bytes) == (new, 0)

    # a plane move renames the SBs, so the headers are no longer trusted
    moved = replace(d, plane=3)
    fbc.program(0, moved)
    fbc.frame()
    k = moved.first_j(1)
    commit = committed(fbc, moved.base + moved.sb_offset(k), old, "written")
    assert commit.reason == "trust"


def test_two_region_surface_unchanged():
    fmt = model.BY_NAME["RGBA8"]
    rng = np.random.default_rng(91)
    old = with_tiles(fmt, sb_data(91), {0: noise_tile(fmt, rng)})
    fbc = make_fbc()
    fbc.write(SURFACE, old)
    raw = hdr_raw(fbc)
    assert raw[2] == 64 and raw[22:26] == bytes(4) and raw[29] >> 4 == 0
    commit = committed(fbc, SURFACE, with_tiles(fmt, old, {3: flat_tile(fmt, 3)}), "written")
    assert (commit.kind, commit.reason, commit.region) == ("full", "two_region", 0)
    assert [b.kind for b in commit.bursts] == ["body", "sig", "header"] and fbc.tile_elim_count(0) == 0

    fbc = tile_fbc(elim=0)
    fbc.write(SURFACE, old)
    commit = committed(fbc, SURFACE, with_tiles(fmt, old, {3: flat_tile(fmt, 3)}), "written")
    assert commit.reason == "elim_off"


def test_random_traffic_keeps_live_bytes():
    """Random full and partial writes with errors and resets: no write before a header touches a byte that
    the header in memory makes live, and reads follow the writes that committed."""
    rng = np.random.default_rng(92)
    for name, pages in (("RGBA8", 1), ("R8", 1)):
        fmt = model.BY_NAME[name]
        fbc = tile_fbc(name, pages)
        count = 4096 // fmt.sb_bytes
        shadow = bytearray(4096)
        kinds = {}
        for step in range(120):
            j = int(rng.integers(0, count))
            sb = bytes(shadow[j * fmt.sb_bytes:(j + 1) * fmt.sb_bytes])
            choice = rng.random()
            if choice < 0.3:
                data = vectors.smooth_sb(fmt, rng).tobytes()
            else:
                tiles = {int(t): (flat_tile(fmt, int(rng.integers(0, 256))) if rng.random() < 0.6
                                  else noise_tile(fmt, rng) if rng.random() < 0.5
                                  else vectors.smooth_sb(fmt, rng)[:fmt.tile_bytes])
                         for t in rng.choice(16, int(rng.integers(1, 6)), replace=False)}
                data = with_tiles(fmt, sb, tiles)
            lo, hi = 0, fmt.sb_bytes
            if rng.random() < 0.3:
                lo = int(rng.integers(0, fmt.sb_bytes // 32)) * 32
                hi = int(rng.integers(lo // 32 + 1, fmt.sb_bytes // 32 + 1)) * 32
            if rng.random() < 0.05:
                fbc.write_errors.append([0x9000_0000, 0x9000_3000, 1])
            if rng.random() < 0.05:
                fbc.cut_after = int(rng.integers(0, 4))
            live = live_ranges(fbc, j)
            outcome = fbc.write(SURFACE + j * fmt.sb_bytes + lo, data[lo:hi])[0]
            commit = fbc.last_commit
            for burst in commit.bursts:
                if burst.kind in ("header", "sig", "poison"):
                    continue
                written = np.ones(len(burst.data), bool) if burst.strobe is None else np.asarray(burst.strobe)
                for addr, length in live:
                    start = max(addr, burst.addr) - burst.addr
                    stop = min(addr + length, burst.addr + len(burst.data)) - burst.addr
                    assert stop <= start or not written[start:stop].any(), (step, commit)
            if outcome == "cut":
                fbc.reset()
                fbc.program(0, replace(descriptor(name, pages), tile_elim=1))
                fbc.frame()
            elif outcome != "error":
                shadow[j * fmt.sb_bytes + lo:j * fmt.sb_bytes + hi] = data[lo:hi]
            fbc.write_errors.clear()
            kinds[commit.kind] = kinds.get(commit.kind, 0) + 1
            assert fbc.read(SURFACE, 4096) == (bytes(shadow), 0)
        assert kinds.get("partial", 0) > 10 and kinds.get("full", 0) > 10


# VECTOR FILES


def test_vector_file():
    for fmt in model.FORMATS:
        lines = vectors.generate("dec", fmt, 8, 1)
        assert lines[0] == f"fmt {fmt.code:x} 8"
        pos = 1
        for _ in range(8):
            beats = lines[pos:pos + fmt.sb_bytes // 32]
            data = b"".join(bytes.fromhex(b)[::-1] for b in beats)
            fields = lines[pos + len(beats)].split()
            pos += len(beats) + 1
            count = int(fields[19], 16)
            body = b"".join(bytes.fromhex(b)[::-1] for b in lines[pos:pos + count])
            pos += count
            lens = tuple(int(x, 16) for x in fields[2:18])
            if fields[1] == "0":
                assert count == 0 and model.decode_solid(fmt, int(fields[18], 16)) == data
            else:
                assert model.decode_body(fmt, lens, body) == data
        assert pos == len(lines)


@pytest.mark.parametrize("name", ["Y10", "UV10"])
def test_ten_bit_vectors_hold_low_bit_tiles(name):
    fmt = model.BY_NAME[name]
    rng = np.random.default_rng(5)
    data = vectors.low_bits_sb(fmt, rng).reshape(16, fmt.tile_bytes)
    forced = model.low_bits(fmt, data)
    assert forced.sum() >= 4
    assert (model.coded_length(fmt, data)[forced] < fmt.tile_bytes).all()
    assert all(len(record) == fmt.tile_bytes for record, low in zip(model.encode_tiles(fmt, data), forced) if low)
    lines = vectors.generate("dec", fmt, 24, 7)
    assert lines[0] == f"fmt {fmt.code:x} 18"


def test_tuned_lengths():
    rng = np.random.default_rng(11)
    for fmt in model.FORMATS:
        for length in vectors.boundary_lengths(fmt):
            tile = vectors.tuned_tile(fmt, length, rng)
            assert model.coded_length(fmt, tile[None])[0] == length


# CASE FOLDERS


@pytest.mark.parametrize("name", ["solid_sbs", "corrupt_header", "elim_second_frame", "frame_counters", "qos_floor"])
def test_case_folder(tmp_path, name):
    case = gen_case.Case(tmp_path / name)
    gen_case.CASES[name](case, np.random.default_rng(1))
    case.save()
    ops = (tmp_path / name / "ops.txt").read_text().splitlines()
    known = {"desc", "frame", "inval", "write", "read", "idle", "check", "region", "poke", "expect_irq",
             "count_writes", "count_reset", "reset", "counters", "watch", "unwatch", "floor", "scan_write", "#"}
    for line in ops:
        words = line.split()
        assert words[0] in known
        for word in words[1:]:
            if word.endswith((".hex", ".img")):
                assert (tmp_path / name / word).is_file()


# BODY POOL

POOL_PAGE = 0xB0000
RING = 0xC000_0000


def crc16_xmodem(data):
    crc = 0
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = (crc << 1 ^ 0x1021 if crc & 0x8000 else crc << 1) & 0xFFFF
    return crc


def compacted_header(block, lens=(16,) * 16, **fields):
    header = model.Header(mode=1, format=3, sig_valid=1, lens=lens, digest=0x1234, body_page=POOL_PAGE, block=block,
                          **fields)
    header.compact = 1
    return header


def pool_faults(header, pool=(POOL_PAGE, 4), compact=1, fmt=3, plane=0):
    return model.header_faults(model.build_header(header), fmt, plane, 0, compact, pool)


def test_compacted_header_bytes():
    header = compacted_header(model.block_word(7, 0xABCDEF1))
    raw = model.build_header(header)
    assert raw[29] >> 6 & 1 == 1 and raw[29] >> 7 == 0
    assert int.from_bytes(raw[22:26], "little") == 0x7ABCDEF1
    assert int.from_bytes(raw[30:32], "little") == crc16_xmodem(raw[:30])
    parsed = model.parse_header(raw)
    assert (parsed.compact, parsed.block_class, parsed.block_offset) == (1, 7, 0xABCDEF1)
    assert parsed.delta == 0 and parsed.raw == 0
    assert model.parse_header(model.build_header(replace(header, reserved=3))).reserved == 3

    # a header without the bit keeps its masks in bytes 22 to 25
    plain = compressed_header(delta=0, raw=0x8001)
    assert model.parse_header(model.build_header(plain)).compact == 0
    assert model.build_header(plain)[24:26] == b"\x01\x80"


def test_compacted_faults():
    lens = (64,) * 4 + (16,) * 12  # 448 bytes, 14 beats
    good = compacted_header(model.block_word(5, 0), lens)
    assert pool_faults(good) == []
    assert pool_faults(good, compact=0) == [3]
    assert pool_faults(replace(good, reserved=0), compact=1) == [3]
    assert pool_faults(replace(good, reserved=0), compact=0) == []
    assert pool_faults(replace(good, block=model.block_word(10, 0))) == [8]
    assert pool_faults(replace(good, block=model.block_word(4, 0))) == [8]  # 12 beats for a 14-beat body
    assert pool_faults(replace(good, block=model.block_word(5, 120))) == [8]  # across 4 KB
    assert pool_faults(replace(good, block=model.block_word(5, 3 * 128 + 112))) == []
    assert pool_faults(replace(good, block=model.block_word(5, 4 * 128))) == [8]  # past the pool end
    assert pool_faults(replace(good, body_page=POOL_PAGE + 1)) == [8]
    assert pool_faults(replace(good, half=1)) == [8]
    assert pool_faults(replace(good, block=model.block_word(5, 0xFFFF))) == [8]
    # bytes 22 and 23 hold the offset, not a delta mask, so a large offset is no fault 6
    assert pool_faults(replace(good, block=model.block_word(5, 0x10 + 0x7F0000)), pool=(POOL_PAGE, 0x10000)) == []

    # a compacted solid header names no block and keeps the release 1.2 rules
    solid = model.Header(mode=0, format=3, colour=0x11223344, body_page=POOL_PAGE)
    solid.compact = 1
    assert pool_faults(solid) == [] and pool_faults(solid, compact=0) == []


def test_classes_and_blocks():
    sizes = (2, 4, 6, 8, 12, 16, 24, 32, 48, 64)
    for beats in range(1, 65):
        c = model.beats_class(beats)
        assert sizes[c] >= beats and (c == 0 or sizes[c - 1] < beats)
    for c in range(16):
        for offset in range(0, 3 * 128):
            size = sizes[c] if c < 10 else None
            expected = size is None or (offset // 128 != (offset + size - 1) // 128) or offset + size > 2 * 128
            assert model.block_fault(offset, c, 2) == expected, (c, offset)
    assert model.pool_block_addr(POOL_PAGE, 3) == 0xB000_0060


def pool_fbc(counts, logs=None, pages=8, entries=None):
    """A block with a pool of pages pages, counts[c] blocks of class c in ring c, applied by FRAME."""
    fbc = model.Fbc()
    fbc.write_reg(model.REG_POOL_BASE, POOL_PAGE)
    fbc.write_reg(model.REG_POOL_PAGES, pages)
    page = 0
    blocks = {}
    for c, count in enumerate(counts):
        if not count and not (logs and c in logs):
            continue
        size = model.CLASS_BEATS[c]
        per_page = 128 // size
        blocks[c] = [(page + k // per_page) * 128 + (k % per_page) * size for k in range(count)]
        page += -(-count // per_page)
        words = (entries or {}).get(c, blocks[c])
        log = (logs or {}).get(c, 4)
        base = RING + 0x10000 * c
        for k, word in enumerate(words):
            row = base + 4 * k - (4 * k) % 32
            beat = bytearray(fbc.dram.read(row, 32))
            beat[(4 * k) % 32:(4 * k) % 32 + 4] = word.to_bytes(4, "little")
            fbc.dram.write(row, bytes(beat), poke=True)
        for field, value in ((model.RING_BASE_LO, base), (model.RING_BASE_HI, 0), (model.RING_SIZE, log),
                             (model.RING_HEAD, 0), (model.RING_TAIL, len(words))):
            fbc.write_reg(model.ring_reg(c, field), value)
    assert page <= pages
    fbc.frame()
    carved = {(c, o) for c, offsets in blocks.items() for o in offsets}
    return fbc, carved


def test_allocation_order_and_fallback():
    fbc, carved = pool_fbc([0, 0, 0, 2, 0, 1, 0, 0, 0, 3], logs={4: 3})
    taken = [fbc.allocate(3) for _ in range(7)]
    assert taken == [(3, 0), (3, 8), (5, 128), (9, 256), (9, 320), (9, 384), None]
    assert [fbc.read_reg(model.ring_reg(c, model.RING_HEAD)) for c in (3, 4, 5, 9)] == [2, 0, 1, 3]
    assert fbc.allocate(9) is None and fbc.irq == 0


def test_bad_entries_are_consumed():
    """A ring whose last entries are bad reads empty, so the fallback runs (design review CP2)."""
    good = [0, 6, 12]
    entries = {2: [good[0], 8 * 128, good[1], 127, 4 * 128 + 126, good[2], 1 << 27, 9 * 128]}
    fbc, _ = pool_fbc([3, 0, 3, 2], pages=8, entries=entries)
    assert fbc.irq == 0
    assert fbc.allocate(2) == (2, 0) and fbc.irq == model.IRQ_POOL_ERR
    assert fbc.read_reg(model.ring_reg(2, model.RING_HEAD)) == 2
    fbc.clear_irq(model.IRQ_POOL_ERR)
    assert fbc.allocate(2) == (2, 6)
    assert fbc.read_reg(model.ring_reg(2, model.RING_HEAD)) == 5 and fbc.irq == model.IRQ_POOL_ERR
    assert fbc.allocate(2) == (2, 12)
    assert fbc.read_reg(model.ring_reg(2, model.RING_HEAD)) == 8
    assert fbc.allocate(2) == (3, 2 * 128)
    assert [bad[1] for bad in fbc.pool.bad] == [1, 3, 4, 6, 7]


def test_bad_front_discarded_at_frame():
    fbc, _ = pool_fbc([2], entries={0: [1 << 20, 0, 2]}, pages=1)
    assert fbc.irq == model.IRQ_POOL_ERR and fbc.read_reg(model.ring_reg(0, model.RING_HEAD)) == 1


def free_block(fbc, block):
    commit = model.Commit(0, 0, False)
    fbc.pool_free(commit, block)
    return commit.bursts


def ring_words(fbc, c, count, start=0):
    ring = fbc.pool.rings[c]
    out = []
    for k in range(start, start + count):
        addr = ring.entry_addr(k)
        out.append(int.from_bytes(fbc.dram.read(addr - addr % 32, 32)[addr % 32:addr % 32 + 4], "little"))
    return out


def test_frees_take_distinct_entries():
    """Frees of one class take the issue pointer in turn, each writes one entry with a 4-byte strobe, the tail
    follows the OKAY responses (design review CP1)."""
    fbc, carved = pool_fbc([0, 0, 0, 8], logs={3: 3})
    blocks = [fbc.allocate(3) for _ in range(8)]
    for block in blocks[:5]:
        bursts = free_block(fbc, block)
        assert len(bursts) == 1 and bursts[0].strobe.sum() == 4 and bursts[0].kind == "free"
    ring = fbc.pool.rings[3]
    assert (ring.head, ring.tail, ring.issue) == (8, 8, 13)  # every B still outstanding
    fbc.pool_quiet()
    assert (ring.head, ring.tail, ring.issue) == (8, 13, 13)
    assert ring_words(fbc, 3, 5, 8) == [o for _, o in blocks[:5]]
    assert ring_words(fbc, 3, 3, 5) == [o for _, o in blocks[5:]]  # the lap before is untouched
    assert fbc.allocate(3) == blocks[0]
    problems, missing = fbc.block_invariant(carved, held=blocks[5:])
    assert problems == [] and missing == [blocks[0]]


def test_freed_entry_waits_for_its_b():
    """A freed block is handed out only after its B has returned and the tail has passed its entry. An
    allocation that would depend on when that happens is refused."""
    fbc, carved = pool_fbc([0, 0, 0, 2], logs={3: 3})
    first = fbc.allocate(3)
    second = fbc.allocate(3)
    free_block(fbc, first)
    ring = fbc.pool.rings[3]
    assert (ring.head, ring.tail, ring.issue) == (2, 2, 3)
    with pytest.raises(model.Timing):
        fbc.allocate(3)
    fbc.pool_retire()
    assert ring.tail == 3 and fbc.allocate(3) == first
    free_block(fbc, second)
    fbc.pool_quiet()
    assert fbc.allocate(3) == second and fbc.allocate(3) is None


def test_frees_in_flight_form_one_group():
    """Entries written by frees between two quiet points share a group, whose order the design may choose."""
    fbc, carved = pool_fbc([0, 0, 0, 8], logs={3: 3})
    blocks = [fbc.allocate(3) for _ in range(8)]
    for block in blocks[:3]:
        free_block(fbc, block)
    fbc.pool_quiet()
    free_block(fbc, blocks[3])
    fbc.pool_quiet()
    image = model.ring_image(fbc.dram.read, fbc.pool.rings[3])
    assert [word for _, word, _ in image] == [o for _, o in blocks[:4]]
    groups = [group for _, _, group in image]
    assert groups[0] == groups[1] == groups[2] != groups[3] != 0
    assert fbc.allocate(3) == blocks[0]
    assert [group for _, _, group in model.ring_image(fbc.dram.read, fbc.pool.rings[3])] == groups[1:]


def test_ring_full_and_class_off():
    fbc, carved = pool_fbc([0, 0, 0, 9], logs={3: 3}, entries={3: [0, 8, 16, 24, 32, 40, 48, 56]})
    assert fbc.pool.rings[3].full()
    assert free_block(fbc, (3, 64)) == []
    assert fbc.irq == model.IRQ_POOL_ERR and fbc.pool.leak == 1
    fbc.write_reg(model.ring_reg(3, model.RING_SIZE), 21)
    fbc.frame()
    assert not fbc.pool.rings[3].on and fbc.allocate(3) is None
    assert free_block(fbc, (3, 0)) == [] and fbc.pool.leak == 2


def test_free_write_errors():
    """SLVERR once is retried at the same entry. Twice holds the tail: that free and the later ones leak until
    FRAME reprograms the ring (design review CP3)."""
    fbc, carved = pool_fbc([0, 0, 0, 8], logs={3: 3})
    ring = fbc.pool.rings[3]
    blocks = [fbc.allocate(3) for _ in range(8)]
    fbc.write_errors.append([RING + 0x30000, RING + 0x30004, 1])
    bursts = free_block(fbc, blocks[0])
    assert [b.ok for b in bursts] == [False, True] and bursts[0].addr == bursts[1].addr
    fbc.pool_quiet()
    assert ring.tail == 9 and fbc.irq == 0
    fbc.write_errors.append([RING + 0x30000, RING + 0x30020, 2])
    assert [b.ok for b in free_block(fbc, blocks[1])] == [False, False]
    assert not ring.held and fbc.irq == 0
    fbc.pool_quiet()
    assert fbc.irq == model.IRQ_MST_WR_ERR | model.IRQ_POOL_ERR and ring.held and ring.tail == 9
    assert free_block(fbc, blocks[2]) == [] and fbc.pool.leak == 2
    fbc.write_reg(model.ring_reg(3, model.RING_SIZE), 3)
    fbc.frame()
    assert not ring.held and ring.issue == ring.tail == 9
    assert len(free_block(fbc, blocks[3])) == 1
    fbc.pool_quiet()
    assert ring.tail == 10
    problems, missing = fbc.block_invariant(carved, held=blocks[4:])
    assert problems == [] and missing == sorted(blocks[1:3])


def test_refill_errors():
    fbc, _ = pool_fbc([0, 0, 0, 2, 2])
    fbc.read_errors.append([RING + 0x30000, RING + 0x30020, 1])
    fbc.write_reg(model.ring_reg(3, model.RING_SIZE), 4)
    fbc.frame()
    assert fbc.irq == model.IRQ_MST_RD_ERR and fbc.pool.rings[3].queue
    assert fbc.allocate(3) == (3, 0)
    fbc.read_errors.append([RING + 0x30000, RING + 0x30020, 1 << 30])
    fbc.write_reg(model.ring_reg(3, model.RING_SIZE), 4)
    fbc.frame()
    assert fbc.allocate(3) == (4, 128) and fbc.read_reg(model.ring_reg(3, model.RING_HEAD)) == 1


def test_pool_registers_frame_rule():
    fbc, _ = pool_fbc([0, 0, 2])
    assert fbc.read_reg(model.REG_POOL_BASE) == POOL_PAGE
    fbc.allocate(2)
    fbc.write_reg(model.ring_reg(2, model.RING_HEAD), 0)
    assert fbc.read_reg(model.ring_reg(2, model.RING_HEAD)) == 1  # live, not the shadow
    fbc.frame()
    assert fbc.read_reg(model.ring_reg(2, model.RING_HEAD)) == 0
    fbc.allocate(2)
    fbc.write_reg(model.ring_reg(2, model.RING_SIZE), 4)
    fbc.frame()
    assert fbc.read_reg(model.ring_reg(2, model.RING_HEAD)) == 1  # an unwritten pointer keeps its value
    fbc.frame()
    assert fbc.read_reg(model.ring_reg(2, model.RING_HEAD)) == 1
    fbc.write_reg(model.REG_POOL_LEAK, 5)
    fbc.write_reg(model.ring_reg(2, model.RING_BASE_LO), 0xFFFFFFFF)
    assert fbc.read_reg(model.REG_POOL_LEAK) == 0 and fbc.read_reg(model.ring_reg(2, 0)) == 0xFFFFFFE0
    with pytest.raises(ValueError):
        fbc.write_reg(0x614, 1)


def test_pool_base_change_is_a_descriptor_change():
    fbc, _ = pool_fbc([4])
    plain = model.Descriptor(3, 1, SURFACE, 1, 0x8000_0000, 0x9000_0000, 0xA000_0000)
    compact = model.Descriptor(3, 1, SURFACE + 0x100000, 1, 0x8010_0000, 0x9010_0000, 0xA010_0000, compact=1)
    fbc.program(0, plain)
    fbc.program(1, compact)
    fbc.frame()
    assert fbc.epoch[:2] == [1, 1]
    fbc.write_reg(model.ring_reg(0, model.RING_TAIL), 3)
    fbc.frame()
    assert fbc.epoch[:2] == [1, 1]
    fbc.write_reg(model.REG_POOL_PAGES, 8)
    fbc.frame()
    assert fbc.epoch[:2] == [1, 2]


def compact_surface(fbc, s=0, pages=4, fmt=3, **fields):
    d = model.Descriptor(fmt, 1, SURFACE + s * 0x100000, pages, 0x8000_0000 + s * 0x100000, 0x9000_0000,
                         0xA000_0000 + s * 0x100000, compact=1, **fields)
    fbc.program(s, d)
    fbc.frame()
    return d


def smooth(fmt, seed):
    return vectors.smooth_sb(fmt, np.random.default_rng(seed)).tobytes()


def test_compacted_commits():
    fbc, carved = pool_fbc([0, 0, 4, 4, 4, 4, 4, 4])
    d = compact_surface(fbc)
    rgba8 = model.BY_NAME["RGBA8"]
    data = [smooth(rgba8, k) for k in range(4)]
    assert fbc.write(d.base, b"".join(data)) == ["written"] * 4
    for j in range(4):
        commit = fbc.commits[j]
        header = model.parse_header(fbc.dram.read(d.hdr_addr(j), 32))
        code = model.encode_sb(rgba8, data[j])
        assert [b.kind for b in commit.bursts] == ["body", "sig", "header"]
        assert commit.bursts[0].addr == model.pool_block_addr(POOL_PAGE, commit.block[1])
        assert commit.bursts[0].beats == code.body_beats and commit.block[0] == model.beats_class(code.body_beats)
        assert (header.block_class, header.block_offset) == commit.block and header.compact == 1
        assert header.body_page == POOL_PAGE and header.layout == 0 and header.region == 0
        assert header.digest == zlib.crc32(b"".join(zlib.crc32(data[j][64 * t:64 * t + 64]).to_bytes(4, "little")
                                                    for t in range(16)))
        assert fbc.load_sb(0, j) == data[j]
        assert fbc.body_reads(0, j) == [(commit.bursts[0].addr, code.body_beats)]
    assert fbc.block_invariant(carved)[0] == []

    # identical: eliminated, nothing allocated or freed
    heads = [r.head for r in fbc.pool.rings]
    assert fbc.write(d.base, data[0]) == ["eliminated"]
    assert heads == [r.head for r in fbc.pool.rings]

    # changed: new block, the old one freed after the header
    old = fbc.commits[1].block
    assert fbc.write(d.base + 1024, data[2]) == ["written"]
    assert [b.kind for b in fbc.last_commit.bursts] == ["body", "sig", "header", "free"]
    assert fbc.last_commit.old_block == old and fbc.last_commit.block != old

    # solid: nothing allocated, the old block freed
    block = fbc.last_commit.block
    assert fbc.write(d.base + 1024, bytes([7]) * 1024) == ["written"]
    assert [b.kind for b in fbc.last_commit.bursts] == ["sig", "header", "free"]
    assert fbc.last_commit.old_block == block and fbc.last_commit.block is None
    header = model.parse_header(fbc.dram.read(d.hdr_addr(1), 32))
    assert header.mode == 0 and header.compact == 1 and header.body_page == POOL_PAGE and header.region == 0
    fbc.pool_quiet()
    problems, missing = fbc.block_invariant(carved)
    assert problems == [] and missing == []


def test_compacted_failures():
    rgba8 = model.BY_NAME["RGBA8"]
    fbc, carved = pool_fbc([0, 0, 3, 3, 3, 3, 3, 3])
    d = compact_surface(fbc)
    data = [smooth(rgba8, 10 + k) for k in range(4)]
    fbc.write(d.base, b"".join(data))
    state = copy.deepcopy(fbc)

    # body error: the new block returns to its ring
    fbc.write_errors.append([0xB000_0000, 0xB800_0000, 1])
    assert fbc.write(d.base, data[1]) == ["error"]
    assert [b.kind for b in fbc.last_commit.bursts] == ["body", "sig", "free"]
    assert fbc.pool.leak == 0 and fbc.load_sb(0, 0) == data[0]
    fbc.pool_quiet()
    assert fbc.block_invariant(carved) == ([], [])

    # header error: one leak, no free
    fbc = copy.deepcopy(state)
    fbc.write_errors.append([d.hdr_addr(0), d.hdr_addr(1), 1])
    assert fbc.write(d.base, data[1]) == ["error"]
    assert [b.kind for b in fbc.last_commit.bursts] == ["body", "sig", "header"] and fbc.pool.leak == 1
    problems, missing = fbc.block_invariant(carved)
    assert problems == [] and missing == [fbc.last_commit.block]

    # old header unreadable: no poisoned header, the old block leaks and is logged
    fbc = copy.deepcopy(state)
    old = fbc.commits[2].block
    fbc.read_errors.append([d.hdr_addr(2), d.hdr_addr(3), 2])
    assert fbc.write(d.base + 2048, data[0]) == ["written"]
    assert [b.kind for b in fbc.last_commit.bursts] == ["body", "sig", "header"]
    assert fbc.pool.leak == 1 and fbc.pool.log == 1 << 31 | 1 << 28 | 2
    assert fbc.irq == model.IRQ_MST_RD_ERR | model.IRQ_POOL_ERR
    assert fbc.block_invariant(carved) == ([], [old])
    fbc.clear_irq(model.IRQ_POOL_ERR)
    assert fbc.pool.log == 0

    # no class can serve: nothing written, POOL_EMPTY, old image kept
    fbc = copy.deepcopy(state)
    noise = np.random.default_rng(3).integers(0, 256, 1024, dtype=np.uint8).tobytes()
    for ring in fbc.pool.rings[7:]:
        ring.size_log = 0
    assert fbc.write(d.base + 3072, noise) == ["pool_empty"]
    assert fbc.last_commit.bursts == [] and fbc.irq == model.IRQ_POOL_EMPTY
    assert fbc.pool.log == 1 << 31 | 3 and fbc.load_sb(0, 3) == data[3] and fbc.counters(0) == state.counters(0)


def test_effective_tile_elim():
    """compact and tile_elim together write two-region compacted headers and still eliminate (design review CP5)."""
    rgba8 = model.BY_NAME["RGBA8"]
    fbc, carved = pool_fbc([0, 0, 4, 4, 4, 4, 4, 4])
    d = compact_surface(fbc, tile_elim=1)
    assert d.three_region == 0 and d.regions == 2
    data = smooth(rgba8, 30)
    assert fbc.write(d.base, data) == ["written"]
    header = model.parse_header(fbc.dram.read(d.hdr_addr(0), 32))
    assert header.layout == 0 and header.compact == 1
    assert fbc.write(d.base, data) == ["eliminated"]
    assert fbc.last_commit.bursts == []


def test_block_invariant_finds_faults():
    fbc, carved = pool_fbc([0, 0, 0, 4, 4, 4, 4, 4], logs={3: 3})
    d = compact_surface(fbc)
    data = smooth(model.BY_NAME["RGBA8"], 40)
    fbc.write(d.base, data)
    block = fbc.last_commit.block
    assert fbc.block_invariant(carved) == ([], [])
    # a stale ring entry naming the live block, as two frees on one entry would leave (CP1)
    ring = fbc.pool.rings[block[0]]
    addr = ring.entry_addr(ring.tail)
    beat = bytearray(fbc.dram.read(addr - addr % 32, 32))
    beat[addr % 32:addr % 32 + 4] = block[1].to_bytes(4, "little")
    fbc.dram.write(addr - addr % 32, bytes(beat), poke=True)
    ring.tail = ring.step(ring.tail)
    problems, _ = fbc.block_invariant(carved)
    assert len(problems) == 1 and "2 places" in problems[0]
    ring.tail = ring.step(ring.tail, -2)
    problems, missing = fbc.block_invariant(carved)
    assert problems == [] and len(missing) == 1
    assert fbc.block_invariant(carved, lost=[])[0] != []
    assert fbc.block_invariant(carved - {block})[0] != []


def test_pool_check_script(tmp_path):
    """pool_check.py on a dump built from the model's memory passes, and fails on a duplicated ring entry."""
    import pool_cases
    import pool_check

    case = gen_case.Case(tmp_path / "case")
    pool_cases.CASES["pool_solid_free"](case, np.random.default_rng(1))
    spec = tmp_path / "case" / [w for w in case.ops if w.startswith("pool_check")][-1].split()[1]
    lines = []
    for line in spec.read_text().splitlines():
        kind, *values = line.split()
        if kind == "reg":
            lines.append(f"reg {values[0]} {case.fbc.read_reg(int(values[0], 16)):08x}")
        elif kind == "mem":
            for row in range(int(values[0], 16), int(values[1], 16), 32):
                lines.append(f"mem {row:010x} {case.fbc.dram.read(row, 32)[::-1].hex()}")
    dump = tmp_path / "dump.txt"
    dump.write_text("\n".join(lines) + "\n")
    sys.argv = ["pool_check.py", str(spec), str(dump)]
    with pytest.raises(SystemExit) as done:
        pool_check.main()
    assert done.value.code == 0

    # the first live header's block also put into ring entry head - 1, with the head moved back over it
    d = case.fbc.active[0]
    header = model.parse_header(case.fbc.dram.read(d.hdr_addr(0), 32))
    ring = case.fbc.pool.rings[header.block_class]
    head = (ring.head - 1) % ring.modulus
    addr = ring.entry_addr(head)
    row = addr - addr % 32
    beat = bytearray(case.fbc.dram.read(row, 32))
    beat[addr % 32:addr % 32 + 4] = header.block_offset.to_bytes(4, "little")
    bad = [line for line in lines if not line.startswith((f"mem {row:010x}", f"reg {model.ring_reg(header.block_class, 3):03x}"))]
    bad += [f"mem {row:010x} {bytes(beat)[::-1].hex()}", f"reg {model.ring_reg(header.block_class, 3):03x} {head:08x}"]
    dump.write_text("\n".join(bad) + "\n")
    with pytest.raises(SystemExit) as done:
        pool_check.main()
    assert done.value.code == 1


def pool_case_names():
    import pool_cases
    return sorted(pool_cases.CASES)


def model_dump(fbc, spec):
    """The dump the testbench writes for a pool_check file, taken from the model's registers and memory."""
    lines = []
    for line in spec.read_text().splitlines():
        kind, *values = line.split()
        if kind == "reg":
            lines.append(f"reg {values[0]} {fbc.read_reg(int(values[0], 16)):08x}")
        elif kind == "mem":
            for row in range(int(values[0], 16), int(values[1], 16), 32):
                lines.append(f"mem {row:010x} {fbc.dram.read(row, 32)[::-1].hex()}")
    return "\n".join(lines) + "\n"


@pytest.mark.parametrize("name", pool_case_names())
def test_pool_case_folder(tmp_path, name, capsys):
    """Every pool case generates, and the checker passes each of its pool_check dumps taken from the model."""
    import pool_cases
    import pool_check

    class Checked(gen_case.Case):
        def pool_check(self, lines):
            super().pool_check(lines)
            spec = self.out / self.ops[-1].split()[1]
            dump = self.out / f"dump_{spec.stem}.txt"
            dump.write_text(model_dump(self.fbc, spec))
            sys.argv = ["pool_check.py", str(spec), str(dump)]
            with pytest.raises(SystemExit) as done:
                pool_check.main()
            assert done.value.code == 0, capsys.readouterr().out

    case = Checked(tmp_path / name)
    pool_cases.CASES[name](case, np.random.default_rng(1))
    case.save()
    assert any(op.startswith("pool_check") for op in case.ops)
    for line in (tmp_path / name / "ops.txt").read_text().splitlines():
        words = line.split()
        for word in words[1:]:
            if word.endswith((".hex", ".img", ".pool")):
                assert (tmp_path / name / word).is_file()


def test_header_error_leak_needs_a_block():
    """A header write error counts a leak only when the commit took a block or its old header named one or was
    faulty or unreadable."""
    fbc, carved = pool_fbc([0, 0, 4, 4, 4, 4, 4, 4])
    d = compact_surface(fbc)
    fbc.write(d.base, bytes([1]) * 1024)
    fbc.write_errors.append([d.hdr_addr(0), d.hdr_addr(1), 1])
    assert fbc.write(d.base, bytes([2]) * 1024) == ["error"] and fbc.pool.leak == 0
    fbc.write_errors.append([d.hdr_addr(0), d.hdr_addr(1), 1])
    assert fbc.write(d.base, smooth(model.BY_NAME["RGBA8"], 50)) == ["error"] and fbc.pool.leak == 1


# TEXTURE PORT


def tex_rows(fbc, addr, length, size, burst):
    return fbc.tex_read(addr, length, size, burst)


def display_rows(fbc, addr, length, size, burst):
    """The rows a display read of the same beats returns, one read of the whole SB per beat."""
    out = []
    for beat in model.axi_beat_addrs(addr, length, size, burst):
        row = beat & ~31
        data, resp = fbc.read(row, 32)
        out.append((data, resp))
    return out


@pytest.mark.parametrize("fmt", [f.name for f in model.FORMATS[:6]] + ["NV12", "P010"])
def test_texture_reads_match_display_reads(fmt):
    rng = np.random.default_rng(7)
    fbc = model.Fbc()
    if fmt in ("NV12", "P010"):
        d = video(6 if fmt == "NV12" else 7, pages=4, plane=2)
    else:
        d = descriptor(fmt, pages=2)
    fbc.program(0, d)
    fbc.frame()
    size = d.pages * 4096
    data = bytes(rng.integers(0, 4, size, dtype=np.uint8))
    fbc.write(SURFACE, data)
    for _ in range(200):
        kind = str(rng.choice(["full", "long", "narrow", "unaligned", "wrap"]))
        addr, length, beat_size, burst = gen_case.random_burst(rng, SURFACE, SURFACE + size, kind)
        assert tex_rows(fbc, addr, length, beat_size, burst) == display_rows(fbc, addr, length, beat_size, burst)
    assert fbc.irq == 0


def test_texture_pieces_and_masks():
    fbc = make_fbc("RGBA8", pages=1)
    pieces = fbc.tex.pieces(fbc, model.axi_beat_addrs(SURFACE + 0x1E0, 16, 5, model.BURST_INCR), 5, 1)
    assert [(p.j, p.window, len(p.rows), p.mask) for p in pieces] == [(0, 1, 1, 0x80), (0, 2, 8, 0xF00),
                                                                       (0, 3, 7, 0xF000)]
    # a WRAP larger than a window that starts inside one makes two pieces of it
    pieces = fbc.tex.pieces(fbc, model.axi_beat_addrs(SURFACE + 0x160, 16, 5, model.BURST_WRAP), 5, 2)
    assert [(p.window, p.rows[0], len(p.rows)) for p in pieces] == [(1, 11, 5), (0, 0, 8), (1, 8, 3)]
    # a WRAP inside one window is one piece over its aligned beats
    pieces = fbc.tex.pieces(fbc, model.axi_beat_addrs(SURFACE + 0x160, 4, 5, model.BURST_WRAP), 5, 2)
    assert [(p.window, p.rows, p.mask) for p in pieces] == [(1, [11, 8, 9, 10], 0x30)]
    fbc = make_fbc("R8")
    pieces = fbc.tex.pieces(fbc, model.axi_beat_addrs(SURFACE + 0x44, 1, 2, model.BURST_INCR), 2, 1)
    assert pieces[0].mask == 0x30
    fbc = make_fbc("RGBA16F", pages=1)
    pieces = fbc.tex.pieces(fbc, model.axi_beat_addrs(SURFACE + 0x7E0, 1, 5, model.BURST_INCR), 5, 1)
    assert (pieces[0].window, pieces[0].mask) == (7, 0x8000)


def test_texture_header_fault_and_err_log():
    fbc = make_fbc()
    fbc.write(SURFACE, sb_data(20) + sb_data(21))
    fbc.dram.write(fbc.header_addr(0, 1), bytes(31) + b"\x01", poke=True)
    rows = fbc.tex_read(SURFACE + 0x3E0, 4, 5, model.BURST_INCR)
    assert rows[0] == (sb_data(20)[0x3E0:], model.RESP_OKAY)
    assert rows[1:] == [(bytes(32), model.RESP_SLVERR)] * 3
    assert fbc.irq == model.IRQ_RD_HDR_ERR
    assert fbc.read_reg(model.REG_ERR_LOG) == model.ERR_LOG_VALID | model.ERR_LOG_TEXTURE | 1
    # the first error stays logged, a display error after it does not replace it
    fbc.read(SURFACE + 1024, 64)
    assert fbc.read_reg(model.REG_ERR_LOG) == model.ERR_LOG_VALID | model.ERR_LOG_TEXTURE | 1
    fbc.clear_irq(model.IRQ_RD_HDR_ERR)
    assert fbc.read_reg(model.REG_ERR_LOG) == 0
    fbc.read(SURFACE + 1024, 64)
    assert fbc.read_reg(model.REG_ERR_LOG) == model.ERR_LOG_VALID | 1
    # a second texture read of the window looks the header up again
    fbc.clear_irq(model.IRQ_RD_HDR_ERR)
    fbc.tex_read(SURFACE + 0x400, 2, 5, model.BURST_INCR)
    assert fbc.irq == model.IRQ_RD_HDR_ERR


def test_texture_master_read_errors():
    fbc = make_fbc()
    data = sb_data(30)
    fbc.write(SURFACE, data)
    hdr = fbc.header_addr(0, 0)
    fbc.read_errors.append([hdr, hdr + 32, 1])
    assert fbc.tex_read(SURFACE, 2, 5, model.BURST_INCR) == [(bytes(32), model.RESP_SLVERR)] * 2
    assert fbc.irq == model.IRQ_MST_RD_ERR and fbc.err_log == 0
    # memory serves the header now
    assert fbc.tex_read(SURFACE, 2, 5, model.BURST_INCR) == [(data[:32], 0), (data[32:64], 0)]

    # a failed body run zeroes the window from the first masked tile that reads it
    fbc = make_fbc()
    fbc.write(SURFACE, data)
    header = header_of(fbc)
    body = fbc.body_addr(0, 0, header.half)
    fbc.read_errors.append([body, body + 1024, 1])
    rows = fbc.tex_read(SURFACE + 0x100, 8, 5, model.BURST_INCR)
    assert rows == [(bytes(32), model.RESP_SLVERR)] * 8
    assert fbc.irq == model.IRQ_MST_RD_ERR
    # the window was not kept: the next read fetches it again
    runs = fbc.tex.stats["body_runs"]
    assert fbc.tex_read(SURFACE + 0x100, 8, 5, model.BURST_INCR) == [(data[0x100 + 32 * i:0x120 + 32 * i], 0)
                                                                    for i in range(8)]
    assert fbc.tex.stats["body_runs"] == runs + 1


def test_texture_body_error_point():
    """Errors only in a run of the second masked group keep the beats before it."""
    fbc = model.Fbc()
    d = replace(descriptor("RGBA8"), tile_elim=1)
    fbc.program(0, d)
    fbc.frame()
    data = sb_data(40)
    delta = 0b0000_0000_0010_0000  # tile 5 in the other region
    fbc.craft_sb(0, 0, data, base=0, delta=delta)
    runs = fbc.tex_runs(0, 0, 0xF0)
    assert len(runs) == 3
    addr, beats, _, _ = runs[1]
    fbc.read_errors.append([addr, addr + 32 * beats, 1])
    rows = fbc.tex_read(SURFACE + 0x100, 8, 5, model.BURST_INCR)
    assert rows[:2] == [(data[0x100:0x120], 0), (data[0x120:0x140], 0)]
    assert rows[2:] == [(bytes(32), model.RESP_SLVERR)] * 6


def test_texture_pass_through_writes_and_illegal():
    fbc = make_fbc()
    fbc.write(SURFACE, sb_data(50))
    pt = 0x30_0000_0000
    fbc.dram.write(pt, bytes(range(32)), poke=True)
    assert fbc.tex_read(pt + 4, 2, 2, model.BURST_INCR) == [(bytes(range(32)), 0)] * 2
    image = fbc.dram.image([(0x8000_0000, 0xA000_1000)])
    assert fbc.tex_write() == model.RESP_SLVERR
    assert fbc.irq == model.IRQ_ILLEGAL and fbc.dram.image([(0x8000_0000, 0xA000_1000)]) == image
    fbc.clear_irq(model.IRQ_ILLEGAL)
    assert fbc.tex_read(SURFACE, 4, 5, model.BURST_FIXED) == [(bytes(32), model.RESP_SLVERR)] * 4
    assert fbc.tex_read(SURFACE, 3, 5, model.BURST_WRAP) == [(bytes(32), model.RESP_SLVERR)] * 3
    assert fbc.irq == model.IRQ_ILLEGAL
    fbc.clear_irq(model.IRQ_ILLEGAL)
    assert fbc.tex_read(pt, 2, 5, model.BURST_FIXED)[0] == (bytes(range(32)), 0) and fbc.irq == 0


def test_texture_slots():
    fbc = make_fbc()
    fbc.write(SURFACE, sb_data(60))
    fbc.tex_read(SURFACE, 2, 5, model.BURST_INCR)
    runs = fbc.tex.stats["body_runs"]
    fbc.tex_read(SURFACE + 0x20, 1, 5, model.BURST_INCR)
    assert fbc.tex.stats["body_runs"] == runs  # covered by the slot's mask
    fbc.tex_read(SURFACE + 0x40, 1, 5, model.BURST_INCR)
    assert fbc.tex.stats["body_runs"] == runs + 1  # same window, another tile
    fbc.write(SURFACE, sb_data(61))
    assert fbc.tex_read(SURFACE, 2, 5, model.BURST_INCR) == [(sb_data(61)[:32], 0), (sb_data(61)[32:64], 0)]
    assert fbc.tex.stats["body_runs"] == runs + 2  # the write left the slot stale
    fbc.invalidate(1)
    assert not fbc.tex.slots and not fbc.tex.headers


def test_texture_beat_error():
    """A failed beat zeroes the window from the first masked tile that reads it, and memory serves it later."""
    fbc = make_fbc()
    data = sb_data(70)
    fbc.write(SURFACE, data)
    header = header_of(fbc)
    offsets = model.tile_offsets(header.lens)
    body = fbc.body_addr(0, 0, header.half)
    beat = offsets[6] // 32
    fbc.beat_errors.append([body + 32 * beat, body + 32 * beat + 32])
    rows = fbc.tex_read(SURFACE + 0x100, 8, 5, model.BURST_INCR)
    first = 5 if offsets[6] % 32 else 6
    good = 2 * (first - 4)
    assert rows[:good] == [(data[0x100 + 32 * i:0x120 + 32 * i], 0) for i in range(good)]
    assert rows[good:] == [(bytes(32), model.RESP_SLVERR)] * (8 - good)
    assert fbc.irq == model.IRQ_MST_RD_ERR
    fbc.beat_errors.clear()
    assert fbc.tex_read(SURFACE + 0x100, 8, 5, model.BURST_INCR)[7] == (data[0x1E0:0x200], 0)
