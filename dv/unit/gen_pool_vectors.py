#!/usr/bin/env python3
# POOL.TXT
# One operation a line, numbers in hex, "#" starts a comment. tb_pool plays them in order.
#
#   cfg BASE_PAGE PAGES        pool fields of cfg_i
#   ring C BASE SIZE_LOG       ring fields of cfg_i for class C, BASE a byte address
#   ptr C HEAD TAIL            pointer values of load_i for class C
#   load RING HEAD TAIL POOL   one load_valid_i pulse with these class masks and the pool bit, hold_i high
#                              from two cycles before it through its cycle
#   mem ADDR WORD              ring memory word behind the pool
#   alloc MIN OK CLASS OFFSET  one allocation from class MIN, the response in the ready cycle must match
#   free KIND CLASS OFFSET     one free request, kind 0 old, 1 return, 2 leak
#   idle                       wait until idle_o is high and nothing is in flight
#   expect_ptr C HEAD TAIL     head_o and tail_o of class C
#   expect_word ADDR WORD      ring memory word
#   expect_events ERR LEAK RD WR   since the last expect_events: a POOL_ERR event seen (0 or 1), the leak
#                              total, rd_err_o and wr_err_o seen (0 or 1)
#   rd_error ROW N             SLVERR on the next N refill reads of the 32-byte row ROW
#   wr_error ADDR N            SLVERR on the next N free writes of the entry at ADDR
#   latency R B                refill R and free B latency in cycles
#   hold V                     hold_i
#   hold_after V               hold_i from the cycle after the next load, hold_i unchanged until then
#   no_refill CYCLES           no refill AR handshake for CYCLES cycles
#   reset                      reset of the unit, ring memory stays
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "ref"))
import skf_model as model  # noqa: E402

POOL_PAGE = 0x40000
RING_BASE = 0x8000_0000
RING_STRIDE = 0x1000
FREE_KINDS = {"old": 0, "return": 1, "leak": 2}


class Vectors:
    def __init__(self):
        self.lines = []
        self.fbc = model.Fbc()
        self.leak_mark = 0

    def comment(self, text):
        self.lines.append(f"# {text}")

    def poke(self, addr, word):
        row = addr - addr % model.BEAT
        beat = bytearray(self.fbc.dram.read(row, model.BEAT))
        beat[addr % model.BEAT:addr % model.BEAT + 4] = word.to_bytes(4, "little")
        self.fbc.dram.write(row, bytes(beat), poke=True)
        self.lines.append(f"mem {addr:x} {word:x}")

    def word(self, addr):
        row = self.fbc.dram.read(addr - addr % model.BEAT, model.BEAT)
        return int.from_bytes(row[addr % model.BEAT:addr % model.BEAT + 4], "little")

    def carve(self, counts, pages=16, logs=None, entries=None, first_page=0):
        """counts[c] blocks of class c, each ring filled from entry 0 (or with entries[c] words), all registers
        written. apply() loads them."""
        logs = logs or {}
        entries = entries or {}
        blocks = {}
        page = first_page
        counts = list(counts) + [0] * (model.NUM_CLASSES - len(counts))
        for c, count in enumerate(counts):
            size = model.CLASS_BEATS[c]
            per_page = model.PAGE_UNITS // size
            blocks[c] = [(page + k // per_page) * model.PAGE_UNITS + (k % per_page) * size for k in range(count)]
            page += -(-count // per_page)
        assert page <= pages
        self.fbc.write_reg(model.REG_POOL_BASE, POOL_PAGE)
        self.fbc.write_reg(model.REG_POOL_PAGES, pages)
        for c in range(model.NUM_CLASSES):
            words = entries.get(c, blocks[c])
            log = logs.get(c, max(model.RING_LOG_MIN, (2 * len(words) - 1).bit_length()) if words else 0)
            self.program(c, log, words)
        return blocks

    def program(self, c, log, words, head=0):
        base = RING_BASE + c * RING_STRIDE
        for k, word in enumerate(words):
            self.poke(base + 4 * ((head + k) % (1 << log)), word)
        for field, value in ((model.RING_BASE_LO, base), (model.RING_BASE_HI, 0), (model.RING_SIZE, log),
                             (model.RING_HEAD, head), (model.RING_TAIL, (head + len(words)) % (2 << log))):
            self.fbc.write_reg(model.ring_reg(c, field), value)

    def write(self, c, field, value):
        self.fbc.write_reg(model.ring_reg(c, field), value)

    def apply(self, hold_after=False):
        pool = self.fbc.pool
        written = set(pool.written)
        moved = bool({model.REG_POOL_BASE, model.REG_POOL_PAGES} & written)
        # The load carries the values written, before the prefetch at rest moves a head over bad entries.
        values = [(pool.shadow.get(model.ring_reg(c, model.RING_HEAD), 0),
                   pool.shadow.get(model.ring_reg(c, model.RING_TAIL), 0)) for c in range(model.NUM_CLASSES)]
        self.fbc.frame()
        self.lines.append(f"cfg {pool.base_page:x} {pool.pages:x}")
        ring_mask = head_mask = tail_mask = 0
        for c, ring in enumerate(pool.rings):
            self.lines.append(f"ring {c:x} {ring.base:x} {ring.size_log:x}")
            if any(model.ring_reg(c, f) in written for f in range(5)):
                ring_mask |= 1 << c
            if model.ring_reg(c, model.RING_HEAD) in written:
                head_mask |= 1 << c
            if model.ring_reg(c, model.RING_TAIL) in written:
                tail_mask |= 1 << c
            self.lines.append(f"ptr {c:x} {values[c][0]:x} {values[c][1]:x}")
        self.lines.append(f"load {ring_mask:x} {head_mask:x} {tail_mask:x} {int(moved):x}")

    def alloc(self, min_class, expected=...):
        block = self.fbc.allocate(min_class)
        if expected is not ...:
            assert block == expected, (block, expected)
        ok, c, offset = (1, *block) if block else (0, 0, 0)
        self.lines.append(f"alloc {min_class:x} {ok:x} {c:x} {offset:x}")
        return block

    def free(self, block, kind="old"):
        if kind == "leak":
            self.fbc.pool_leak()
        else:
            self.fbc.pool_free(model.Commit(0, 0, False), block)
        self.lines.append(f"free {FREE_KINDS[kind]:x} {block[0]:x} {block[1]:x}")

    def idle(self, words=True):
        self.fbc.pool_quiet()
        self.lines.append("idle")
        pool = self.fbc.pool
        for c, ring in enumerate(pool.rings):
            self.lines.append(f"expect_ptr {c:x} {ring.head:x} {ring.tail:x}")
            if words and ring.on:
                for pointer, word in model.ring_blocks(self.fbc.dram.read, ring):
                    self.lines.append(f"expect_word {ring.entry_addr(pointer):x} {word:x}")
        irq = self.fbc.irq
        leak = (pool.leak - self.leak_mark) & model.LEAK_MASK
        self.lines.append(f"expect_events {int(bool(irq & model.IRQ_POOL_ERR)):x} {leak:x} "
                          f"{int(bool(irq & model.IRQ_MST_RD_ERR)):x} {int(bool(irq & model.IRQ_MST_WR_ERR)):x}")
        self.fbc.irq = 0
        self.leak_mark = pool.leak

    def rd_error(self, row, count):
        self.fbc.read_errors.append([row, row + model.BEAT, count])
        self.lines.append(f"rd_error {row:x} {count:x}")

    def wr_error(self, addr, count):
        # The model matches a free by its 32-byte row, the testbench by its entry, so only one free of a row
        # may be open while an error waits for it.
        self.fbc.write_errors.append([addr, addr + 4, count])
        self.lines.append(f"wr_error {addr:x} {count:x}")

    def reset(self):
        self.fbc.reset()
        self.leak_mark = 0
        self.lines.append("reset")


def ring_addr(c, index):
    return RING_BASE + c * RING_STRIDE + 4 * index


# SCENARIOS


def allocation_and_fallback(v):
    v.comment("allocation from the smallest class, fallback over an empty and an off class, failure")
    blocks = v.carve([4, 0, 3, 2, 0, 1, 0, 0, 0, 2], logs={1: 3})
    v.apply()
    v.idle()
    for k in range(4):
        v.alloc(0, (0, blocks[0][k]))
    v.alloc(0, (2, blocks[2][0]))
    v.alloc(1, (2, blocks[2][1]))
    v.alloc(4, (5, blocks[5][0]))
    v.alloc(4, (9, blocks[9][0]))
    v.alloc(9, (9, blocks[9][1]))
    v.alloc(9, None)
    v.alloc(6, None)
    v.idle()


def bad_entries(v):
    v.comment("bad entries at the front, in the middle and at the end of a ring")
    pages = 4
    good = [0, 8, 16]
    end = pages * model.PAGE_UNITS
    entries = {3: [end, good[0], model.PAGE_UNITS - 4, good[1], 0xF0000000 | good[2], end + 64, 2 * 128 + 124]}
    v.carve([0, 0, 0, 3, 2], pages=pages, entries=entries)
    v.apply()
    v.idle()
    v.alloc(3, (3, good[0]))
    v.alloc(3, (3, good[1]))
    v.alloc(3, (3, good[2]))
    v.idle()
    v.alloc(3, (4, 128))
    v.idle()


def back_to_back_frees(v):
    v.comment("frees of one class back to back while each B takes longer than the interval, over six laps")
    blocks = v.carve([0, 0, 0, 0, 0, 16], logs={5: 4})
    v.lines.append("latency 8 50")
    v.apply()
    v.idle()
    held = [v.alloc(5) for _ in range(8)]
    for lap in range(6):
        taken = [v.alloc(5) for _ in range(8)]
        for block in held:
            v.free(block)
        v.idle()
        held = taken
    for block in held:
        v.free(block)
    v.idle()
    assert v.fbc.pool.rings[5].count() == len(blocks[5])
    v.lines.append("latency 8 8")


def ring_full_and_leaks(v):
    v.comment("a free into a full ring, FREE_LEAK and a free to a class that is off")
    blocks = v.carve([0, 0, 9], logs={2: 3})
    v.program(2, 3, blocks[2][:8])
    v.apply()
    v.idle()
    v.free((2, blocks[2][8]))
    v.free((2, blocks[2][8]), "leak")
    v.idle()
    v.free((7, 0))
    v.idle()
    taken = v.alloc(2)
    v.free((2, blocks[2][8]))
    v.free(taken)
    v.idle()


def free_errors(v):
    v.comment("free write SLVERR once (retried) and twice (tail held, later frees leak) on the second lap")
    blocks = v.carve([0, 0, 0, 0, 8], logs={4: 3})
    v.apply()
    v.idle()
    taken = [v.alloc(4) for _ in range(8)]
    v.wr_error(ring_addr(4, 0), 1)
    v.free(taken[0])
    v.idle()
    v.wr_error(ring_addr(4, 1), 2)
    v.free(taken[1])
    v.idle()
    for block in taken[2:5]:
        v.free(block)
    v.idle()
    v.comment("software appends the four leaked blocks at the held tail and writes RING_TAIL, frees land again")
    ring = v.fbc.pool.rings[4]
    tail = ring.tail
    for k, block in enumerate(taken[1:5]):
        v.poke(ring.entry_addr(tail + k), block[1])
    v.write(4, model.RING_TAIL, tail + 4)
    v.apply()
    v.idle()
    for block in taken[5:]:
        v.free(block)
    v.idle()
    assert v.fbc.pool.rings[4].count() == len(blocks[4])


def held_with_frees_in_flight(v):
    v.comment("the first of four frees in flight fails twice: the tail stays, all four count a leak")
    blocks = v.carve([0, 0, 0, 0, 0, 0, 0, 8], logs={7: 3})
    v.lines.append("latency 8 50")
    v.apply()
    v.idle()
    taken = [v.alloc(7) for _ in range(8)]
    v.wr_error(ring_addr(7, 0), 2)
    for block in taken[:4]:
        v.free(block)
    v.idle()
    v.comment("software appends the four leaked blocks and writes RING_TAIL")
    ring = v.fbc.pool.rings[7]
    tail = ring.tail
    for k, block in enumerate(taken[:4]):
        v.poke(ring.entry_addr(tail + k), block[1])
    v.write(7, model.RING_TAIL, tail + 4)
    v.apply()
    v.idle()
    for block in taken[4:]:
        v.free(block)
    v.idle()
    v.lines.append("latency 8 8")
    assert ring.count() == len(blocks[7])


def refill_errors(v):
    v.comment("refill SLVERR once (retried) and on every read of a class (allocations fall back)")
    blocks = v.carve([0, 0, 4, 4, 4])
    v.rd_error(RING_BASE + 2 * RING_STRIDE, 1)
    v.apply()
    v.idle()
    v.alloc(2, (2, blocks[2][0]))
    v.rd_error(RING_BASE + 3 * RING_STRIDE, 0x7FFFFFFF)
    v.write(3, model.RING_SIZE, 4)
    v.apply()
    v.idle()
    v.alloc(3, (4, blocks[4][0]))
    v.alloc(3, (4, blocks[4][1]))
    v.idle()


def hold_and_reprogram(v):
    v.comment("a load under hold drops the prefetched entries, no refill until an allocation waits")
    blocks = v.carve([0, 0, 0, 0, 0, 0, 12])
    v.apply()
    v.idle()
    v.alloc(6, (6, blocks[6][0]))
    v.lines.append("hold 1")
    v.write(6, model.RING_HEAD, 4)
    v.apply()
    v.lines.append("no_refill 80")
    v.alloc(6, (6, blocks[6][4]))
    v.lines.append("hold 0")
    v.idle()
    v.comment("RING_TAIL written alone moves the tail and the issue pointer, RING_SIZE alone keeps both")
    v.write(6, model.RING_TAIL, 10)
    v.apply()
    v.idle()
    v.write(6, model.RING_SIZE, 5)
    v.apply()
    v.idle()
    for k in range(5, 10):
        v.alloc(6, (6, blocks[6][k]))
    v.alloc(6, None)
    v.free((6, blocks[6][0]))
    v.idle()


def refill_after_load(v):
    v.comment("a refill held back through a load of another class is wanted in the cycle after the load")
    blocks = v.carve([40, 4])
    v.apply()
    v.idle()
    v.lines.append("hold 1")
    for k in range(12):
        v.alloc(0, (0, blocks[0][k]))
    v.lines.append("hold_after 0")
    v.write(1, model.RING_TAIL, 3)
    v.apply()
    v.idle()
    for k in range(12, 40):
        v.alloc(0, (0, blocks[0][k]))
    v.alloc(1, (1, blocks[1][0]))
    v.alloc(0, (1, blocks[1][1]))
    v.idle()


def refill_at_own_load(v):
    v.comment("a refill held back through a load of its own class waits for the queue the load restarts")
    blocks = v.carve([40])
    v.apply()
    v.idle()
    v.lines.append("hold 1")
    for k in range(12):
        v.alloc(0, (0, blocks[0][k]))
    v.lines.append("hold_after 0")
    v.write(0, model.RING_TAIL, 40)
    v.apply()
    v.idle()
    for k in range(12, 40):
        v.alloc(0, (0, blocks[0][k]))
    v.alloc(0, None)
    v.idle()


def new_pool(v):
    v.comment("POOL_PAGES shrinks: entries past the new end are discarded")
    blocks = v.carve([0, 6], pages=8)
    v.apply()
    v.idle()
    v.fbc.write_reg(model.REG_POOL_PAGES, 0)
    v.apply()
    v.idle()
    v.alloc(1, None)
    v.fbc.write_reg(model.REG_POOL_PAGES, 8)
    v.program(1, 3, blocks[1])
    v.apply()
    v.idle()
    v.alloc(1, (1, blocks[1][0]))
    v.idle()


def slow_refill(v):
    v.comment("allocations wait on slow refills")
    v.lines.append("latency 60 8")
    blocks = v.carve([20])
    v.apply()
    for k in range(20):
        v.alloc(0, (0, blocks[0][k]))
    v.alloc(0, None)
    v.idle()
    v.lines.append("latency 8 8")


def reset_clears(v):
    v.comment("reset: pointers 0, every class off")
    blocks = v.carve([4])
    v.apply()
    v.idle()
    v.alloc(0, (0, blocks[0][0]))
    v.reset()
    v.idle()
    v.alloc(0, None)
    v.idle()


def random_traffic(v, seed=5):
    """Bursts of allocations of random classes, then frees of a random part of the blocks held, back to back.
    Small rings wrap many times, and some allocations fall back or fail."""
    rng = np.random.default_rng(seed)
    v.comment(f"random allocations and frees, seed {seed}")
    counts = [int(n) for n in rng.integers(0, 12, model.NUM_CLASSES)]
    blocks = v.carve(counts, pages=64, logs={c: 4 for c in range(model.NUM_CLASSES)})
    v.lines.append("latency 20 30")
    v.apply()
    v.idle()
    held = []
    for _ in range(40):
        for _ in range(int(rng.integers(1, 10))):
            block = v.alloc(int(rng.integers(0, model.NUM_CLASSES)))
            if block:
                held.append(block)
        rng.shuffle(held)
        count = int(rng.integers(0, len(held) + 1))
        for block in held[:count]:
            v.free(block, "return" if rng.integers(0, 4) == 0 else "old")
        held = held[count:]
        v.idle(words=False)
    v.idle()
    assert sum(len(b) for b in blocks.values()) == sum(r.count() for r in v.fbc.pool.rings) + len(held)


def smallest_ring_laps(v, seed=11):
    """An 8-entry ring holding its 8 blocks, with two blocks rewritten in turn: each rewrite takes a new block and
    frees the old one. The pointers pass the end of the ring many times, and refill and B latencies of 1 to 150
    cycles let refill beats land after allocations have moved the head. A quiet point comes at most every six
    allocations, because the model moves the tail only there and the ring then holds six entries."""
    rng = np.random.default_rng(seed)
    v.comment(f"8-entry ring full of its blocks, two blocks rewritten over many laps, latencies 1 to 150, seed {seed}")
    c = 3
    blocks = v.carve([0] * c + [8], logs={c: model.RING_LOG_MIN})
    v.apply()
    v.idle()
    held = [v.alloc(c, (c, blocks[c][k])) for k in range(2)]
    rewrites = 0
    while rewrites < 240:
        for _ in range(int(rng.integers(1, 7))):
            v.lines.append(f"latency {int(rng.integers(1, 151)):x} {int(rng.integers(1, 151)):x}")
            k = rewrites % 2
            block = v.alloc(c)
            assert block and block[0] == c, block
            v.free(held[k])
            held[k] = block
            rewrites += 1
        v.idle(words=False)
    for block in held:
        v.free(block)
    v.idle()
    assert v.fbc.pool.rings[c].count() == len(blocks[c])
    v.lines.append("latency 8 8")


SCENARIOS = (allocation_and_fallback, bad_entries, back_to_back_frees, ring_full_and_leaks, free_errors,
             held_with_frees_in_flight, refill_errors, hold_and_reprogram, refill_after_load,
             refill_at_own_load, new_pool, slow_refill, reset_clears, random_traffic, smallest_ring_laps)


def main():
    parser = argparse.ArgumentParser(description="Write the stimulus and expected values of tb_pool.")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    lines = []
    for scenario in SCENARIOS:
        v = Vectors()
        v.lines.append("reset")
        scenario(v)
        lines += v.lines
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")
    print(f"{out}: {len(lines)} lines from {len(SCENARIOS)} scenarios")


if __name__ == "__main__":
    main()
