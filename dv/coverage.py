#!/usr/bin/env python3

import argparse
import collections
import pathlib
import re
import shlex
import subprocess
import sys

LIMIT = 90.0
ROOT = pathlib.Path(__file__).resolve().parent.parent
SKIPPED_TARGETS = re.compile(r"^(sim-icarus|sim-four-state|unit-\w+-icarus)$")
UNIT_TARGET = re.compile(r"^unit-(\w+)-verilator$")

# Top-level targets: folder that the target runs from SIM_BUILD, coverage build it is linked to.
TOP_BUILDS = {
    "sim-verilator": ("verilator", "verilator/tb_top"),
    "sim-verilator-xinit": ("verilator_xinit", "verilator_xinit/tb_top"),
    "hazard-verilator": ("hazard_verilator", "hazard_coverage/tb_hazard"),
}
# Runs whose coverage build can simulate other stimulus than the plain build keep runs of their own in the
# test stage. Some testbenches draw random handshakes from one stream in several processes, and Verilator
# orders the processes of a time step differently once the cover modules are bound in. The commit and
# sig_decide unit testbenches, top-level runs with added backpressure or jitter and the bus model self-test
# were seen to change with the build. Flops without a reset start from values drawn per variable of the build.
OWN_RUN_TARGETS = re.compile(r"^(sim-verilator-xinit|unit-(commit|sig_decide)-verilator)$")
OWN_RUN_ARGUMENTS = re.compile(r"\+(dram_bp|dram_jitter|dram_latency|client_bp)=|\bTEST=bfm_selftest\b")
ARMS = ("if", "elsif", "else", "case")
PROCESS = re.compile(r"^\s*(always|always_ff|always_comb|initial)\b", re.MULTILINE)


# BUILD SOURCES
def changed_sources(build_dir):
    """RTL sources whose size or time differs from what Verilator recorded when it read them."""
    changed = []
    for record in pathlib.Path(build_dir).glob("*__verFiles.dat"):
        for line in record.read_text().splitlines():
            match = re.match(r'^S\s+(\d+)\s+\d+\s+\d+\s+\d+\s+(\d+)\s+(\d+)\s+"[^"]*"\s+"(rtl/[^"]+)"', line)
            if not match:
                continue
            size, seconds, nanoseconds, source = match.groups()
            status = (ROOT / source).stat() if (ROOT / source).exists() else None
            if (not status or status.st_size != int(size) or status.st_mtime_ns !=
                    int(seconds) * 10**9 + int(nanoseconds)):
                changed.append(source)
    return changed

# TEST LIST
def coverage_command(name, command, args, binaries):
    """Return the kind and coverage form of one list command, and whether its run can stand for the
    plain one, None for a test of another simulator."""
    words = shlex.split(command)
    if "pytest" in words:
        return None
    if words[:1] != ["make"]:
        raise ValueError(f"{name}: not a make command")
    targets = [w for w in words[1:] if not w.startswith("-") and "=" not in w]
    if len(targets) != 1:
        raise ValueError(f"{name}: expected one make target, found {targets}")
    target = targets[0]
    if SKIPPED_TARGETS.match(target):
        return None

    run_dir = f"{args.run_dir}/{name}"
    kept = [w for w in words[1:] if w != target and not w.startswith("BUILD=")]
    make = ["make", "-f", args.makefile] + kept

    # Each top-level build is made once; every test gets its own folder that links to it.
    if target in TOP_BUILDS:
        if any(w.startswith(("SIM_BUILD=", "COVERAGE=")) for w in kept):
            raise ValueError(f"{name}: sets SIM_BUILD or COVERAGE itself")
        folder, binary = TOP_BUILDS[target]
        binaries.add(f"{args.tb_dir}/{binary}")
        links = (f"mkdir -p {run_dir} && ln -sfn {args.tb_dir}/{pathlib.Path(binary).parent} {run_dir}/{folder}"
                 f" && ln -sfn {args.cases} {run_dir}/cases")
        rest = [target, "COVERAGE=1", f"SIM_BUILD={run_dir}", "-o", f"{run_dir}/{folder}/{pathlib.Path(binary).name}"]
        stands = not OWN_RUN_TARGETS.match(target) and not OWN_RUN_ARGUMENTS.search(command)
        return "top", f"{links} && {shlex.join(make + rest)}", stands

    unit = UNIT_TARGET.match(target)
    if unit:
        rest = [f"unit-{unit.group(1)}-coverage", f"BUILD={run_dir}", f"COV_UNIT_MDIR={args.obj_dir}/{name}"]
        return "unit", shlex.join(make + rest), not OWN_RUN_TARGETS.match(target)

    raise ValueError(f"{name}: unknown target {target}")


def write_list(args):
    lines = {"unit": [], "top": []}
    shared = []
    binaries = set()
    skipped = 0
    errors = []
    for line in pathlib.Path(args.tests).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, command = line.partition(" ")
        try:
            converted = coverage_command(name, command.strip(), args, binaries)
        except ValueError as error:
            errors.append(str(error))
            continue
        if converted is None:
            skipped += 1
        else:
            kind, converted_command, stands = converted
            lines[kind].append(f"{name} {converted_command}")
            if stands:
                shared.append(name)
    for error in errors:
        print(f"coverage list: {error}", file=sys.stderr)
    if not lines["unit"] or not lines["top"]:
        print("coverage list: no unit or no top-level Verilator test", file=sys.stderr)
        return 1
    if errors:
        return 1
    pathlib.Path(args.units).write_text("\n".join(lines["unit"]) + "\n")
    pathlib.Path(args.top).write_text("\n".join(lines["top"]) + "\n")
    pathlib.Path(args.builds).write_text("\n".join(sorted(binaries)) + "\n")
    pathlib.Path(args.shared).write_text("\n".join(shared) + "\n")

    # Make trusts the model's time, which is later than an edit made while the model was built.
    for binary in map(pathlib.Path, binaries):
        if binary.exists() and changed_sources(binary.parent):
            print(f"coverage list: {binary} is older than its sources, removed")
            binary.unlink()
    print(f"coverage list: {len(lines['unit'])} unit and {len(lines['top'])} top-level Verilator tests, "
          f"{skipped} tests of other simulators left out, {len(shared)} runs that stand for the test stage's")
    return 0


# EXCLUSIONS
Exclusion = collections.namedtuple("Exclusion", "number file lines pattern reason")


def read_exclusions(path):
    exclusions = []
    errors = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = re.match(r"(\S+)\s+(/.+?/(?=\s)|\S+)\s*(.*)$", line.strip())
        if not match or not match.group(3):
            errors.append(f"{path}:{number}: no reason given")
            continue
        where = match.group(2)
        lines = pattern = None
        if where.startswith("/"):
            pattern = re.compile(where[1:-1])
        elif re.fullmatch(r"\d+(-\d+)?", where):
            first, _, last = where.partition("-")
            lines = range(int(first), int(last or first) + 1)
        else:
            errors.append(f"{path}:{number}: '{where}' is neither a line range nor a /pattern/")
            continue
        exclusions.append(Exclusion(number, match.group(1), lines, pattern, match.group(3)))
    return exclusions, errors


def excluded_lines(exclusion):
    if exclusion.lines is not None:
        return set(exclusion.lines)
    text = (ROOT / exclusion.file).read_text().splitlines()
    return {number for number, line in enumerate(text, 1) if exclusion.pattern.search(line)}


# COVERAGE DATA
def read_points(path, sources):
    """Points of rtl/ per file as [key, count, lines], summed over the instances of each module, and
    the cover points of the whole build."""
    merged = collections.defaultdict(int)
    spans = {}
    record = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = record.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        source = pathlib.Path(fields["f"])
        if source.is_absolute():
            source = source.relative_to(ROOT)
        kind = fields.get("page", "").split("/")[0]
        key = (str(source), int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        merged[key] += int(match.group(2))
        spans[key] = fields.get("S", "")
    points = {source: [] for source in sources}
    covers = {}
    for key, count in merged.items():
        if key[3] == "v_user":
            covers[key] = count
        elif key[0] in points:
            points[key[0]].append((key, count, span_lines(spans[key])))
    return points, covers


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def exclude(points, numbers):
    """Drop the excluded lines and every point whose statements start on one, with its lines."""
    dropped = [point for point in points if point[2] and min(point[2]) in numbers]
    lines = set(numbers)
    for point in dropped:
        lines |= point[2]
    kept = [point for point in points if point not in dropped]
    return kept, dropped, lines


def measure(points, excluded):
    """Line and branch hits of one file.

    A line counts as covered when any point whose statements include it was hit, so an if line is
    covered once its condition is evaluated and its arms are counted as branches. Verilator files the
    arms of case statements and of reset if/else chains as line points, and these count as branches too.
    """
    lines = {}
    branches = {}
    for key, count, statements in points:
        for number in statements - excluded:
            lines[number] = max(lines.get(number, 0), count)
        if key[3] == "v_branch" or key[4] in ARMS:
            branches[key] = count
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cell(hit, total):
    return f"{hit:>6}/{total:<6} {percent(hit, total):>6.1f}" if total else f"{'-':>13} {'-':>6}"


def report(args):
    failures = []
    sources = [line.strip() for line in (ROOT / args.sources).read_text().splitlines()
               if line.strip().startswith("rtl/")]

    # Line numbers and patterns refer to the sources as built, so an edit during the run voids it.
    builds = [pathlib.Path(line).parent for line in pathlib.Path(args.builds).read_text().split()]
    names = [line.split(" ", 1)[0] for path in args.tests
             for line in pathlib.Path(path).read_text().splitlines() if line]
    builds += [pathlib.Path(args.obj_dir) / name for name in names]
    for build in builds:
        for source in changed_sources(build):
            failures.append(f"{source} changed after {build} was built")

    # collect and merge
    # A listed failing test may stop before it writes its coverage, so it is left out and named.
    known = {line.split(" ", 1)[0] for line in (ROOT / args.known).read_text().splitlines()
             if line.strip() and not line.startswith("#")}
    data = []
    for name in names:
        found = sorted((pathlib.Path(args.run_dir) / name).rglob("coverage.dat"))
        if not found and name in known:
            print(f"coverage: {name}: no coverage file, left out (listed in {args.known})")
            continue
        if len(found) != 1:
            failures.append(f"{name}: {len(found)} coverage files")
        data += found
    if not data:
        print("coverage: no coverage data")
        return 1
    subprocess.run(["verilator_coverage", "--write", args.merged] + [str(p) for p in data], check=True)
    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate", args.annotate, args.merged], check=True,
                       cwd=ROOT, stdout=subprocess.DEVNULL)
    points, covers = read_points(args.merged, sources)

    # exclusions
    exclusions, errors = read_exclusions(args.exclusions)
    failures += errors
    excluded = {source: set() for source in sources}
    dropped_count = collections.Counter()
    for exclusion in exclusions:
        where = f"{args.exclusions}:{exclusion.number}"
        if exclusion.file not in points:
            failures.append(f"{where}: {exclusion.file} is not an RTL source")
            continue
        hits, _ = measure(points[exclusion.file], set())
        kept, dropped, lines = exclude(points[exclusion.file], excluded_lines(exclusion))
        if not dropped and not lines & hits.keys():
            failures.append(f"{where}: matches no line or branch")
        if any(count for _, count, _ in dropped) or any(hits.get(number) for number in lines):
            failures.append(f"{where}: excludes code that the tests reached")
        points[exclusion.file] = kept
        excluded[exclusion.file] |= lines
        dropped_count[exclusion.file] += len(dropped)

    # table
    totals = [0, 0, 0, 0]
    missed = {}
    width = max(len(source) for source in sources)
    print(f"{'file':<{width}}  {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}  excluded points")
    for source in sources:
        lines, branches = measure(points[source], excluded[source])
        row = [sum(1 for c in lines.values() if c), len(lines), sum(1 for c in branches.values() if c),
               len(branches)]
        totals = [a + b for a, b in zip(totals, row)]
        missed[source] = sorted({n for n, c in lines.items() if not c} |
                                {key[1] for key, c in branches.items() if not c})

        # Package functions and port wiring carry no points, but a module with processes must.
        if not row[1] and not row[3] and PROCESS.search((ROOT / source).read_text()):
            failures.append(f"{source}: has processes but no coverage points")
        print(f"{source:<{width}}  {cell(row[0], row[1])}  {cell(row[2], row[3])}  {dropped_count[source]:>15}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':<{width}}  {cell(totals[0], totals[1])}  {cell(totals[2], totals[3])}"
          f"  {sum(dropped_count.values()):>15}")

    # uncovered lines and branch lines, one range a row
    if args.uncovered:
        rows = []
        for source in sources:
            start = previous = None
            for number in missed[source] + [None]:
                if start is not None and (number is None or number > previous + 1):
                    rows.append(f"{source}:{start}-{previous}")
                    start = None
                if number is not None:
                    start = number if start is None else start
                    previous = number
        pathlib.Path(args.uncovered).write_text("\n".join(rows) + "\n")

    # cover points, summed over instances and tests
    if covers:
        print()
        print(f"{'cover point':<{width}}  {'hits':>13}")
        for key, count in sorted(covers.items()):
            print(f"{key[4]:<{width}}  {count:>13}")

    # verdict
    if line_pct < LIMIT:
        failures.append(f"lines {line_pct:.1f}% below {LIMIT:.0f}%")
    if branch_pct < LIMIT:
        failures.append(f"branches {branch_pct:.1f}% below {LIMIT:.0f}%")
    missed_covers = sum(1 for count in covers.values() if not count)
    if not covers:
        failures.append("no cover points in the RTL or testbench")
    elif missed_covers:
        failures.append(f"{missed_covers} of {len(covers)} cover points never hit: " +
                        ", ".join(key[4] for key, count in sorted(covers.items()) if not count))
    for failure in failures:
        print(f"coverage: {failure}")
    verdict = "FAIL" if failures else "PASS"
    print(f"coverage {verdict}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
          f"cover points {len(covers) - missed_covers} of {len(covers)}, {len(exclusions)} exclusions, "
          f"{len(data)} tests")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    listing = commands.add_parser("list", help="write the coverage form of the Verilator tests")
    listing.add_argument("--tests", default="dv/tests.txt")
    listing.add_argument("--units", required=True)
    listing.add_argument("--top", required=True)
    listing.add_argument("--builds", required=True, help="top-level builds that the tests share")
    listing.add_argument("--shared", required=True, help="tests whose coverage run can stand for the plain one")
    listing.add_argument("--makefile", default="Makefile")
    listing.add_argument("--run-dir", required=True)
    listing.add_argument("--obj-dir", required=True)
    listing.add_argument("--tb-dir", required=True)
    listing.add_argument("--cases", required=True, help="folder of the generated top-level cases")

    reporting = commands.add_parser("report", help="merge, apply the exclusions and print the table")
    reporting.add_argument("--tests", required=True, action="append", help="lists written by the list command")
    reporting.add_argument("--run-dir", required=True)
    reporting.add_argument("--builds", required=True, help="top-level builds written by the list command")
    reporting.add_argument("--obj-dir", required=True)
    reporting.add_argument("--merged", required=True)
    reporting.add_argument("--sources", default="rtl/skf.f")
    reporting.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    reporting.add_argument("--known", default="dv/known_issues.txt", help="tests that fail today")
    reporting.add_argument("--annotate", default="")
    reporting.add_argument("--uncovered", default="")

    args = parser.parse_args()
    return write_list(args) if args.command == "list" else report(args)


if __name__ == "__main__":
    sys.exit(main())
