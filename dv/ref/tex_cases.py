import copy
from dataclasses import replace

import numpy as np

from gen_case import (
    BODY_STRIDE,
    HDR_STRIDE,
    SIG_STRIDE,
    INCR,
    NV12,
    P010,
    PT_BASE,
    RGBA8,
    WRAP,
    beat_addrs,
    frame_in,
    fresh_sb,
    random_burst,
    sb_beats,
    video_frame,
)
from gen_vectors import beat_lines, smooth_sb
from pool_cases import IRQ_POOL, carve, class_counts, class_sb, pool_check, poke_words, solid_sb, write_pool_frame

import skf_model as model

FIXED = 0
FORMATS = ("R8", "RG8", "RGB565", "RGBA8", "RGB10A2", "RGBA16F")
TEX_BODY_ID = 0x11
TEX_HDR_IDS = (0x08, 0x0F)
COMMIT_BOUND = 4000  # cycles from a buffer's close to its header B under display reads in every cycle
CODE_EITHER = 0xE


# TEXTURE READS IN A CASE


def row_hex(data):
    return bytes(data)[::-1].hex()


def read_lines(axi_id, addr, length, size, burst, old, new=None, code=None):
    """Lines of one texture read: the burst, then per beat its code and rows. old and new hold (row, RRESP)."""
    lines = [f"{axi_id:x} {addr:x} {length - 1:x} {size:x} {burst:x}"]
    for k, (row, resp) in enumerate(old):
        other = new[k] if new is not None else (row, resp)
        if code is not None:
            beat_code = code
        elif resp != other[1]:
            beat_code = CODE_EITHER
        else:
            beat_code = resp
        line = f"{beat_code:x} {row_hex(row)}"
        if other[0] != row:
            line += f" {row_hex(other[0])}"
        lines.append(line)
    return lines


def tex_reads(case, reads):
    """Texture reads of (ID, address, beats, size, burst) against the model. Returns the rows of each."""
    lines = []
    rows = []
    for axi_id, addr, length, size, burst in reads:
        got = case.fbc.tex_read(addr, length, size, burst)
        rows.append(got)
        lines += read_lines(axi_id, addr, length, size, burst, got)
    case.ops.append(f"tex_reads {case.file('tex', lines)}")
    return rows


def tex_reads_either(case, reads, old_rows, new_rows, code=None):
    lines = []
    for (axi_id, addr, length, size, burst), old, new in zip(reads, old_rows, new_rows):
        lines += read_lines(axi_id, addr, length, size, burst, old, new, code)
    case.ops.append(f"tex_reads {case.file('tex', lines)}")


def model_rows(case, reads):
    return [case.fbc.tex_read(*read[1:]) for read in reads]


def tex_write(case, axi_id, addr, length, size=5, burst=INCR, early=0):
    case.fbc.tex_write()
    case.ops.append(f"tex_write {axi_id:x} {addr:x} {length - 1:x} {size:x} {burst:x} {early:x}")


def tex_sync(case):
    case.ops.append("tex_sync")


def tex_count_reset(case):
    case.ops.append("tex_count_reset")
    return dict(case.fbc.tex.stats)


def tex_count_body(case, since):
    """Texture body ARs and R beats since tex_count_reset against the model's runs."""
    runs = case.fbc.tex.stats["body_runs"] - since["body_runs"]
    beats = case.fbc.tex.stats["body_beats"] - since["body_beats"]
    case.ops.append(f"tex_count_ar {TEX_BODY_ID:x} {TEX_BODY_ID:x} {runs:x}")
    case.ops.append(f"tex_count_r {TEX_BODY_ID:x} {TEX_BODY_ID:x} {beats:x}")
    return runs


def tex_count(case, lo, hi, count=0xFFFF):
    case.ops.append(f"tex_count_ar {lo:x} {hi:x} {count:x}")


def tex_backpressure(case, ready_low, gap):
    case.ops.append(f"tex_backpressure {ready_low:x} {gap:x}")


def random_ids(rng, count):
    return [int(x) for x in rng.integers(0, 16, count)]


def line_reads(rng, lo, hi, count, line=64):
    """count reads of one aligned line each, INCR, on random IDs."""
    reads = []
    for axi_id in random_ids(rng, count):
        addr = lo + line * int(rng.integers(0, (hi - lo) // line))
        reads.append((axi_id, addr, line // model.BEAT, 5, INCR))
    return reads


def small_reads(rng, lo, hi, count, tile_bytes=64):
    """Single beats, one tile, 64-byte lines, narrow, unaligned and WRAP reads and some 1 KB bursts."""
    reads = []
    kinds = ["beat", "tile", "line", "narrow", "unaligned", "wrap", "kilo"]
    for axi_id in random_ids(rng, count):
        kind = kinds[int(rng.integers(0, len(kinds)))]
        if kind == "beat":
            reads.append((axi_id, lo + model.BEAT * int(rng.integers(0, (hi - lo) // model.BEAT)), 1, 5, INCR))
        elif kind == "tile":
            size = min(tile_bytes, model.BEAT)
            beats = max(1, tile_bytes // model.BEAT)
            addr = lo + tile_bytes * int(rng.integers(0, (hi - lo) // tile_bytes))
            reads.append((axi_id, addr, beats, 4 if size == 16 else 5, INCR))
        elif kind == "line":
            reads += [(axi_id, *r[1:]) for r in line_reads(rng, lo, hi, 1)]
        elif kind == "kilo":
            addr = lo + 1024 * int(rng.integers(0, (hi - lo) // 1024))
            reads.append((axi_id, addr, 32, 5, INCR))
        else:
            burst = random_burst(rng, lo, hi, kind)
            if burst[3] == INCR and burst[1] > 16:
                burst = (burst[0], 16, burst[2], burst[3])
            reads.append((axi_id, *burst))
    return reads


def surface_frame(case, s, fmt, pages, source="testsrc2", **flags):
    data = frame_in(fmt, source)[:pages * 4096]
    d = case.surface(s, fmt, pages, **flags)
    return d, data


def written_surface(case, s, fmt, pages, **flags):
    d, data = surface_frame(case, s, fmt, pages, **flags)
    case.frame()
    case.write(d.base, data, 1024)
    case.idle()
    return d, data


# EVERY FORMAT


def every_format_surfaces(case):
    # One surface of every format and both video layouts, written and idle: (descriptor, data, tile bytes)
    surfaces = []
    for s, fmt in enumerate(FORMATS):
        d, data = surface_frame(case, s, fmt, 4)
        surfaces.append((d, data, model.fmt_of(fmt).tile_bytes))
    for s, code in ((6, NV12), (7, P010)):
        data, plane, pages = video_frame(code, size=64, zero_low_bits=code == P010)
        surfaces.append((case.video(s, code, pages, plane), data, 64))
    case.frame()
    for d, data, _ in surfaces:
        case.write(d.base, data, 1024)
    case.idle()
    return surfaces


def tex_formats(case, rng):
    tex_backpressure(case, 20, 10)
    surfaces = every_format_surfaces(case)
    for d, data, tile_bytes in surfaces:
        case.comment(f"surface at {d.base:#x}, format {d.fmt}: a few reads alone, their body runs counted")
        case.inval(0xFF)
        since = tex_count_reset(case)
        tex_reads(case, small_reads(rng, d.base, d.base + len(data), 6, tile_bytes))
        tex_sync(case)
        tex_count_body(case, since)
        case.comment("random reads on 16 IDs")
        tex_reads(case, small_reads(rng, d.base, d.base + len(data), 80, tile_bytes))
        tex_sync(case)
    case.comment("the whole of every surface in 1 KB bursts")
    for d, data, _ in surfaces:
        reads = [(k % 16, d.base + off, 32, 5, INCR) for k, off in enumerate(range(0, len(data), 1024))]
        tex_reads(case, reads)
    tex_sync(case)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)


# THREE-REGION AND COMPACTED SURFACES


def craft(case, s, j, data, base, delta, reserve=None):
    for addr, beat in case.fbc.craft_sb(s, j, data, base=base, delta=delta, reserve=reserve,
                                        pad=0x5A, fill=0xA5):
        case.poke(addr, beat)


def tex_partial_regions(case, rng):
    deltas = [0x0001, 0x8000, 0x00F0, 0x0FF0, 0x3C3C, 0x5555, 0xAAAA, 0x1248, 0x6DB6, 0xF00F, 0x0180, 0x7FFE]
    for s, fmt in enumerate(("RGBA8", "R8", "RGBA16F")):
        fmt = model.fmt_of(fmt)
        pages = max(1, len(deltas) * fmt.sb_bytes // 4096)
        d = case.surface(s, fmt, pages, tile_elim=1)
        case.frame()
        case.comment(f"{fmt.name}: SBs laid out with delta masks of one to sixteen runs")
        images = []
        for j, delta in enumerate(deltas):
            data = smooth_sb(fmt, rng).tobytes()
            craft(case, s, j, data, base=j % 3, delta=delta)
            images.append(data)
        case.inval(1 << s)
        since = tex_count_reset(case)
        reads = []
        for j in range(len(deltas)):
            sb = d.base + j * fmt.sb_bytes
            # a window in full, and a burst over two windows
            reads.append((j % 16, sb, 8, 5, INCR))
            if fmt.sb_bytes > 256:
                reads.append(((j + 5) % 16, sb + 256 - 64, 4, 5, INCR))
        for k in range(0, len(reads), 8):
            tex_reads(case, reads[k:k + 8])
            tex_sync(case)
        tex_count_body(case, since)
        case.comment("partial writes on top, then random reads")
        for j in range(0, len(deltas), 3):
            fresh = smooth_sb(fmt, rng).tobytes()
            lo = int(rng.integers(0, 16)) * fmt.tile_bytes
            hi = min(fmt.sb_bytes, lo + fmt.tile_bytes * int(rng.integers(1, 4)))
            lo, hi = lo // 32 * 32, -(-hi // 32) * 32
            case.write(d.base + j * fmt.sb_bytes + lo, fresh[lo:hi], hi - lo)
        case.frame()
        case.idle()
        tex_reads(case, small_reads(rng, d.base, d.base + len(deltas) * fmt.sb_bytes, 60, fmt.tile_bytes))
        tex_sync(case)


def tex_compacted(case, rng):
    images = []
    for s, fmt in enumerate(("R8", "RG8", "RGB565", "RGBA8", "RGB10A2", "RGBA16F")):
        d, data = surface_frame(case, s, fmt, 2, compact=1)
        images.append((d, data, model.fmt_of(fmt).tile_bytes))
    data, plane, pages = video_frame(NV12, size=64)
    d = case.video(6, NV12, pages, plane, compact=1)
    images.append((d, data, 64))
    carve(case, class_counts(*[(d, data) for d, data, _ in images]))
    case.frame()
    for d, data, _ in images:
        write_pool_frame(case, d, data, 1024, 1024, check=False)
    case.check()
    for d, data, tile_bytes in images:
        case.inval(0x7F)
        since = tex_count_reset(case)
        tex_reads(case, small_reads(rng, d.base, d.base + len(data), 6, tile_bytes))
        tex_sync(case)
        tex_count_body(case, since)
        tex_reads(case, small_reads(rng, d.base, d.base + len(data), 60, tile_bytes))
        tex_sync(case)


# BOUNDARIES, BURSTS AND WRAP


def tex_window_edges(case, rng):
    tex_backpressure(case, 10, 5)
    for s, fmt in enumerate(("RGBA8", "R8", "RGBA16F", "RG8")):
        d, data = written_surface(case, s, fmt, 2)
        fmt = model.fmt_of(fmt)
        reads = []
        for edge in range(256, len(data), 256):
            at = d.base + edge
            for start in (at - 64, at - 32, at):
                for beats in (1, 2, 3):
                    if start + 32 * beats <= d.base + len(data) and (start >> 12) == ((start + 32 * beats - 1) >> 12):
                        reads.append((int(rng.integers(0, 16)), start, beats, 5, INCR))
            # narrow and unaligned reads astride the boundary
            reads.append((int(rng.integers(0, 16)), at - 4, 2, 2, INCR))
            reads.append((int(rng.integers(0, 16)), at - 3, 1, 5, INCR))
            reads.append((int(rng.integers(0, 16)), at - 17, 3, 4, INCR))
        if fmt.name == "R8":
            reads += [(k % 16, d.base + 32 * k, 1, 5, INCR) for k in range(len(data) // 32)]
        case.comment(f"{fmt.name}: reads at every window and SB boundary")
        for k in range(0, len(reads), 120):
            tex_reads(case, reads[k:k + 120])
        tex_sync(case)


def tex_bursts_across(case, rng):
    tex_backpressure(case, 25, 10)
    d, data = surface_frame(case, 0, RGBA8, 8)
    e, video = surface_frame(case, 1, "RG8", 2)
    case.frame()
    case.write(d.base, data, 1024)
    case.write(e.base, video, 1024)
    case.idle()
    case.comment("SB 3 of surface 0 gets a faulty header")
    raw = bytearray(case.fbc.dram.read(d.hdr_addr(3), 32))
    raw[20] ^= 0x10
    case.poke(d.hdr_addr(3), bytes(raw))
    case.inval(0x3)
    reads = []
    for length in (2, 3, 7, 8, 9, 15, 16, 17, 31, 32, 33, 64, 100, 128):
        for _ in range(3):
            lo = d.base + 4096 * int(rng.integers(0, 8))
            start = lo + 32 * int(rng.integers(0, 128 - length + 1))
            reads.append((int(rng.integers(0, 16)), start, length, 5, INCR))
    for length in (2, 5, 16, 64, 129, 256):
        page = e.base + 4096 * int(rng.integers(0, 2))
        start = page + 16 * int(rng.integers(0, 256 - length + 1))
        reads.append((int(rng.integers(0, 16)), start, length, 4, INCR))
    reads.append((4, d.base + 3 * 1024 - 64, 16, 5, INCR))
    reads.append((4, d.base + 3 * 1024 + 1000, 40, 5, INCR))
    rng.shuffle(reads)
    tex_reads(case, reads)
    tex_sync(case)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, model.ERR_LOG_VALID | model.ERR_LOG_TEXTURE | 3)
    case.expect_irq(model.IRQ_RD_HDR_ERR)


def tex_wrap(case, rng):
    surfaces = []
    for s, fmt in enumerate(FORMATS):
        d, data = surface_frame(case, s, fmt, 1)
        surfaces.append((d, data))
    data, plane, pages = video_frame(NV12, size=64)
    surfaces.append((case.video(6, NV12, pages, plane), data))
    case.frame()
    for d, data in surfaces:
        case.write(d.base, data, 1024)
    case.idle()
    for d, data in surfaces:
        reads = []
        for length in (2, 4, 8, 16):
            for size in (5, 3):
                total = length << size
                container = d.base + total * int(rng.integers(0, len(data) // total))
                for start in range(length):
                    reads.append((int(rng.integers(0, 16)), container + (start << size), length, size, WRAP))
        tex_reads(case, reads)
    tex_sync(case)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)
    case.comment("FIXED reads and WRAP reads of illegal length to a surface")
    d = surfaces[3][0]
    tex_reads(case, [(1, d.base + 64, 4, 5, FIXED), (2, d.base + 128, 3, 5, WRAP), (3, d.base, 1, 5, FIXED),
                     (4, d.base + 96, 12, 5, WRAP)])
    tex_sync(case)
    case.expect_irq(model.IRQ_ILLEGAL)
    tex_reads(case, [(5, d.base + 64, 4, 5, INCR)])
    tex_sync(case)


# SLOTS AND WRITES


def tex_slot_hits(case, rng):
    d, data = written_surface(case, 0, RGBA8, 4)
    case.inval(1)
    since = tex_count_reset(case)
    case.comment("a window in full, then lines inside it: hits")
    tex_reads(case, [(0, d.base, 8, 5, INCR)])
    tex_sync(case)
    tex_reads(case, [(1, d.base + 64, 2, 5, INCR), (2, d.base + 192, 2, 5, INCR), (3, d.base + 32, 1, 5, INCR)])
    tex_sync(case)
    case.comment("one line, then another line of the same window: a miss by mask")
    tex_reads(case, [(4, d.base + 1024, 2, 5, INCR)])
    tex_sync(case)
    tex_reads(case, [(5, d.base + 1024 + 128, 2, 5, INCR), (6, d.base + 1024 + 64, 2, 5, INCR),
                     (7, d.base + 1024 + 128, 1, 5, INCR)])
    tex_sync(case)
    case.comment("a window and lines of it back to back, hitting the slot while it decodes")
    tex_reads(case, [(8, d.base + 2048, 8, 5, INCR), (9, d.base + 2048 + 64, 2, 5, INCR),
                     (10, d.base + 2048 + 224, 1, 5, INCR), (11, d.base + 2048, 8, 5, INCR)])
    tex_sync(case)
    tex_count_body(case, since)
    tex_count(case, *TEX_HDR_IDS)


def tex_stale_after_write(case, rng):
    d, data = written_surface(case, 0, RGBA8, 1)
    case.inval(1)
    for k in range(4):
        since = tex_count_reset(case)
        tex_reads(case, [(k, d.base + 1024 * k + 256, 8, 5, INCR)])
        tex_sync(case)
        case.comment(f"SB {k} rewritten with its B given, then the window read again")
        case.write(d.base + 1024 * k, fresh_sb(rng), 1024)
        tex_reads(case, [(k + 4, d.base + 1024 * k + 256, 8, 5, INCR), (k + 8, d.base + 1024 * k + 320, 2, 5, INCR)])
        tex_sync(case)
        assert tex_count_body(case, since) >= 2
    case.idle()
    case.check()


def tex_read_during_write(case, rng):
    tex_backpressure(case, 10, 5)
    d, data = written_surface(case, 0, RGBA8, 4, tile_elim=1)
    states = [("FILL, W held", 4, None), ("closing, all W given", 32, None), ("committing", 32, None),
              ("partial, merging", 8, 256), ("partial, held", 2, 512)]
    for k, (label, first, partial) in enumerate(states * 2):
        sb = d.base + 1024 * (k % 16)
        case.comment(f"SB {k % 16}: texture reads while its write is {label}")
        reads = [(int(rng.integers(0, 16)), sb + 256 * w, 8, 5, INCR) for w in range(4)]
        reads += [(int(rng.integers(0, 16)), sb + 64 * int(rng.integers(0, 16)), 2, 5, INCR) for _ in range(4)]
        # Without its header cached, a texture read ahead of the write still has its header fetch in flight
        # when the write is accepted.
        case.inval(1)
        old = model_rows(case, reads)
        fresh = fresh_sb(rng)
        offset = 0 if partial is None else int(rng.integers(0, 4)) * 256
        size = 1024 if partial is None else partial
        if offset + size > 1024:
            offset = 1024 - size
        beats = sb_beats(fresh[offset:offset + size])
        ahead = len(case.ops)
        case.aw(k % 16, sb + offset, 5, INCR, beats, first=min(first, len(beats)))
        new = model_rows(case, reads)
        if label == "committing":
            case.sync()
            tex_reads_either(case, reads, old, new)
        else:
            tex_reads_either(case, reads, old, new)
            case.ops.insert(ahead, case.ops.pop())
        if case.held:
            case.wait(int(rng.integers(20, 200)))
            case.w_rest()
        case.sync()
        tex_sync(case)
        case.comment("read again once the B is given: the new image only")
        tex_reads(case, reads)
        tex_sync(case)
    # A buffer closed for a read commits the beats it holds, so memory may hold the image in another layout
    # than the model's. The image is compared through reads instead.
    case.frame()
    case.idle()
    case.read(d.base, len(data), 1024)


def tex_merge_busy(case, rng):
    d, data = written_surface(case, 0, RGBA8, 4)
    targets = list(range(8))
    reads = [(j % 16, d.base + 1024 * j + 256 * w, 8, 5, INCR) for j in targets for w in range(4)]
    reads += [(j % 16, d.base + 1024 * j + 64 * t, 2, 5, INCR) for j in targets for t in range(16)]
    old = model_rows(case, reads)
    case.comment("texture reads keep eight SBs busy while partial writes fill every assembly buffer")
    for j in targets:
        fresh = fresh_sb(rng)
        offset = 256 * (j % 4)
        case.aw(j, d.base + 1024 * j + offset, 5, INCR, sb_beats(fresh[offset:offset + 256]))
    new = model_rows(case, reads)
    tex_reads_either(case, reads, old, new)
    case.sync()
    case.comment("reads after the Bs wait for the merges and return the merged image")
    tex_reads(case, reads)
    tex_sync(case)
    case.frame()
    case.idle()
    case.read(d.base, len(data), 1024)
    tex_reads(case, reads[:32])
    tex_sync(case)


# ERRORS


def tex_corrupt_header(case, rng):
    d, data = written_surface(case, 0, RGBA8, 4)
    headers = [case.fbc.dram.read(d.hdr_addr(k), 32) for k in range(16)]
    compressed = [k for k in range(16) if model.parse_header(headers[k]).mode == model.MODE_COMPRESSED]
    bad_check, reserved_mode, bad_format, zero_length = compressed[:4]
    raw = bytearray(headers[bad_check])
    raw[20] ^= 0x10
    case.poke(d.hdr_addr(bad_check), bytes(raw))
    for k, change in ((reserved_mode, dict(mode=3)), (bad_format, dict(format=0))):
        header = model.parse_header(headers[k])
        for field, value in change.items():
            setattr(header, field, value)
        case.poke(d.hdr_addr(k), model.build_header(header))
    header = model.parse_header(headers[zero_length])
    header.lens = header.lens[:4] + (0,) + header.lens[5:]
    case.poke(d.hdr_addr(zero_length), model.build_header(header))
    case.inval(1)
    faulty = sorted({bad_check, reserved_mode, bad_format, zero_length})
    case.comment("a display read logs the slave port")
    case.read(d.base + 1024 * faulty[0], 1024, 1024)
    case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, model.ERR_LOG_VALID | faulty[0])
    case.expect_irq(model.IRQ_RD_HDR_ERR)
    case.comment("random reads over good and faulty SBs")
    tex_reads(case, small_reads(rng, d.base, d.base + len(data), 80))
    tex_sync(case)
    case.expect_irq(model.IRQ_RD_HDR_ERR)
    case.inval(1)
    for k in faulty:
        case.comment(f"SB {k}: one window read twice, each lookup raises RD_HDR_ERR and is logged with bit 28")
        tex_reads(case, [(3, d.base + 1024 * k + 256, 8, 5, INCR), (4, d.base + 1024 * k + 192, 4, 5, INCR)])
        tex_sync(case)
        case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, model.ERR_LOG_VALID | model.ERR_LOG_TEXTURE | k)
        case.expect_irq(model.IRQ_RD_HDR_ERR)
        case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)
        tex_reads(case, [(5, d.base + 1024 * k + 256, 8, 5, INCR)])
        tex_sync(case)
        case.expect_irq(model.IRQ_RD_HDR_ERR)


def tex_read_error(case, rng):
    d, data = written_surface(case, 0, RGBA8, 4)
    case.comment("body beats answered with SLVERR or DECERR, one beat of a run at a time")
    for k in range(4, 16):
        case.inval(1)
        header = model.parse_header(case.fbc.dram.read(d.hdr_addr(k), 32))
        if header.mode != model.MODE_COMPRESSED:
            continue
        window = k % 4
        runs = case.fbc.tex_runs(0, k, 0xF << 4 * window)
        if not runs:
            continue
        addr, beats, _, _ = runs[0]
        for beat in range(beats):
            case.inval(1)
            at = addr + 32 * beat
            resp = 2 + beat % 2
            case.ops.append(f"tex_error_range {at:x} {at + 32:x} {resp:x}")
            case.fbc.beat_errors.append([at, at + 32])
            tex_reads(case, [(beat % 16, d.base + 1024 * k + 256 * window, 8, 5, INCR)])
            tex_sync(case)
            case.ops.append("tex_error_range 0 0 0")
            case.fbc.beat_errors.clear()
            case.expect_irq(model.IRQ_MST_RD_ERR)
            case.comment("memory serves the window now")
            tex_reads(case, [(beat % 16, d.base + 1024 * k + 256 * window, 8, 5, INCR)])
            tex_sync(case)
        case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)
        if k > 8:
            break
    case.comment("header fetches answered with SLVERR, then with DECERR")
    for k, resp in ((1, 2), (2, 3)):
        case.inval(1)
        hdr = d.hdr_addr(k)
        if resp == 2:
            case.inject_read_error(hdr, hdr + 32, 1)
        else:
            case.ops.append(f"tex_error_range {hdr:x} {hdr + 32:x} 3")
            case.fbc.beat_errors.append([hdr, hdr + 32])
        tex_reads(case, [(1, d.base + 1024 * k, 8, 5, INCR)])
        tex_sync(case)
        if resp == 3:
            case.ops.append("tex_error_range 0 0 0")
            case.fbc.beat_errors.clear()
        case.expect_irq(model.IRQ_MST_RD_ERR)
        case.rreg(model.REG_ERR_LOG, 0xFFFFFFFF, 0)
        tex_reads(case, [(2, d.base + 1024 * k, 8, 5, INCR)])
        tex_sync(case)


def tex_writes(case, rng):
    d, data = written_surface(case, 0, RGBA8, 2)
    for offset in range(0, 4096, model.BEAT):
        case.poke(PT_BASE + offset, rng.integers(0, 256, model.BEAT, dtype=np.uint8).tobytes())
    case.region(PT_BASE, PT_BASE + 4096)
    for k, (addr, length, early) in enumerate(((d.base, 2, 0), (d.base + 1024, 32, 1), (PT_BASE, 4, 0),
                                              (PT_BASE + 512, 1, 1), (d.base + 4096, 16, 1))):
        case.comment(f"texture write of {length} beats at {addr:#x}, W {'before' if early else 'after'} AW")
        tex_write(case, k, addr, length, early=early)
        tex_reads(case, small_reads(rng, d.base, d.base + len(data), 20))
        tex_sync(case)
        case.expect_irq(model.IRQ_ILLEGAL)
    case.comment("bursts back to back, with reads between")
    for k in range(6):
        tex_write(case, k, d.base + 256 * k, 1 + k, early=k % 2)
    tex_reads(case, small_reads(rng, d.base, d.base + len(data), 30))
    tex_sync(case)
    case.expect_irq(model.IRQ_ILLEGAL)
    case.idle()
    case.check()


# PASS-THROUGH AND AGE


def tex_pt_both_ports(case, rng):
    case.backpressure(30, 10)
    tex_backpressure(case, 30, 10)
    span = 32 * 1024
    for offset in range(0, span, model.BEAT):
        case.poke(PT_BASE + offset, rng.integers(0, 256, model.BEAT, dtype=np.uint8).tobytes())
    tex_count_reset(case)
    for _ in range(3):
        reads = []
        for axi_id in range(16):
            for _ in range(6):
                kind = str(rng.choice(["full", "long", "narrow", "unaligned", "wrap"]))
                burst = random_burst(rng, PT_BASE, PT_BASE + span, kind)
                reads.append((axi_id, *burst))
                case.ar(axi_id, *random_burst(rng, PT_BASE, PT_BASE + span, kind))
        rng.shuffle(reads)
        tex_reads(case, reads)
        case.sync()
        tex_sync(case)
    case.comment("master IDs 0x30 and 0x31 only")
    tex_count(case, 0x00, 0x2F, 0)
    tex_count(case, 0x32, 0x3F, 0)
    tex_count(case, 0x31, 0x31)
    case.idle()


def tex_age_floor(case, rng):
    d, data = written_surface(case, 0, RGBA8, 16)
    case.comment("memory takes one AR in four cycles, display reads presented in every cycle")
    case.floor(0x4C08, 0x400, 0x40, 4, 0, 0, 0)
    case.backpressure(0, 0)
    tex_count_reset(case)
    for k in range(6):
        j = 2 * k + 1
        sb = d.base + 1024 * j
        # display reads of SBs 16 to 63, more than the display slots hold, so each fetches a body
        for n in range(96):
            case.ar(n % 16, d.base + 1024 * (16 + (7 * n + 5 * k) % 48), 32, 5, INCR)
        reads = [(int(rng.integers(0, 16)), sb + 64 * t, 2, 5, INCR) for t in range(16)]
        old = model_rows(case, reads)
        fresh = fresh_sb(rng)
        case.aw(k, sb, 5, INCR, sb_beats(fresh))
        tex_reads_either(case, reads, old, model_rows(case, reads))
        case.ops.append(f"tex_hdr_wait {d.hdr_addr(j):x} {COMMIT_BOUND:x}")
        tex_write(case, k, sb, 2)
        case.sync()
        tex_sync(case)
        case.expect_irq(model.IRQ_ILLEGAL)
    case.ops.append("tex_grant_runs 8")
    case.idle()
    case.check()


# HEADER UPDATES IN BOTH CACHES (TX3)


def tx3_sequence(case, d, j, fresh, sig_error=True):
    """X read on the texture port only, then a write of X whose old header read fails twice and whose
    signature write fails. Reads of X on both ports after it."""
    sb = d.base + 1024 * j
    reads = [(1, sb + 256 * w, 8, 5, INCR) for w in range(4)]
    case.inval(1)
    tex_reads(case, reads)
    tex_sync(case)
    hdr = d.hdr_addr(j)
    case.inject_read_error(hdr, hdr + 32, 2)
    if sig_error:
        case.inject_write_error(d.sig_addr(j), d.sig_addr(j) + 64, 1)
    outcome = case.write(sb, fresh, 1024)
    case.idle()
    case.inject_read_error(hdr, hdr + 32, 0)
    irq = model.IRQ_MST_RD_ERR | (model.IRQ_MST_WR_ERR if sig_error else 0)
    case.expect_irq(irq)
    rows = tex_reads(case, reads)
    tex_sync(case)
    _, resp = case.read(sb, 1024, 1024)
    if resp:
        case.expect_irq(model.IRQ_RD_HDR_ERR)
    return outcome, rows, resp


def tex_tx3_two_region(case, rng):
    d, data = written_surface(case, 0, RGBA8, 4)
    for j in (3, 7, 12):
        outcome, rows, resp = tx3_sequence(case, d, j, fresh_sb(rng))
        assert outcome == ["error"] and resp == 2
        assert all(r == model.RESP_SLVERR for read in rows for _, r in read)
        case.comment("a rewrite of X heals it")
        case.write(d.base + 1024 * j, fresh_sb(rng), 1024)
        case.idle()
        tex_reads(case, [(2, d.base + 1024 * j, 32, 5, INCR)])
        tex_sync(case)
    case.check()


def tex_tx3_three_region(case, rng):
    d = case.surface(0, RGBA8, 4, tile_elim=1)
    case.frame()
    for j in range(16):
        craft(case, 0, j, fresh_sb(rng), base=0, delta=int(rng.integers(0, 1 << 16)))
    case.inval(1)
    for j in (2, 9):
        outcome, rows, resp = tx3_sequence(case, d, j, fresh_sb(rng))
        assert outcome == ["error"] and resp == 2
        assert all(r == model.RESP_SLVERR for read in rows for _, r in read)
    case.check()


def tex_tx3_compacted(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    sbs = [fresh_sb(rng) for _ in range(16)]
    carve(case, class_counts((d, b"".join(sbs)), (d, b"".join(sbs))))
    case.frame()
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024, check=False)
    for j in (1, 6, 11):
        old = sbs[j]
        outcome, rows, resp = tx3_sequence(case, d, j, fresh_sb(rng))
        assert resp == 0 and b"".join(row for read in rows for row, _ in read) == old
    case.rreg(model.REG_IRQ_STATUS, model.IRQ_RD_HDR_ERR, 0)


# POOL, FRAME, RESET


def tex_pool_reuse(case, rng):
    # A texture read that meets a buffer while it fills closes it, so a write can commit in parts, and commits of
    # different SBs retire in either order. Which block an SB ends in is therefore left open, and the case checks
    # the data, the block invariant and the signatures rather than the pool's image. A part merged with the old
    # image can outgrow class 5, so class 7, which holds a whole SB, is carved too.
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    counts = [0] * model.NUM_CLASSES
    counts[c] = 6
    counts[5] = 6
    counts[7] = 8
    plan = carve(case, counts, logs={c: 3})
    case.frame()
    sbs = [class_sb(RGBA8, rng, c) for _ in range(4)] + [solid_sb(RGBA8, 0x40 + j) for j in range(4, 16)]
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024, check=False)
    for round_ in range(4):
        case.comment(f"round {round_}: texture reads of SBs 0 to 3 while their commits free the old blocks")
        reads = [(int(rng.integers(0, 16)), d.base + 1024 * j + 256 * w, 8, 5, INCR) for j in range(4)
                 for w in range(4)]
        reads += [(int(rng.integers(0, 16)), d.base + 1024 * j + 64 * t, 2, 5, INCR) for j in range(4)
                  for t in range(0, 16, 3)]
        old = model_rows(case, reads)
        for j in range(4):
            new = solid_sb(RGBA8, 0x10 + round_) if (j + round_) % 3 == 0 else class_sb(RGBA8, rng, c)
            case.aw(j, d.base + 1024 * j, 5, INCR, sb_beats(new))
        tex_reads_either(case, reads, old, model_rows(case, reads))
        case.sync()
        tex_sync(case)
        case.idle()
        tex_reads(case, reads)
        tex_sync(case)
        problems, _ = case.fbc.block_invariant(plan.carved, plan.held)
        assert not problems, problems
        case.ops.append("pool_invariant")
    case.read(d.base, d.pages * 4096, 1024)
    case.rreg(model.REG_POOL_LEAK, expected=0)
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL, 0)
    case.check(only=[(d.sig, d.sig + 64 * 16), (d.hdr + 32 * 4, d.hdr + 32 * 16)])


def tiled_sb(rng, noisy):
    """An RGBA8 SB of flat tiles in colours of their own, with the tiles in noisy filled with noise."""
    tiles = []
    for t in range(16):
        if t in noisy:
            tiles.append(rng.integers(0, 256, 64, dtype=np.uint8).tobytes())
        else:
            tiles.append(rng.integers(0, 256, 4, dtype=np.uint8).tobytes() * 16)
    return b"".join(tiles)


def body_class(data):
    code = model.encode_sb(RGBA8, data)
    assert code.mode == model.MODE_COMPRESSED
    return model.beats_class(code.body_beats)


def give_blocks(case, c, count):
    """Software appends count of its own blocks of class c to the ring at rest, FRAME applies the tail."""
    plan = case.plan
    ring = case.fbc.pool.rings[c]
    mine = sorted(o for k, o in plan.held if k == c)[:count]
    assert len(mine) == count
    tail = case.rreg(model.ring_reg(c, model.RING_TAIL))
    for k, offset in enumerate(mine):
        poke_words(case, ring.base + 4 * ((tail + k) % ring.entries), [offset])
    case.wreg(model.ring_reg(c, model.RING_TAIL), (tail + count) % (2 * ring.entries))
    plan.held -= {(c, o) for o in mine}
    case.frame()


def split_write(case, d, j, fresh, first):
    """A write of SB j whose W beats stop after first beats, while texture reads of the SB close its buffer.
    The rest follows once they have returned, so the write reaches memory as two parts, and the model takes
    them as two writes in W order."""
    sb = d.base + 1024 * j
    reads = [(1, sb, 8, 5, INCR), (2, sb + 192, 2, 5, INCR), (3, sb + 768, 8, 5, INCR)]
    old = model_rows(case, reads)
    beats = sb_beats(fresh)
    name = case.file("hex", [f"{strb:08x} {data[::-1].hex()}" for strb, data in beats])
    case.ops.append(f"aw {j:x} {sb:x} {len(beats) - 1:x} 5 {INCR:x} {name} {first:x}")
    case.held = True
    case.wait(200)
    head = case.fbc.write(sb, fresh[:32 * first])
    tex_reads_either(case, reads, old, model_rows(case, reads))
    tex_sync(case)
    case.w_rest()
    tail = case.fbc.write(sb + 32 * first, fresh[32 * first:])
    case.sync()
    # FRAME closes the buffer of the second part.
    case.frame()
    case.idle()
    return head + tail


def split_read_back(case, d, j):
    sb = d.base + 1024 * j
    case.read(sb, 1024, 1024)
    tex_reads(case, [(4, sb + 256 * w, 8, 5, INCR) for w in range(4)] + [(5, sb, 32, 5, INCR)])
    tex_sync(case)


def tex_pool_split_empty(case, rng):
    # Each SB starts as flat tiles in a class 1 block. Its write puts noise into tiles 0 to 3 and stops after
    # beat 6, inside tile 3, so the first part takes class 4 and the second part class 4 after it or class 2
    # alone. Software gives each step exactly the blocks it needs, so the part that finds none is known.
    d = case.surface(0, RGBA8, 4, compact=1)
    first = 7
    counts = [0] * model.NUM_CLASSES
    counts[1] = 4
    counts[2] = 2
    counts[4] = 6
    plan = carve(case, counts, logs={1: 3, 2: 3, 4: 3}, ring_blocks={2: 0, 4: 0})
    case.frame()
    olds = [tiled_sb(rng, ()) for _ in range(4)]
    fresh = [tiled_sb(rng, range(4)) for _ in range(4)]
    for j in range(4):
        assert body_class(olds[j]) == 1 and body_class(fresh[j]) == 4
        assert body_class(fresh[j][:32 * first] + olds[j][32 * first:]) == 4
        assert body_class(olds[j][:32 * first] + fresh[j][32 * first:]) == 2
    write_pool_frame(case, d, b"".join(olds) + b"".join(solid_sb(RGBA8, 0x30 + j) for j in range(4, 16)),
                     1024, 1024, check=False)
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL, 0)

    steps = [
        ("a class 4 block for the first part only: the second part is lost", 1, {4: 1}, ["merged", "pool_empty"]),
        ("a class 2 block only: the first part is lost, the second commits", 2, {2: 1}, ["pool_empty", "merged"]),
        ("no block of class 2 or above: both parts are lost", 3, {}, ["pool_empty", "pool_empty"]),
        ("three class 4 blocks: both parts commit", 0, {4: 3}, ["merged", "merged"]),
    ]
    for label, j, blocks, outcome in steps:
        case.comment(f"SB {j}, {label}")
        for c, count in blocks.items():
            give_blocks(case, c, count)
        assert split_write(case, d, j, fresh[j], first) == outcome
        case.rreg(model.REG_IRQ_STATUS, IRQ_POOL)
        case.rreg(model.REG_POOL_LOG)
        if "pool_empty" in outcome:
            case.expect_irq(model.IRQ_POOL_EMPTY)
        split_read_back(case, d, j)
        case.rreg(model.REG_POOL_LEAK, expected=0)
        pool_check(case)
    case.read(d.base, d.pages * 4096, 1024)


def read_lost(case, addr, first_j, old, new, sb_bytes, burst=1024):
    """Display read of SBs from header index first_j on, whose beats may keep old rows. The testbench then
    requires POOL_EMPTY and a POOL_LOG entry that names one of the SBs that kept them."""
    assert all(old[k:k + model.BEAT] != new[k:k + model.BEAT] for k in range(0, len(new), model.BEAT))
    old_file = case.file("hex", beat_lines(old))
    new_file = case.file("hex", beat_lines(new))
    case.ops.append(f"read_lost {addr:x} {len(new):x} {burst:x} {sb_bytes:x} {old_file} {new_file} {first_j:x}")


def beat_reads(case, d, olds, news, picks):
    """Single-beat texture reads of (SB, beat), each allowed the old or the new row. A single beat keeps the
    testbench's window order check out, because a lost first part leaves old rows under new ones."""
    reads = [(k % 16, d.base + 1024 * j + 32 * b, 1, 5, INCR) for k, (j, b) in enumerate(picks)]
    old_rows = [[(olds[j][32 * b:32 * b + 32], 0)] for j, b in picks]
    new_rows = [[(news[j][32 * b:32 * b + 32], 0)] for j, b in picks]
    tex_reads_either(case, reads, old_rows, new_rows)


def tex_pool_split_race(case, rng):
    # Four writes at a time over two free blocks, with texture reads of the same SBs that split them at
    # points of their own. Which part finds no block is left to the race, so the model gives the old and the new
    # rows and the testbench matches every lost beat with POOL_EMPTY. The model does not follow these writes, and
    # each round writes SBs that no earlier round wrote.
    rounds = 4
    d = case.surface(0, RGBA8, rounds, compact=1)
    c = 4
    counts = [0] * model.NUM_CLASSES
    counts[c] = 4 * rounds + 2
    carve(case, counts)
    case.frame()
    olds = [class_sb(RGBA8, rng, c) for _ in range(4 * rounds)]
    write_pool_frame(case, d, b"".join(olds), 1024, 1024, check=False)
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL, 0)
    for round_ in range(rounds):
        js = range(4 * round_, 4 * round_ + 4)
        news = {j: class_sb(RGBA8, rng, c) for j in js}
        case.comment(f"round {round_}: SBs {js[0]} to {js[-1]} written beside single-beat texture reads")
        picks = [(j, int(b)) for _ in range(6) for j in js for b in rng.integers(0, 32, 2)]
        for j in js:
            name = case.file("hex", [f"{strb:08x} {data[::-1].hex()}" for strb, data in sb_beats(news[j])])
            case.ops.append(f"aw {j % 16:x} {d.base + 1024 * j:x} 1f 5 {INCR:x} {name} 20")
        beat_reads(case, d, olds, news, picks)
        case.sync()
        tex_sync(case)
        case.frame()
        case.idle()
        lo = d.base + 1024 * js[0]
        read_lost(case, lo, js[0], b"".join(olds[j] for j in js), b"".join(news[j] for j in js), 1024)
        beat_reads(case, d, olds, news, [(j, b) for j in js for b in range(32)])
        tex_sync(case)
    case.rreg(model.REG_POOL_LEAK, expected=0)
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL, 0)


def tex_frame_invalidate(case, rng):
    d, data = surface_frame(case, 0, RGBA8, 4)
    e, other = surface_frame(case, 1, "R8", 1)
    case.frame()
    case.write(d.base, data, 1024)
    case.write(e.base, other, 1024)
    case.idle()
    reads = small_reads(rng, d.base, d.base + len(data), 60) + small_reads(rng, e.base, e.base + len(other), 20, 16)
    case.comment("INVALIDATE with texture reads in flight")
    for mask in (1, 2, 3):
        rows = model_rows(case, reads)
        tex_reads_either(case, reads, rows, rows)
        case.inval(mask)
        tex_sync(case)
    case.comment("FRAME that changes nothing, then a format change of surface 1 under texture reads")
    rows = model_rows(case, reads)
    tex_reads_either(case, reads, rows, rows)
    case.frame()
    tex_sync(case)
    case.program(1, replace(e, fmt=model.fmt_of("RG8").code))
    case.frame_start()
    case.frame_wait()
    tex_sync(case)
    tex_reads(case, reads)
    tex_sync(case)
    case.expect_irq(model.IRQ_RD_HDR_ERR)
    case.comment("the header buffer of surface 0 zero-filled through pass-through, then FRAME")
    beats = [(0xFFFFFFFF, bytes(model.BEAT))] * (d.sb_count * 32 // model.BEAT)
    # The memory model takes these writes for header writes without their bodies.
    case.ops.append("tex_header_check 0")
    case.aw(2, d.hdr, 5, INCR, beats)
    case.sync()
    case.ops.append("tex_header_check 1")
    case.inval(1)
    tex_reads(case, reads)
    tex_sync(case)
    case.expect_irq(case.fbc.irq & model.IRQ_RD_HDR_ERR)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)


def rewrite_known(case, shadow, d, new):
    """Surface 0 written in full from the model that took the cut write, so that the model knows memory again."""
    case.comment("the new image written in full, so that the model knows memory again")
    case.fbc = shadow
    case.fbc.reset()
    case.fbc.program(0, d)
    case.fbc.frame()
    case.write(d.base, new, 1024)
    case.idle()


def tex_reset_mid_traffic(case, rng):
    d, data = written_surface(case, 0, RGBA8, 4)
    ranges = [(d.hdr, d.hdr + HDR_STRIDE), (d.body, d.body + BODY_STRIDE), (d.sig, d.sig + SIG_STRIDE)]
    for k in range(3):
        case.comment(f"reset {k}: texture reads in flight and a write of eight SBs cut at one of its commits")
        tex_backpressure(case, 10 * k, 5)
        reads = small_reads(rng, d.base, d.base + 16 * 1024, 80)
        first = int(rng.integers(0, 9))
        fresh = b"".join(fresh_sb(rng) for _ in range(8))
        shadow = copy.deepcopy(case.fbc)
        shadow.write(d.base + 1024 * first, fresh)
        old_rows = model_rows(case, reads)
        new_rows = [shadow.tex_read(*read[1:]) for read in reads]
        tex_reads_either(case, reads, old_rows, new_rows)
        old = case.fbc.read(d.base, 16 * 1024)[0]
        new = shadow.read(d.base, 16 * 1024)[0]
        case.reset_at_write(ranges, int(rng.integers(1, 20)))
        case.ops.append(f"write {d.base + 1024 * first:x} {len(fresh):x} 400 {case.file('hex', beat_lines(fresh))}")
        case.wait_reset()
        tex_sync(case)
        case.program(0, d)
        case.frame()
        # A texture read of a written SB closes the buffer that holds the first W beats, and that prefix can be
        # committed before the reset cuts the rest.
        touched = {(beat - d.base) // 1024 for read in reads for beat in beat_addrs(*read[1:])}
        split = sorted(touched & set(range(first, first + 8)))
        case.read_either_prefix(d.base, old, new, 1024, split)
        tex_reads_either(case, reads, old_rows, new_rows)
        tex_sync(case)
        rewrite_known(case, shadow, d, new)
        tex_reads(case, reads)
        tex_sync(case)


def tex_first_access(case, rng):
    d, data = written_surface(case, 0, RGBA8, 1)
    case.comment("reset with a texture read and a texture write in its first cycle")
    case.poke(PT_BASE + 0x2000, bytes(model.BEAT))
    case.fbc.reset()
    case.fbc.tex_write()
    case.ops.append(f"tex_first_access {PT_BASE + 0x2000:x}")
    case.expect_irq(model.IRQ_ILLEGAL)
    case.program(0, d)
    case.frame()
    tex_reads(case, small_reads(rng, d.base, d.base + len(data), 30))
    tex_sync(case)


# FIGURES


def random_figure(case, rng, pages, surfaces, name):
    """Random 64-byte lines over surfaces of smooth SBs, none solid, so every window has a body to fetch."""
    bases = []
    for s in range(surfaces):
        d = case.surface(s, RGBA8, pages)
        bases.append(d.base)
    case.frame()
    for base in bases:
        data = b"".join(fresh_sb(rng) for _ in range(pages * 4))
        case.write(base, data, 1024)
    case.idle()
    tex_backpressure(case, 0, 0)
    case.backpressure(0, 0)

    def reads(count):
        out = []
        for axi_id in range(count):
            base = bases[int(rng.integers(0, len(bases)))]
            out.append((axi_id % 16, base + 64 * int(rng.integers(0, pages * 64)), 2, 5, INCR))
        return out

    case.comment("warm-up")
    tex_reads(case, reads(200))
    tex_sync(case)
    case.ops.append(f"tex_measure {name}")
    since = dict(case.fbc.tex.stats)
    measured = reads(3000)
    tex_reads(case, measured)
    tex_sync(case)
    stats = {k: case.fbc.tex.stats[k] - since[k] for k in since}
    case.comment(f"model without cache evictions: {stats['header_fetches'] / len(measured):.2f} header fetches, "
                 f"{stats['body_beats'] / len(measured):.2f} body beats and {stats['hits'] / len(measured):.2f} "
                 "slot hits a read")
    case.ops.append(f"tex_latency {name} {case.file('tex', lat_lines(case, reads(200)))}")


def lat_lines(case, reads):
    lines = []
    for read in reads:
        lines += read_lines(*read, case.fbc.tex_read(*read[1:]))
    return lines


def tex_random_hits(case, rng):
    # 32 SBs, whose headers fit the texture header cache, and 128 windows for its 32 slots
    random_figure(case, rng, 8, 1, "random_hits")


def tex_random_misses(case, rng):
    # 1024 SBs for a cache of 32 headers
    random_figure(case, rng, 64, 4, "random_misses")


def tex_scan(case, rng):
    d, data = written_surface(case, 0, RGBA8, 64)
    tex_backpressure(case, 0, 0)
    case.backpressure(0, 0)
    display_beats = sum(model.encode_sb(RGBA8, data[j * 1024:(j + 1) * 1024]).body_beats for j in range(64 * 4))
    case.comment(f"a display scan fetches {display_beats} body beats, {display_beats / 256:.2f} per SB")
    case.inval(1)
    case.ops.append("tex_measure scan")
    tex_reads(case, [(k % 4, d.base + 1024 * k, 32, 5, INCR) for k in range(len(data) // 1024)])
    tex_sync(case)


def tex_display_scan(case, rng):
    d, data = surface_frame(case, 0, RGBA8, 64)
    e, other = surface_frame(case, 1, RGBA8, 16, source="smptebars")
    case.frame()
    case.write(d.base, data, 1024)
    case.write(e.base, other, 1024)
    case.idle()
    tex_backpressure(case, 0, 0)
    case.backpressure(0, 0)
    case.comment("display scan with the texture port idle")
    case.ops.append("tex_clock_start")
    case.read(d.base, len(data), 2048)
    case.ops.append("tex_clock_stop display_alone 5a")
    case.comment("the same scan beside random texture reads of another surface")
    tex_reads(case, line_reads(rng, e.base, e.base + len(other), 3000))
    case.ops.append("tex_clock_start")
    case.read(d.base, len(data), 2048)
    case.ops.append("tex_clock_stop display_beside_texture 0")
    tex_sync(case)


CASES = {
    "tex_formats": tex_formats,
    "tex_partial_regions": tex_partial_regions,
    "tex_compacted": tex_compacted,
    "tex_window_edges": tex_window_edges,
    "tex_bursts_across": tex_bursts_across,
    "tex_wrap": tex_wrap,
    "tex_slot_hits": tex_slot_hits,
    "tex_stale_after_write": tex_stale_after_write,
    "tex_read_during_write": tex_read_during_write,
    "tex_merge_busy": tex_merge_busy,
    "tex_corrupt_header": tex_corrupt_header,
    "tex_read_error": tex_read_error,
    "tex_writes": tex_writes,
    "tex_pt_both_ports": tex_pt_both_ports,
    "tex_age_floor": tex_age_floor,
    "tex_tx3_two_region": tex_tx3_two_region,
    "tex_tx3_three_region": tex_tx3_three_region,
    "tex_tx3_compacted": tex_tx3_compacted,
    "tex_pool_reuse": tex_pool_reuse,
    "tex_pool_split_empty": tex_pool_split_empty,
    "tex_pool_split_race": tex_pool_split_race,
    "tex_frame_invalidate": tex_frame_invalidate,
    "tex_reset_mid_traffic": tex_reset_mid_traffic,
    "tex_first_access": tex_first_access,
    "tex_random_hits": tex_random_hits,
    "tex_random_misses": tex_random_misses,
    "tex_scan": tex_scan,
    "tex_display_scan": tex_display_scan,
}
