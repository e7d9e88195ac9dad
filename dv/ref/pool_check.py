#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import skf_model as model  # noqa: E402


def parse_spec(path):
    spec = {"rings": {}, "surfaces": {}, "blocks": [], "held": [], "lost": [], "expect": {}, "footprint": None}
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
    print(f"pool_check: {len(spec['blocks'])} blocks, {len(missing)} leaked, {len(spec['held'])} held by software, "
          f"{len(problems)} problems")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
