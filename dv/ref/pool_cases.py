from pathlib import Path

import numpy as np

from gen_case import (
    HDR_STRIDE,
    NV12,
    P010,
    RGBA8,
    SIG_STRIDE,
    client_bytes,
    frame_in,
    lavfi_frame,
    video_frame,
)
from gen_vectors import beat_lines, smooth_sb

import skf_model as model

R8 = model.BY_NAME["R8"]
RGBA16F = model.BY_NAME["RGBA16F"]

POOL_BASE = 0x00_B000_0000
POOL_BASE_MOVED = 0x00_B800_0000
RING_BASE = 0x00_C000_0000
RING_STRIDE = 0x10_0000
CHECKER = Path(__file__).resolve().parent / "pool_check.py"

IRQ_POOL = model.IRQ_POOL_EMPTY | model.IRQ_POOL_ERR


# SOFTWARE VIEW OF THE POOL


class PoolPlan:
    """What software knows of its pool: the carve, the entries it put in each ring and the blocks in its hands."""

    def __init__(self, base, pages, blocks):
        self.base = base
        self.pages = pages
        self.blocks = blocks  # {class: [offset, ...]} in carve order
        self.held = set()

    @property
    def carved(self):
        return {(c, o) for c, offsets in self.blocks.items() for o in offsets}


def carve_offsets(counts, first_page=0):
    """Offsets of counts[c] blocks of class c, each class on pages of its own, and the pages used."""
    blocks = {}
    page = first_page
    for c, count in enumerate(counts):
        size = model.CLASS_BEATS[c]
        per_page = model.PAGE_UNITS // size
        blocks[c] = [(page + k // per_page) * model.PAGE_UNITS + (k % per_page) * size for k in range(count)]
        page += -(-count // per_page)
    return blocks, page


def ring_log(entries):
    log = model.RING_LOG_MIN
    while (1 << log) < entries:
        log += 1
    return log


def ring_base(c):
    return RING_BASE + c * RING_STRIDE


def poke_words(case, addr, words):
    """Write 4-byte words at addr behind the block, whole beats, keeping the other words of each beat."""
    end = addr + 4 * len(words)
    for row in range(addr - addr % model.BEAT, end, model.BEAT):
        beat = bytearray(case.fbc.dram.read(row, model.BEAT))
        for k in range(8):
            at = row + 4 * k
            if addr <= at < end:
                beat[4 * k:4 * k + 4] = (words[(at - addr) // 4] & 0xFFFFFFFF).to_bytes(4, "little")
        case.poke(row, bytes(beat))


def program_ring(case, c, log, offsets, head=0):
    """Ring c of 2^log entries holding offsets from entry head on, all five registers written."""
    base = ring_base(c)
    ring_entries = 1 << log
    words = [0] * ring_entries
    for k, offset in enumerate(offsets):
        words[(head + k) % ring_entries] = offset
    poke_words(case, base, words)
    case.wreg(model.ring_reg(c, model.RING_BASE_LO), base & 0xFFFFFFFF)
    case.wreg(model.ring_reg(c, model.RING_BASE_HI), base >> 32)
    case.wreg(model.ring_reg(c, model.RING_SIZE), log)
    case.wreg(model.ring_reg(c, model.RING_HEAD), head)
    case.wreg(model.ring_reg(c, model.RING_TAIL), (head + len(offsets)) % (2 * ring_entries))


def carve(case, counts, logs=None, base=POOL_BASE, spare_pages=0, ring_blocks=None):
    """Carve the pool, fill every class ring that has blocks and program the pool registers. FRAME applies them.

    logs gives the ring size of a class (by default room for twice its blocks). ring_blocks limits how many
    blocks of a class go into its ring, the rest staying in software's hands."""
    logs = logs or {}
    ring_blocks = ring_blocks or {}
    blocks, pages = carve_offsets(counts)
    plan = PoolPlan(base, pages + spare_pages, blocks)
    case.comment(f"pool of {plan.pages} pages at {base:#x}, blocks per class {list(counts)}")
    case.wreg(model.REG_POOL_BASE, base >> 12)
    case.wreg(model.REG_POOL_PAGES, plan.pages)
    for c, offsets in blocks.items():
        if not offsets and c not in logs:
            continue
        given = offsets[:ring_blocks.get(c, len(offsets))]
        plan.held |= {(c, o) for o in offsets[len(given):]}
        program_ring(case, c, logs.get(c, ring_log(2 * len(offsets))), given)
    case.region(base, base + 4096 * plan.pages)
    case.plan = plan
    return plan


def sb_classes(d, data):
    """Block class of every compressed SB of a surface image, None for a solid SB."""
    out = []
    for j in range(d.sb_count):
        size = d.sb_format(j).sb_bytes
        offset = d.sb_offset(j)
        code = model.encode_sb(d.sb_format(j), data[offset:offset + size])
        out.append(model.beats_class(code.body_beats) if code.mode == model.MODE_COMPRESSED else None)
    return out


def class_counts(*images, spare=2):
    """Blocks per class for a list of (descriptor, data) images written one after the other, with spare blocks
    in every class that is used."""
    counts = [0] * model.NUM_CLASSES
    for d, data in images:
        for c in sb_classes(d, data):
            if c is not None:
                counts[c] += 1
    return [n + spare if n else 0 for n in counts]


def pool_check(case, footprint=None, names=()):
    """Block invariant, ring images, live pointers and POOL_LEAK of the design against the model at rest. names
    lists (surface, SB, block) that memory must show, so a case can confirm where a block went."""
    fbc = case.fbc
    plan = case.plan
    problems, missing = fbc.block_invariant(plan.carved, plan.held)
    if problems:
        raise AssertionError("model breaks the block invariant: " + "; ".join(problems))
    lines = [f"script {CHECKER}"]
    registers = [model.REG_POOL_LEAK, model.REG_POOL_LOG]
    registers += [model.ring_reg(c, f) for c in range(model.NUM_CLASSES) for f in (model.RING_HEAD, model.RING_TAIL)]
    lines += [f"reg {offset:03x}" for offset in registers]
    pool = fbc.pool
    for c, ring in enumerate(pool.rings):
        if ring.on:
            span = max(model.BEAT, 4 * ring.entries)
            lines.append(f"mem {ring.base:010x} {ring.base + span:010x}")
    surfaces = fbc.compacted()
    for s, d in surfaces.items():
        lines.append(f"mem {d.hdr:010x} {d.hdr + -(-32 * d.sb_count // model.BEAT) * model.BEAT:010x}")
    lines.append(f"pool {pool.base_page:x} {pool.pages:x}")
    lines += [f"ring {c:x} {ring.base:x} {ring.size_log:x}" for c, ring in enumerate(pool.rings) if ring.on]
    for s, d in surfaces.items():
        lines.append(f"surface {s:x} {d.fmt:x} {d.pages:x} {d.hdr:x} {d.plane:x} {d.tile_elim:x}")
    lines += [f"block {c:x} {o:x}" for c, o in sorted(plan.carved)]
    lines += [f"held {c:x} {o:x}" for c, o in sorted(plan.held)]
    lines += [f"lost {c:x} {o:x}" for c, o in missing]
    for c, ring in enumerate(pool.rings):
        if ring.on:
            image = model.ring_image(fbc.dram.read, ring)
            lines += [f"entry {c:x} {pointer:x} {word:x} {group:x}" for pointer, word, group in image]
    for s, j, (c, offset) in names:
        assert model.named_block(fbc.dram.read(surfaces[s].hdr_addr(j), 32), surfaces[s], j, pool.view) == (c, offset)
        lines.append(f"names {s:x} {j:x} {c:x} {offset:x}")
    lines += [f"expect {offset:03x} {fbc.read_reg(offset):x}" for offset in registers]
    if footprint:
        sizes = model.footprint(fbc.dram.read, pool, surfaces)
        lines.append(f"footprint {footprint} " + " ".join(f"{k}={v}" for k, v in sizes.items()))
        print(f"{case.out.name}: footprint " + " ".join(f"{k} {v}" for k, v in sizes.items())
              + f" total {100 * (sizes['headers'] + sizes['signatures'] + sizes['blocks']) / sizes['raw']:.1f}%")
    case.pool_check(lines)
    return missing


def counts_by_range(case, d, pool_bytes=None):
    """Write beats of the last phase into the header, body, signature, pool and ring ranges."""
    plan = case.plan
    out = {
        "hdr": case.count_writes(d.hdr, d.hdr + HDR_STRIDE),
        "body": case.count_writes(d.body, d.body + 0x100_0000, 0),
        "sig": case.count_writes(d.sig, d.sig + SIG_STRIDE),
        "pool": case.count_writes(plan.base, plan.base + 4096 * plan.pages),
        "ring": case.count_writes(RING_BASE, RING_BASE + model.NUM_CLASSES * RING_STRIDE),
    }
    return out


def write_pool_frame(case, d, data, burst=1024, read_burst=2048, check=True):
    case.count_reset()
    case.write(d.base, data, burst)
    case.idle()
    counts = counts_by_range(case, d)
    if check:
        case.check()
    back, resp = case.read(d.base, len(data), read_burst)
    assert back == data and resp == 0
    return counts


def rebuild_rings(case, surfaces=None, logs=None):
    """Software after a reset: every block named by a good compacted header is live, every other carved block
    goes back into its class ring. Programs the pool and rings, FRAME applies them."""
    plan = case.plan
    fbc = case.fbc
    live = set()
    for s, d in (surfaces or {}).items():
        for j in range(d.sb_count):
            block = model.named_block(fbc.dram.read(d.hdr_addr(j), 32), d, j, (plan.base >> 12, plan.pages))
            if block is not None:
                live.add(block)
    plan.held = set()
    case.comment(f"rings rebuilt from the headers, {len(live)} live blocks")
    case.wreg(model.REG_POOL_BASE, plan.base >> 12)
    case.wreg(model.REG_POOL_PAGES, plan.pages)
    for c, offsets in plan.blocks.items():
        if offsets:
            free = [o for o in offsets if (c, o) not in live]
            program_ring(case, c, (logs or {}).get(c, ring_log(2 * len(offsets))), free)


def coded_sb(fmt, rng, beats=None):
    """A smooth SB that codes in compressed mode, of an exact body size when beats is given."""
    for _ in range(2000):
        data = smooth_sb(fmt, rng).tobytes()
        code = model.encode_sb(fmt, data)
        if code.mode == model.MODE_COMPRESSED and (beats is None or code.body_beats == beats):
            return data
    raise AssertionError(f"no smooth {model.fmt_of(fmt).name} SB of {beats} body beats")


def class_sb(fmt, rng, c):
    """A compressed SB whose body falls in class c: noise tiles stored raw among flat tiles of their own colours."""
    fmt = model.fmt_of(fmt)
    choices = list(range(17))
    rng.shuffle(choices)
    for raw_tiles in choices:
        tiles = []
        for t in range(16):
            if t < raw_tiles:
                tiles.append(rng.integers(0, 256, fmt.tile_bytes, dtype=np.uint8).tobytes())
            else:
                pixel = rng.integers(0, 256, fmt.bpp, dtype=np.uint8).tobytes()
                tiles.append(pixel * 16)
        order = rng.permutation(16)
        data = b"".join(tiles[k] for k in order)
        code = model.encode_sb(fmt, data)
        if code.mode == model.MODE_COMPRESSED and model.beats_class(code.body_beats) == c:
            return data
    raise AssertionError(f"no {fmt.name} SB in class {c}")


def solid_sb(fmt, value):
    fmt = model.fmt_of(fmt)
    return bytes([value]) * fmt.sb_bytes


def header(case, d, j):
    return model.parse_header(case.fbc.dram.read(d.hdr_addr(j), 32))


# ROUND TRIPS


def pool_frame(fmt, source="testsrc2", burst=1024, footprint=False):
    def run(case, rng):
        if model.fmt_of(fmt) == RGBA16F:
            rgba = lavfi_frame(source) / 255.0
            exposure = np.geomspace(0.25, 64.0, 256)[None, :, None]
            hdr = np.concatenate([rgba[..., :3] * exposure, np.ones((256, 256, 1))], axis=-1)
            data = client_bytes(hdr.astype(np.float16).view(np.uint8).reshape(256, 256, 8))
        else:
            data = frame_in(fmt, source)
        d = case.surface(0, fmt, len(data) // 4096, compact=1)
        carve(case, class_counts((d, data)))
        case.frame()
        case.measure("write", "pool")
        counts = write_pool_frame(case, d, data, burst)
        classes = sb_classes(d, data)
        assert counts["ring"] == 0 and counts["hdr"] == d.sb_count
        assert counts["pool"] == sum(model.encode_sb(d.sb_format(j), data[d.sb_offset(j):][:d.sb_format(j).sb_bytes])
                                     .body_beats for j in range(d.sb_count) if classes[j] is not None)
        pool_check(case, footprint=f"{source}" if footprint else None)
        case.measure("scan", "pool")
        case.read(d.base, len(data), 2048)
    return run


def pool_video(code):
    def run(case, rng):
        data, plane, pages = video_frame(code, "testsrc2", 256, code == P010)
        d = case.video(0, code, pages, plane, compact=1)
        carve(case, class_counts((d, data)))
        case.frame()
        counts = write_pool_frame(case, d, data, 1024, 1024)
        assert counts["ring"] == 0 and counts["hdr"] == d.sb_count
        for j in (0, d.plane_sbs(0)):
            h = header(case, d, j)
            assert h.compact and h.plane == d.sb_plane(j) and h.body_page == POOL_BASE >> 12
        pool_check(case)
    return run


def pool_second_frame(case, rng):
    data = frame_in(RGBA8)
    d = case.surface(0, RGBA8, len(data) // 4096, compact=1)
    carve(case, class_counts((d, data)))
    case.frame()
    write_pool_frame(case, d, data)
    pool_check(case)

    case.comment("identical second frame: no header, body, signature or free beat")
    case.count_reset()
    assert set(case.write(d.base, data, 512)) == {"eliminated"}
    case.idle()
    counts = counts_by_range(case, d)
    assert not any(counts.values())
    case.counters(0)
    pool_check(case)
    case.read(d.base, len(data), 4096)


def pool_changed_frame(case, rng):
    first = client_bytes(lavfi_frame("testsrc2", index=0))
    second = client_bytes(lavfi_frame("testsrc2", index=1))
    d = case.surface(0, RGBA8, len(first) // 4096, compact=1)
    carve(case, class_counts((d, first), (d, second)))
    case.frame()
    write_pool_frame(case, d, first)
    pool_check(case)

    case.comment("second frame: each rewritten compressed SB frees its old block")
    before = [header(case, d, j) for j in range(d.sb_count)]
    case.count_reset()
    outcomes = case.write(d.base, second, 1024)
    case.idle()
    counts = counts_by_range(case, d)
    frees = sum(1 for j, o in enumerate(outcomes) if o == "written" and before[j].mode == model.MODE_COMPRESSED)
    assert counts["ring"] == frees > 0
    case.check()
    back, _ = case.read(d.base, len(second), 2048)
    assert back == second
    pool_check(case)


def pool_solid_free(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    sbs = [coded_sb(RGBA8, rng) for _ in range(16)]
    data = b"".join(sbs)
    carve(case, class_counts((d, data), (d, data)))
    case.frame()
    write_pool_frame(case, d, data, 1024, 1024)
    pool_check(case)

    case.comment("eight SBs rewritten solid: no allocation, their blocks freed")
    solid = b"".join(solid_sb(RGBA8, 0x40 + k) if k % 2 else sbs[k] for k in range(16))
    heads = [case.fbc.pool.rings[c].head for c in range(model.NUM_CLASSES)]
    case.count_reset()
    case.write(d.base, solid, 1024)
    case.idle()
    counts = counts_by_range(case, d)
    assert counts["pool"] == 0 and counts["ring"] == 8
    assert heads == [case.fbc.pool.rings[c].head for c in range(model.NUM_CLASSES)]
    case.check()
    case.read(d.base, len(solid), 1024)
    pool_check(case)

    case.comment("solid SBs rewritten compressed: allocation, no free")
    case.count_reset()
    case.write(d.base, data, 1024)
    case.idle()
    counts = counts_by_range(case, d)
    assert counts["ring"] == 0 and counts["pool"] > 0
    case.check()
    case.read(d.base, len(data), 1024)
    pool_check(case)


def pool_merges(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    sbs = [coded_sb(RGBA8, rng) for _ in range(16)]
    data = bytearray(b"".join(sbs))
    carve(case, [12] * model.NUM_CLASSES)
    case.frame()
    write_pool_frame(case, d, bytes(data), 1024, 1024)
    pool_check(case)

    case.comment("partial writes merged with compacted images, each closed by FRAME")
    for k in (1, 5, 9, 14):
        offset = k * 1024 + 256 * (k % 4)
        patch = rng.integers(0, 256, 256, dtype=np.uint8).tobytes()
        assert case.write(d.base + offset, patch, 256) == ["merged"]
        data[offset:offset + 256] = patch
        case.frame()
    case.idle()
    case.check()
    back, _ = case.read(d.base, len(data), 1024)
    assert back == bytes(data)
    pool_check(case)

    case.comment("merge into an SB read in between")
    offset = 3 * 1024 + 128
    patch = bytes(range(64))
    case.write(d.base + offset, patch, 64)
    data[offset:offset + 64] = patch
    case.read(d.base + 3 * 1024, 1024, 1024)
    case.idle()
    pool_check(case)


def pool_reuse(case, rng):
    """Three blocks of one class on an eight-entry ring, and no other class on, so a later SB of the frame gets a
    block only when a free has landed first. The checks confirm the freed block by name."""
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    counts = [0] * model.NUM_CLASSES
    counts[c] = 3
    plan = carve(case, counts, logs={c: 3})
    case.frame()
    first, second, third = plan.blocks[c]
    sbs = [class_sb(RGBA8, rng, c) for _ in range(5)]
    data = bytearray(sbs[0] + sbs[1] + b"".join(solid_sb(RGBA8, 0x40 + j) for j in range(2, 16)))
    write_pool_frame(case, d, bytes(data), 1024, 1024)
    pool_check(case, names=[(0, 0, (c, first)), (0, 1, (c, second))])

    case.comment("SB 0 takes the last ring entry and frees its block, which SB 2 takes once that free has landed")
    assert case.write(d.base, sbs[2], 1024) == ["written"]
    case.idle()
    assert case.write(d.base + 2 * 1024, sbs[3], 1024) == ["written"]
    case.idle()
    data[0:1024] = sbs[2]
    data[2 * 1024:3 * 1024] = sbs[3]
    case.check()
    back, _ = case.read(d.base, len(data), 1024)
    assert back == bytes(data)
    pool_check(case, names=[(0, 0, (c, third)), (0, 2, (c, first))])

    case.comment("one write of the surface: SB 0 turns solid and frees its block, SBs 1 to 14 are eliminated, "
                 "and SB 15 takes the freed block")
    data[0:1024] = solid_sb(RGBA8, 0x3C)
    data[15 * 1024:] = sbs[4]
    case.count_reset()
    # The free's B returns while the fourteen eliminated SBs stream in, long before SB 15 allocates. Should it
    # not, SB 15 finds the ring empty and the memory check fails.
    outcomes = case.write(d.base, bytes(data[:1024]), 1024, emit=False)
    case.fbc.pool_retire()
    outcomes += case.write(d.base + 1024, bytes(data[1024:]), 1024, emit=False)
    case.ops.append(f"write {d.base:x} {len(data):x} 400 {case.file('hex', beat_lines(bytes(data)))}")
    assert outcomes == ["written"] + ["eliminated"] * 14 + ["written"]
    case.idle()
    case.count_writes(RING_BASE, RING_BASE + model.NUM_CLASSES * RING_STRIDE, 1)
    case.check()
    back, _ = case.read(d.base, len(data), 1024)
    assert back == bytes(data)
    pool_check(case, names=[(0, 15, (c, third)), (0, 1, (c, second)), (0, 2, (c, first))])
    case.rreg(model.REG_POOL_LEAK, expected=0)
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL, 0)


# POOL LIMITS


def pool_fallback(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    sbs = [class_sb(RGBA8, rng, c) for _ in range(6)]
    counts = [0] * model.NUM_CLASSES
    counts[c], counts[c + 2], counts[9] = 2, 3, 2
    carve(case, counts, logs={c + 1: 3})
    case.frame()

    case.comment(f"six SBs of class {c}: two from their ring, then class {c + 2} (class {c + 1} is empty), then 9")
    case.count_reset()
    case.write(d.base, b"".join(sbs), 1024)
    case.idle()
    taken = [header(case, d, j).block_class for j in range(6)]
    assert taken == [c, c, c + 2, c + 2, c + 2, 9], taken
    case.check()
    case.read(d.base, 6 * 1024, 1024)
    for j in range(6):
        case.read(d.base + j * 1024, 1024, 1024)
    pool_check(case)


def pool_exhaustion(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    sbs = [class_sb(RGBA8, rng, c) for _ in range(4)]
    counts = [0] * model.NUM_CLASSES
    counts[c] = 2
    carve(case, counts)
    case.frame()
    case.comment("SBs 2 and 3 start solid")
    first = sbs[0] + sbs[1] + solid_sb(RGBA8, 0x21) + solid_sb(RGBA8, 0x22)
    write_pool_frame(case, d, first, 1024, 1024)

    case.comment("SBs 2 and 3 find no block: POOL_EMPTY, old images kept")
    case.count_reset()
    outcomes = case.write(d.base + 2 * 1024, sbs[2] + sbs[3], 1024)
    assert outcomes == ["pool_empty", "pool_empty"]
    case.idle()
    counts = counts_by_range(case, d)
    assert not any(counts.values())
    case.rreg(model.REG_POOL_LOG, expected=1 << 31 | 0 << 24 | 2)
    case.expect_irq(model.IRQ_POOL_EMPTY)
    case.rreg(model.REG_POOL_LOG, expected=0)
    back, _ = case.read(d.base, 4 * 1024, 1024)
    assert back == first
    case.counters(0)
    pool_check(case)

    case.comment("SB 0 rewritten solid frees its block, then SB 2 commits")
    case.write(d.base, solid_sb(RGBA8, 0x33), 1024)
    case.idle()
    assert case.write(d.base + 2 * 1024, sbs[2], 1024) == ["written"]
    case.idle()
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL, 0)
    case.check()
    case.read(d.base, 4 * 1024, 1024)
    pool_check(case)


def pool_ring_full(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 3
    sbs = [class_sb(RGBA8, rng, c) for _ in range(3)]
    counts = [0] * model.NUM_CLASSES
    counts[c] = 11
    carve(case, counts, logs={c: 3}, ring_blocks={c: 8})
    case.frame()
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024)

    case.comment("software puts its three blocks into the ring, which is full again")
    plan = case.plan
    ring = case.fbc.pool.rings[c]
    tail = case.rreg(model.ring_reg(c, model.RING_TAIL))
    extra = sorted(plan.held)
    for k, (_, offset) in enumerate(extra):
        poke_words(case, ring.entry_addr(tail + k), [offset])
    case.wreg(model.ring_reg(c, model.RING_TAIL), (tail + len(extra)) % ring.modulus)
    plan.held = set()
    case.frame()
    assert case.fbc.pool.rings[c].count() == 8
    pool_check(case)

    case.comment("SB 0 rewritten solid: its free finds the ring full, is dropped and leaks")
    case.count_reset()
    case.write(d.base, solid_sb(RGBA8, 0x11), 1024)
    case.idle()
    case.count_writes(RING_BASE, RING_BASE + model.NUM_CLASSES * RING_STRIDE, 0)
    case.expect_irq(model.IRQ_POOL_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=1)
    pool_check(case)

    case.comment(f"class {c} turned off: its entries go back to software, a free to it is dropped and leaks")
    ring = case.fbc.pool.rings[c]
    plan.held = {(c, word & model.BLOCK_OFFSET_MASK) for _, word in model.ring_blocks(case.fbc.dram.read, ring)}
    case.wreg(model.ring_reg(c, model.RING_SIZE), 0)
    case.frame()
    case.write(d.base + 1024, solid_sb(RGBA8, 0x12), 1024)
    case.idle()
    case.expect_irq(model.IRQ_POOL_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=2)
    case.read(d.base, 3 * 1024, 1024)
    pool_check(case)


# DESIGN REVIEW FIXES


def pool_cp1_frees(case, rng):
    """Eight SBs of one class on a 16-entry ring: each round allocates eight and frees eight, so the frees of the
    second round write the entries that the first handed out, on the ring's second lap."""
    d = case.surface(0, RGBA8, 2, compact=1)
    c = 5
    rounds = [[class_sb(RGBA8, rng, c) for _ in range(8)] for _ in range(4)]
    counts = [0] * model.NUM_CLASSES
    counts[c] = 16
    carve(case, counts, logs={c: 4})
    case.frame()
    case.dram_latency(0x60)
    for k, sbs in enumerate(rounds):
        case.comment(f"round {k}: eight back-to-back commits of class {c}")
        case.count_reset()
        outcomes = case.write(d.base, b"".join(sbs), 2048)
        assert outcomes == ["written"] * 8
        case.idle()
        counts = counts_by_range(case, d)
        assert counts["ring"] == (8 if k else 0)
        back, _ = case.read(d.base, 8 * 1024, 1024)
        assert back == b"".join(sbs)
        pool_check(case)
    case.dram_latency(0)


def pool_cp2_bad_entries(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    counts = [0] * model.NUM_CLASSES
    counts[c], counts[c + 1] = 3, 4
    plan = carve(case, counts)
    size = model.CLASS_BEATS[c]
    past_end = plan.pages * model.PAGE_UNITS
    across = model.PAGE_UNITS - size // 2
    good = plan.blocks[c]
    entries = [good[0], good[1], past_end, good[2], across, past_end + 0x100]
    case.comment(f"class {c} ring: bad entries in the middle and at the end")
    program_ring(case, c, 3, entries)
    case.frame()
    case.rreg(model.REG_IRQ_STATUS, IRQ_POOL, 0)

    sbs = [class_sb(RGBA8, rng, c) for _ in range(5)]
    case.count_reset()
    case.write(d.base, b"".join(sbs), 1024)
    case.idle()
    taken = [header(case, d, j).block_class for j in range(5)]
    assert taken == [c, c, c, c + 1, c + 1], taken
    case.expect_irq(model.IRQ_POOL_ERR)
    case.rreg(model.ring_reg(c, model.RING_HEAD), expected=6)
    case.check()
    case.read(d.base, 5 * 1024, 1024)
    pool_check(case)


def pool_bad_front(case, rng):
    """Bad entries at the front of a ring are discarded at rest, before any allocation asks for them."""
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    counts = [0] * model.NUM_CLASSES
    counts[c], counts[c + 1] = 2, 2
    plan = carve(case, counts)
    past_end = plan.pages * model.PAGE_UNITS
    case.comment(f"class {c}: two bad entries before its good ones, class {c + 1}: six bad entries only")
    program_ring(case, c, 3, [past_end, model.PAGE_UNITS - 6] + plan.blocks[c])
    program_ring(case, c + 1, 3, [past_end + 16 * k for k in range(6)])
    plan.held = {(c + 1, o) for o in plan.blocks[c + 1]}
    case.frame()
    case.idle()
    case.expect_irq(model.IRQ_POOL_ERR)
    case.rreg(model.ring_reg(c, model.RING_HEAD), expected=2)
    case.rreg(model.ring_reg(c + 1, model.RING_HEAD), expected=6)
    pool_check(case)

    sbs = [class_sb(RGBA8, rng, c) for _ in range(3)]
    outcomes = case.write(d.base, b"".join(sbs), 1024)
    assert outcomes == ["written", "written", "pool_empty"]
    case.idle()
    case.expect_irq(model.IRQ_POOL_EMPTY)
    case.rreg(model.REG_IRQ_STATUS, model.IRQ_POOL_ERR, 0)
    case.read(d.base, 3 * 1024, 1024)
    pool_check(case)


def pool_cp3_free_error(case, rng):
    """A ring of eight entries on its second lap. Frees are written one at a time so that each injected error
    meets the free it is meant for."""
    d = case.surface(0, RGBA8, 1, compact=1)
    c = 3
    counts = [0] * model.NUM_CLASSES
    counts[c], counts[c + 1] = 8, 4
    carve(case, counts, logs={c: 3})
    case.frame()
    ring = case.fbc.pool.rings[c]

    def rewrite(tag):
        for j in range(4):
            sb = class_sb(RGBA8, rng, c)
            case.write(d.base + j * 1024, sb, 1024)
            case.idle()
        case.comment(tag)

    rewrite("first lap: four blocks handed out")
    # The injected range is the entry's whole beat, whatever address the free's AW carries, and only one free is
    # open at a time.
    case.comment("second lap, SLVERR once on the free into entry 0: the retry lands")
    case.inject_write_error(ring.base, ring.base + model.BEAT, 1)
    rewrite("second round done")
    assert ring.tail == 12 and ring.head == 8
    case.rreg(model.REG_IRQ_STATUS, model.IRQ_MST_WR_ERR | model.IRQ_POOL_ERR, 0)
    pool_check(case)

    case.comment("SLVERR twice on the free into entry 4: tail held, that free and the next three leak")
    case.inject_write_error(ring.base, ring.base + model.BEAT, 2)
    rewrite("third round done")
    case.expect_irq(model.IRQ_MST_WR_ERR | model.IRQ_POOL_ERR)
    case.rreg(model.ring_reg(c, model.RING_TAIL), expected=12)
    case.rreg(model.REG_POOL_LEAK, expected=4)

    case.comment("software appends the four leaked blocks at the held tail, FRAME reprograms the ring")
    lost = pool_check(case)
    assert len(lost) == 4
    head = case.rreg(model.ring_reg(c, model.RING_HEAD))
    tail = case.rreg(model.ring_reg(c, model.RING_TAIL))
    assert head == tail == 12
    for k, (_, offset) in enumerate(lost):
        poke_words(case, ring.entry_addr(tail + k), [offset])
    case.wreg(model.ring_reg(c, model.RING_TAIL), (tail + len(lost)) % ring.modulus)
    case.frame()
    rewrite("fourth round, frees land again")
    case.rreg(model.REG_POOL_LEAK, expected=4)
    case.read(d.base, 4 * 1024, 1024)
    pool_check(case)


def pool_cp4_given_up(case, rng):
    a = case.surface(0, RGBA8, 4, compact=1)
    data_a = b"".join(coded_sb(RGBA8, rng) for _ in range(16))
    data_b = b"".join(coded_sb(RGBA8, rng) for _ in range(16))
    b_desc = case.surface(1, RGBA8, 4, compact=1)
    carve(case, class_counts((a, data_a), spare=0), logs={c: 6 for c in range(model.NUM_CLASSES)})
    case.frame()
    write_pool_frame(case, a, data_a, 1024, 1024)
    pool_check(case)

    case.comment("surface 0 given up by FRAME: its blocks are in software's hands")
    held = {(header(case, a, j).block_class, header(case, a, j).block_offset) for j in range(16)}
    case.program(0, model.Descriptor(a.fmt, a.elim, a.base, a.pages, a.hdr, a.body, a.sig, enable=0, compact=1))
    case.frame()
    case.plan.held = set(held)
    pool_check(case)

    case.comment("headers zero-filled, INVALIDATE, blocks returned to their rings")
    for row in range(a.hdr, a.hdr + 32 * 16, model.BEAT):
        case.poke(row, bytes(model.BEAT))
    case.inval(0x3)
    for c in sorted({c for c, _ in held}):
        ring = case.fbc.pool.rings[c]
        tail = case.rreg(model.ring_reg(c, model.RING_TAIL))
        mine = sorted(o for k, o in held if k == c)
        for k, offset in enumerate(mine):
            poke_words(case, ring.entry_addr(tail + k), [offset])
        case.wreg(model.ring_reg(c, model.RING_TAIL), (tail + len(mine)) % ring.modulus)
    case.plan.held = set()
    case.frame()
    pool_check(case)

    case.comment("surface 1 takes the returned blocks")
    case.program(1, b_desc)
    case.frame()
    write_pool_frame(case, b_desc, data_b, 1024, 1024)
    pool_check(case)

    case.comment("surface 0 back with compact over its zero-filled headers")
    case.program(0, a)
    case.frame()
    back, resp = case.read(a.base, len(data_a), 1024)
    assert resp == 0 and back == bytes(len(data_a))
    case.count_reset()
    outcomes = case.write(a.base, data_a[:4 * 1024], 1024)
    case.idle()
    case.count_writes(RING_BASE, RING_BASE + model.NUM_CLASSES * RING_STRIDE, 0)
    assert "pool_empty" in outcomes
    case.expect_irq(model.IRQ_POOL_EMPTY)
    back, _ = case.read(b_desc.base, len(data_b), 1024)
    assert back == data_b
    pool_check(case)


def pool_cp5_tile_elim(case, rng):
    data = frame_in(RGBA8)[:64 * 1024]
    d = case.surface(0, RGBA8, 16, tile_elim=1, compact=1)
    carve(case, class_counts((d, data)))
    case.frame()
    write_pool_frame(case, d, data)
    for j in range(d.sb_count):
        h = header(case, d, j)
        assert h.layout == 0 and h.compact == 1 and h.region == 0
    pool_check(case)

    case.comment("identical second frame: no header, body, signature or free beat")
    case.count_reset()
    assert set(case.write(d.base, data, 1024)) == {"eliminated"}
    case.idle()
    assert not any(counts_by_range(case, d).values())
    case.counters(0, tiles=True)
    case.read(d.base, len(data), 2048)
    pool_check(case)


# ERRORS


def pool_refill_error(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 3
    counts = [0] * model.NUM_CLASSES
    counts[c], counts[c + 1], counts[c + 3] = 4, 6, 4
    carve(case, counts)
    case.comment(f"class {c + 3}: its first refill read fails once and is retried")
    case.inject_read_error(ring_base(c + 3), ring_base(c + 3) + 32, 1)
    case.frame()
    case.idle()
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.REG_IRQ_STATUS, model.IRQ_POOL_ERR, 0)
    case.comment(f"class {c}: every refill read fails, so its allocations fall back to class {c + 1}")
    case.inject_read_error(ring_base(c), ring_base(c) + RING_STRIDE, 0x7FFFFFFF)
    case.wreg(model.ring_reg(c, model.RING_SIZE), case.fbc.pool.rings[c].size_log)
    case.frame()
    case.idle()
    case.expect_irq(model.IRQ_MST_RD_ERR)

    sbs = [class_sb(RGBA8, rng, c) for _ in range(3)] + [class_sb(RGBA8, rng, c + 3) for _ in range(2)]
    case.write(d.base, b"".join(sbs), 1024)
    case.idle()
    taken = [header(case, d, j).block_class for j in range(5)]
    assert taken == [c + 1] * 3 + [c + 3] * 2, taken
    case.expect_irq(model.IRQ_MST_RD_ERR)
    case.rreg(model.ring_reg(c, model.RING_HEAD), expected=0)
    case.check()
    case.read(d.base, 5 * 1024, 1024)
    pool_check(case)


def pool_write_errors(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    old = [coded_sb(RGBA8, rng) for _ in range(8)]
    new = [coded_sb(RGBA8, rng) for _ in range(8)]
    carve(case, [12] * model.NUM_CLASSES)
    case.frame()
    write_pool_frame(case, d, b"".join(old), 1024, 1024)
    plan = case.plan

    case.comment("body write error on SB 0: the new block goes back to its ring")
    case.inject_write_error(plan.base, plan.base + 4096 * plan.pages, 1)
    assert case.write(d.base, new[0], 1024) == ["error"]
    case.idle()
    case.expect_irq(model.IRQ_MST_WR_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=0)
    pool_check(case)

    case.comment("signature write error on SB 1: the new block goes back to its ring")
    case.inject_write_error(d.sig_addr(1), d.sig_addr(2), 1)
    assert case.write(d.base + 1024, new[1], 1024) == ["error"]
    case.idle()
    case.expect_irq(model.IRQ_MST_WR_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=0)
    pool_check(case)

    case.comment("header write error on SB 2, memory keeps the old header: one leak")
    case.inject_write_error(d.hdr_addr(2), d.hdr_addr(3), 1)
    assert case.write(d.base + 2048, new[2], 1024) == ["error"]
    case.idle()
    case.expect_irq(model.IRQ_MST_WR_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=1)
    pool_check(case)

    case.comment("header write error on SB 3, memory stores the header anyway: one leak")
    case.ops.append(f"inject_write_error_stored {d.hdr_addr(3):x} {d.hdr_addr(4):x} 1")
    case.fbc.write_errors.append([d.hdr_addr(3), d.hdr_addr(4), 1, True])
    assert case.write(d.base + 3072, new[3], 1024) == ["error"]
    assert model.parse_header(case.fbc.dram.read(d.hdr_addr(3), 32)).block == model.block_word(*case.fbc.last_commit.block)
    case.idle()
    case.expect_irq(model.IRQ_MST_WR_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=2)
    pool_check(case)

    case.comment("every SB read back, then rewritten one at a time so that each free lands before the next SB")
    case.read(d.base, 8 * 1024, 1024)
    for j in range(8):
        case.write(d.base + j * 1024, new[j], 1024)
        case.idle()
    back, _ = case.read(d.base, 8 * 1024, 1024)
    assert back == b"".join(new)
    pool_check(case)


def pool_old_hdr_fail(case, rng):
    d = case.surface(0, RGBA8, 1, compact=1)
    old = [coded_sb(RGBA8, rng) for _ in range(4)]
    carve(case, [8] * model.NUM_CLASSES)
    case.frame()
    write_pool_frame(case, d, b"".join(old), 1024, 1024)

    case.comment("both reads of SB 1's old header fail: no poisoned header, the old block leaks")
    new = coded_sb(RGBA8, rng)
    case.inject_read_error(d.hdr_addr(1), d.hdr_addr(2), 2)
    case.count_reset()
    assert case.write(d.base + 1024, new, 1024) == ["written"]
    case.idle()
    case.count_writes(d.hdr, d.hdr + HDR_STRIDE, 1)
    case.count_writes(RING_BASE, RING_BASE + model.NUM_CLASSES * RING_STRIDE, 0)
    case.rreg(model.REG_POOL_LOG, expected=1 << 31 | model.CAUSE_OLD << 28 | 1)
    case.expect_irq(model.IRQ_MST_RD_ERR | model.IRQ_POOL_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=1)
    back, _ = case.read(d.base + 1024, 1024, 1024)
    assert back == new
    pool_check(case)


def pool_hdr_faults(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    sbs = [class_sb(RGBA8, rng, 2) for _ in range(8)]
    carve(case, [12] * model.NUM_CLASSES)
    case.frame()
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024)
    plan = case.plan

    base_page = POOL_BASE >> 12
    crafted = {
        0: dict(reserved=0),  # not compacted on a compacted surface, fault 3
        1: dict(block=model.block_word(10, 0)),  # class above 9
        2: dict(block_class=0),  # class smaller than the body
        3: dict(block=model.block_word(2, model.PAGE_UNITS - 4)),  # across 4 KB
        4: dict(block=model.block_word(2, plan.pages * model.PAGE_UNITS)),  # past the pool end
        5: dict(body_page=base_page + 1),  # not the pool base page
        6: dict(half=1),  # region 1
    }
    case.comment("one crafted header per new fault")
    for j, change in crafted.items():
        h = header(case, d, j)
        plan.held.add((h.block_class, h.block_offset))
        if "block_class" in change:
            change = dict(block=model.block_word(change["block_class"], h.block_offset))
        for name, value in change.items():
            setattr(h, name, value)
        raw = model.build_header(h)
        case.poke(d.hdr_addr(j), raw)
    case.inval(0x1)
    for j in range(8):
        raw = case.fbc.dram.read(d.hdr_addr(j), 32)
        faults = case.fbc.faults(0, j, raw)
        assert bool(faults) == (j in crafted), (j, faults)
        _, resp = case.read(d.base + j * 1024, 1024, 1024)
        assert resp == (2 if j in crafted else 0)
    case.expect_irq(model.IRQ_RD_HDR_ERR)
    pool_check(case)

    case.comment("rewrites over the crafted headers: each old block counts as leaked")
    lost = set(plan.held)
    case.write(d.base, b"".join(coded_sb(RGBA8, rng) for _ in range(8)), 1024)
    case.idle()
    plan.held = set()
    case.rreg(model.REG_POOL_LOG, expected=1 << 31 | model.CAUSE_OLD << 28 | 0)
    case.expect_irq(model.IRQ_POOL_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=len(crafted))
    missing = pool_check(case)
    assert set(missing) == lost
    case.read(d.base, 8 * 1024, 1024)


# MODE AND POOL CHANGES


def pool_compact_toggle(case, rng):
    data = frame_in(RGBA8)[:32 * 1024]
    on = case.surface(0, RGBA8, 8, compact=1)
    carve(case, class_counts((on, data), (on, data)))
    case.frame()
    write_pool_frame(case, on, data)
    pool_check(case)

    case.comment("FRAME clears compact: compressed compacted headers fault, solid ones read")
    off = case.surface(0, RGBA8, 8)
    case.frame()
    assert case.fbc.epoch[0] == 2
    held = set()
    for j in range(on.sb_count):
        h = header(case, on, j)
        if h.mode == model.MODE_COMPRESSED:
            held.add((h.block_class, h.block_offset))
    case.plan.held = held
    for j in range(off.sb_count):
        case.read(off.base + j * 1024, 1024, 1024)
    case.expect_irq(model.IRQ_RD_HDR_ERR)
    case.count_reset()
    case.write(off.base, data, 1024)
    case.idle()
    case.count_writes(RING_BASE, RING_BASE + model.NUM_CLASSES * RING_STRIDE, 0)
    case.count_writes(POOL_BASE, POOL_BASE + 4096 * case.plan.pages, 0)
    case.read(off.base, len(data), 2048)

    case.comment("headers zero-filled, INVALIDATE, compact set again")
    for row in range(on.hdr, on.hdr + 32 * on.sb_count, model.BEAT):
        case.poke(row, bytes(model.BEAT))
    case.inval(0x1)
    case.program(0, on)
    case.frame()
    write_pool_frame(case, on, frame_in(RGBA8, "smptebars")[:32 * 1024])
    pool_check(case)


def pool_ring_grow(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 4
    counts = [0] * model.NUM_CLASSES
    counts[c] = 12
    carve(case, counts, logs={c: 3}, ring_blocks={c: 4})
    case.frame()
    sbs = [class_sb(RGBA8, rng, c) for _ in range(10)]
    write_pool_frame(case, d, b"".join(sbs[:4]), 1024, 1024)
    case.rreg(model.ring_reg(c, model.RING_HEAD), expected=4)
    pool_check(case)

    case.comment("ring grown to 16 entries and filled with software's eight blocks")
    plan = case.plan
    ring = case.fbc.pool.rings[c]
    tail = case.rreg(model.ring_reg(c, model.RING_TAIL))
    mine = sorted(o for _, o in plan.held)
    case.wreg(model.ring_reg(c, model.RING_SIZE), 4)
    for k, offset in enumerate(mine):
        poke_words(case, ring.base + 4 * ((tail + k) % 16), [offset])
    case.wreg(model.ring_reg(c, model.RING_TAIL), tail + len(mine))
    plan.held = set()
    case.frame()
    assert case.fbc.pool.rings[c].count() == 8
    pool_check(case)

    case.comment("six more SBs take the new entries")
    case.count_reset()
    case.write(d.base + 4 * 1024, b"".join(sbs[4:]), 1024)
    case.idle()
    assert all(header(case, d, j).block_class == c for j in range(10))
    case.check()
    case.read(d.base, 10 * 1024, 1024)
    pool_check(case)


def pool_base_change(case, rng):
    d = case.surface(0, RGBA8, 4, compact=1)
    sbs = [coded_sb(RGBA8, rng) for _ in range(8)]
    carve(case, [10] * model.NUM_CLASSES)
    case.frame()
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024)
    epoch = case.fbc.epoch[0]
    pool_check(case)

    case.comment("POOL_BASE moves: the old images read as errors (fault 8), the epoch steps")
    carve(case, [10] * model.NUM_CLASSES, base=POOL_BASE_MOVED)
    case.frame()
    assert case.fbc.epoch[0] == (epoch + 1) & 0xFF
    for j in range(8):
        _, resp = case.read(d.base + j * 1024, 1024, 1024)
        assert resp == 2
    case.expect_irq(model.IRQ_RD_HDR_ERR)
    pool_check(case)

    case.comment("rewrites allocate in the new pool, each faulty old header counts one leak")
    fresh = [coded_sb(RGBA8, rng) for _ in range(8)]
    case.count_reset()
    case.write(d.base, b"".join(fresh), 1024)
    case.idle()
    case.count_writes(POOL_BASE, POOL_BASE + 0x100_0000, 0)
    case.expect_irq(model.IRQ_POOL_ERR)
    case.rreg(model.REG_POOL_LEAK, expected=8)
    back, _ = case.read(d.base, 8 * 1024, 1024)
    assert back == b"".join(fresh)
    pool_check(case)


# RESETS


def pool_reset_cuts(case, rng):
    d = case.surface(0, RGBA8, 2, compact=1)
    sbs = [class_sb(RGBA8, rng, 3) for _ in range(8)]
    counts = [0] * model.NUM_CLASSES
    counts[3], counts[4] = 24, 4
    carve(case, counts)
    case.frame()
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024)
    pool_check(case)
    plan = case.plan
    ranges = [(plan.base, plan.base + 4096 * plan.pages), (d.hdr, d.hdr + HDR_STRIDE), (d.sig, d.sig + SIG_STRIDE),
              (RING_BASE, RING_BASE + model.NUM_CLASSES * RING_STRIDE)]

    # body, signatures, header, free: a reset before the first, between each two, and after the header's B
    cuts = [(0, False), (1, False), (2, False), (3, False), (1, True), (2, True)]
    for k, (writes, solid) in enumerate(cuts):
        j = k % 8
        old = case.fbc.load_sb(0, j)
        new = solid_sb(RGBA8, 0x30 + k) if solid else class_sb(RGBA8, rng, 3)
        case.comment(f"SB {j}: reset after {writes} writes of its {'solid' if solid else 'compressed'} commit")
        case.fbc.cut_after = writes
        case.reset_at_write(ranges, writes)
        assert case.write(d.base + j * 1024, new, 1024) == ["cut"]
        case.wait_reset()
        case.program(0, d)
        rebuild_rings(case, {0: d})
        case.frame()
        back, resp = case.read(d.base + j * 1024, 1024, 1024)
        landed = (writes >= 3) or (solid and writes >= 2)
        assert resp == 0 and back == (new if landed else old)
        pool_check(case)

    case.comment("more traffic after the rebuilds")
    fresh = [class_sb(RGBA8, rng, 3) for _ in range(8)]
    case.write(d.base, b"".join(fresh), 1024)
    case.idle()
    back, _ = case.read(d.base, 8 * 1024, 1024)
    assert back == b"".join(fresh)
    pool_check(case)


def pool_reset_mid_traffic(case, rng):
    first = client_bytes(lavfi_frame("testsrc2", index=0))[:64 * 1024]
    second = client_bytes(lavfi_frame("testsrc2", index=3))[:64 * 1024]
    d = case.surface(0, RGBA8, 16, compact=1)
    counts = class_counts((d, first), (d, second))
    carve(case, counts)
    case.frame()
    write_pool_frame(case, d, first)
    plan = case.plan

    case.comment("reset at the 40th write of the second frame")
    ranges = [(plan.base, plan.base + 4096 * plan.pages), (d.hdr, d.hdr + HDR_STRIDE), (d.sig, d.sig + SIG_STRIDE),
              (RING_BASE, RING_BASE + model.NUM_CLASSES * RING_STRIDE)]
    case.reset_at_write(ranges, 40)
    case.ops.append(f"write {d.base:x} {len(second):x} 400 {case.file('hex', beat_lines(second))}")
    case.wait_reset()

    case.comment("every SB reads old or new under the same pool")
    case.program(0, d)
    case.wreg(model.REG_POOL_BASE, plan.base >> 12)
    case.wreg(model.REG_POOL_PAGES, plan.pages)
    case.frame()
    case.read_either(d.base, first, second, 1024)

    case.comment("headers zero-filled and the pool carved afresh")
    for row in range(d.hdr, d.hdr + 32 * d.sb_count, model.BEAT):
        case.poke(row, bytes(model.BEAT))
    carve(case, counts)
    case.frame()
    case.comment("no image compare: the cut frame left bodies and signatures that the model did not write")
    write_pool_frame(case, d, second, check=False)
    pool_check(case)


def pool_first_access(case, rng):
    case.first_access()
    case.reset()
    data = frame_in(RGBA8, "smptebars")[:16 * 1024]
    d = case.surface(0, RGBA8, 4, compact=1)
    carve(case, class_counts((d, data)))
    case.frame()
    write_pool_frame(case, d, data, 1024, 1024)
    pool_check(case)


def pool_registers(case, rng):
    fbc = case.fbc
    case.comment("reset values")
    for offset in (model.REG_POOL_BASE, model.REG_POOL_PAGES, model.REG_POOL_LEAK, model.REG_POOL_LOG):
        case.rreg(offset, expected=0)
    for c in range(model.NUM_CLASSES):
        for f in range(5):
            case.rreg(model.ring_reg(c, f), expected=0)
        for offset in (0x614, 0x618, 0x61C):
            case.apb_err(offset + 0x20 * c)

    case.comment("shadow reads return what was written, head and tail read live")
    case.wreg(model.REG_POOL_BASE, 0xFFFFFFFF)
    case.wreg(model.REG_POOL_PAGES, 0xFFFFFFFF)
    case.rreg(model.REG_POOL_BASE, expected=0x0FFFFFFF)
    case.rreg(model.REG_POOL_PAGES, expected=0x3FFFFF)
    for c in range(model.NUM_CLASSES):
        case.wreg(model.ring_reg(c, model.RING_BASE_LO), 0xFFFFFFFF)
        case.wreg(model.ring_reg(c, model.RING_BASE_HI), 0xFFFFFFFF)
        case.wreg(model.ring_reg(c, model.RING_SIZE), 0xFFFFFFFF)
        case.wreg(model.ring_reg(c, model.RING_HEAD), 0x5)
        case.wreg(model.ring_reg(c, model.RING_TAIL), 0x7)
        case.rreg(model.ring_reg(c, model.RING_BASE_LO), expected=0xFFFFFFE0)
        case.rreg(model.ring_reg(c, model.RING_BASE_HI), expected=0xFF)
        case.rreg(model.ring_reg(c, model.RING_SIZE), expected=0x1F)
        case.rreg(model.ring_reg(c, model.RING_HEAD), expected=0)
        case.rreg(model.ring_reg(c, model.RING_TAIL), expected=0)
    case.wreg(model.REG_POOL_LEAK, 0x1234)
    case.wreg(model.REG_POOL_LOG, 0x1234)
    case.rreg(model.REG_POOL_LEAK, expected=0)
    case.rreg(model.REG_POOL_LOG, expected=0)

    case.comment("a real pool, then FRAME applies only what was written since the last FRAME")
    d = case.surface(0, RGBA8, 4, compact=1)
    c = 3
    sbs = [class_sb(RGBA8, rng, c) for _ in range(4)]
    counts = [0] * model.NUM_CLASSES
    counts[c] = 8
    carve(case, counts, logs={c: 4})
    for other in range(model.NUM_CLASSES):
        if other != c:
            case.wreg(model.ring_reg(other, model.RING_SIZE), 0)
    case.frame()
    case.rreg(model.ring_reg(c, model.RING_HEAD), expected=0)
    case.rreg(model.ring_reg(c, model.RING_TAIL), expected=8)
    write_pool_frame(case, d, b"".join(sbs[:2]), 1024, 1024)
    case.rreg(model.ring_reg(c, model.RING_HEAD), expected=2)
    case.rreg(model.ring_reg(c, model.RING_TAIL), expected=8)

    case.comment("RING_SIZE rewritten alone keeps the live pointers, RING_HEAD reads live, not the shadow")
    case.wreg(model.ring_reg(c, model.RING_SIZE), 4)
    case.frame()
    case.rreg(model.ring_reg(c, model.RING_HEAD), expected=2)
    case.rreg(model.ring_reg(c, model.RING_TAIL), expected=8)
    case.comment("a FRAME with nothing written changes no pointer")
    case.frame()
    write_pool_frame(case, d, b"".join(sbs), 1024, 1024)
    case.rreg(model.ring_reg(c, model.RING_HEAD), expected=4)
    assert fbc.epoch[0] == 1
    case.rreg(0x118, 0xFF, 1)
    pool_check(case)


def pool_reprogram_refill(case, rng):
    """A class is carved and at once reprogrammed by a second FRAME while its first refill is still in flight
    under the drain, so the refill is wanted again in the cycle of the second load."""
    c = 5
    counts = [0] * model.NUM_CLASSES
    counts[c] = 40
    case.dram_latency(0xA0)
    plan = carve(case, counts, logs={c: 6})
    case.frame()
    program_ring(case, c, 6, sorted(plan.blocks[c])[::-1], head=24)
    d = case.surface(0, RGBA8, 2, compact=1)
    case.frame()
    sbs = [class_sb(RGBA8, rng, c) for _ in range(4)]
    case.count_reset()
    case.write(d.base, b"".join(sbs), 1024)
    case.idle()
    case.check()
    case.read(d.base, 4 * 1024, 1024)
    pool_check(case)


CASES = {
    "pool_frame_r8": pool_frame(R8, burst=256),
    "pool_frame_rg8": pool_frame("RG8", burst=512),
    "pool_frame_rgb565": pool_frame("RGB565", burst=512),
    "pool_frame_rgb10a2": pool_frame("RGB10A2"),
    "pool_frame_rgba16f": pool_frame(RGBA16F, burst=2048),
    "pool_rgba8_testsrc2": pool_frame(RGBA8, "testsrc2", footprint=True),
    "pool_rgba8_smptebars": pool_frame(RGBA8, "smptebars", footprint=True),
    "pool_nv12": pool_video(NV12),
    "pool_p010": pool_video(P010),
    "pool_second_frame": pool_second_frame,
    "pool_changed_frame": pool_changed_frame,
    "pool_solid_free": pool_solid_free,
    "pool_merges": pool_merges,
    "pool_reuse": pool_reuse,
    "pool_fallback": pool_fallback,
    "pool_exhaustion": pool_exhaustion,
    "pool_ring_full": pool_ring_full,
    "pool_cp1_frees": pool_cp1_frees,
    "pool_cp2_bad_entries": pool_cp2_bad_entries,
    "pool_bad_front": pool_bad_front,
    "pool_cp3_free_error": pool_cp3_free_error,
    "pool_cp4_given_up": pool_cp4_given_up,
    "pool_cp5_tile_elim": pool_cp5_tile_elim,
    "pool_refill_error": pool_refill_error,
    "pool_write_errors": pool_write_errors,
    "pool_old_hdr_fail": pool_old_hdr_fail,
    "pool_hdr_faults": pool_hdr_faults,
    "pool_compact_toggle": pool_compact_toggle,
    "pool_ring_grow": pool_ring_grow,
    "pool_base_change": pool_base_change,
    "pool_reset_cuts": pool_reset_cuts,
    "pool_reset_mid_traffic": pool_reset_mid_traffic,
    "pool_first_access": pool_first_access,
    "pool_registers": pool_registers,
    "pool_reprogram_refill": pool_reprogram_refill,
}
