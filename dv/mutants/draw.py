#!/usr/bin/env python3

import argparse
import csv
import io
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.csv"
TESTS = ROOT / "dv/tests.txt"
NOTE = ("# Deliberate test bugs. Each row is planted by dv/mutants/run.py in a copy of rtl/, "
        "never in the product.")
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "status"]
EXCLUDED = {"skf_pkg.sv", "skf_top.sv"}
TOP_TEST = "top_frame_rgba8_testsrc2"

# UNIT TESTS
UNIT_TESTS = {
    "skf_enc_xform": "unit_enc",
    "skf_enc_pack": "unit_enc",
    "skf_enc_pack_width": "unit_enc",
    "skf_sig": "unit_enc",
    "skf_sig_cache": "unit_commit",
    "skf_sig_decide": "unit_sig_decide",
    "skf_wr_engine": "unit_commit",
    "skf_wr_engine_bus": "unit_commit",
    "skf_wr_engine_pool": "unit_commit",
    "skf_wr_engine_issue": "unit_commit",
    "skf_rd_front": "unit_rd_front",
    "skf_rd_buf": "unit_rd_buf",
    "skf_rd_buf_slot": "unit_rd_buf",
    "skf_rd_slot_ctrl": "unit_rd_buf",
    "skf_rd_buf_pt": "unit_rd_buf",
    "skf_rd_return": "unit_rd_buf",
    "skf_tex_buf": "top_tex_smoke",
    "skf_tex_wr_sink": "top_tex_smoke",
    "skf_mst_arb": "unit_mst_arb",
    "skf_rr_arb": "unit_rr_arb",
    "skf_regs": "unit_regs",
    "skf_pool": "unit_pool",
    "skf_pool_free": "unit_pool",
}
UNIT_PREFIXES = [("skf_hdr_cache", "unit_hdr_cache"), ("skf_dec", "unit_dec"), ("skf_wr_front", "unit_wr_front"),
                 ("skf_ab_", "unit_wr_front")]


def unit_test(path):
    stem = pathlib.Path(path).stem
    if stem in UNIT_TESTS:
        return UNIT_TESTS[stem]
    for prefix, test in UNIT_PREFIXES:
        if stem.startswith(prefix):
            return test
    return TOP_TEST


# OPERATORS
def depth_at(code, position):
    depth = 0
    for char in code[:position]:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
    return depth


def replace_first(pattern, replacement, keep=lambda code, match: True):
    def operator(code):
        for match in re.finditer(pattern, code):
            if keep(code, match):
                return code[:match.start()] + match.expand(replacement) + code[match.end():]
        return None
    return operator


def is_comparison(code, match):
    # The first "<=" outside brackets is the non-blocking assignment.
    first_top = next((m.start() for m in re.finditer(r"(?<![<>=!])<=(?!=)", code)
                      if depth_at(code, m.start()) == 0), None)
    return match.start() != first_top


def on_right(code, match):
    # Move an index on the right only: moved on the left of a generate-loop assign, it overlaps
    # the neighbouring lane and the copy fails to build.
    assigned = ASSIGNED.match(code)
    if not assigned or "+:" not in code[assigned.end():]:
        return True
    return match.start() >= assigned.end()


def swap_ternary(code):
    question = code.find("?")
    if question < 0:
        return None
    depth = nested = 0
    colon = end = None
    for position in range(question + 1, len(code)):
        char = code[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                end = position
                break
            depth -= 1
        elif depth == 0 and char == "?":
            nested += 1
        elif depth == 0 and char == ":" and colon is None:
            if nested:
                nested -= 1
            else:
                colon = position
        elif depth == 0 and char in ";," and colon is not None:
            end = position
            break
    if colon is None:
        return None
    end = len(code) if end is None else end
    true_arm = code[question + 1:colon].strip()
    false_arm = code[colon + 1:end].strip()
    if not true_arm or not false_arm or true_arm == false_arm:
        return None
    if "?" in true_arm + false_arm:
        true_arm, false_arm = f"({true_arm})", f"({false_arm})"
    gap = "" if code[end:end + 1] in ";,)]}" else " "
    return f"{code[:question + 1]} {false_arm} : {true_arm}{gap}{code[end:]}"


# The first operator that changes a line is the one applied to it.
OPERATORS = [
    replace_first(r"(?<![=!<>])==(?!=)", "!="),
    replace_first(r"!=(?!=)", "=="),
    replace_first(r"&&", "||"),
    replace_first(r"\|\|", "&&"),
    replace_first(r"(?<![<])<(?![<=])", "<="),
    replace_first(r"(?<![<>=!])<=(?!=)", "<", is_comparison),
    replace_first(r"(?<![>])>=", ">"),
    replace_first(r"\+(\s*)1'b1", r"-\g<1>1'b1"),
    replace_first(r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    replace_first(r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    replace_first(r"(?:!(?!=)|~(?![&|^]))\s*", ""),
    replace_first(r"(?<![~])\^(?!~)", "|"),
    replace_first(r"\s*\+:", " + 1 +:", on_right),
    swap_ternary,
]


def mutate(code):
    for operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            return new
    return None


# CANDIDATE LINES
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|byte|localparam|parameter|typedef|genvar|input|output|inout"
    r"|import|export|module|endmodule|function|endfunction|task|endtask|package|endpackage"
    r"|struct|enum|union|interface|endinterface)\b|^(\w+::)?\w+_[te]\b")
BLOCK_ONLY = re.compile(r"^((end|begin|else|endcase|generate|endgenerate)\b\s*(:\s*\w+)?\s*)+;?$")
# Reset branches are left out because every test kills them, and lint sinks (unused_*) because
# nothing reads them.
SKIPPED = re.compile(r"^(always\w*|if\s*\(\s*!\s*rst_ni\s*\)|for\s*\(\s*genvar|default\s*:\s*;"
                     r"|[.)}`])"
                     r"|\$(display|error|fatal|warning|info)|\b(assert|assume|cover)\b"
                     r"|^(assign\s+)?unused\w*\s*=")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|for|(unique\s+|priority\s+)?case[zx]?|while)\b"
                       r"|\bif\s*\(")
CONTROL_WORDS = {"valid", "ready", "credit", "count", "cnt", "outstanding", "state", "enable", "en",
                 "busy", "idle", "done", "flush", "stall", "full", "empty", "grant", "req", "ack",
                 "take", "push", "pop", "ptr", "first", "last", "fire", "hit", "miss", "pending",
                 "start", "stop", "accept", "issue", "retire", "release", "hold", "gate", "sel",
                 "select"}
BOOLEAN = re.compile(r"&&|\|\||[=!]=|(?<![<])<(?![<])|(?<![>-])>(?![>])|^\s*!")
ASSIGNED = re.compile(r"^(?:assign\s+)?([\w.]+)(?:\s*\[[^=]*\])*\s*(?:<=|=(?!=))")


def is_control(code):
    if CONDITION.search(code):
        return True
    match = ASSIGNED.match(code)
    if match and set(re.split(r"[_.]", match.group(1).lower())) & CONTROL_WORDS:
        return True
    value = code[match.end():] if match else code
    if "?" in value or "{" in value:
        return False
    return bool(BOOLEAN.search(value) or re.fullmatch(r"\s*1'b[01]\s*;", value))


def candidates(path):
    lines = path.read_text().splitlines()
    in_comment = False
    in_header = False
    in_declaration = False
    conditional_depth = 0
    for number, text in enumerate(lines, start=1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0].strip()
        if not code:
            continue

        # preprocessor blocks: assertions and alternative builds
        if re.match(r"`(ifn?def)\b", code):
            conditional_depth += 1
            continue
        if re.match(r"`endif\b", code):
            conditional_depth -= 1
            continue
        if conditional_depth or code.startswith("`"):
            continue

        # module header and multi-line declarations
        if re.match(r"module\b", code):
            in_header = True
        if in_header:
            in_header = not code.endswith(");")
            continue
        if in_declaration or DECLARATION.match(code):
            in_declaration = ";" not in code
            continue
        if BLOCK_ONLY.match(code) or SKIPPED.search(code):
            continue
        new_code = mutate(code)
        new_text = text.replace(code, new_code, 1) if new_code else text
        if new_text != text:
            kind = "control" if is_control(code) else "datapath"
            yield number, text.strip(), new_text.strip(), kind


# TABLE
def read_table(path):
    if not path.exists():
        return []
    rows = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(rows))


def write_rows(path, rows, append):
    buffer = io.StringIO()
    writer = csv.DictWriter(buffer, fieldnames=COLUMNS, lineterminator="\n")
    if not append:
        buffer.write(NOTE + "\n")
        writer.writeheader()
    writer.writerows(rows)
    with open(path, "a" if append else "w") as handle:
        handle.write(buffer.getvalue())


def test_names():
    if not TESTS.exists():
        return None
    names = set()
    for line in TESTS.read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            names.add(line.split()[0])
    return names


def changed_lines(revision):
    """Lines of rtl/ added or changed since revision, as {file: {line numbers}}."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", revision, "--", "rtl"],
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    name = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            name = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and name:
            hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, count = int(hunk.group(1)), int(hunk.group(2) or "1")
            changed.setdefault(name, set()).update(range(first, first + count))
    return changed


def shuffle(items, count):
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source=<(yes skimmia)"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def check(rows):
    gone = 0
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            print(f"ok    {row['id']}  {row['file']}:{number}")
        else:
            gone += 1
            print(f"GONE  {row['id']}  {row['file']}:{number}  line gone")
    print(f"{len(rows) - gone} present, {gone} gone")
    return 1 if gone else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    parser.add_argument("--add", action="store_true", help="append a new draw to an existing table")
    parser.add_argument("--check", action="store_true", help="check each row's line is still there")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--since", help="draw only from lines added or changed since this revision")
    parser.add_argument("--units", help="draw only from files whose names start with one of these "
                        "comma-separated prefixes")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = read_table(table)
    if args.check:
        if not existing:
            print(f"no rows in {table}")
            return 1
        return check(existing)
    if existing and not (args.add or args.dry_run):
        print(f"{table} already holds {len(existing)} rows; rows are never redrawn, use --add "
              "for a further draw")
        return 1

    # pool of lines not yet in the table
    taken = {(row["file"], int(row["line"])) for row in existing}
    changed = changed_lines(args.since) if args.since else None
    prefixes = tuple(args.units.split(",")) if args.units else ("skf_",)
    pool = {"control": [], "datapath": []}
    for path in sorted((ROOT / "rtl").glob("skf_*.sv")):
        if path.name in EXCLUDED or not path.name.startswith(prefixes):
            continue
        name = path.relative_to(ROOT).as_posix()
        for number, old, new, kind in candidates(path):
            if changed is not None and number not in changed.get(name, ()):
                continue
            if (name, number) not in taken:
                pool[kind].append({"file": name, "line": str(number), "kind": kind, "old": old,
                                   "new": new, "test": unit_test(name), "status": ""})

    # one shuf per kind, fixed random source
    drawn = []
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        if len(pool[kind]) < count:
            print(f"only {len(pool[kind])} {kind} lines left, {count} asked for")
            return 1
        by_place = {f"{row['file']}:{row['line']}": row for row in pool[kind]}
        drawn += [by_place[place] for place in shuffle(list(by_place), count)]

    next_id = 1 + max((int(row["id"].lstrip("m")) for row in existing), default=0)
    for offset, row in enumerate(drawn):
        row["id"] = f"m{next_id + offset:02d}"

    names = test_names()
    missing = sorted({row["test"] for row in drawn} - (names or set()))
    if args.dry_run:
        print(f"pool: {len(pool['control'])} control, {len(pool['datapath'])} datapath lines")
        writer = csv.DictWriter(sys.stdout, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(drawn)
        if missing:
            print(f"warning: tests not in {TESTS.relative_to(ROOT)}: {', '.join(missing)}")
        return 0
    if missing:
        print(f"tests not in {TESTS.relative_to(ROOT)}: {', '.join(missing)}")
        return 1
    write_rows(table, drawn, append=bool(existing))
    print(f"{len(drawn)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
