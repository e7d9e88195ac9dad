import copy

import numpy as np

from gen_case import INCR, RGBA8, WRAP, write_frame
from gen_vectors import beat_lines, smooth_sb
from pool_cases import (
    IRQ_POOL,
    carve,
    class_counts,
    class_sb,
    pool_check,
    solid_sb,
)
from tex_cases import CODE_EITHER, model_rows, rewrite_known, row_hex, tex_reads, tex_reads_either, tex_sync

import skf_model as model

SB = 1024  # bytes of an RGBA8 SB
TILE = 64  # bytes of an RGBA8 tile
ERROR_IRQS = model.IRQ_MST_RD_ERR | model.IRQ_RD_HDR_ERR
NOISY = (2, 5, 8, 11, 14)  # incompressible SBs of every error surface


# SETUP


def noisy_data(rng, noisy=NOISY):
    """Sixteen smooth RGBA8 SBs with the ones in noisy made of noise, so their tiles are raw."""
    sbs = [smooth_sb(RGBA8, rng).tobytes() for _ in range(16)]
    for k in noisy:
        sbs[k] = rng.integers(0, 256, SB, dtype=np.uint8).tobytes()
        assert model.encode_sb(RGBA8, sbs[k]).body_beats == 32
    return b"".join(sbs)


def error_surface(case, rng, s=0, **flags):
    """Surface s of four RGBA8 pages written in full and read back, then invalidated."""
    data = noisy_data(rng)
    d = case.surface(s, RGBA8, 4, **flags)
    if flags.get("compact"):
        carve(case, class_counts((d, data), (d, data)))
    case.frame()
    write_frame(case, d, data)
    case.inval(1 << s)
    return d, data


def tile_spans(case, s, j):
    """Memory range [lo, hi) that each tile of SB j reads, from the header in memory."""
    d = case.fbc.active[s]
    header = model.parse_header(case.fbc.dram.read(d.hdr_addr(j), model.HEADER_BYTES))
    assert header.mode == model.MODE_COMPRESSED
    offsets = model.tile_offsets(header.lens)
    spans = []
    for t in range(16):
        if d.compact:
            base = case.fbc.pool.block_addr(header.block_offset)
        elif header.layout:
            region = model.region_next(header.region) if header.delta >> t & 1 else header.region
            base = d.body_addr(j, region)
        else:
            base = d.body_addr(j, header.half)
        spans.append((base + offsets[t], base + offsets[t + 1]))
    return spans


def first_failed_tile(case, s, j, lo, hi):
    """First tile of SB j that reads a byte of [lo, hi)."""
    for t, (start, end) in enumerate(tile_spans(case, s, j)):
        if start < hi and lo < end:
            return t
    raise AssertionError(f"no tile of SB {j} reads [{lo:#x}, {hi:#x})")


# ERRORS ON THE MASTER PORT


def beat_error(case, addr, resp, texture=False):
    """Memory answers every read beat of the row at addr with resp until clear_errors."""
    case.ops.append(f"tex_error_range {addr:x} {addr + model.BEAT:x} {resp:x}")
    if texture:
        case.fbc.beat_errors.append([addr, addr + model.BEAT])


def clear_errors(case):
    case.ops.append("tex_error_range 0 0 0")
    case.fbc.beat_errors.clear()


# DISPLAY READS
# The model's display reads take no master errors, so a failed read states its own result: SLVERR with zero data on
# every beat. A body error zeroes its SB from the first tile that reads the failed beat, so the failed reads cover
# that tile and the rest of the SB only.


def failed_read(case, addr, size):
    case.ops.append(f"read {addr:x} {size:x} {size:x} {case.file('hex', beat_lines(bytes(size)))} 2")
    case.fbc.irq |= model.IRQ_MST_RD_ERR


def failed_read_mixed(case, addr, size, bad_lo, bad_hi):
    """One burst over [addr, addr + size) whose bytes in [bad_lo, bad_hi) read SLVERR with zero data."""
    data, resp = case.fbc.read(addr, size)
    assert resp == 0
    data = bytearray(data)
    data[bad_lo - addr:bad_hi - addr] = bytes(bad_hi - bad_lo)
    case.ops.append(f"read {addr:x} {size:x} {size:x} {case.file('hex', beat_lines(data))} 2")
    case.fbc.irq |= model.IRQ_MST_RD_ERR


def sb_reads(addr, ids):
    """Reads of the SB at addr of several kinds, one per ID: the whole SB, a WRAP burst that wraps back into the
    SB, a narrow WRAP inside one row, an unaligned INCR, a narrow INCR and an INCR into the next SB."""
    kinds = [
        (addr, 32, 5, INCR),
        (addr + 0x1A0, 16, 5, WRAP),
        (addr + 0x2C4, 8, 2, WRAP),
        (addr + 0x333, 5, 5, INCR),
        (addr + 0x3F0, 4, 2, INCR),
        (addr + 0x380, 8, 5, INCR),
    ]
    return [(axi_id, *kinds[n % len(kinds)]) for n, axi_id in enumerate(ids)]


def good_reads(case, reads):
    """Reads that overlap one another, each OKAY with the image on every beat."""
    for axi_id, addr, length, size, burst in reads:
        case.ar(axi_id, addr, length, size, burst)
    case.sync()


def fail_at_beat(case, at, resp, addr, t):
    """A cold read of the SB from tile t whose body beat at fails, then memory answers OKAY again."""
    case.inval(1)
    beat_error(case, at, resp)
    failed_read(case, addr + t * TILE, SB - t * TILE)
    clear_errors(case)


def fail_header_once(case, hdr, addr):
    """A cold read of the whole SB whose header fetch fails once."""
    case.inval(1)
    case.inject_read_error(hdr, hdr + model.HEADER_BYTES, 1)
    case.fbc.read_errors.clear()
    failed_read(case, addr, SB)


def read_error_body_beats(case, rng):
    d, data = error_surface(case, rng)
    plan = [(2, 0, 2), (5, 9, 3), (8, 20, 2), (11, 31, 3), (14, 14, 2)]
    for k, beat, resp in plan:
        addr = d.base + k * SB
        (body, beats), = case.fbc.body_reads(0, k)
        assert beats == 32
        at = body + model.BEAT * beat
        t = first_failed_tile(case, 0, k, at, at + model.BEAT)
        case.comment(f"SB {k}: body beat {beat} answered with {'SLVERR' if resp == 2 else 'DECERR'}, tile {t} on fail")
        fail_at_beat(case, at, resp, addr, t)
        case.comment("at once, six IDs read the SB in bursts of six kinds")
        good_reads(case, sb_reads(addr, [(3 * k + n) % 16 for n in range(6)]))
        case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS, 0)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)
    case.read(d.base, len(data), 2048)


def read_error_hdr_fetch(case, rng):
    d, data = error_surface(case, rng)
    for k, resp, failures in ((5, 2, 1), (8, 3, 1), (11, 2, 2), (3, 3, 2)):
        addr = d.base + k * SB
        hdr = d.hdr_addr(k)
        case.comment(f"SB {k}: header fetch answered with {'SLVERR' if resp == 2 else 'DECERR'} {failures} times")
        case.inval(1)
        if resp == 2:
            case.inject_read_error(hdr, hdr + model.HEADER_BYTES, failures)
            case.fbc.read_errors.clear()
        else:
            beat_error(case, hdr, resp)
        for n in range(failures):
            if n == 0:
                failed_read(case, addr, SB)
            else:
                case.comment("a burst over SB k-1 and half of SB k, only SB k failing")
                failed_read_mixed(case, addr - SB // 2, SB, addr, addr + SB // 2)
        clear_errors(case)
        case.comment("at once, four IDs with WRAP, unaligned and partial bursts")
        good_reads(case, sb_reads(addr, [1, 6, 11, 15])[1:] + [(2, addr, 32, 5, INCR)])
        case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS, 0)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)
    case.read(d.base, len(data), 1024)


def read_error_frame_inval(case, rng):
    d, data = error_surface(case, rng)
    k = 8
    addr = d.base + k * SB
    (body, _), = case.fbc.body_reads(0, k)
    case.comment(f"SB {k}: body beat 6 fails, then FRAME and IDLE")
    beat_error(case, body + 6 * model.BEAT, 2)
    failed_read(case, addr + 3 * TILE, SB - 3 * TILE)
    clear_errors(case)
    case.frame()
    case.idle()
    good_reads(case, sb_reads(addr, [0, 4, 9]))
    case.expect_irq(model.IRQ_MST_RD_ERR)

    k = 11
    addr = d.base + k * SB
    hdr = d.hdr_addr(k)
    case.comment(f"SB {k}: header fetch fails, then INVALIDATE")
    case.inject_read_error(hdr, hdr + model.HEADER_BYTES, 1)
    case.fbc.read_errors.clear()
    failed_read(case, addr, SB)
    case.inval(1)
    good_reads(case, sb_reads(addr, [5, 6, 7, 8]))
    case.expect_irq(model.IRQ_MST_RD_ERR)

    k = 14
    addr = d.base + k * SB
    (body, _), = case.fbc.body_reads(0, k)
    case.comment(f"SB {k}: last body beat fails, then FRAME with no IDLE poll and a read of the last tile only")
    case.inval(1)
    beat_error(case, body + 31 * model.BEAT, 3)
    failed_read(case, addr + 15 * TILE, TILE)
    clear_errors(case)
    case.frame()
    good_reads(case, [(12, addr + 15 * TILE, 2, 5, INCR), (13, addr + 15 * TILE + 8, 4, 3, WRAP)])
    good_reads(case, [(14, addr, 32, 5, INCR)])
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS, 0)
    case.read(d.base, len(data), 4096)


def read_error_slot_churn(case, rng):
    """A failed SB read, then more SBs read than the read path has buffers, then the SB again."""
    d, data = error_surface(case, rng)
    for round_, (k, beat) in enumerate(((5, 2), (2, 25), (14, 13))):
        addr = d.base + k * SB
        (body, _), = case.fbc.body_reads(0, k)
        at = body + beat * model.BEAT
        t = first_failed_tile(case, 0, k, at, at + model.BEAT)
        case.comment(f"round {round_}: SB {k} fails at body beat {beat}, then twelve other SBs, then SB {k}")
        others = [j for j in range(16) if j != k][:12]
        fail_at_beat(case, at, 2, addr, t)
        good_reads(case, [(n % 16, d.base + j * SB, 32, 5, INCR) for n, j in enumerate(others)])
        good_reads(case, [(1, addr, 32, 5, INCR)])
        good_reads(case, [(1, addr + 0x100, 8, 5, WRAP), (2, addr, 32, 5, INCR)])
        case.expect_irq(model.IRQ_MST_RD_ERR)

    k = 8
    addr = d.base + k * SB
    (body, _), = case.fbc.body_reads(0, k)
    case.comment(f"SB {k} fails twice in a row on the same body beat, then reads")
    case.inval(1)
    beat_error(case, body + 4 * model.BEAT, 2)
    failed_read(case, addr + 2 * TILE, SB - 2 * TILE)
    failed_read(case, addr + 2 * TILE, SB - 2 * TILE)
    clear_errors(case)
    good_reads(case, sb_reads(addr, range(16)))
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)
    case.read(d.base, len(data), 1024)


def read_error_then_writes(case, rng):
    """A write of the SB right after its failed read: a merge, a full write and a merge closed by FRAME."""
    d, data = error_surface(case, rng)

    k = 5
    addr = d.base + k * SB
    (body, _), = case.fbc.body_reads(0, k)
    case.comment(f"SB {k}: body beat 0 fails, then a merge of 256 bytes at once")
    beat_error(case, body, 2)
    failed_read(case, addr, SB)
    clear_errors(case)
    patch = rng.integers(0, 256, 256, dtype=np.uint8).tobytes()
    assert case.write(addr + 256, patch, 256) == ["merged"]
    good_reads(case, sb_reads(addr, [3, 4, 5]))
    case.expect_irq(model.IRQ_MST_RD_ERR)

    k = 8
    addr = d.base + k * SB
    (body, _), = case.fbc.body_reads(0, k)
    case.comment(f"SB {k}: body beat 17 fails, then a full write at once")
    beat_error(case, body + 17 * model.BEAT, 3)
    failed_read(case, addr + 8 * TILE, SB - 8 * TILE)
    clear_errors(case)
    assert case.write(addr, smooth_sb(RGBA8, rng).tobytes(), 1024) == ["written"]
    good_reads(case, sb_reads(addr, [6, 7]))
    case.expect_irq(model.IRQ_MST_RD_ERR)

    k = 11
    addr = d.base + k * SB
    hdr = d.hdr_addr(k)
    case.comment(f"SB {k}: header fetch fails, then a merge of one row closed by FRAME")
    case.inject_read_error(hdr, hdr + model.HEADER_BYTES, 1)
    case.fbc.read_errors.clear()
    failed_read(case, addr, SB)
    assert case.write(addr + 0x3E0, bytes(range(32)), 32) == ["merged"]
    case.frame()
    case.idle()
    good_reads(case, sb_reads(addr, [8, 9, 10, 11]))
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS | model.IRQ_MERGE_HDR_ERR, 0)
    case.check()
    case.read(d.base, 16 * SB, 2048)


def read_error_compacted(case, rng):
    d, data = error_surface(case, rng, compact=1)
    for k, beat in ((2, 0), (8, 11), (14, 31)):
        addr = d.base + k * SB
        (block, beats), = case.fbc.body_reads(0, k)
        assert beats == 32
        at = block + beat * model.BEAT
        t = first_failed_tile(case, 0, k, at, at + model.BEAT)
        case.comment(f"compacted SB {k}: block beat {beat} fails")
        fail_at_beat(case, at, 2 + beat % 2, addr, t)
        good_reads(case, sb_reads(addr, [k, (k + 1) % 16, (k + 2) % 16]))
        case.expect_irq(model.IRQ_MST_RD_ERR)

    k = 5
    addr = d.base + k * SB
    hdr = d.hdr_addr(k)
    case.comment(f"compacted SB {k}: header fetch fails, then a rewrite that takes a block and frees the old one")
    fail_header_once(case, hdr, addr)
    fresh = rng.integers(0, 256, SB, dtype=np.uint8).tobytes()
    assert case.write(addr, fresh, 1024) == ["written"]
    good_reads(case, sb_reads(addr, [0, 1, 2]))
    case.idle()
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS | IRQ_POOL, 0)
    case.check()
    pool_check(case)
    case.read(d.base, 16 * SB, 1024)


def read_error_tile_elim(case, rng):
    d, data = error_surface(case, rng, tile_elim=1)
    k = 8
    addr = d.base + k * SB
    case.comment(f"SB {k}: tiles 3 and 4 rewritten in place, so the body is read in three runs")
    for t in (3, 4):
        tile = rng.integers(0, 256, TILE, dtype=np.uint8).tobytes()
        assert case.write(addr + t * TILE, tile, TILE) == ["merged"]
    case.frame()
    case.idle()
    header = model.parse_header(case.fbc.dram.read(d.hdr_addr(k), model.HEADER_BYTES))
    assert header.layout and header.delta == 0x18, hex(header.delta)
    spans = tile_spans(case, 0, k)
    for t, row in ((4, 1), (3, 0), (12, 1), (0, 0)):
        at = spans[t][0] + row * model.BEAT
        first = first_failed_tile(case, 0, k, at, at + model.BEAT)
        assert first == t
        case.comment(f"SB {k}: row {row} of tile {t} fails in its region")
        fail_at_beat(case, at, 2 + t % 2, addr, t)
        good_reads(case, sb_reads(addr, [t, (t + 5) % 16, (t + 7) % 16, (t + 9) % 16]))
        case.expect_irq(model.IRQ_MST_RD_ERR)

    k = 2
    addr = d.base + k * SB
    hdr = d.hdr_addr(k)
    case.comment(f"SB {k}: header fetch fails, then a partial commit of one tile and a read")
    fail_header_once(case, hdr, addr)
    tile = rng.integers(0, 256, TILE, dtype=np.uint8).tobytes()
    assert case.write(addr + 5 * TILE, tile, TILE) == ["merged"]
    good_reads(case, sb_reads(addr, [1, 2, 3]))
    case.idle()
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS | model.IRQ_MERGE_HDR_ERR, 0)
    case.check()
    case.read(d.base, 16 * SB, 1024)


# TEXTURE READS


def tex_failing(case, reads):
    """Texture reads that meet a master error. A beat that the model gives OKAY may still read SLVERR with zero data
    when it leaves after the decoder's first zeroed beat, so those beats accept either."""
    lines = []
    for axi_id, addr, length, size, burst in reads:
        got = case.fbc.tex_read(addr, length, size, burst)
        assert any(resp == model.RESP_SLVERR for _, resp in got)
        lines.append(f"{axi_id:x} {addr:x} {length - 1:x} {size:x} {burst:x}")
        for row, resp in got:
            lines.append(f"{CODE_EITHER if resp == model.RESP_OKAY else resp:x} {row_hex(row)}")
    case.ops.append(f"tex_reads {case.file('tex', lines)}")
    tex_sync(case)


def tex_window_reads(addr, ids):
    """Texture reads of one SB: each window, a WRAP over two windows, a narrow WRAP and the whole SB."""
    kinds = [
        (addr, 8, 5, INCR),
        (addr + 0x120, 16, 5, WRAP),
        (addr + 0x248, 4, 3, WRAP),
        (addr + 0x300, 8, 5, INCR),
        (addr, 32, 5, INCR),
        (addr + 0x0F0, 6, 4, INCR),
    ]
    return [(axi_id, *kinds[n % len(kinds)]) for n, axi_id in enumerate(ids)]


def tex_cases_on(case, rng, d, label):
    for k, window, row in ((5, 1, 3), (11, 3, 6), (14, 0, 0)):
        addr = d.base + k * SB
        spans = tile_spans(case, 0, k)
        at = spans[4 * window][0] + row * model.BEAT
        case.comment(f"{label} SB {k}: texture body row {row} of window {window} fails")
        case.inval(1)
        beat_error(case, at, 2 + k % 2, texture=True)
        tex_failing(case, [(k % 16, addr + 256 * window, 8, 5, INCR)])
        clear_errors(case)
        case.expect_irq(model.IRQ_MST_RD_ERR)
        case.comment("at once, six IDs read the SB")
        tex_reads(case, tex_window_reads(addr, [(k + n) % 16 for n in range(6)]))
        tex_sync(case)

    k = 8
    addr = d.base + k * SB
    hdr = d.hdr_addr(k)
    case.comment(f"{label} SB {k}: texture header fetch fails on a WRAP read, then FRAME and reads")
    case.inval(1)
    beat_error(case, hdr, 3, texture=True)
    tex_failing(case, [(3, addr + 0x120, 16, 5, WRAP)])
    clear_errors(case)
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.frame()
    tex_reads(case, tex_window_reads(addr, range(6)))
    tex_sync(case)
    case.comment("display and texture reads of the SB together")
    rows = model_rows(case, tex_window_reads(addr, [9, 10]))
    tex_reads_either(case, tex_window_reads(addr, [9, 10]), rows, rows)
    good_reads(case, sb_reads(addr, [9, 10]))
    tex_sync(case)


def tex_error_variants(case, rng):
    d, data = error_surface(case, rng)
    tex_cases_on(case, rng, d, "two-region")
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS, 0)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)
    case.read(d.base, 16 * SB, 2048)


def tex_error_compacted(case, rng):
    d, data = error_surface(case, rng, compact=1)
    tex_cases_on(case, rng, d, "compacted")
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS | IRQ_POOL, 0)
    case.read(d.base, 16 * SB, 2048)
    pool_check(case)


# PAGE POOL ON RINGS OF EIGHT ENTRIES
# Commits of different SBs retire in either order, so the frees of one write land in the ring in an order the model
# does not know, and later allocations can hand out other blocks than the model's. Once a write has freed more than
# one block, the cases check the data, the live pointers, POOL_LEAK, the block invariant and the signatures rather
# than the pool's image.


def pool_at_rest(case, d, classes, sbs):
    case.idle()
    problems, _ = case.fbc.block_invariant(case.plan.carved, case.plan.held)
    assert not problems, problems
    for c in classes:
        ring = case.fbc.pool.rings[c]
        case.rreg(model.ring_reg(c, model.RING_HEAD), expected=ring.head)
        case.rreg(model.ring_reg(c, model.RING_TAIL), expected=ring.tail)
    case.rreg(model.REG_POOL_LEAK, expected=0)
    case.ops.append("pool_invariant")
    back, resp = case.read(d.base, 16 * SB, 1024)
    assert resp == 0 and back == b"".join(sbs)


def pool_ring8_rewrites(case, rng):
    """Two classes on rings of eight entries (RING_SIZE 3) with every ring pointer going round its sixteen values
    many times. Each class keeps four SBs live and four blocks in its ring, each round rewrites the SBs of both
    classes and some SBs go solid and back, under memory latencies that change from round to round."""
    d = case.surface(0, RGBA8, 4, compact=1)
    low, high = 3, 6
    counts = [0] * model.NUM_CLASSES
    counts[low], counts[high] = 8, 8
    carve(case, counts, logs={low: 3, high: 3})
    case.frame()
    case.idle()
    pool_check(case)

    def image():
        sbs = [solid_sb(RGBA8, 0x10 + j) for j in range(16)]
        for j in range(4):
            sbs[j] = class_sb(RGBA8, rng, low)
            sbs[8 + j] = class_sb(RGBA8, rng, high)
        return sbs

    sbs = image()
    case.write(d.base, b"".join(sbs), 1024)
    case.idle()
    pool_check(case)
    latencies = (0, 0x20, 0x90, 0x8, 0x140, 0x3)
    for round_ in range(24):
        latency = latencies[round_ % len(latencies)]
        case.comment(f"round {round_}: memory latency {latency} cycles")
        case.dram_latency(latency)
        fresh = image()
        # Every third round two SBs of each class go solid, so two frees come without an allocation, and in the
        # round after it two allocations come without a free.
        if round_ % 3 == 1:
            for j in (1, 9):
                fresh[j] = solid_sb(RGBA8, 0x80 + round_)
        outcomes = case.write(d.base, b"".join(fresh), 2048 if round_ % 2 else 1024)
        assert "pool_empty" not in outcomes, outcomes
        sbs = fresh
        pool_at_rest(case, d, (low, high), sbs)
    case.dram_latency(0)
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL | model.IRQ_MST_RD_ERR | model.IRQ_MST_WR_ERR, 0)
    case.check(only=[(d.sig, d.sig + model.SIG_BYTES * 16)])


def pool_ring8_full(case, rng):
    """One class on a ring of eight entries that holds eight free blocks, so the prefetch can take the whole ring.
    Each round takes some blocks and frees them again, so the ring is full after every round."""
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    counts = [0] * model.NUM_CLASSES
    counts[c] = 8
    carve(case, counts, logs={c: 3})
    case.frame()
    case.idle()
    pool_check(case)
    sbs = [bytes(SB)] * 16
    latencies = (0x40, 0, 0x100, 0x10)
    for round_ in range(16):
        taken = 1 + round_ % 8
        case.dram_latency(latencies[round_ % len(latencies)])
        case.comment(f"round {round_}: {taken} SBs take blocks of class {c}, then go solid and free them")
        sbs[:taken] = [class_sb(RGBA8, rng, c) for _ in range(taken)]
        assert case.write(d.base, b"".join(sbs[:taken]), 1024) == ["written"] * taken
        pool_at_rest(case, d, (c,), sbs)
        sbs[:taken] = [solid_sb(RGBA8, 0x20 + round_ + j) for j in range(taken)]
        case.write(d.base, b"".join(sbs[:taken]), 1024)
        pool_at_rest(case, d, (c,), sbs)
        assert case.fbc.pool.rings[c].count() == 8
    case.dram_latency(0)
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL, 0)
    case.check(only=[(d.sig, d.sig + model.SIG_BYTES * 16)])


# RESET


def after_reset_registers(case, surfaces):
    """Registers that held other values before the reset, read right after it."""
    case.rreg(model.REG_IRQ_STATUS)
    case.rreg(model.REG_ERR_LOG)
    case.rreg(model.REG_POOL_LEAK)
    case.rreg(model.REG_POOL_LOG)
    for s in surfaces:
        case.counters(s)
        case.rreg(0x118 + 0x20 * s)


def reset_reads_in_flight(case, rng):
    """Resets with display and texture reads in flight, with accesses waiting on every port for the first cycle
    after them. A slow memory keeps the commits of a write open, and the reset comes at the B of the first signature
    write, while a display read of the other SBs and texture reads are still open. The testbench drops the display
    reads that the reset cuts, so a display read is only open at the reset when the player is still in it."""
    d, data = error_surface(case, rng)
    case.ops.append("wreg 14 ff")  # IRQ_ENABLE, so irq_o must drop in reset as well
    for round_, latency in enumerate((0x180, 0x60, 0x300)):
        case.comment(f"round {round_}: SBs 0 to 3 written under a memory latency of {latency} cycles, reset at "
                     "their first signature B")
        fresh = b"".join(smooth_sb(RGBA8, rng).tobytes() for _ in range(4))
        shadow = copy.deepcopy(case.fbc)
        shadow.write(d.base, fresh)
        old = case.fbc.read(d.base, 16 * SB)[0]
        new = shadow.read(d.base, 16 * SB)[0]
        case.dram_latency(latency)
        reads = tex_window_reads(d.base + SB * (8 + round_), range(6))
        rows = model_rows(case, reads)
        tex_reads_either(case, reads, rows, rows)
        case.first_access()
        case.reset_after_b(d.sig, d.sig + 4 * model.SIG_BYTES)
        case.ops.append(f"write {d.base:x} {len(fresh):x} 400 {case.file('hex', beat_lines(fresh))}")
        case.read(d.base + 4 * SB, 12 * SB, 1024)
        case.wait_reset()
        tex_sync(case)
        case.dram_latency(0)
        after_reset_registers(case, [0])
        case.program(0, d)
        case.frame()
        case.comment("reads right after the FRAME on both ports")
        tex_reads(case, tex_window_reads(d.base + SB * 9, range(6)))
        case.read_either(d.base, old, new, SB)
        tex_sync(case)
        rewrite_known(case, shadow, d, new)

    case.comment("a reset with a texture read and write in its first cycle, then reads of the surface at once")
    case.poke(0x30_0000_3000, bytes(model.BEAT))
    case.fbc.reset()
    case.fbc.tex_write()
    case.ops.append(f"tex_first_access {0x30_0000_3000:x}")
    after_reset_registers(case, [0])
    case.expect_irq(model.IRQ_ILLEGAL)
    case.program(0, d)
    case.frame()
    good_reads(case, sb_reads(d.base + SB * 7, range(6)))
    tex_reads(case, tex_window_reads(d.base + SB * 9, range(6)))
    tex_sync(case)
    case.read(d.base, 16 * SB, 2048)


def reset_cut_writes(case, rng):
    """Resets that cut writes at a master B or at a held AW, so rst_ni stays low for longer than the player's own
    reset, each with accesses waiting for its first cycle and texture reads in flight."""
    d, data = error_surface(case, rng)
    ranges = [(d.hdr, d.hdr + 0x10_0000), (d.body, d.body + 0x100_0000), (d.sig, d.sig + 0x10_0000)]
    for round_, writes in enumerate((0, 3, 11)):
        case.comment(f"round {round_}: a write of eight SBs cut at master write {writes} (0: first AW held)")
        first = int(rng.integers(0, 9))
        fresh = b"".join(smooth_sb(RGBA8, rng).tobytes() for _ in range(8))
        shadow = copy.deepcopy(case.fbc)
        shadow.write(d.base + SB * first, fresh)
        old = case.fbc.read(d.base, 16 * SB)[0]
        new = shadow.read(d.base, 16 * SB)[0]
        # texture reads of an SB that the write leaves alone
        aside = d.base + SB * ((first + 8) % 16)
        rows = model_rows(case, tex_window_reads(aside, range(6)))
        tex_reads_either(case, tex_window_reads(aside, range(6)), rows, rows)
        case.first_access()
        case.reset_at_write(ranges, writes)
        case.ops.append(f"write {d.base + SB * first:x} {len(fresh):x} 400 {case.file('hex', beat_lines(fresh))}")
        case.wait_reset()
        tex_sync(case)
        after_reset_registers(case, [0])
        case.program(0, d)
        case.frame()
        case.read_either(d.base, old, new, SB)
        rewrite_known(case, shadow, d, new)
        case.read(d.base, 16 * SB, 1024)


def reset_back_to_back(case, rng):
    """A reset in the cycles right after another, a reset during a FRAME drain and a reset with a partial SB in an
    assembly buffer."""
    d, data = error_surface(case, rng)
    case.comment("two resets, the second right after the first, then one with accesses in its first cycle")
    case.reset()
    case.reset()
    case.first_access()
    case.reset()
    after_reset_registers(case, [0])
    case.program(0, d)
    case.frame()
    case.read(d.base, 16 * SB, 1024)

    case.comment("FRAME written and its drain cut by a reset, with texture reads open")
    reads = tex_window_reads(d.base + SB * 4, range(6)) + tex_window_reads(d.base + SB * 13, range(6, 12))
    rows = model_rows(case, reads)
    tex_reads_either(case, reads, rows, rows)
    case.ops.append("wreg 4 1")
    case.first_access()
    case.reset()
    tex_sync(case)
    after_reset_registers(case, [0])
    case.program(0, d)
    case.frame()
    case.read(d.base, 16 * SB, 2048)

    case.comment("a partial SB left in its buffer, then a reset: the SB reads old")
    old = case.fbc.read(d.base, 16 * SB)[0]
    shadow = copy.deepcopy(case.fbc)
    shadow.write(d.base + SB * 6 + 64, bytes(range(128)))
    new = shadow.read(d.base, 16 * SB)[0]
    case.ops.append(f"write {d.base + SB * 6 + 64:x} 80 80 {case.file('hex', beat_lines(bytes(range(128))))}")
    case.first_access()
    case.reset()
    case.program(0, d)
    case.frame()
    case.read_either(d.base, old, new, SB)
    case.read(d.base, 16 * SB, 1024)


CASES = {
    "read_error_body_beats": read_error_body_beats,
    "read_error_hdr_fetch": read_error_hdr_fetch,
    "read_error_frame_inval": read_error_frame_inval,
    "read_error_slot_churn": read_error_slot_churn,
    "read_error_then_writes": read_error_then_writes,
    "read_error_compacted": read_error_compacted,
    "read_error_tile_elim": read_error_tile_elim,
    "tex_error_variants": tex_error_variants,
    "tex_error_compacted": tex_error_compacted,
    "pool_ring8_rewrites": pool_ring8_rewrites,
    "pool_ring8_full": pool_ring8_full,
    "reset_reads_in_flight": reset_reads_in_flight,
    "reset_cut_writes": reset_cut_writes,
    "reset_back_to_back": reset_back_to_back,
}
