import numpy as np

from gen_case import INCR, RGBA8, write_frame
from gen_vectors import beat_lines, smooth_sb
from tex_cases import tex_reads, tex_sync

import skf_model as model

SB = 1024  # bytes of an RGBA8 SB
DISPLAY_HDR_IDS = (0x00, 0x07)
DISPLAY_BODY_ID = 0x10
ERROR_IRQS = model.IRQ_MST_RD_ERR | model.IRQ_RD_HDR_ERR


# SETUP


def noisy_surface(case, rng, k):
    """Surface 0 of four pages written in full, with SB k incompressible, then invalidated."""
    data = bytearray(b"".join(smooth_sb(RGBA8, rng).tobytes() for _ in range(16)))
    data[k * SB:(k + 1) * SB] = rng.integers(0, 256, SB, dtype=np.uint8).tobytes()
    code = model.encode_sb(RGBA8, data[k * SB:(k + 1) * SB])
    assert code.mode == model.MODE_COMPRESSED and code.body_beats == 32
    d = case.surface(0, RGBA8, 4)
    case.frame()
    write_frame(case, d, bytes(data))
    header = model.parse_header(case.fbc.dram.read(d.hdr_addr(k), model.HEADER_BYTES))
    assert header.mode == model.MODE_COMPRESSED and not header.layout and sum(header.lens) == SB
    case.inval(0x1)
    return d, d.body_addr(k, header.half)


# DISPLAY READS
# The model's display reads take no master errors, so the case states the failed read itself.


def failed_read(case, addr, lo, hi):
    """A display read of one SB whose master read touching [lo, hi) gets SLVERR: SLVERR with zero data on every
    beat, and MST_RD_ERR."""
    case.ops.append(f"inject_read_error {lo:x} {hi:x} 1")
    case.ops.append(f"read {addr:x} {SB:x} {SB:x} {case.file('hex', beat_lines(bytes(SB)))} 2")
    case.ops.append("inject_read_error 0 0 0")
    case.fbc.irq |= model.IRQ_MST_RD_ERR


def good_read(case, addr):
    """A display read of one SB on ID 1 that gets OKAY and the SB's image on every beat, with its body read."""
    data, resp = case.fbc.read(addr, SB)
    assert resp == 0
    case.ops.append("tex_count_reset")
    case.ar(1, addr, SB // model.BEAT, 5, INCR)
    case.sync()
    case.ops.append(f"tex_count_ar {DISPLAY_HDR_IDS[0]:x} {DISPLAY_HDR_IDS[1]:x} ffff")
    case.ops.append(f"tex_count_r {DISPLAY_BODY_ID:x} {DISPLAY_BODY_ID:x} {SB // model.BEAT:x}")
    return data


def read_again_at_once(case, d, k, lo, hi, failure):
    """A failed display read of SB k, a good one straight after it, then a scan of the whole surface."""
    addr = d.base + k * SB
    case.comment(f"{failure}, then a second read at once")
    failed_read(case, addr, lo, hi)
    good_read(case, addr)
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)
    case.read(d.base, 16 * SB, 2048)


def read_after_body_error(case, rng):
    k = 5
    d, body = noisy_surface(case, rng, k)
    read_again_at_once(case, d, k, body, body + model.BEAT, f"body read of SB {k} fails on its first beat")


def read_after_hdr_error(case, rng):
    k = 6
    d, _ = noisy_surface(case, rng, k)
    hdr = d.hdr_addr(k)
    read_again_at_once(case, d, k, hdr, hdr + model.HEADER_BYTES, f"header fetch of SB {k} fails")


def read_after_error_frame(case, rng):
    k = 9
    d, body = noisy_surface(case, rng, k)
    addr = d.base + k * SB
    case.comment(f"body read of SB {k} fails on its first beat, then FRAME, IDLE and a second read")
    failed_read(case, addr, body, body + model.BEAT)
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.frame()
    case.idle()
    good_read(case, addr)
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS, 0)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)


def read_after_hdr_fault(case, rng):
    k = 7
    d, _ = noisy_surface(case, rng, k)
    addr = d.base + k * SB
    hdr = d.hdr_addr(k)
    header = model.parse_header(case.fbc.dram.read(hdr, model.HEADER_BYTES))
    header.mode = 3
    case.comment(f"reserved mode in the header of SB {k}: every read checks it again")
    case.poke(hdr, model.build_header(header))
    for _ in range(2):
        _, resp = case.read(addr, SB, SB)
        assert resp == 2
        case.expect_irq(model.IRQ_RD_HDR_ERR)
    case.rreg(model.REG_IRQ_STATUS, ERROR_IRQS, 0)


# TEXTURE READS


def tex_read_after_error(case, rng):
    k = 5
    d, body = noisy_surface(case, rng, k)
    addr = d.base + k * SB
    case.comment(f"texture body read of SB {k} fails on its first beat, then a second read at once")
    case.inject_read_error(body, body + model.BEAT, 1)
    first, = tex_reads(case, [(0, addr, SB // model.BEAT, 5, INCR)])
    tex_sync(case)
    assert {resp for _, resp in first[:8]} == {model.RESP_SLVERR}
    second, = tex_reads(case, [(1, addr, SB // model.BEAT, 5, INCR)])
    tex_sync(case)
    assert {resp for _, resp in second} == {model.RESP_OKAY}
    case.expect_irq(model.IRQ_MST_RD_ERR)

    k = 6
    hdr = d.hdr_addr(k)
    addr = d.base + k * SB
    case.inval(0x1)
    case.comment(f"texture header fetch of SB {k} fails, then a second read at once")
    case.inject_read_error(hdr, hdr + model.HEADER_BYTES, 1)
    first, = tex_reads(case, [(0, addr, 8, 5, INCR)])
    tex_sync(case)
    assert {resp for _, resp in first} == {model.RESP_SLVERR}
    second, = tex_reads(case, [(1, addr, SB // model.BEAT, 5, INCR)])
    tex_sync(case)
    assert {resp for _, resp in second} == {model.RESP_OKAY}
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)


CASES = {
    "read_after_body_error": read_after_body_error,
    "read_after_hdr_error": read_after_hdr_error,
    "read_after_error_frame": read_after_error_frame,
    "read_after_hdr_fault": read_after_hdr_fault,
    "tex_read_after_error": tex_read_after_error,
}
