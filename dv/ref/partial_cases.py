import shutil
import subprocess
import sys
from dataclasses import replace
from functools import lru_cache

import numpy as np

from gen_case import (
    INCR,
    NV12,
    P010,
    RGBA8,
    client_bytes,
    lavfi_frame,
    sb_beats,
    write_frame,
)
from gen_vectors import flat_tiles_sb, smooth_sb, tuned_tile

import skf_model as model

R8 = model.BY_NAME["R8"]
RGBA16F = model.BY_NAME["RGBA16F"]


# HELPERS


def tile_surface(case, s, fmt, pages):
    return case.surface(s, fmt, pages, tile_elim=1)


def testsrc2(index):
    return client_bytes(lavfi_frame("testsrc2", index=index))


def coded_sb(fmt, rng):
    """A smooth SB that codes in compressed mode."""
    data = smooth_sb(fmt, rng).tobytes()
    assert model.encode_sb(fmt, data).mode == model.MODE_COMPRESSED
    return data


def noise_tile(fmt, rng):
    return rng.integers(0, 256, model.fmt_of(fmt).tile_bytes, dtype=np.uint8).tobytes()


def with_tiles(fmt, data, tiles):
    """SB bytes with the tiles of a {tile: bytes} map replaced."""
    size = model.fmt_of(fmt).tile_bytes
    out = bytearray(data)
    for t, tile in tiles.items():
        out[t * size:(t + 1) * size] = tile
    return bytes(out)


def header_of(case, d, j):
    return model.parse_header(case.fbc.dram.read(d.hdr_addr(j), model.HEADER_BYTES))


def record_length(fmt, tile):
    return len(model.encode_tiles(fmt, np.frombuffer(bytes(tile), np.uint8))[0])


def nudged(fmt, data, t, reserve, rng):
    """SB bytes with tile t changed a little, one byte or a flat tile's colour, so that its new record still fits
    the reservation."""
    fmt = model.fmt_of(fmt)
    size = fmt.tile_bytes
    pixels = np.frombuffer(bytes(data[t * size:(t + 1) * size]), np.uint8).reshape(16, fmt.bpp)
    if (pixels == pixels[0]).all():
        # a flat tile stays flat, with the same record length
        out = bytearray(data)
        out[t * size:(t + 1) * size:fmt.bpp] = bytes((pixels[:, 0] + 1) & 0xFF)
        return bytes(out)
    for _ in range(500):
        out = bytearray(data)
        out[t * size + int(rng.integers(0, size))] ^= 1 << int(rng.integers(0, 3))
        if record_length(fmt, out[t * size:(t + 1) * size]) <= reserve:
            return bytes(out)
    raise RuntimeError(f"no change of tile {t} fits {reserve} bytes")


def nudge_tiles(case, d, j, data, tiles, rng):
    """Nudge every tile of the set, each within the reservation that the header in memory gives it."""
    lens = header_of(case, d, j).lens
    for t in tiles:
        data = nudged(d.sb_format(j), data, t, lens[t], rng)
    return data


def slot_ranges(d, j):
    """Header, body slot and signature ranges of SB j, the memory a commit of it writes."""
    size = d.sb_format(j).sb_bytes
    slot = d.body_addr(j, 0)
    return [(d.hdr_addr(j), d.hdr_addr(j) + model.HEADER_BYTES), (slot, slot + d.regions * size),
            (d.sig_addr(j), d.sig_addr(j) + model.SIG_BYTES)]


def count_commit(case, d, j, body_bursts=None, sig_beats=None, headers=1):
    """Write bursts and beats of SB j since count_reset, each compared with the model."""
    hdr, slot, sig = slot_ranges(d, j)
    case.count_writes(*hdr, headers)
    case.count_bursts(*slot, body_bursts)
    case.count_writes(*slot)
    case.count_bursts(*sig)
    case.count_writes(*sig, sig_beats)


def commit_kind(case, kind, reason=None, changed=None):
    commit = case.fbc.last_commit
    assert commit.kind == kind, (commit.kind, commit.reason)
    if reason is not None:
        assert commit.reason == reason, commit.reason
    if changed is not None:
        assert commit.changed == changed, f"{commit.changed:#x}"
    return commit


def sb_write(case, d, j, data, expect, burst=None):
    """Write one whole SB, which the model must take as expect."""
    outcome = case.write(d.base + d.sb_offset(j), data, burst or len(data))
    assert outcome == [expect], outcome
    return case.fbc.last_commit


def zero_sb(case, d, j):
    """Header, body slot and signatures of SB j back to zero behind the block, in memory and in the model."""
    for lo, hi in slot_ranges(d, j):
        for addr in range(lo, hi, model.BEAT):
            case.poke(addr, bytes(model.BEAT))


def poke_header(case, d, j, **change):
    header = header_of(case, d, j)
    for name, value in change.items():
        setattr(header, name, value)
    case.poke(d.hdr_addr(j), model.build_header(header))


def craft(case, s, j, data, **layout):
    """An SB stored behind the block in a layout of our choice, in the model and in the testbench memory."""
    for addr, beat in case.fbc.craft_sb(s, j, data, **layout):
        case.poke(addr, beat)


def read_all(case, d, burst=1024):
    return case.read(d.base, d.pages * 4096, burst)


# LAVFI FRAMES


def testsrc2_frames(case, rng, measure):
    """testsrc2 frames 0 and 1 on a tile_elim surface and on a two-region one."""
    first, second = testsrc2(0), testsrc2(1)
    pages = len(first) // 4096
    d0 = tile_surface(case, 0, RGBA8, pages)
    d1 = case.surface(1, RGBA8, pages)
    case.frame()

    case.comment("frame 0 on both surfaces, full commits")
    for name, d in (("tile_elim", d0), ("two_region", d1)):
        case.count_reset()
        if measure == "full" and d is d0:
            case.measure("write", "tile_elim")
        assert set(case.write(d.base, first, 1024)) == {"written"}
        case.idle()
        case.measure_bytes(f"frame0_{name}")
        case.count_surface(d)
        if measure == "full" and d is d0:
            case.measure("scan", "tile_elim")
        back, resp = case.read(d.base, len(first), 2048)
        assert back == first and resp == 0
    case.check()

    case.comment("frame 1 on both surfaces: partial commits on the tile_elim surface only")
    for name, d in (("tile_elim", d0), ("two_region", d1)):
        case.count_reset()
        if measure == "partial" and d is d0:
            case.measure("write", "partial")
        outcomes = case.write(d.base, second, 1024)
        case.idle()
        written = case.measure_bytes(f"frame1_{name}")
        case.count_surface(d)
        kinds = {kind: outcomes.count(kind) for kind in sorted(set(outcomes))}
        print(f"frame 1, {name}: {kinds}, {written} bytes written")
        if d is d0:
            assert kinds.get("partial", 0) > 0
        else:
            assert "partial" not in kinds
    case.check()
    for d in (d0, d1):
        if measure == "partial" and d is d0:
            case.measure("scan", "partial")
        back, resp = case.read(d.base, len(second), 2048)
        assert back == second and resp == 0
    for s in (0, 1):
        case.counters(s, tiles=True)
    return d0, d1


def tile_frame0_testsrc2(case, rng):
    data = testsrc2(0)
    d = tile_surface(case, 0, RGBA8, len(data) // 4096)
    case.frame()
    write_frame(case, d, data)


def tile_frame_testsrc2(case, rng):
    testsrc2_frames(case, rng, "full")


def tile_rescan_testsrc2(case, rng):
    d0, _ = testsrc2_frames(case, rng, "")
    frame = bytearray(testsrc2(1))

    # Tiles 3 and 15 of every compressed SB change in place, which leaves each of them read in four runs.
    case.comment("frame 1 with two tiles of every compressed SB changed, then its scan")
    for j in range(d0.sb_count):
        header = header_of(case, d0, j)
        if header.mode != model.MODE_COMPRESSED or header.delta:
            continue
        try:
            sb = nudge_tiles(case, d0, j, bytes(frame[j * 1024:(j + 1) * 1024]), [3, 15], rng)
        except RuntimeError:
            continue  # a flat tile of seven bytes grows with any change
        frame[j * 1024:(j + 1) * 1024] = sb
    case.measure("write", "partial")
    outcomes = case.write(d0.base, bytes(frame), 1024)
    case.idle()
    print(f"frame 1 changed: {outcomes.count('partial')} partial commits of {len(outcomes)} SBs")
    assert outcomes.count("partial") >= 100
    case.check()
    case.measure("scan", "partial")
    back, resp = case.read(d0.base, len(frame), 2048)
    assert back == bytes(frame) and resp == 0
    case.counters(0, tiles=True)


# ONE CHANGED TILE


def tile_one_pixel(case, rng):
    fmt = RGBA8
    d = tile_surface(case, 0, fmt, 4)
    case.frame()
    sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
    write_frame(case, d, b"".join(sbs), 1024, 1024)

    for j, t in ((3, 0), (8, 7), (13, 15)):
        case.comment(f"one changed pixel in tile {t} of SB {j}: one tile burst, one signature beat, the header")
        sbs[j] = nudge_tiles(case, d, j, sbs[j], [t], rng)
        case.count_reset()
        commit = sb_write(case, d, j, sbs[j], "partial")
        commit_kind(case, "partial", changed=1 << t)
        case.idle()
        count_commit(case, d, j, body_bursts=1, sig_beats=1)
        tile = [burst for burst in commit.bursts if burst.kind == "tile"]
        assert len(tile) == 1
        case.count_writes(tile[0].addr, tile[0].addr + 32 * tile[0].beats, tile[0].beats)
        case.check()
        case.read(d.base + d.sb_offset(j), fmt.sb_bytes, fmt.sb_bytes)
    back, resp = read_all(case, d)
    assert back == b"".join(sbs) and resp == 0
    case.counters(0, tiles=True)


# RESERVATIONS


def tile_rotation(case, rng):
    fmt = RGBA8
    d = tile_surface(case, 0, fmt, 1)
    case.frame()
    sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
    write_frame(case, d, b"".join(sbs), 1024, 1024)
    assert header_of(case, d, 0).region == 2

    case.comment("SB 0: a tile outgrows its reservation, three full commits rotate the base region")
    regions = []
    for t in (5, 6, 7):
        sbs[0] = with_tiles(fmt, sbs[0], {t: noise_tile(fmt, rng)})
        case.count_reset()
        sb_write(case, d, 0, sbs[0], "written")
        commit = commit_kind(case, "full", "no_fit")
        regions.append(commit.region)
        case.idle()
        count_commit(case, d, 0, body_bursts=1, sig_beats=2)
        case.check()
        case.read(d.base, fmt.sb_bytes, fmt.sb_bytes)
    assert regions == [1, 0, 2], regions
    case.counters(0, tiles=True)


def tile_fit(case, rng):
    fmt = RGBA8
    d = tile_surface(case, 0, fmt, 1)
    case.frame()
    sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
    sbs[1] = with_tiles(fmt, sbs[1], {3: noise_tile(fmt, rng)})
    sbs[2] = with_tiles(fmt, sbs[2], {9: noise_tile(fmt, rng)})
    write_frame(case, d, b"".join(sbs), 1024, 1024)

    case.comment("SB 1: a coded tile into a raw reservation, padded with its raw bit clear")
    sbs[1] = with_tiles(fmt, sbs[1], {3: coded_sb(fmt, rng)[3 * 64:4 * 64]})
    sb_write(case, d, 1, sbs[1], "partial")
    commit_kind(case, "partial", changed=1 << 3)
    header = header_of(case, d, 1)
    assert header.lens[3] == fmt.tile_bytes and not header.raw >> 3 & 1 and header.delta == 1 << 3

    case.comment("SB 2: a raw tile into a raw reservation")
    sbs[2] = with_tiles(fmt, sbs[2], {9: noise_tile(fmt, rng)})
    sb_write(case, d, 2, sbs[2], "partial")
    commit_kind(case, "partial", changed=1 << 9)
    assert header_of(case, d, 2).raw >> 9 & 1

    case.comment("SB 3: a raw tile into a coded reservation, full")
    sbs[3] = with_tiles(fmt, sbs[3], {12: noise_tile(fmt, rng)})
    sb_write(case, d, 3, sbs[3], "written")
    commit_kind(case, "full", "no_fit")

    case.comment("SB 1 again: the padded tile back to raw, and another tile")
    sbs[1] = with_tiles(fmt, sbs[1], {3: noise_tile(fmt, rng)})
    sbs[1] = nudge_tiles(case, d, 1, sbs[1], [4], rng)
    sb_write(case, d, 1, sbs[1], "partial")
    commit_kind(case, "partial", changed=3 << 3)
    case.idle()
    case.check()
    back, resp = read_all(case, d)
    assert back == b"".join(sbs) and resp == 0
    case.counters(0, tiles=True)


# RUN LIMIT AND BEAT RULE


def tile_runs(case, rng):
    fmt = RGBA8
    d = tile_surface(case, 0, fmt, 4)
    case.frame()
    sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
    write_frame(case, d, b"".join(sbs), 1024, 1024)

    steps = [
        (0, {2, 15}, "partial", None),  # 4 runs
        (1, {2, 5}, "full", "runs"),  # 5 runs
        (2, {4, 5, 6, 7}, "partial", None),  # delta 0x00F0, 3 runs
        (2, {12, 13, 14, 15}, "partial", None),  # 0xF0F0, 4 runs
        (2, {4}, "partial", None),  # 0xF0E0, tile 4 back in the base region, 4 runs
        (2, {9}, "full", "runs"),  # 0xF2E0, 6 runs
        (2, {0}, "partial", None),  # after the full commit: 0x0001, 2 runs
        (3, {0, 15}, "partial", None),  # 3 runs
        (3, {1, 14}, "partial", None),  # 0xC003, 3 runs
        (3, {7}, "full", "runs"),  # 0xC083, 5 runs
    ]
    for j, tiles, kind, reason in steps:
        old = header_of(case, d, j)
        mask = sum(1 << t for t in tiles)
        case.comment(f"SB {j}: tiles {sorted(tiles)} change over delta {old.delta:#06x}, "
                     f"{model.mask_runs(old.delta ^ mask)} runs, {kind}")
        sbs[j] = nudge_tiles(case, d, j, sbs[j], sorted(tiles), rng)
        case.count_reset()
        sb_write(case, d, j, sbs[j], "partial" if kind == "partial" else "written")
        commit_kind(case, kind, reason, changed=mask)
        case.idle()
        count_commit(case, d, j, body_bursts=len(tiles) if kind == "partial" else 1)
        case.read(d.base + d.sb_offset(j), fmt.sb_bytes, 512)
    case.check()
    back, resp = read_all(case, d, 2048)
    assert back == b"".join(sbs) and resp == 0
    case.counters(0, tiles=True)


def tile_beat_rule(case, rng):
    # A partial commit that costs as many beats as a full one is not taken.
    surfaces = []
    for s, fmt, pages in ((0, R8, 1), (1, RGBA8, 4), (2, RGBA16F, 4)):
        surfaces.append((s, tile_surface(case, s, fmt, pages), fmt))
    case.frame()
    images = []
    for s, d, fmt in surfaces:
        if fmt is R8:
            sbs = [flat_tiles_sb(fmt, rng).tobytes() for _ in range(d.sb_count)]
        else:
            sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
        images.append(sbs)
        write_frame(case, d, b"".join(sbs), 1024, 1024)
        case.counters(s, tiles=True)

    for (s, d, fmt), sbs in zip(surfaces, images):
        case.comment(f"surface {s}: every tile of every SB changes and fits")
        for j in range(d.sb_count):
            if fmt is R8:
                # flat tiles stay flat with another value, so each record keeps its two bytes
                tiles = np.frombuffer(sbs[j], np.uint8).reshape(16, 16).copy()
                tiles += np.uint8(1 + int(rng.integers(0, 200)))
                sbs[j] = tiles.tobytes()
                lens = header_of(case, d, j).lens
                assert all(record_length(fmt, tiles[t]) <= lens[t] for t in range(16))
            else:
                sbs[j] = nudge_tiles(case, d, j, sbs[j], range(16), rng)
        case.count_reset()
        outcomes = case.write(d.base, b"".join(sbs), 1024)
        assert set(outcomes) == {"written"}, outcomes
        for commit in case.fbc.commits[-d.sb_count:]:
            assert commit.kind == "full" and commit.reason == "beats" and commit.changed == 0xFFFF, commit
        case.idle()
        case.count_surface(d)
        case.counters(s, tiles=True)
    case.check()
    for (s, d, fmt), sbs in zip(surfaces, images):
        back, resp = read_all(case, d)
        assert back == b"".join(sbs) and resp == 0


# SPREAD LAYOUTS: READS AND MERGES


def fp16_pe1_sb(rng):
    """RGBA16F SB with tile 0 coded in 101 bytes and tiles 1 to 15 raw."""
    fmt = RGBA16F
    tiles = {0: tuned_tile(fmt, 101, rng).tobytes()}
    tiles.update({t: noise_tile(fmt, rng) for t in range(1, 16)})
    data = with_tiles(fmt, bytes(fmt.sb_bytes), tiles)
    code = model.encode_sb(fmt, data)
    assert code.lens == (101,) + (128,) * 15, code.lens
    return data


def tile_spread_reads(case, rng):
    fp16 = RGBA16F
    d = tile_surface(case, 0, fp16, 4)
    d8 = tile_surface(case, 1, R8, 1)
    case.frame()
    sbs = [fp16_pe1_sb(rng) for _ in range(4)] + [coded_sb(fp16, rng) for _ in range(4)]
    write_frame(case, d, b"".join(sbs), 2048, 2048)

    case.comment("SB 0: tiles 4-7 and 12-15 change and stay raw, four runs of 67 beats in all")
    sbs[0] = with_tiles(fp16, sbs[0], {t: noise_tile(fp16, rng) for t in (4, 5, 6, 7, 12, 13, 14, 15)})
    sb_write(case, d, 0, sbs[0], "partial")
    commit_kind(case, "partial", changed=0xF0F0)
    header = header_of(case, d, 0)
    runs = model.body_runs(header.lens, header.delta)
    assert len(runs) == 4 and sum(run.beats for run in runs) == 67, runs
    case.idle()
    case.read(d.base, fp16.sb_bytes, fp16.sb_bytes)

    case.comment("SB 0 merged: tiles 4-7 rewritten by a client burst, back to two runs")
    piece = rng.integers(0, 256, 4 * fp16.tile_bytes, dtype=np.uint8).tobytes()
    assert case.write(d.base + 4 * fp16.tile_bytes, piece, len(piece)) == ["merged"]
    sbs[0] = with_tiles(fp16, sbs[0], {4 + i: piece[i * 128:(i + 1) * 128] for i in range(4)})
    commit_kind(case, "partial", changed=0x00F0)
    case.frame()
    case.idle()
    case.read(d.base, fp16.sb_bytes, 1024)

    case.comment("SB 1: the same four runs, then a merge into tile 1 that ends it with a full commit")
    sbs[1] = with_tiles(fp16, sbs[1], {t: noise_tile(fp16, rng) for t in (4, 5, 6, 7, 12, 13, 14, 15)})
    sb_write(case, d, 1, sbs[1], "partial")
    piece = rng.integers(0, 256, 64, dtype=np.uint8).tobytes()
    addr = d.base + d.sb_offset(1) + fp16.tile_bytes + 32
    assert case.write(addr, piece, 64) == ["merged"]
    sbs[1] = sbs[1][:fp16.tile_bytes + 32] + piece + sbs[1][fp16.tile_bytes + 96:]
    commit_kind(case, "full", "runs", changed=0x0002)
    case.frame()
    case.idle()

    case.comment("SBs 2 and 3: sixteen runs written behind the block, read and merged")
    craft(case, 0, 2, sbs[2], base=1, delta=0x5555)
    craft(case, 0, 3, sbs[3], base=2, delta=0xAAAA, fill=0xA5)
    case.inval(0x1)
    for j in (2, 3):
        header = header_of(case, d, j)
        runs = model.body_runs(header.lens, header.delta)
        assert len(runs) == 16
        print(f"SB {j}: sixteen runs, {sum(run.beats for run in runs)} beats")
        case.read(d.base + d.sb_offset(j), fp16.sb_bytes, fp16.sb_bytes)
    piece = rng.integers(0, 256, 32, dtype=np.uint8).tobytes()
    assert case.write(d.base + d.sb_offset(2) + 9 * fp16.tile_bytes, piece, 32) == ["merged"]
    sbs[2] = with_tiles(fp16, sbs[2], {9: piece + sbs[2][9 * 128 + 32:10 * 128]})
    case.frame()
    case.idle()

    case.comment("SB 3: the even tiles change, which takes sixteen runs to one in a partial commit")
    tiles = {t: noise_tile(fp16, rng) for t in range(2, 16, 2)}
    sbs[3] = nudge_tiles(case, d, 3, with_tiles(fp16, sbs[3], tiles), [0], rng)
    sb_write(case, d, 3, sbs[3], "partial")
    commit_kind(case, "partial", changed=0x5555)
    assert header_of(case, d, 3).delta == 0xFFFF
    case.idle()
    case.read(d.base + d.sb_offset(3), fp16.sb_bytes, 512)

    case.comment("SBs 4 to 7: coded records in spread layouts, some with padded reservations")
    craft(case, 0, 4, sbs[4], base=0, delta=0x0FF0)
    craft(case, 0, 5, sbs[5], base=1, delta=0x3C3C, reserve=[min(128, n + 9) for n in
                                                               model.encode_sb(fp16, sbs[5]).lens], pad=0x5A)
    craft(case, 0, 6, sbs[6], base=2, delta=0x8001, reserve=[128] * 16)
    craft(case, 0, 7, sbs[7], base=0, delta=0xFFFF)
    case.inval(0x1)
    back, resp = case.read(d.base + d.sb_offset(4), 4 * fp16.sb_bytes, 2048)
    assert back == b"".join(sbs[4:8]) and resp == 0
    # 0x0FF1 and 0x8003 are partial, 0x3D3C has seven runs, 0x7FFF two
    for j, t, kind in ((4, 0, "partial"), (5, 8, "written"), (6, 1, "partial"), (7, 15, "partial")):
        sbs[j] = nudge_tiles(case, d, j, sbs[j], [t], rng)
        sb_write(case, d, j, sbs[j], kind)
    case.idle()
    case.check()
    back, resp = read_all(case, d, 2048)
    assert back == b"".join(sbs) and resp == 0

    case.comment("R8: up to sixteen runs in a few beats")
    grey = [coded_sb(R8, rng) for _ in range(d8.sb_count)]
    write_frame(case, d8, b"".join(grey), 256, 256)
    layouts = [
        dict(base=0, delta=0x5555),
        dict(base=1, delta=0xAAAA, fill=0xFF),
        dict(base=2, delta=0x0FF0, reserve=[16] * 16, pad=0x33),
        dict(base=1, delta=0x00FF),
        dict(base=2, delta=0x6DB6, reserve=[n + 1 for n in model.encode_sb(R8, grey[4]).lens]),
    ]
    for j, layout in enumerate(layouts):
        craft(case, 1, j, grey[j], **layout)
    case.inval(0x2)
    back, resp = case.read(d8.base, 16 * R8.sb_bytes, 256)
    assert back == b"".join(grey) and resp == 0
    for j in range(len(layouts)):
        addr = d8.base + j * R8.sb_bytes + 32 * int(rng.integers(0, 8))
        piece = rng.integers(0, 256, 32, dtype=np.uint8).tobytes()
        assert case.write(addr, piece, 32) == ["merged"]
        offset = addr - d8.base - j * R8.sb_bytes
        grey[j] = grey[j][:offset] + piece + grey[j][offset + 32:]
        case.frame()
    for j in (5, 6):
        grey[j] = nudge_tiles(case, d8, j, grey[j], [3], rng)
    case.write(d8.base + 5 * R8.sb_bytes, grey[5] + grey[6], 512)
    case.idle()
    case.check()
    back, resp = case.read(d8.base, 16 * R8.sb_bytes, 512)
    assert back == b"".join(grey) and resp == 0


def tile_run_pressure(case, rng):
    fp16 = RGBA16F
    d = tile_surface(case, 0, fp16, 8)
    d8 = tile_surface(case, 1, R8, 1)
    case.frame()
    sbs = [fp16_pe1_sb(rng) if j % 2 else coded_sb(fp16, rng) for j in range(d.sb_count)]
    grey = [coded_sb(R8, rng) for _ in range(d8.sb_count)]
    case.comment("every SB written behind the block with sixteen runs")
    for j, data in enumerate(sbs):
        craft(case, 0, j, data, base=j % 3, delta=0x5555 if j % 2 else 0xAAAA, fill=j)
    for j, data in enumerate(grey):
        craft(case, 1, j, data, base=j % 3, delta=0xAAAA if j % 2 else 0x5555)
    case.inval(0x3)

    # The reads of one round keep many runs in flight at once, beside merges that read their old bodies the same way.
    case.comment("whole-SB reads on sixteen IDs beside merges of other SBs")
    for first in (0, 8):
        for k in range(8):
            j = first + k
            case.ar(k, d.base + d.sb_offset(j), 64, 5, INCR)
            case.ar(8 + k, d8.base + j * R8.sb_bytes, 8, 5, INCR)
        for k in range(4):
            j = (first + 8 + 2 * k) % 16
            piece = rng.integers(0, 256, 64, dtype=np.uint8).tobytes()
            case.aw(k, d.base + d.sb_offset(j) + 128 * int(rng.integers(0, 16)), 5, INCR, sb_beats(piece))
            case.aw(4 + k, d8.base + j * R8.sb_bytes + 32 * int(rng.integers(0, 8)), 5, INCR, sb_beats(piece[:32]))
        case.sync()
        case.frame()
    case.idle()
    case.check()
    for dd in (d, d8):
        back, resp = read_all(case, dd, 2048)
        assert resp == 0


# BACK-TO-BACK COMMITS OF ONE SB


def tile_back_to_back(case, rng):
    fmt = RGBA8
    d = tile_surface(case, 0, fmt, 4)
    case.frame()
    sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
    write_frame(case, d, b"".join(sbs), 1024, 1024)

    # A write of an SB whose older commit is still in flight waits in its buffer, and the writes after it join that
    # buffer, so which commits happen depends on timing. The data read back and the elimination of the same frame
    # written again do not.
    case.comment("SB 5 written eight times with no pause, one or two tiles changed each time")
    for tiles in ([1], [2], [1, 2], [14], [14, 15], [0], [9], [0, 9]):
        sbs[5] = nudge_tiles(case, d, 5, sbs[5], tiles, rng)
        case.write(d.base + d.sb_offset(5), sbs[5], 1024)
    case.comment("the same SB written back to an earlier image and then again unchanged")
    case.write(d.base + d.sb_offset(5), sbs[4], 1024)
    case.write(d.base + d.sb_offset(5), sbs[4], 1024)
    sbs[5] = sbs[4]

    case.comment("every SB written three times in turn, a frame at a time")
    for _ in range(3):
        for j in range(d.sb_count):
            sbs[j] = nudge_tiles(case, d, j, sbs[j], [int(rng.integers(0, 16))], rng)
        case.write(d.base, b"".join(sbs), 512)
    case.idle()
    back, resp = read_all(case, d)
    assert back == b"".join(sbs) and resp == 0

    case.comment("the last frame again, eliminated in every SB")
    case.count_reset()
    assert set(case.write(d.base, b"".join(sbs), 1024)) == {"eliminated"}
    case.idle()
    case.count_surface(d, 0)
    back, resp = read_all(case, d, 2048)
    assert back == b"".join(sbs) and resp == 0


# OLD HEADER READ ERRORS ON A SPREAD SB


def spread_frame(case, fmt, pages, rng, tiles=(5,)):
    """A tile_elim surface written in full, then every SB with the given tiles changed in place."""
    d = tile_surface(case, 0, fmt, pages)
    case.frame()
    sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
    write_frame(case, d, b"".join(sbs), 1024, 1024)
    for j in range(d.sb_count):
        sbs[j] = nudge_tiles(case, d, j, sbs[j], tiles, rng)
    assert set(case.write(d.base, b"".join(sbs), 1024)) == {"partial"}
    case.idle()
    return d, sbs


def tile_hdr_read_error(case, rng):
    d, sbs = spread_frame(case, RGBA8, 4, rng)

    for j, how in ((4, "reset"), (9, "signature error")):
        hdr = d.hdr_addr(j)
        assert header_of(case, d, j).delta == 1 << 5
        case.comment(f"SB {j}: old header read fails twice, then a {how} before the header")
        case.inject_read_error(hdr, hdr + 32, 2)
        fresh = coded_sb(RGBA8, rng)
        if how == "reset":
            # poisoned header, body and signatures land, the header AW is held for the reset
            case.fbc.cut_after = 3
            case.first_access()
            case.reset_at_write(slot_ranges(d, j), 3)
            assert case.write(d.base + d.sb_offset(j), fresh, 1024) == ["cut"]
            case.wait_reset()
            case.inject_read_error(hdr, hdr + 32, 0)
            case.program(0, d)
            case.frame()
        else:
            sig = d.sig_addr(j)
            case.inject_write_error(sig, sig + 64, 1)
            assert case.write(d.base + d.sb_offset(j), fresh, 1024) == ["error"]
            case.idle()
            case.expect_irq(model.IRQ_MST_RD_ERR | model.IRQ_MST_WR_ERR)
            case.inject_read_error(hdr, hdr + 32, 0)
        commit = case.fbc.last_commit
        assert [burst.kind for burst in commit.bursts[:3]] == ["poison", "body", "sig"]
        assert commit.bursts[1].addr == d.body_addr(j, 0)
        raw = case.fbc.dram.read(hdr, 32)
        assert raw == model.POISONED_HEADER
        _, resp = case.read(d.base, d.pages * 4096, 1024)
        assert resp == 2
        case.expect_irq(model.IRQ_RD_HDR_ERR)
        case.check()

        case.comment(f"SB {j}: rewritten over the poisoned header, into region 0")
        sbs[j] = coded_sb(RGBA8, rng)
        sb_write(case, d, j, sbs[j], "written")
        assert commit_kind(case, "full").region == 0
        case.idle()
        case.check()
    back, resp = read_all(case, d)
    assert back == b"".join(sbs) and resp == 0


# TILE_ELIM TOGGLE


def tile_toggle(case, rng):
    fmt = RGBA8
    d = tile_surface(case, 0, fmt, 4)
    flat = replace(d, tile_elim=0)
    case.frame()
    first = testsrc2(0)[:16 * 1024]
    second = testsrc2(1)[:16 * 1024]
    write_frame(case, d, first)
    assert "partial" in case.write(d.base, second, 1024)
    case.idle()

    for to in (flat, d, flat):
        case.comment(f"tile_elim {to.tile_elim} by FRAME, header buffer zero-filled, INVALIDATE")
        case.program(0, to)
        case.frame()
        for j in range(to.sb_count):
            case.poke(to.hdr_addr(j), bytes(32))
        case.inval(0x1)
        cleared, resp = read_all(case, to)
        assert resp == 0 and not any(cleared)
        case.count_reset()
        assert set(case.write(to.base, first, 1024)) == {"written"}
        case.idle()
        case.count_surface(to)
        outcomes = case.write(to.base, second, 512)
        assert ("partial" in outcomes) == bool(to.tile_elim)
        case.idle()
        case.check()
        back, resp = read_all(case, to, 2048)
        assert back == second and resp == 0
        case.counters(0, tiles=True)


# CLIENT MERGES


def tile_merges(case, rng):
    fmt = RGBA8
    d = tile_surface(case, 0, fmt, 4)
    case.frame()
    sbs = [bytearray(coded_sb(fmt, rng)) for _ in range(d.sb_count)]
    write_frame(case, d, b"".join(sbs), 1024, 1024)

    # (SB, offset, bytes): one whole tile, half a tile, two tiles, a beat in each of two SBs
    pieces = [(2, 3 * 64, 64), (5, 9 * 64 + 32, 32), (7, 6 * 64, 128), (10, 1024 - 32, 64)]
    for j, offset, size in pieces:
        addr = d.base + d.sb_offset(j) + offset
        case.comment(f"merge of {size} bytes at SB {j} byte {offset}")
        lens = header_of(case, d, j).lens
        for _ in range(200):
            piece = bytearray(size)
            for i in range(0, size, 4):
                # smooth pixels near the ones they replace, so the tiles keep fitting
                k = (j * 1024 + offset + i) % (len(sbs) * 1024)
                old = sbs[k // 1024][k % 1024:k % 1024 + 4]
                piece[i:i + 4] = bytes((b + int(rng.integers(0, 2))) & 0xFF for b in old)
            end = offset + size
            merged = bytes(sbs[j][:offset] + piece[:min(size, 1024 - offset)] + sbs[j][min(end, 1024):])
            tiles = range(offset // 64, (min(end, 1024) - 1) // 64 + 1)
            if all(record_length(fmt, merged[t * 64:(t + 1) * 64]) <= lens[t] for t in tiles):
                break
        case.count_reset()
        outcomes = case.write(addr, bytes(piece), size)
        assert set(outcomes) == {"merged"}
        for k, commit in enumerate(case.fbc.commits[-len(outcomes):]):
            print(f"SB {commit.j}: {commit.kind} {commit.reason}, changed {commit.changed:#06x}")
        for i in range(size):
            k = j * 1024 + offset + i
            sbs[k // 1024][k % 1024] = piece[i]
        case.frame()
        case.idle()
        commit = case.fbc.commits[-len(outcomes)]
        changed = len(model.bits(commit.changed))
        count_commit(case, d, j, body_bursts=changed if commit.kind == "partial" else None)
        case.check()

    case.comment("a merge of SB 12 while a read of it is held in flight, with every assembly buffer taken")
    x = 12
    case.hold_r(0x600)
    case.ar(0, d.base + d.sb_offset(x), 32, 5, INCR)
    case.wait(0x80)
    piece = nudge_tiles(case, d, x, bytes(sbs[x]), [2], rng)[2 * 64:3 * 64]
    case.aw(1, d.base + d.sb_offset(x) + 2 * 64, 5, INCR, sb_beats(piece))
    sbs[x][2 * 64:3 * 64] = piece
    for k, j in enumerate((0, 1, 3, 4, 6)):
        other = nudge_tiles(case, d, j, bytes(sbs[j]), [8], rng)[8 * 64:9 * 64]
        case.aw(2 + k, d.base + d.sb_offset(j) + 8 * 64, 5, INCR, sb_beats(other))
        sbs[j][8 * 64:9 * 64] = other
    case.sync()
    case.frame()
    case.idle()
    case.check()
    back, resp = read_all(case, d)
    assert back == b"".join(bytes(sb) for sb in sbs) and resp == 0
    case.counters(0, tiles=True)


# RESETS


def tile_reset_cuts(case, rng):
    fmt = RGBA8
    d, sbs = spread_frame(case, fmt, 4, rng, tiles=(4,))
    case.check()

    def cut(j, data, ranges, issued, note, kind):
        case.comment(f"SB {j}: reset {note}")
        old, _ = case.fbc.read(d.base, d.pages * 4096)
        case.fbc.cut_after = issued
        case.first_access()
        case.reset_at_write(ranges, 0)
        assert case.write(d.base + d.sb_offset(j), data, 1024) == ["cut"]
        commit = case.fbc.last_commit
        assert commit.kind == kind, commit.kind
        case.wait_reset()
        case.program(0, d)
        case.frame()
        back, resp = case.read(d.base, d.pages * 4096, 1024)
        assert back == old and resp == 0
        case.comment(f"SB {j}: cleared behind the block and written again")
        zero_sb(case, d, j)
        case.inval(0x1)
        sb_write(case, d, j, data, "written")
        case.idle()
        case.check()
        case.read(d.base + d.sb_offset(j), fmt.sb_bytes, fmt.sb_bytes)

    # tiles 4 and 5 go to different regions, so the AW of the tile 5 burst is the first into region b + 1
    j = 2
    b = header_of(case, d, j).region
    new = nudge_tiles(case, d, j, sbs[j], [4, 5], rng)
    nxt = d.body_addr(j, model.region_next(b))
    cut(j, new, [(nxt, nxt + fmt.sb_bytes)], 1, "between the two tile bursts", "partial")
    sbs[j] = new

    j = 6
    new = nudge_tiles(case, d, j, sbs[j], [4, 5, 6], rng)
    cut(j, new, [slot_ranges(d, j)[2]], 3, "before the signatures", "partial")
    sbs[j] = new

    j = 9
    new = nudge_tiles(case, d, j, sbs[j], [0, 4], rng)
    cut(j, new, [slot_ranges(d, j)[0]], 3, "before the header", "partial")
    sbs[j] = new

    for j, at, issued in ((11, 2, 1), (14, 0, 2)):
        new = with_tiles(fmt, sbs[j], {7: noise_tile(fmt, rng)})
        cut(j, new, [slot_ranges(d, j)[at]], issued, f"in a full commit from a spread layout, "
            f"before its {'signature' if at == 2 else 'header'} write", "full")
        sbs[j] = new
    back, resp = read_all(case, d)
    assert back == b"".join(sbs) and resp == 0


# WRITE ERRORS


def tile_write_error(case, rng):
    fmt = RGBA8
    d, sbs = spread_frame(case, fmt, 4, rng, tiles=(9,))
    j = 6
    new = nudge_tiles(case, d, j, sbs[j], [8, 9], rng)
    header = header_of(case, d, j)
    offsets = model.tile_offsets(header.lens)
    first, beats = model.tile_burst(offsets, header.lens, 8)
    target = d.body_addr(j, model.region_next(header.region)) + 32 * first
    hdr = d.hdr_addr(j)

    case.comment(f"SB {j}: SLVERR on the tile 8 burst, the tile 9 burst and the signatures land")
    case.inject_write_error(target, target + 32 * beats, 1)
    case.count_reset()
    assert case.write(d.base + d.sb_offset(j), new, 1024) == ["error"]
    commit = case.fbc.last_commit
    assert commit.kind == "partial" and [b.kind for b in commit.bursts] == ["tile", "tile", "sig"]
    case.idle()
    case.expect_irq(model.IRQ_MST_WR_ERR)
    case.count_writes(hdr, hdr + 32, 0)
    case.check()
    back, resp = read_all(case, d)
    assert back == b"".join(sbs) and resp == 0

    case.comment(f"SB {j}: identical rewrite, not eliminated")
    case.count_reset()
    assert case.write(d.base + d.sb_offset(j), new, 1024) == ["written"]
    commit_kind(case, "full", "trust")
    case.idle()
    case.count_writes(hdr, hdr + 32, 1)
    case.check()
    sbs[j] = new
    back, resp = read_all(case, d)
    assert back == b"".join(sbs) and resp == 0
    case.counters(0, tiles=True)


# FAULTY HEADERS


def tile_corrupt_header(case, rng):
    fmt = RGBA8
    d0 = tile_surface(case, 0, fmt, 4)
    d1 = case.surface(1, fmt, 4)
    case.frame()
    frames = []
    for d in (d0, d1):
        sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
        sbs[1] = with_tiles(fmt, sbs[1], {6: noise_tile(fmt, rng)})
        sbs[14] = bytes(np.tile(rng.integers(0, 256, 4, dtype=np.uint8), 256))
        sbs[15] = bytes(np.tile(rng.integers(0, 256, 4, dtype=np.uint8), 256))
        frames.append(sbs)
        write_frame(case, d, b"".join(sbs), 1024, 1024)
    assert header_of(case, d0, 15).mode == model.MODE_SOLID

    case.comment("faulty headers of the three-region layout and of two-region surfaces")
    raw_len = header_of(case, d0, 3).lens
    faults = {
        (0, 1): dict(half=1, region_hi=1),  # region 3
        (0, 3): dict(raw=1 << 2),  # raw bit on a coded length
        (0, 5): dict(layout=0),  # two-region header on a tile_elim surface
        (0, 15): dict(half=1, region_hi=1),  # region 3 on a solid header
        (1, 2): dict(half=0, region_hi=1),  # region 2 on a two-region surface
        (1, 4): dict(delta=1 << 9),  # delta mask on a two-region surface
        (1, 6): dict(layout=1),  # three-region header on a two-region surface
        (1, 15): dict(half=0, region_hi=1),  # region 2 on a solid header
    }
    assert raw_len[2] != fmt.tile_bytes
    for (s, j), change in faults.items():
        poke_header(case, (d0, d1)[s], j, **change)
    harmless = {
        (0, 7): dict(reserved=2),  # bit 239, the one reserved bit left
        (0, 9): dict(sig_valid=0, epoch=0x77),
        (0, 14): dict(layout=0),  # the layout bit of a solid header
        (1, 1): dict(raw=0x8041),  # the raw mask of a two-region header, beside its raw tile
        (1, 7): dict(reserved=2),
        (1, 14): dict(layout=1),
    }
    for (s, j), change in harmless.items():
        poke_header(case, (d0, d1)[s], j, **change)
    case.inval(0x3)
    for s, d in enumerate((d0, d1)):
        for j in range(d.sb_count):
            raw = case.fbc.dram.read(d.hdr_addr(j), 32)
            expected = model.header_faults(raw, d.fmt, 0, d.tile_elim)
            _, resp = case.read(d.base + d.sb_offset(j), fmt.sb_bytes, 512)
            assert (resp == 2) == ((s, j) in faults), (s, j, expected)
    case.expect_irq(model.IRQ_RD_HDR_ERR)

    case.comment("merges over faulty headers fill with zeros")
    for s, j in ((0, 1), (0, 3), (1, 2), (1, 4), (1, 6)):
        d = (d0, d1)[s]
        piece = rng.integers(0, 256, 64, dtype=np.uint8).tobytes()
        assert case.write(d.base + d.sb_offset(j) + 128, piece, 64) == ["merged"]
        case.frame()
    case.idle()
    case.expect_irq(model.IRQ_MERGE_HDR_ERR)
    case.check()
    for d in (d0, d1):
        _, resp = read_all(case, d, 512)
    case.expect_irq(model.IRQ_RD_HDR_ERR)


# COUNTERS


def tile_counters(case, rng):
    fmt = RGBA8
    d = tile_surface(case, 0, fmt, 4)
    case.frame()
    sbs = [coded_sb(fmt, rng) for _ in range(d.sb_count)]
    for j in (6, 7):
        sbs[j] = bytes(np.tile(rng.integers(0, 256, 4, dtype=np.uint8), 256))
    case.counters(0, tiles=True)

    case.comment("first frame, counters polled while the SBs commit")
    case.watch(0)
    case.write(d.base, b"".join(sbs), 1024)
    case.idle()
    case.unwatch(0)
    case.counters(0, tiles=True)

    case.comment("the same frame, every SB eliminated")
    assert set(case.write(d.base, b"".join(sbs), 512)) == {"eliminated"}
    case.idle()
    case.counters(0, tiles=True)

    case.comment("partial, solid, full and eliminated SBs in one frame, counters polled")
    for j in range(6):
        sbs[j] = nudge_tiles(case, d, j, sbs[j], [j, 15], rng)
    for j in (6, 7):
        sbs[j] = bytes(np.tile(rng.integers(0, 256, 4, dtype=np.uint8), 256))
    for j in (8, 9):
        sbs[j] = with_tiles(fmt, sbs[j], {4: noise_tile(fmt, rng)})
    case.watch(0)
    outcomes = case.write(d.base, b"".join(sbs), 1024)
    case.idle()
    case.unwatch(0)
    assert outcomes == ["partial"] * 6 + ["written"] * 4 + ["eliminated"] * 6, outcomes
    assert [c.kind for c in case.fbc.commits[-16:-6]] == ["partial"] * 6 + ["solid"] * 2 + ["full"] * 2
    case.counters(0, tiles=True)

    case.comment("merges committed in part")
    for j in (10, 11):
        piece = nudge_tiles(case, d, j, sbs[j], [2], rng)[2 * 64:3 * 64]
        assert case.write(d.base + d.sb_offset(j) + 2 * 64, piece, 64) == ["merged"]
        commit_kind(case, "partial", changed=1 << 2)
        sbs[j] = with_tiles(fmt, sbs[j], {2: piece})
        case.frame()
    case.idle()
    case.counters(0, tiles=True)
    case.check()
    back, resp = read_all(case, d)
    assert back == b"".join(sbs) and resp == 0

    case.comment("FRAME keeps the counters, reset clears them")
    case.frame()
    case.counters(0, tiles=True)
    case.reset()
    case.counters(0, tiles=True)


# VIDEO SURFACES


@lru_cache(maxsize=None)
def video_raw(code, index, size):
    if shutil.which("ffmpeg") is None:
        sys.exit("partial_cases: ffmpeg is not installed, and the video test frames need it")
    fmt = model.surface_code(code)
    command = ["ffmpeg", "-v", "error", "-f", "lavfi", "-i", f"testsrc2=size={size}x{size}:rate=1",
               "-frames:v", str(index + 1)]
    if code == P010:
        command += ["-vf", "format=yuv420p10le"]
    command += ["-pix_fmt", model.PIX_FMT[fmt], "-f", "rawvideo", "-"]
    raw = subprocess.run(command, check=True, capture_output=True).stdout
    frame = size * size * 3 // 2 * model.sb_code(fmt, 0).bpp
    assert len(raw) == frame * (index + 1)
    return raw[frame * index:]


def video_image(code, index, plane=None, size=128):
    y, uv = model.split_video(video_raw(code, index, size), size, size, code)
    return model.video_client(code, y, uv, plane)


def changed_tiles(case, d, data, rng):
    """data with tile 5 of every SB nudged where its header in memory is compressed, so that every plane sees
    partial commits."""
    out = bytearray(data)
    for j in range(d.sb_count):
        size = d.sb_format(j).sb_bytes
        lo = d.sb_offset(j)
        if header_of(case, d, j).mode != model.MODE_COMPRESSED:
            continue
        try:
            out[lo:lo + size] = nudge_tiles(case, d, j, bytes(out[lo:lo + size]), [5], rng)
        except RuntimeError:
            continue  # a record at its shortest grows with any change
    return bytes(out)


def tile_video(code):
    def run(case, rng):
        data, plane, pages = video_image(code, 0)
        d = case.video(0, code, pages + 1, plane, tile_elim=1)
        case.frame()

        case.comment("frames 0 and 1, then frame 1 with tile 5 of every compressed SB changed, then that again")
        pad = bytes(4096)
        write_frame(case, d, video_image(code, 0, plane)[0] + pad, 1024, 2048)
        write_frame(case, d, video_image(code, 1, plane)[0] + pad, 1024, 2048)
        second = changed_tiles(case, d, video_image(code, 1, plane)[0] + pad, rng)
        case.count_reset()
        outcomes = case.write(d.base, second, 1024)
        n0 = d.plane_sbs(0)
        assert "partial" in outcomes[:n0] and "partial" in outcomes[n0:], outcomes
        case.idle()
        case.count_surface(d)
        case.check()
        back, resp = read_all(case, d, 2048)
        assert back == second and resp == 0
        case.counters(0, tiles=True)
        case.count_reset()
        assert set(case.write(d.base, second, 1024)) == {"eliminated"}
        case.idle()
        case.count_surface(d, 0)
        case.counters(0, tiles=True)

        case.comment(f"plane offset {plane} to {plane + 1} on the same buffers")
        moved = replace(d, plane=plane + 1)
        case.program(0, moved)
        case.frame()
        first = video_image(code, 0, plane + 1)[0]
        assert len(first) == moved.pages * 4096
        case.count_reset()
        assert "eliminated" not in case.write(moved.base, first, 1024)
        case.idle()
        case.count_surface(moved)
        back, resp = read_all(case, moved, 2048)
        assert back == first and resp == 0
        second = changed_tiles(case, moved, first, rng)
        outcomes = case.write(moved.base, second, 1024)
        n0 = moved.plane_sbs(0)
        assert "partial" in outcomes[:n0] and "partial" in outcomes[n0:], outcomes
        case.idle()
        case.check()
        back, resp = read_all(case, moved, 2048)
        assert back == second and resp == 0
        case.counters(0, tiles=True)
    return run


CASES = {
    "tile_frame0_testsrc2": tile_frame0_testsrc2,
    "tile_frame_testsrc2": tile_frame_testsrc2,
    "tile_rescan_testsrc2": tile_rescan_testsrc2,
    "tile_one_pixel": tile_one_pixel,
    "tile_rotation": tile_rotation,
    "tile_fit": tile_fit,
    "tile_runs": tile_runs,
    "tile_beat_rule": tile_beat_rule,
    "tile_spread_reads": tile_spread_reads,
    "tile_run_pressure": tile_run_pressure,
    "tile_back_to_back": tile_back_to_back,
    "tile_hdr_read_error": tile_hdr_read_error,
    "tile_toggle": tile_toggle,
    "tile_merges": tile_merges,
    "tile_reset_cuts": tile_reset_cuts,
    "tile_write_error": tile_write_error,
    "tile_corrupt_header": tile_corrupt_header,
    "tile_counters": tile_counters,
    "tile_nv12": tile_video(NV12),
    "tile_p010": tile_video(P010),
}
