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
    harmless = compressed_header(reserved=0x1F, sig_valid=0, epoch=200, body_page=1)
    assert model.header_faults(model.build_header(harmless), 3) == []
    solid = model.Header(mode=0, format=5, colour=0xFFFF_FFFF_FFFF_FFFF, plane=1)
    for fmt, plane in surface_planes():
        assert model.header_faults(model.build_header(solid), fmt, plane) == []


def test_plane_bit():
    raw = model.build_header(compressed_header(plane=1))
    assert raw[0] & 0x80 and model.parse_header(raw).plane == 1
    assert model.header_faults(raw, 3) == [3]
    assert model.build_header(compressed_header(reserved=0x01)) == model.build_header(compressed_header())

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
