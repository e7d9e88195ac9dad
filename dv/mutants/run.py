#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from failure_cause import note_cause  # noqa: E402
from job_slots import JobSlots  # noqa: E402

COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "status"]
MAX_WAIVED = 2

# LOG PATTERNS
# Build errors are matched first, because a wrapper may print FAIL when the compile step fails.
BUILD_ERROR = re.compile(r"%Error(-\w+)?: \S+:\d+:\d+:|Exiting due to \d+ error|syntax error"
                         r"|I give up|error\(s\) during elaboration|Unable to elaborate"
                         r"|^\S+:\d+: error:", re.MULTILINE)
# A kill is a testbench FAIL line or a failed assertion. Source lines quoted in warnings, such as a
# call to the testbench's fail task, must not count, so both are anchored.
KILL = re.compile(r"^(\[\d+\] )?FAIL\b|%(Error|Fatal): .*Assertion failed", re.MULTILINE)


def read_table(path):
    lines = path.read_text().splitlines()
    note = [line for line in lines if line.startswith("#")]
    rows = list(csv.DictReader(line for line in lines if line and not line.startswith("#")))
    for row in rows:
        row["status"] = row.get("status") or ""
    return note, rows


def write_table(path, note, rows):
    with open(path, "w", newline="") as handle:
        handle.write("\n".join(note) + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_tests(path):
    tests = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, command = line.partition(" ")
            tests[name] = command.strip()
    return tests


# COPY AND PLANT
def copy_tree(destination, out):
    skipped = {".git", "build", "__pycache__", ".pytest_cache"}
    if out.is_relative_to(ROOT) and out != ROOT:
        skipped.add(out.relative_to(ROOT).parts[0])
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for entry in ROOT.iterdir():
        if entry.name in skipped:
            continue
        if entry.is_dir():
            shutil.copytree(entry, destination / entry.name, symlinks=True,
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(entry, destination / entry.name)


def plant(destination, row):
    # Edits above a row's line move it, so the old text is looked for in the whole file, and the
    # match nearest to the recorded line is taken.
    path = destination / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    index = min(matches, key=lambda number: abs(number + 1 - int(row["line"])))
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = text[len(text.rstrip("\r\n")):]
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return index + 1


# RUN
def run_command(command, folder, log_path, timeout, make_vars=""):
    # A make above us passes its command-line variables down, BUILD among them, which would point
    # every copy at one build folder. Its job options stay, so that the copy's build shares its jobserver.
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL", "BUILD")}
    options = [word for word in os.environ.get("MAKEFLAGS", "").partition(" -- ")[0].split()
               if word.startswith(("-j", "--jobserver"))]
    if options or make_vars:
        environment["MAKEFLAGS"] = " ".join(options + ["--"] + make_vars.split())
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, shell=True, cwd=folder, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   env=environment, executable="/bin/bash", start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulator runs under make or a script, so the whole group is stopped.
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def classify(code, log_path):
    if code is None:
        return "timeout"
    text = log_path.read_text(errors="replace")
    if BUILD_ERROR.search(text):
        return "no-build"
    if code == 0:
        return "survived"
    if KILL.search(text):
        return "killed"
    return "error"


def run_verdict(command, folder, log_path, timeout, make_vars, plain):
    """Run one test command in a copy and classify it, with the cause of any status outside plain as a remark."""
    code, seconds = run_command(command, folder, log_path, timeout, make_vars)
    status = classify(code, log_path)
    cause = note_cause(log_path, code) if status not in plain else ""
    return status, seconds, f"  {cause}" if cause else ""


def run_row(row, command, out, timeout, make_vars):
    # Only the log outlives a run. Each copy's build takes a few hundred MB, so it is removed as soon as
    # the verdict is known, and no more copies than jobs are on disk at once.
    folder = out / row["id"]
    log_path = out / f"{row['id']}.log"
    remark = ""
    try:
        copy_tree(folder, out)
        if row.get("new") is not None:
            line = plant(folder, row)
            if line is None:
                return row, "line gone", 0.0, log_path, remark
            if line != int(row["line"]):
                remark = f"  (now line {line})"
        status, seconds, cause = run_verdict(command, folder, log_path, timeout, make_vars, ("killed", "survived"))
        return row, status, seconds, log_path, remark + cause
    except OSError as error:
        return row, "error", 0.0, log_path, f"  ({error.filename}: {error.strerror})"
    finally:
        shutil.rmtree(folder, ignore_errors=True)


def run_baselines(names, tests, out, timeout, make_vars):
    # Tests that make the same testbench in the same folder run one after another in one unmutated copy,
    # so that its build is made once.
    folder = out / f"base-{names[0]}"
    results = []
    try:
        copy_tree(folder, out)
        for name in names:
            log_path = out / f"base-{name}.log"
            status, seconds, cause = run_verdict(tests[name], folder, log_path, timeout, make_vars, ("survived",))
            results.append((name, status, seconds, log_path, cause))
    except OSError as error:
        done = {result[0] for result in results}
        results += [(name, "error", 0.0, out / f"base-{name}.log", f"  ({error.filename}: {error.strerror})")
                    for name in names if name not in done]
    finally:
        shutil.rmtree(folder, ignore_errors=True)
    return results


def build_key(command):
    """The make target and build folders of a test command, which name the testbench build it makes."""
    words = shlex.split(command)
    settings = sorted(word for word in words if word.startswith(("BUILD=", "SIM_BUILD=", "COVERAGE=")))
    targets = [word for word in words[1:] if not word.startswith("-") and "=" not in word]
    return (words[0], *targets, *settings)


def weight(test, rows):
    # Hazard and top-level builds are the longest, then the tests with the most rows, so that the last
    # jobs to start are short ones.
    return (not test.startswith(("top_", "hazard_")), -sum(row["test"] == test for row in rows), test)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="row ids, all rows when none are given")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/table.csv"))
    parser.add_argument("--tests", default=str(ROOT / "dv/tests.txt"))
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--only", default="all", help="comma-separated test names, or all")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="wall clock per run, seconds")
    parser.add_argument("--record", action="store_true", help="write each status into the table")
    # Verilator spends nearly all of a test's time compiling C++, and the simulations are short.
    parser.add_argument("--make-vars", default="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
                        help="make variables for every test command, empty for none")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    tests_path = pathlib.Path(args.tests)
    for path in (table, tests_path):
        if not path.exists():
            print(f"missing {path}")
            return 1
    note, rows = read_table(table)
    tests = read_tests(tests_path)
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # selection
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    if args.only != "all":
        wanted = set(args.only.split(","))
        selected = [row for row in selected if row["test"] in wanted]
    unknown = set(args.ids) - {row["id"] for row in rows}
    if unknown or not selected:
        print(f"no such rows: {', '.join(sorted(unknown))}" if unknown else "no rows selected")
        return 1
    settled = [row for row in selected if re.match(r"(equivalent|waived)\b", row["status"])]
    waived = [row for row in rows if row["status"].startswith("waived")]
    unreasoned = [row["id"] for row in waived if not row["status"].partition(":")[2].strip()]
    to_run = [row for row in selected if row not in settled]

    # Each test also runs on an unmutated copy, so that a test that fails anyway kills nothing.
    # The baselines are queued first, and the rows do not wait for them.
    results = {}
    test_names = sorted({row["test"] for row in to_run if row["test"] in tests},
                        key=lambda name: weight(name, to_run))
    queued = sorted((row for row in to_run if row["test"] in tests),
                    key=lambda row: weight(row["test"], to_run))
    for row in to_run:
        if row["test"] not in tests:
            results[row["id"]] = ("error", f"test {row['test']} not in {tests_path.name}")
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        groups = {}
        for name in test_names:
            groups.setdefault(build_key(tests[name]), []).append(name)
        baselines = [pool.submit(slots.run, run_baselines, names, tests, out, args.timeout, args.make_vars)
                     for names in groups.values()]
        futures = [pool.submit(slots.run, run_row, row, tests[row["test"]], out, args.timeout, args.make_vars)
                   for row in queued]
        clean = set()
        for future in baselines:
            for name, status, seconds, log_path, remark in future.result():
                print(f"{'BASE' if status == 'survived' else 'BROKEN'}  {name}  {seconds:.0f} s  "
                      f"log {log_path}{remark}", flush=True)
                if status == "survived":
                    clean.add(name)
        for future in concurrent.futures.as_completed(futures):
            row, status, seconds, log_path, remark = future.result()
            if row["test"] in clean:
                results[row["id"]] = (status, f"{seconds:.0f} s  log {log_path}{remark}")
            else:
                results[row["id"]] = ("error", f"{row['test']} fails without the mutant")

    # report in table order
    counts = {}
    for row in selected:
        status, detail = (row["status"], "not run") if row in settled else results[row["id"]]
        counts[status] = counts.get(status, 0) + 1
        label = status.split(":")[0].upper()
        print(f"{label:10} {row['id']}  {row['test']}  {row['file']}:{row['line']}  {detail}",
              flush=True)
        if args.record and row not in settled:
            row["status"] = status
    if args.record:
        write_table(table, note, rows)

    leaving = [row["id"] for row in selected if results.get(row["id"], ("",))[0] in
               ("no-build", "line gone")]
    if leaving:
        print(f"no-build or line gone, to be removed from the table: {', '.join(leaving)}")
    if len(waived) > MAX_WAIVED or unreasoned:
        print(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed, each as 'waived: reason'"
              + (f"; no reason given for {', '.join(unreasoned)}" if unreasoned else ""))
    passed = counts.get("killed", 0)
    failed = sum(counts.get(status, 0) for status in ("survived", "timeout", "error"))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or leaving or len(waived) > MAX_WAIVED or unreasoned else 0


if __name__ == "__main__":
    sys.exit(main())
