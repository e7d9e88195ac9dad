import numpy as np

from error_cases import SB, noisy_surface
from gen_case import CLIENT_BASE, CLIENT_STRIDE, INCR, PT_BASE, RGBA8, sb_beats
from gen_vectors import beat_lines, smooth_sb
from tex_cases import CODE_EITHER, row_hex, tex_backpressure, tex_count_reset, tex_reads, tex_sync

import skf_model as model

REG_CTRL = 0x004
REG_INVAL_MASK = 0x008
STATUS_HOLD = 0x2
CTRL_FRAME = 0x1
CTRL_INVALIDATE = 0x2
PT_READ_ID = 0x30
TEX_PT_READ_ID = 0x31


# HELPERS


def noise(rng, size):
    return rng.integers(0, 256, size, dtype=np.uint8).tobytes()


def poke_noise(case, rng, lo, size):
    for offset in range(0, size, model.BEAT):
        case.poke(lo + offset, noise(rng, model.BEAT))


def mst_count(case, lo, hi, ars, beats):
    """Master ARs and R beats with IDs in [lo, hi] since tex_count_reset, counted with reads still open."""
    case.ops.append(f"mst_count {lo:x} {hi:x} {ars[0]:x} {ars[1]:x} {beats[0]:x} {beats[1]:x}")


def command(case, value, mask=None):
    """FRAME or INVALIDATE written without waiting for its drain."""
    if mask is not None:
        case.ops.append(f"wreg {REG_INVAL_MASK:x} {mask:x}")
    case.ops.append(f"wreg {REG_CTRL:x} {value:x}")


def held_pt_write(case, rng):
    """A pass-through write whose last three W beats wait for w_rest, which keeps a drain from completing."""
    case.aw(5, PT_BASE + 0x8000, 5, INCR, [(0xFFFFFFFF, noise(rng, model.BEAT)) for _ in range(4)], first=1)


def read_prefix(case, port, addr, beats, row0, old, new):
    """One read of a part of an SB, checked against the prefix floor of the earlier reads of that SB."""
    old_file = case.file("hex", beat_lines(old))
    new_file = case.file("hex", beat_lines(new))
    case.ops.append(f"read_prefix {port:x} {addr:x} {beats:x} {row0:x} {old_file} {new_file}")


# PASS-THROUGH RETURN QUEUES


def pt_queue_bound(case, rng):
    # Eight 16-beat parts fill the 128-beat queue, and the three beats that move on to the R channel make room for
    # three of the five single-beat reads behind them. The texture queue of 64 beats takes four parts and three.
    case.backpressure(0, 0)
    poke_noise(case, rng, PT_BASE, 8 * 1024)
    long_reads = [(PT_BASE + 512 * k, 16) for k in range(8)]
    short_reads = [(PT_BASE + 4096 + 64 * k, 1) for k in range(5)]

    case.comment("display pass-through reads with RREADY held low")
    tex_count_reset(case)
    case.hold_r(0x800)
    for axi_id, (addr, beats) in enumerate(long_reads + short_reads):
        case.ar(axi_id, addr, beats, 5, INCR)
    case.wait(0x500)
    mst_count(case, PT_READ_ID, PT_READ_ID, (8, 11), (128, 131))
    case.sync()

    case.comment("texture pass-through reads with RREADY held low")
    tex_backpressure(case, 100, 0)
    tex_count_reset(case)
    tex_reads(case, [(k, addr, beats, 5, INCR) for k, (addr, beats) in enumerate(long_reads[:4] + short_reads)])
    case.wait(0x500)
    mst_count(case, TEX_PT_READ_ID, TEX_PT_READ_ID, (4, 7), (64, 67))
    tex_backpressure(case, 0, 0)
    tex_sync(case)
    case.idle()


# BODY ERROR WITH RREADY LOW


def body_error_held(case, rng):
    case.backpressure(0, 0)
    k = 5
    d, body = noisy_surface(case, rng, k)
    addr = d.base + k * SB
    data, resp = case.fbc.read(addr, SB)
    assert resp == 0

    # Tiles of the noisy SB are raw, two body beats each, so beat 20 is the first beat of tile 10.
    case.comment(f"display read of SB {k}, SLVERR on body beat 20 while RREADY stays low through the decode")
    at = body + 20 * model.BEAT
    case.ops.append(f"tex_error_range {at:x} {at + model.BEAT:x} 2")
    case.hold_r(0x400)
    rows = data[:3 * model.BEAT] + bytes(SB - 3 * model.BEAT)
    case.ops.append(f"ar_err 1 {addr:x} 1f 5 1 {case.file('hex', beat_lines(rows))} 3")
    case.sync()
    case.ops.append("tex_error_range 0 0 0")
    case.fbc.irq |= model.IRQ_MST_RD_ERR
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.comment("memory serves the SB now")
    case.read(addr, SB, SB)

    # Window 2 holds tiles 8 to 11 in rows 16 to 23, and body beat 22 is the first beat of tile 11. Up to three
    # rows may leave before the zeroed beat is written. Rows 19 to 21 belong to good tiles but wait for RREADY.
    case.comment(f"texture read of window 2 of SB {k}, SLVERR on body beat 22 while RREADY stays low")
    at = body + 22 * model.BEAT
    case.ops.append(f"tex_error_range {at:x} {at + model.BEAT:x} 2")
    tex_backpressure(case, 100, 0)
    window = addr + 2 * 256
    lines = [f"3 {window:x} 7 5 1"]
    for row in range(16, 24):
        if row < 19:
            lines.append(f"{CODE_EITHER:x} {row_hex(data[row * model.BEAT:(row + 1) * model.BEAT])}")
        else:
            lines.append(f"{model.RESP_SLVERR:x} {row_hex(bytes(model.BEAT))}")
    case.ops.append(f"tex_reads {case.file('tex', lines)}")
    case.wait(0x300)
    tex_backpressure(case, 0, 0)
    tex_sync(case)
    case.ops.append("tex_error_range 0 0 0")
    case.fbc.irq |= model.IRQ_MST_RD_ERR
    case.expect_irq(model.IRQ_MST_RD_ERR)
    tex_reads(case, [(4, window, 8, 5, INCR)])
    tex_sync(case)


# DRAINS BACK TO BACK


def drain_gap_request(case, rng):
    # Surface 1 is enabled by a FRAME whose drain a held pass-through write keeps open. An INVALIDATE written
    # meanwhile queues a second drain. A read of surface 1 that waits at ARREADY is accepted in the cycle between
    # the drains, so it must return the enabled surface, and the second drain must wait for it.
    case.backpressure(0, 0)
    d0 = case.surface(0, RGBA8, 4)
    case.frame()
    case.write(d0.base, b"".join(smooth_sb(RGBA8, rng).tobytes() for _ in range(16)), 1024)
    case.idle()
    base = CLIENT_BASE + CLIENT_STRIDE
    case.comment("memory under the client range of surface 1, which passes through until the FRAME")
    poke_noise(case, rng, base, 4096)
    d1 = case.surface(1, RGBA8, 1)
    for j in range(d1.sb_count):
        case.poke(d1.hdr_addr(j), bytes(model.HEADER_BYTES))

    case.comment("FRAME held open, INVALIDATE of surface 1 queued behind it")
    held_pt_write(case, rng)
    case.wait(0x20)
    command(case, CTRL_FRAME)
    command(case, CTRL_INVALIDATE, 0x2)
    case.expect_status(STATUS_HOLD, STATUS_HOLD)
    case.hold_r(0x800)
    case.fbc.frame()
    shown, resp = case.fbc.read(base, SB)
    assert resp == 0 and not any(shown)
    case.ar(3, base, SB // model.BEAT, 5, INCR)
    case.wait(0x40)
    case.w_rest()
    case.comment("the read is accepted between the drains and holds the second one")
    case.wait(0x200)
    case.expect_status(STATUS_HOLD, STATUS_HOLD, 0x100)
    case.sync()
    case.fbc.invalidate(0x2)
    case.wait(0x100)
    case.expect_status(STATUS_HOLD, 0)
    case.ops.append(f"expect_irq {model.IRQ_FRAME_DONE:x}")
    case.frame()
    case.read(base, 4096, 1024)
    case.read(d0.base, 16 * SB, 2048)


# INVALIDATE MASKS


def inval_union(case, rng):
    # Three INVALIDATEs written during one HOLD: the first drain drops surface 0, the drain queued behind it must
    # drop surfaces 1 and 2, whose headers were zeroed behind the block while both paths held them.
    case.backpressure(0, 0)
    surfaces = [case.surface(s, RGBA8, 1) for s in range(3)]
    case.frame()
    for d in surfaces:
        case.write(d.base, b"".join(smooth_sb(RGBA8, rng).tobytes() for _ in range(4)), 1024)
    case.idle()
    case.comment("SB 0 of each surface into the header caches, slots and texture slots")
    for d in surfaces:
        case.read(d.base, SB, SB)
    tex_reads(case, [(s, d.base, 8, 5, INCR) for s, d in enumerate(surfaces)])
    tex_sync(case)

    case.comment("headers of SB 0 zeroed behind the block")
    for d in surfaces:
        case.poke(d.hdr_addr(0), bytes(model.HEADER_BYTES))
    held_pt_write(case, rng)
    case.wait(0x20)
    for mask in (0x1, 0x2, 0x4):
        command(case, CTRL_INVALIDATE, mask)
    case.expect_status(STATUS_HOLD, STATUS_HOLD)
    case.w_rest()
    case.sync()
    case.wait(0x100)
    case.expect_status(STATUS_HOLD, 0)
    case.fbc.invalidate(0x7)
    case.ops.append(f"expect_irq {model.IRQ_FRAME_DONE:x}")

    case.comment("every SB 0 reads as the zero header gives, on both ports")
    for d in surfaces:
        shown, resp = case.read(d.base, SB, SB)
        assert resp == 0 and not any(shown)
    tex_reads(case, [(s, d.base, 8, 5, INCR) for s, d in enumerate(surfaces)])
    tex_sync(case)


# WRITE FLOOR WINDOWS


def floor_windows(case, rng):
    # The testbench writes noise SBs, which the model does not follow, so no image is compared afterwards.
    case.backpressure(0, 0)
    d = case.surface(0, RGBA8, 16)
    case.frame()
    case.ops.append(f"floor_windows {d.base:x} {16 * 4096:x}")


# READ PREFIX FLOOR


def prefix_write(case, rng, d, k, first):
    """Full write of SB k with its first W beats only. Returns the SB before and after it."""
    addr = d.base + k * SB
    old, _ = case.fbc.read(addr, SB)
    new = smooth_sb(RGBA8, rng).tobytes()
    case.aw(2, addr, 5, INCR, sb_beats(new), first=first)
    case.wait(0x80)
    return addr, old, new


def rows(data, first, count):
    return data[first * model.BEAT:(first + count) * model.BEAT]


def read_prefix_floor(case, rng):
    case.backpressure(0, 0)
    d = case.surface(0, RGBA8, 4)
    case.frame()
    case.write(d.base, b"".join(smooth_sb(RGBA8, rng).tobytes() for _ in range(16)), 1024)
    case.idle()

    case.comment("display read, then display read of SB 2 with 12 W beats taken")
    addr, old, new = prefix_write(case, rng, d, 2, 12)
    for _ in range(2):
        read_prefix(case, 0, addr, 32, 0, old, new)
    case.w_rest()
    case.sync()

    case.comment("display read, then texture read of window 1 of SB 5, whose texture slot held the old image")
    tex_reads(case, [(1, d.base + 5 * SB + 256, 8, 5, INCR)])
    tex_sync(case)
    addr, old, new = prefix_write(case, rng, d, 5, 12)
    read_prefix(case, 0, addr, 32, 0, old, new)
    read_prefix(case, 1, addr + 256, 8, 8, rows(old, 8, 8), rows(new, 8, 8))
    case.w_rest()
    case.sync()

    case.comment("texture read of window 2, then display read of SB 9, whose display slot held the old image")
    case.read(d.base + 9 * SB, SB, SB)
    addr, old, new = prefix_write(case, rng, d, 9, 20)
    read_prefix(case, 1, addr + 512, 8, 16, rows(old, 16, 8), rows(new, 16, 8))
    read_prefix(case, 0, addr, 32, 0, old, new)
    case.w_rest()
    case.sync()

    case.comment("texture reads of window 1 of SB 13, twice")
    addr, old, new = prefix_write(case, rng, d, 13, 12)
    for _ in range(2):
        read_prefix(case, 1, addr + 256, 8, 8, rows(old, 8, 8), rows(new, 8, 8))
    case.w_rest()
    case.sync()

    # The later beats of each write sit in an open buffer, which only FRAME closes here.
    case.frame()
    case.idle()
    case.read(d.base, 16 * SB, 2048)
    tex_reads(case, [(k, d.base + k * SB, 32, 5, INCR) for k in (2, 5, 9, 13)])
    tex_sync(case)


CASES = {
    "pt_queue_bound": pt_queue_bound,
    "body_error_held": body_error_held,
    "drain_gap_request": drain_gap_request,
    "inval_union": inval_union,
    "floor_windows": floor_windows,
    "read_prefix_floor": read_prefix_floor,
}
