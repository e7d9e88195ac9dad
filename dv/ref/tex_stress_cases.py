from dataclasses import replace

import numpy as np

from gen_case import (
    INCR,
    NV12,
    PT_BASE,
    RGBA8,
    WRAP,
    random_burst,
    sb_beats,
    video_frame,
)
from gen_vectors import smooth_sb
from pool_cases import POOL_BASE_MOVED, carve, class_counts, class_sb, coded_sb, solid_sb, write_pool_frame
from tex_cases import (
    FORMATS,
    craft,
    every_format_surfaces,
    model_rows,
    small_reads,
    surface_frame,
    tex_backpressure,
    tex_count,
    tex_reads,
    tex_reads_either,
    tex_sync,
)

import skf_model as model

WINDOW = 256


# HELPERS


def page_burst(rng, lo, hi, length):
    """An INCR burst of whole beats inside [lo, hi) that stays inside one 4 KB page."""
    length = min(length, (hi - lo) // model.BEAT, 4096 // model.BEAT)
    page = lo + 4096 * int(rng.integers(0, max(1, (hi - lo) // 4096)))
    end = min(hi, page + 4096)
    start = page + model.BEAT * int(rng.integers(0, (end - page) // model.BEAT - length + 1))
    return start, length, 5, INCR


def mixed_reads(rng, lo, hi, count, tile_bytes):
    """small_reads with long bursts over several windows and SBs among them."""
    reads = small_reads(rng, lo, hi, count, tile_bytes)
    for k in range(0, len(reads), 4):
        length = int(rng.choice([9, 17, 33, 64, 100, 128]))
        reads[k] = (reads[k][0], *page_burst(rng, lo, hi, length))
    return reads


def edge_reads(rng, lo, hi):
    """Reads that start below or at every window boundary of [lo, hi) and cross it or end at it."""
    reads = []
    for at in range(lo + WINDOW, hi, WINDOW):
        for start, beats in ((at - 32, 2), (at - 64, 3), (at - 32, 9), (at, 1), (at - 96, 4)):
            if start + 32 * beats <= hi and start >> 12 == (start + 32 * beats - 1) >> 12:
                reads.append((int(rng.integers(0, 16)), start, beats, 5, INCR))
        for start, beats, size in ((at - 2, 2, 1), (at - 8, 4, 2), (at - 16, 2, 3), (at - 24, 4, 4), (at - 5, 1, 5),
                                   (at - 40, 3, 5)):
            if start >> 12 == (start + (beats << size) - 1) >> 12:
                reads.append((int(rng.integers(0, 16)), start, beats, size, INCR))
        # WRAP bursts of 512 bytes whose container holds the boundary
        if (at - WINDOW) % 512 == 0 and at + WINDOW <= hi:
            for beat in (1, 7, 8, 9, 15):
                reads.append((int(rng.integers(0, 16)), at - WINDOW + 32 * beat, 16, 5, WRAP))
    return reads


def tiles_changed(fmt, data, rng, count):
    """data with one byte changed in count of its tiles, each change picked so that the code of its tile grows
    no longer."""
    before = model.encode_sb(fmt, bytes(data)).lens
    out = bytearray(data)
    for t in rng.choice(16, count, replace=False):
        for _ in range(40):
            trial = bytearray(out)
            at = int(t) * fmt.tile_bytes + int(rng.integers(0, fmt.tile_bytes))
            trial[at] ^= 1 << int(rng.integers(0, 3))
            if model.encode_sb(fmt, bytes(trial)).lens[int(t)] <= before[int(t)]:
                out = trial
                break
    return bytes(out)


# EVERY FORMAT ON SIXTEEN IDS


def tex_formats_ids(case, rng):
    tex_backpressure(case, 60, 30)
    surfaces = every_format_surfaces(case)
    for r in range(3):
        case.comment(f"round {r}: reads of every surface on every ID in one batch")
        reads = []
        for d, data, tile_bytes in surfaces:
            reads += mixed_reads(rng, d.base, d.base + len(data), 40, tile_bytes)
        rng.shuffle(reads)
        if r == 1:
            case.inval(0xFF)
        tex_reads(case, reads)
        tex_sync(case)
    case.comment("two IDs per surface, long bursts, all at once")
    reads = []
    for k, (d, data, _) in enumerate(surfaces):
        for axi_id in (k, k + 8):
            reads += [(axi_id, *page_burst(rng, d.base, d.base + len(data), 128)) for _ in range(3)]
    rng.shuffle(reads)
    case.inval(0xFF)
    tex_reads(case, reads)
    tex_sync(case)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)


# WINDOW EDGES OF SBS WITH ELIMINATED TILES


def tex_edges_tile_elim(case, rng):
    tex_backpressure(case, 30, 10)
    for s, name in enumerate(("RGBA16F", "RGB10A2")):
        fmt = model.fmt_of(name)
        d, data = surface_frame(case, s, name, 4, tile_elim=1)
        count = len(data) // fmt.sb_bytes
        case.frame()
        case.write(d.base, data, 1024)
        case.idle()
        case.comment(f"{fmt.name}: every SB rewritten with some of its tiles unchanged, so those are eliminated")
        image = bytearray(data)
        for j in range(count):
            lo = j * fmt.sb_bytes
            fresh = tiles_changed(fmt, image[lo:lo + fmt.sb_bytes], rng, 1 + j % 5)
            image[lo:lo + fmt.sb_bytes] = fresh
        outcomes = case.write(d.base, bytes(image), 1024)
        case.idle()
        assert "partial" in outcomes, outcomes
        case.counters(s, tiles=True)
        case.comment(f"{fmt.name}: two SBs laid out by hand with a delta mask")
        for j, delta in ((1, 0x0F0F), (count - 2, 0x8001)):
            craft(case, s, j, smooth_sb(fmt, rng).tobytes(), base=j % 3, delta=delta)
        case.inval(1 << s)
        reads = edge_reads(rng, d.base, d.base + len(data))
        for k in range(0, len(reads), 150):
            tex_reads(case, reads[k:k + 150])
        tex_sync(case)
        case.comment(f"{fmt.name}: 128 bytes over a window edge rewritten in every other SB, then the edges again")
        for j in range(0, count, 2):
            sb = j * fmt.sb_bytes
            at = sb + WINDOW * int(rng.integers(1, fmt.sb_bytes // WINDOW))
            fresh = rng.integers(0, 256, 128, dtype=np.uint8).tobytes()
            case.write(d.base + at - 64, fresh, 1024)
        case.frame()
        case.idle()
        case.counters(s, tiles=True)
        reads = edge_reads(rng, d.base, d.base + len(data))
        for k in range(0, len(reads), 150):
            tex_reads(case, reads[k:k + 150])
        tex_sync(case)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)


# WRAP BURSTS ACROSS WINDOW EDGES


def tex_wrap_edges(case, rng):
    tex_backpressure(case, 40, 20)
    surfaces = []
    for s, fmt in enumerate(FORMATS):
        d, data = surface_frame(case, s, fmt, 2, tile_elim=s % 2)
        sb_bytes = model.fmt_of(fmt).sb_bytes
        # every third SB solid, so some windows need no body
        image = bytearray(data)
        for j in range(0, len(image) // sb_bytes, 3):
            image[j * sb_bytes:(j + 1) * sb_bytes] = solid_sb(fmt, 0x11 * (j % 15 + 1))
        surfaces.append((d, bytes(image)))
    data, plane, pages = video_frame(NV12, size=64)
    surfaces.append((case.video(6, NV12, pages, plane), data))
    case.frame()
    for d, data in surfaces:
        case.write(d.base, data, 1024)
    case.idle()
    for d, data in surfaces:
        case.comment(f"surface at {d.base:#x}: WRAP bursts of 512 bytes from every beat, over a window edge")
        reads = []
        for container in range(d.base, d.base + len(data), 512):
            for beat in range(16):
                reads.append((int(rng.integers(0, 16)), container + 32 * beat, 16, 5, WRAP))
        # narrow WRAP of 256 bytes from every lane group, and WRAP of 128 bytes at a window end
        for container in range(d.base + WINDOW, d.base + len(data), 1024):
            for beat in range(0, 16, 3):
                reads.append((int(rng.integers(0, 16)), container + 16 * beat + 4, 16, 4, WRAP))
            reads.append((int(rng.integers(0, 16)), container - 128 + 96, 4, 5, WRAP))
            reads.append((int(rng.integers(0, 16)), container - 256 + 200, 8, 5, WRAP))
        rng.shuffle(reads)
        case.inval(0x7F)
        tex_reads(case, reads)
    tex_sync(case)
    case.comment("the same WRAP bursts of one ID back to back")
    d, data = surfaces[5]
    reads = [(9, d.base + 512 + 32 * beat, 16, 5, WRAP) for beat in range(16)]
    reads += [(9, d.base + 1024 + 256 + 32 * beat, 16, 5, WRAP) for beat in range(8, 16)]
    tex_reads(case, reads)
    tex_sync(case)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)


# ONE WINDOW FROM SIXTEEN IDS WHILE IT IS WRITTEN


def window_reads(rng, window):
    reads = []
    for axi_id in range(16):
        kind = axi_id % 6
        if kind == 0:
            reads.append((axi_id, window, 8, 5, INCR))
        elif kind == 1:
            reads.append((axi_id, window + 64 * int(rng.integers(0, 4)), 2, 5, INCR))
        elif kind == 2:
            reads.append((axi_id, window + 32 * int(rng.integers(0, 8)), 1, 5, INCR))
        elif kind == 3:
            reads.append((axi_id, window + 32 * int(rng.integers(0, 8)), 8, 5, WRAP))
        elif kind == 4:
            reads.append((axi_id, window + 8 * int(rng.integers(0, 29)), 4, 3, INCR))
        else:
            # 512 bytes around the window and its neighbour, from a beat inside the window
            reads.append((axi_id, window + 32 * int(rng.integers(1, 8)), 16, 5, WRAP))
    return reads


def tex_window_writes(case, rng):
    tex_backpressure(case, 20, 5)
    surfaces = []
    for s, (fmt, tile_elim, compact) in enumerate(((RGBA8, 0, 0), (RGBA8, 1, 0), ("RGBA16F", 1, 0), ("R8", 0, 0),
                                                   (RGBA8, 0, 1))):
        d, data = surface_frame(case, s, fmt, 1, tile_elim=tile_elim, compact=compact)
        surfaces.append((d, data, model.fmt_of(fmt)))
    # blocks in every class for the compacted surface, whose writes the reads split into pieces
    carve(case, [24] * model.NUM_CLASSES)
    case.frame()
    for d, data, _ in surfaces:
        case.write(d.base, data, 1024)
    case.idle()
    writes = [("whole SB", 0, None, None), ("the window alone", None, 256, None),
              ("another window", "other", 256, None), ("two beats of the window", None, 64, None),
              ("whole SB, W held", 0, None, 3), ("the window, W held", None, 256, 2)]
    for k in range(45):
        d, _, fmt = surfaces[k % len(surfaces)]
        windows = fmt.sb_bytes // WINDOW
        j = int(rng.integers(0, 4096 // fmt.sb_bytes))
        w = int(rng.integers(0, windows))
        sb = d.base + fmt.sb_bytes * j
        window = sb + WINDOW * w
        label, offset, size, first = writes[k % len(writes)]
        if offset is None:
            offset = WINDOW * w + (32 * int(rng.integers(0, 7)) if size == 64 else 0)
        elif offset == "other" and windows > 1:
            offset = WINDOW * ((w + 1 + int(rng.integers(0, windows - 1))) % windows)
        elif offset == "other":
            label, offset = "the whole SB", 0
        size = size or fmt.sb_bytes
        case.comment(f"surface {k % len(surfaces)} SB {j} window {w}: sixteen IDs read it while {label} is "
                     "written")
        if k % 3 == 0:
            case.inval(0x1F)
        reads = window_reads(rng, window) + window_reads(rng, window)
        more = window_reads(rng, window) if first is not None else []
        old = model_rows(case, reads + more)
        if k % 4 == 1:
            image = rng.integers(0, 256, fmt.sb_bytes, dtype=np.uint8).tobytes()
        else:
            image = smooth_sb(fmt, rng).tobytes()
        ahead = len(case.ops)
        case.aw(k % 16, sb + offset, 5, INCR, sb_beats(image[offset:offset + size]), first=first)
        new = model_rows(case, reads + more)
        tex_reads_either(case, reads, old[:len(reads)], new[:len(reads)])
        case.ops.insert(ahead, case.ops.pop())
        if case.held:
            case.comment("more reads of the window while its W beats are held")
            tex_reads_either(case, more, old[len(reads):], new[len(reads):])
            case.wait(int(rng.integers(20, 150)))
            case.w_rest()
        case.sync()
        tex_sync(case)
        case.comment("after the B: the new image on every ID")
        tex_reads(case, window_reads(rng, window))
        tex_sync(case)
    case.frame()
    case.idle()
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)
    for d, data, _ in surfaces:
        case.read(d.base, len(data), 1024)


# FRAME AND INVALIDATE WITH THE POOL NEAR EMPTY


def tex_pool_low_frame(case, rng):
    tex_backpressure(case, 40, 10)
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    counts = [0] * model.NUM_CLASSES
    counts[c] = 7
    carve(case, counts, logs={c: 3})
    case.frame()
    sbs = [class_sb(RGBA8, rng, c) for _ in range(6)] + [solid_sb(RGBA8, 0x50 + j) for j in range(6, 16)]
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024, check=False)

    def reads_of(js, count=40):
        reads = []
        for k in range(count):
            j = js[int(rng.integers(0, len(js)))]
            sb = d.base + 1024 * j
            reads += [(k % 16, *read[1:]) for read in small_reads(rng, sb, sb + 1024, 1)]
        reads += [(axi_id, d.base + 1024 * js[axi_id % len(js)] + WINDOW * (axi_id % 4), 8, 5, INCR)
                  for axi_id in range(16)]
        return reads

    def in_flight(reads):
        rows = model_rows(case, reads)
        tex_reads_either(case, reads, rows, rows)

    def write_beside(axi_id, j, data):
        """A write of SB j with texture reads of the other SBs issued just ahead of it."""
        reads = reads_of([k for k in range(16) if k != j])
        old = model_rows(case, reads)
        ahead = len(case.ops)
        case.aw(axi_id, d.base + 1024 * j, 5, INCR, sb_beats(data))
        tex_reads_either(case, reads, old, model_rows(case, reads))
        case.ops.insert(ahead, case.ops.pop())
        return case.fbc.commits[-1].result

    for mask in (1, 0xFFFF):
        case.comment(f"one block left: INVALIDATE {mask:#x} under texture reads")
        in_flight(reads_of(range(16)))
        case.inval(mask)
        tex_sync(case)
    case.comment("one block left: FRAME with nothing changed under texture reads")
    in_flight(reads_of(range(16)))
    case.frame()
    tex_sync(case)

    # A read of the SB under write closes its buffer, and the prefix commit that follows needs a block of its own,
    # which this pool does not have. So the reads of an SB under write come after its B.
    case.comment("SB 6 takes the last block beside texture reads, then FRAME under reads of SB 6")
    fresh = class_sb(RGBA8, rng, c)
    assert write_beside(3, 6, fresh) == "ok"
    case.sync()
    in_flight(reads_of([5, 6, 7]))
    case.frame()
    tex_sync(case)
    case.idle()

    case.comment("SB 7 finds the pool empty beside texture reads, then INVALIDATE under reads of SB 7")
    assert write_beside(4, 7, class_sb(RGBA8, rng, c)) == "pool_empty"
    case.sync()
    in_flight(reads_of([6, 7, 8]))
    case.inval(1)
    tex_sync(case)
    case.idle()
    case.rreg(model.REG_POOL_LOG, expected=1 << 31 | 7)
    case.expect_irq(model.IRQ_POOL_EMPTY)

    case.comment("SB 0 turns solid and frees its block beside texture reads, FRAME, then SB 7 takes the block")
    assert write_beside(5, 0, solid_sb(RGBA8, 0x77)) == "ok"
    case.sync()
    in_flight(reads_of([0, 1]))
    case.frame()
    tex_sync(case)
    case.idle()
    assert write_beside(6, 7, fresh) == "ok"
    case.sync()
    in_flight(reads_of([0, 7]))
    case.inval(1)
    tex_sync(case)
    case.idle()
    tex_reads(case, reads_of(range(16), 80))
    tex_sync(case)
    case.read(d.base, 16 * 1024, 1024)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)


# COMPACTED SURFACES WHOSE BLOCKS ARE FREED AND REUSED


def sb_reads(rng, d, j):
    sb = d.base + 1024 * j
    reads = [(axi_id, sb + WINDOW * (axi_id % 4), 8, 5, INCR) for axi_id in range(0, 16, 2)]
    reads += [(axi_id, sb + 64 * int(rng.integers(0, 16)), 2, 5, INCR) for axi_id in range(1, 16, 2)]
    reads.append((int(rng.integers(0, 16)), sb, 32, 5, INCR))
    return reads


def split_counts(c, used):
    """Blocks for SBs of class c under texture reads. Each read that meets the write's open buffer closes it, and
    each piece merges the new beats so far over the image before, which can need a larger class. So every class
    from c up to a whole RGBA8 SB gets spare blocks."""
    counts = [0] * model.NUM_CLASSES
    for k in range(c, model.beats_class(32) + 1):
        counts[k] = 12
    counts[c] += used
    return counts


def write_under_reads(case, rng, axi_id, d, j, data, reads):
    """A write of SB j of d with the texture reads issued just ahead of it, either image allowed."""
    old = model_rows(case, reads)
    ahead = len(case.ops)
    case.aw(axi_id, d.base + 1024 * j, 5, INCR, sb_beats(data))
    tex_reads_either(case, reads, old, model_rows(case, reads))
    case.ops.insert(ahead, case.ops.pop())
    return case.fbc.commits[-1].result


def tex_compacted_reuse(case, rng):
    tex_backpressure(case, 50, 10)
    c = 4
    d = case.surface(0, RGBA8, 4, compact=1)
    e = case.surface(1, RGBA8, 4, compact=1)
    carve(case, split_counts(c, 8))
    case.frame()
    images = {0: [class_sb(RGBA8, rng, c) for _ in range(8)] + [solid_sb(RGBA8, 0x60 + j) for j in range(8, 16)],
              1: [solid_sb(RGBA8, 0x20 + j) for j in range(16)]}
    write_pool_frame(case, d, b"".join(images[0]), 1024, 1024, check=False)
    write_pool_frame(case, e, b"".join(images[1]), 1024, 1024, check=False)
    surfaces = {0: d, 1: e}
    holders = [(0, j) for j in range(8)]
    for r in range(10):
        give = holders.pop(int(rng.integers(0, len(holders))))
        take = (1 - give[0], int(rng.integers(0, 16)))
        while take in holders:
            take = (take[0], (take[1] + 1) % 16)
        gd, td = surfaces[give[0]], surfaces[take[0]]
        case.comment(f"round {r}: surface {give[0]} SB {give[1]} turns solid, surface {take[0]} SB {take[1]} takes "
                     "a block")
        case.comment("headers of both SBs cached on the texture port")
        tex_reads(case, sb_reads(rng, gd, give[1]) + sb_reads(rng, td, take[1]))
        tex_sync(case)
        result = write_under_reads(case, rng, r % 16, gd, give[1], solid_sb(RGBA8, 0x80 + r),
                                   sb_reads(rng, gd, give[1]))
        assert result == "ok", result
        case.sync()
        tex_sync(case)
        # The last piece of a write that reads have split can stay open as a partial buffer, which keeps IDLE low
        # until something closes it, so FRAME does.
        case.frame()
        case.idle()
        case.comment("a block is taken while the old holder is read through its cached header")
        fresh = class_sb(RGBA8, rng, c)
        reads = sb_reads(rng, td, take[1]) + sb_reads(rng, gd, give[1])
        result = write_under_reads(case, rng, (r + 3) % 16, td, take[1], fresh, reads)
        assert result == "ok", result
        holders.append(take)
        case.sync()
        tex_sync(case)
        case.frame()
        case.idle()
        tex_reads(case, sb_reads(rng, gd, give[1]) + sb_reads(rng, td, take[1]))
        tex_sync(case)
    case.comment("both surfaces read back on both ports")
    for sd in surfaces.values():
        tex_reads(case, [(k % 16, sd.base + 1024 * k, 32, 5, INCR) for k in range(16)])
        case.read(sd.base, 16 * 1024, 1024)
    tex_sync(case)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)


def tex_compacted_split(case, rng):
    """Writes of compacted SBs with texture reads of them issued just ahead, each SB read back on both ports after
    its B. Every read that meets the write's open buffer closes it, so the write commits in pieces, each with a
    block of its own."""
    tex_backpressure(case, 50, 10)
    c = 4
    d = case.surface(0, RGBA8, 1, compact=1)
    carve(case, split_counts(c, 4))
    case.frame()
    write_pool_frame(case, d, b"".join(class_sb(RGBA8, rng, c) for _ in range(4)), 1024, 1024, check=False)
    for j in range(4):
        case.comment(f"SB {j}: header cached, then a write of new data of the same class under reads of it")
        tex_reads(case, sb_reads(rng, d, j))
        tex_sync(case)
        result = write_under_reads(case, rng, j, d, j, class_sb(RGBA8, rng, c), sb_reads(rng, d, j))
        assert result == "ok", result
        case.sync()
        # FRAME closes the last piece, which can stay open as a partial buffer
        case.frame()
        case.idle()
        case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)
        # The display read comes ahead of tex_sync, so it reports the image in memory before the texture
        # reads under the write are compared.
        case.read(d.base + 1024 * j, 1024, 1024)
        tex_sync(case)
        tex_reads(case, sb_reads(rng, d, j))
        tex_sync(case)


def tex_pool_base_change(case, rng):
    tex_backpressure(case, 30, 10)
    d = case.surface(0, RGBA8, 4, compact=1)
    sbs = [coded_sb(RGBA8, rng) for _ in range(8)]
    carve(case, [10] * model.NUM_CLASSES)
    case.frame()
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024, check=False)
    windows = [(k % 16, d.base + 1024 * j + WINDOW * w, 8, 5, INCR) for k, (j, w) in
               enumerate((j, w) for j in range(8) for w in range(4))]
    lines = [(k % 16, d.base + 1024 * j + 64 * int(rng.integers(0, 16)), 2, 5, INCR) for k, j in
             enumerate(list(range(8)) * 2)]
    case.comment("every window of SBs 0 to 7 in a texture slot and every header cached")
    tex_reads(case, windows)
    tex_sync(case)

    case.comment("POOL_BASE moves under texture reads: the old images read as errors once the FRAME is done")
    reads = windows + lines
    old = model_rows(case, reads)
    carve(case, [10] * model.NUM_CLASSES, base=POOL_BASE_MOVED)
    ahead = len(case.ops)
    case.frame()
    tex_reads_either(case, reads, old, model_rows(case, reads))
    case.ops.insert(ahead, case.ops.pop())
    tex_sync(case)
    case.expect_irq(model.IRQ_RD_HDR_ERR)
    case.comment("after the FRAME no slot or cached header serves the old images")
    rows = tex_reads(case, windows + lines)
    assert all(resp == model.RESP_SLVERR for read in rows for _, resp in read)
    tex_sync(case)
    case.expect_irq(model.IRQ_RD_HDR_ERR)
    case.read(d.base, 8 * 1024, 1024)
    case.expect_irq(model.IRQ_RD_HDR_ERR)

    case.comment("rewrites allocate in the new pool, then the texture port reads the new images")
    case.write(d.base, b"".join(coded_sb(RGBA8, rng) for _ in range(8)), 1024)
    case.idle()
    case.expect_irq(model.IRQ_POOL_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=8)
    tex_reads(case, windows + lines)
    tex_sync(case)
    case.read(d.base, 8 * 1024, 1024)

    case.comment("POOL_PAGES alone written again under texture reads")
    reads = windows + lines
    old = model_rows(case, reads)
    case.wreg(model.REG_POOL_PAGES, case.plan.pages)
    ahead = len(case.ops)
    case.frame()
    tex_reads_either(case, reads, old, model_rows(case, reads))
    case.ops.insert(ahead, case.ops.pop())
    tex_sync(case)
    tex_reads(case, windows + lines)
    tex_sync(case)
    case.read(d.base, 8 * 1024, 1024)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, case.fbc.irq & 0xFF)


# HEADER CACHE MISSES BESIDE WRITES


def tex_miss_writes(case, rng, compact=0):
    """Random reads over 256 SBs, far more than the texture header cache holds, while the slave port writes some of
    them. Each SB is written at most once in a round, so every read sees the image before or after its write."""
    tex_backpressure(case, 30, 5)
    case.backpressure(10, 10)
    surfaces = []
    images = []
    for s, tile_elim in ((0, 0), (1, 1)):
        surfaces.append(case.surface(s, RGBA8, 32, tile_elim=tile_elim, compact=compact))
        images.append(b"".join(smooth_sb(RGBA8, rng).tobytes() for _ in range(128)))
    if compact:
        # room for the frame, the rewrites and the pieces that reads split off them, in every class
        counts = class_counts(*zip(surfaces, images), spare=0)
        carve(case, [n + 48 for n in counts])
    case.frame()
    for d, data in zip(surfaces, images):
        case.write(d.base, data, 1024)
    case.idle()
    sbs = [(d, j) for d in surfaces for j in range(128)]
    for r in range(4):
        case.comment(f"round {r}: four batches of reads, each followed by writes of SBs not yet written")
        order = [sbs[int(k)] for k in rng.permutation(len(sbs))[:24]]
        batches = []
        for _ in range(4):
            reads = []
            for k in range(60):
                d, j = sbs[int(rng.integers(0, len(sbs)))]
                sb = d.base + 1024 * j
                kind = k % 4
                if kind == 3:
                    reads.append((k % 16, *page_burst(rng, d.base, d.base + 128 * 1024,
                                                      int(rng.choice([9, 33, 64, 128])))))
                elif kind == 0:
                    reads.append((k % 16, sb + 64 * int(rng.integers(0, 16)), 2, 5, INCR))
                elif kind == 1:
                    reads.append((k % 16, sb + WINDOW * int(rng.integers(0, 4)), 8, 5, INCR))
                else:
                    reads.append((k % 16, sb + 32 * int(rng.integers(0, 30)), 3, 5, INCR))
            batches.append(reads)
        old = [model_rows(case, reads) for reads in batches]
        plan = []
        for b in range(4):
            plan.append(len(case.ops))
            for d, j in order[6 * b:6 * b + 6]:
                if d.tile_elim and j % 2:
                    offset = WINDOW * int(rng.integers(0, 4))
                    image = smooth_sb(RGBA8, rng).tobytes()[offset:offset + WINDOW]
                else:
                    offset, image = 0, smooth_sb(RGBA8, rng).tobytes()
                case.aw(int(rng.integers(0, 16)), d.base + 1024 * j + offset, 5, INCR, sb_beats(image))
        # each batch goes ahead of its writes, the last first so that the earlier places hold
        for b in reversed(range(4)):
            tex_reads_either(case, batches[b], old[b], model_rows(case, batches[b]))
            case.ops.insert(plan[b], case.ops.pop())
        case.sync()
        tex_sync(case)
        case.frame()
        case.idle()
    if compact:
        case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)
    for d in surfaces:
        case.read(d.base, 128 * 1024, 2048)
    tex_reads(case, [(k % 16, d.base + 4096 * page, 128, 5, INCR) for k, (d, page) in
                     enumerate((d, page) for d in surfaces for page in range(32))])
    tex_sync(case)


def tex_miss_writes_pool(case, rng):
    tex_miss_writes(case, rng, compact=1)


# BUFFERS MOVED BY FRAME


def tex_buffers_move(case, rng):
    """FRAMEs that point a surface at the header, body and signature buffers of another, move its client range and
    move it back, each under texture reads of the surface whose windows sit in slots and whose headers are cached."""
    tex_backpressure(case, 30, 5)
    d, data = surface_frame(case, 0, RGBA8, 2)
    e, other = surface_frame(case, 1, RGBA8, 2, source="smptebars")
    case.frame()
    case.write(d.base, data, 1024)
    case.write(e.base, other, 1024)
    case.idle()
    moved = d.base + 0x10000

    def reads_at(base):
        reads = [(k % 16, base + WINDOW * k, 8, 5, INCR) for k in range(32)]
        return reads + small_reads(rng, base, base + len(data), 40)

    for label, descriptor, base in (("the buffers of surface 1", replace(d, hdr=e.hdr, body=e.body, sig=e.sig),
                                     d.base),
                                    ("a client range 64 KB higher", replace(d, base=moved), moved),
                                    ("its own buffers and range again", d, d.base)):
        case.comment(f"surface 0 cached, then FRAME points it at {label} under texture reads")
        reads = reads_at(case.fbc.active[0].base)
        tex_reads(case, reads)
        tex_sync(case)
        old = model_rows(case, reads)
        case.program(0, descriptor)
        ahead = len(case.ops)
        case.frame()
        tex_reads_either(case, reads, old, model_rows(case, reads))
        case.ops.insert(ahead, case.ops.pop())
        tex_sync(case)
        case.comment("after the FRAME: the image the new descriptor names, on both ports")
        tex_reads(case, reads_at(base) + reads_at(d.base if base != d.base else moved))
        tex_sync(case)
        case.read(base, len(data), 1024)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, case.fbc.irq & 0xFF)


# FETCH LEAD AND AR AGE AT THEIR LIMITS


REG_TEX_FETCH_LEAD = 0x038
REG_TEX_AR_AGE = 0x03C


def tex_lead_age(case, rng):
    """Texture reads beside display reads and writes with TEX_FETCH_LEAD and TEX_AR_AGE at their limits. Both
    registers set timing only, so the model does not hold them and the data must not change."""
    tex_backpressure(case, 20, 5)
    d, data = surface_frame(case, 0, RGBA8, 8)
    e, other = surface_frame(case, 1, "RGBA16F", 4)
    case.frame()
    case.write(d.base, data, 1024)
    case.write(e.base, other, 1024)
    case.idle()
    for lead, age in ((0, 0), (0, 255), (1, 1), (255, 0), (255, 255), (0x40, 0x10)):
        case.comment(f"TEX_FETCH_LEAD {lead}, TEX_AR_AGE {age}")
        case.ops.append(f"wreg {REG_TEX_FETCH_LEAD:x} {lead:x}")
        case.ops.append(f"wreg {REG_TEX_AR_AGE:x} {age:x}")
        case.ops.append(f"rreg {REG_TEX_FETCH_LEAD:x} ff {lead:x}")
        case.ops.append(f"rreg {REG_TEX_AR_AGE:x} ff {age:x}")
        case.inval(3)
        reads = mixed_reads(rng, d.base, d.base + len(data), 60, 64)
        reads += mixed_reads(rng, e.base, e.base + len(other), 30, 128)
        rng.shuffle(reads)
        old = model_rows(case, reads)
        j = int(rng.integers(0, 32))
        ahead = len(case.ops)
        # display reads of the other SBs, whose expected rows are fixed when they are made
        others = [k for k in range(32) if k != j]
        for n in range(24):
            case.ar(n % 16, d.base + 1024 * others[int(rng.integers(0, len(others)))], 32, 5, INCR)
        case.write(d.base + 1024 * j, smooth_sb(RGBA8, rng).tobytes(), 1024)
        # the texture reads go out ahead of the display reads and the write, so SB j may read either way
        tex_reads_either(case, reads, old, model_rows(case, reads))
        case.ops.insert(ahead, case.ops.pop())
        case.sync()
        tex_sync(case)
        tex_reads(case, [(k, d.base + 1024 * j + 64 * k, 2, 5, INCR) for k in range(16)])
        tex_sync(case)
    case.idle()
    case.read(d.base, len(data), 1024)


# PASS-THROUGH AND SURFACE READS ON THE SAME IDS


def tex_pt_surface_ids(case, rng):
    tex_backpressure(case, 50, 20)
    span = 16 * 1024
    for offset in range(0, span, model.BEAT):
        case.poke(PT_BASE + offset, rng.integers(0, 256, model.BEAT, dtype=np.uint8).tobytes())
    d, data = surface_frame(case, 0, RGBA8, 2)
    e, other = surface_frame(case, 1, "R8", 1, tile_elim=1)
    case.frame()
    case.write(d.base, data, 1024)
    case.write(e.base, other, 1024)
    case.idle()
    case.inval(3)
    kinds = ["full", "long", "narrow", "unaligned", "wrap"]
    for r in range(3):
        case.comment(f"round {r}: every ID alternates pass-through and surface reads")
        case.ops.append("tex_count_reset")
        per_id = []
        for axi_id in range(16):
            reads = []
            for k in range(8):
                choice = (k + axi_id + r) % 4
                if choice == 0:
                    burst = random_burst(rng, PT_BASE, PT_BASE + span, kinds[int(rng.integers(0, len(kinds)))])
                    reads.append((axi_id, *burst))
                elif choice == 1:
                    reads += [(axi_id, *read[1:]) for read in small_reads(rng, d.base, d.base + len(data), 1)]
                elif choice == 2:
                    reads.append((axi_id, *page_burst(rng, PT_BASE, PT_BASE + span, int(rng.choice([64, 65, 100])))))
                else:
                    reads += [(axi_id, *read[1:]) for read in small_reads(rng, e.base, e.base + len(other), 1, 16)]
            if axi_id % 5 == 0:
                # the header buffer of surface 0 lies outside every client range
                reads.append((axi_id, d.hdr + 32 * int(rng.integers(0, 8)), 4, 5, INCR))
            per_id.append(reads)
        reads = []
        while any(per_id):
            pick = [k for k in range(16) if per_id[k]]
            k = pick[int(rng.integers(0, len(pick)))]
            reads.append(per_id[k].pop(0))
        tex_reads(case, reads)
        tex_sync(case)
        case.comment("pass-through on master ID 0x31 only, no display ID")
        tex_count(case, 0x00, 0x07, 0)
        tex_count(case, 0x10, 0x10, 0)
        tex_count(case, 0x30, 0x30, 0)
        tex_count(case, 0x31, 0x31)
    case.comment("bursts of 256 beats of every size, pass-through and surface in turn on each ID")
    reads = []
    for k in range(48):
        size = int(rng.integers(0, 6))
        total = min(256, 4096 >> size) << size
        lo = PT_BASE + 4096 * int(rng.integers(0, span // 4096)) if k % 2 == 0 else d.base + 4096 * (k // 2 % 2)
        start = lo + (int(rng.integers(0, 4096 - total + 1)) if total < 4096 else 0)
        reads.append((k % 16, start, total >> size, size, INCR))
    tex_reads(case, reads)
    tex_sync(case)
    case.rreg(model.REG_IRQ_STATUS, 0xFF, 0)


CASES = {
    "tex_formats_ids": tex_formats_ids,
    "tex_edges_tile_elim": tex_edges_tile_elim,
    "tex_wrap_edges": tex_wrap_edges,
    "tex_window_writes": tex_window_writes,
    "tex_pool_low_frame": tex_pool_low_frame,
    "tex_compacted_reuse": tex_compacted_reuse,
    "tex_compacted_split": tex_compacted_split,
    "tex_pool_base_change": tex_pool_base_change,
    "tex_miss_writes": tex_miss_writes,
    "tex_miss_writes_pool": tex_miss_writes_pool,
    "tex_lead_age": tex_lead_age,
    "tex_buffers_move": tex_buffers_move,
    "tex_pt_surface_ids": tex_pt_surface_ids,
}
