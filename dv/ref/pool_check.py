#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import skf_model as model  # noqa: E402


def parse_spec(path):
    spec = {"rings": {}, "surfaces": {}, "blocks": [], "held": [], "lost": [], "expect": {}, "footprint": None,
            "entries": {}, "names": []}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] in ("script", "reg", "mem"):
            continue
        kind, values = fields[0], fields[1:]
        if kind == "pool":
            spec["pool"] = tuple(int(v, 16) for v in values)
        elif kind == "ring":
            c, base, size_log = (int(v, 16) for v in values)
            spec["rings"][c] = (base, size_log)
        elif kind == "surface":
            s, fmt, pages, hdr, plane, tile_elim = (int(v, 16) for v in values)
            spec["surfaces"][s] = model.Descriptor(fmt, 1, 0, pages, hdr, 0, 0, plane=plane, tile_elim=tile_elim,
                                                   compact=1)
        elif kind in ("block", "held", "lost"):
            spec[kind if kind != "block" else "blocks"].append(tuple(int(v, 16) for v in values))
        elif kind == "entry":
            c, pointer, word, group = (int(v, 16) for v in values)
            spec["entries"].setdefault(c, []).append((pointer, word, group))
        elif kind == "names":
            spec["names"].append(tuple(int(v, 16) for v in values))
        elif kind == "expect":
            spec["expect"][int(values[0], 16)] = int(values[1], 16)
        elif kind == "footprint":
            spec["footprint"] = values[0]
        else:
            raise ValueError(f"unknown line in {path}: {line}")
    return spec


def parse_dump(path):
    registers = {}
    memory = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "reg" and len(fields) == 3:
            registers[int(fields[1], 16)] = int(fields[2], 16)
        elif fields[0] == "mem" and len(fields) == 3 and len(fields[2]) == 2 * model.BEAT:
            memory[int(fields[1], 16)] = bytes.fromhex(fields[2])[::-1]
        else:
            raise ValueError(f"unparsed line in {path}: {line}")
    return registers, memory


def ring_problems(c, ring, expected, word_at):
    """Ring c entry by entry against the model's image, from its head on. A run of entries of one nonzero group
    may hold its words in any order, because the frees that wrote them were in flight together."""
    problems = []
    k = 0
    while k < len(expected):
        group = expected[k][2]
        end = k + 1
        while group and end < len(expected) and expected[end][2] == group:
            end += 1
        run = expected[k:end]
        seen = [word_at(ring.entry_addr(pointer)) for pointer, _, _ in run]
        want = [word for _, word, _ in run]
        if group and sorted(seen) != sorted(want):
            problems.append(f"ring {c} entries {run[0][0]:#x} to {run[-1][0]:#x} hold "
                            f"{[hex(w) for w in seen]}, the model holds {[hex(w) for w in want]} in some order")
        elif not group and seen != want:
            problems.append(f"ring {c} entry {run[0][0]:#x} holds {seen[0]:#x}, the model holds {want[0]:#x}")
        k = end
    return problems


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pool_check.py SPEC DUMP")
    spec = parse_spec(sys.argv[1])
    registers, memory = parse_dump(sys.argv[2])
    problems = []

    def read(addr, size):
        out = bytearray()
        for row in range(addr, addr + size, model.BEAT):
            if row not in memory:
                problems.append(f"the dump lacks the beat at {row:#x}")
                out += bytes(model.BEAT)
            else:
                out += memory[row]
        return bytes(out)

    for offset, value in spec["expect"].items():
        if offset not in registers:
            problems.append(f"the dump lacks register {offset:#x}")
        elif registers[offset] != value:
            problems.append(f"register {offset:#x} reads {registers[offset]:#x}, the model holds {value:#x}")

    pool = model.Pool()
    pool.base_page, pool.pages = spec["pool"]
    for c, (base, size_log) in spec["rings"].items():
        ring = pool.rings[c]
        ring.base, ring.size_log = base, size_log
        for field in (model.RING_HEAD, model.RING_TAIL):
            offset = model.ring_reg(c, field)
            if offset not in registers:
                problems.append(f"the dump lacks register {offset:#x}")
        ring.head = registers.get(model.ring_reg(c, model.RING_HEAD), 0) % ring.modulus
        ring.tail = registers.get(model.ring_reg(c, model.RING_TAIL), 0) % ring.modulus

    def word_at(addr):
        row = read(addr - addr % model.BEAT, model.BEAT)
        return int.from_bytes(row[addr % model.BEAT:addr % model.BEAT + model.RING_ENTRY_BYTES], "little")

    for c, (base, size_log) in spec["rings"].items():
        problems += ring_problems(c, pool.rings[c], spec["entries"].get(c, []), word_at)

    for s, j, c, offset in spec["names"]:
        d = spec["surfaces"][s]
        block = model.named_block(read(d.hdr_addr(j), model.HEADER_BYTES), d, j, pool.view)
        if block != (c, offset):
            problems.append(f"surface {s} SB {j} names block {block}, the case expects ({c}, {offset:#x})")

    found, missing = model.block_invariant(spec["blocks"], read, pool, spec["surfaces"], spec["held"], spec["lost"])
    problems += found
    if spec["footprint"]:
        sizes = model.footprint(read, pool, spec["surfaces"])
        name = spec["footprint"]
        for key, value in sizes.items():
            print(f"MEASURE footprint_{name}_{key} {value}")
        live = sizes["headers"] + sizes["signatures"] + sizes["blocks"]
        print(f"MEASURE footprint_{name}_pct {100.0 * live / sizes['raw']:.2f}")

    for problem in problems:
        print(f"pool_check: {problem}")
    entries = sum(len(e) for e in spec["entries"].values())
    print(f"pool_check: {len(spec['blocks'])} blocks, {len(missing)} leaked, {len(spec['held'])} held by software, "
          f"{entries} ring entries, {len(spec['names'])} named blocks, {len(problems)} problems")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
