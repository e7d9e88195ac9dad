#!/usr/bin/env python3
"""Run the regression list, in parallel, and report one line per test."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

from failure_cause import note_cause
from job_slots import JobSlots


def read_list(path):
    tests = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, command = line.partition(" ")
        tests.append((name, command.strip()))
    return tests


def read_known(path):
    known = {}
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def read_results(path):
    results = {}
    for line in pathlib.Path(path).read_text().splitlines():
        name, status, seconds, log_path = line.split("\t")
        results[name] = (name, status, float(seconds), pathlib.Path(log_path))
    return results


def write_results(path, results):
    # Written whole at the end, so that a run that stops early leaves no file and its tests count as not run.
    temporary = pathlib.Path(f"{path}.part")
    temporary.write_text("".join(f"{name}\t{status}\t{seconds:.1f}\t{log_path}\n"
                                 for name, status, seconds, log_path in results))
    temporary.replace(path)


def weight(name):
    # the other simulators' top-level runs, the hazard tests, the other top-level cases, then the unit tests
    for rank, prefix in enumerate(("top_iv_", "top_4state_", "hazard_pool", "hazard_", "top_")):
        if name.startswith(prefix):
            return rank
    return 5


def run_one(name, command, log_dir, timeout):
    log_path = log_dir / f"{name}.log"
    start = time.monotonic()
    code = None
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        status = "pass" if code == 0 else f"exit {code}"
    except subprocess.TimeoutExpired:
        status = f"timeout after {timeout} s"
    except OSError as error:
        status = f"not started, {error.strerror}"
    if status != "pass":
        cause = note_cause(log_path, code)
        status += f", {cause}" if cause else ""
    return name, status, time.monotonic() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--logs", default="build/logs")
    parser.add_argument("--only", default="", help="substring filter on test names")
    parser.add_argument("--skip", action="append", default=[], help="a list whose tests another run takes")
    parser.add_argument("--results", default="", help="file to write each test's status to")
    parser.add_argument("--taken", action="append", default=[],
                        help="results of other runs: run nothing and report every test from the first that names it")
    args = parser.parse_args()

    skipped = {name for path in args.skip for name, _ in read_list(path)}
    tests = [t for t in read_list(args.list) if args.only in t[0] and t[0] not in skipped]
    known = read_known(args.known)
    log_dir = pathlib.Path(args.logs)
    log_dir.mkdir(parents=True, exist_ok=True)
    if args.results:
        pathlib.Path(args.results).unlink(missing_ok=True)
    if not tests:
        print("no tests selected")
        return 1

    counts = {"passed": 0, "failed": 0, "expected": 0}
    results = []

    def report(name, status, seconds, log_path):
        results.append((name, status, seconds, log_path))
        if status == "pass":
            counts["passed"] += 1
            note = "  (listed as a known issue, now passes)" if name in known else ""
            print(f"PASS  {name}  {seconds:.0f} s{note}", flush=True)
        elif name in known:
            counts["expected"] += 1
            print(f"KNOWN {name}  {status}  ({known[name]})  log {log_path}", flush=True)
        else:
            counts["failed"] += 1
            print(f"FAIL  {name}  {status}  log {log_path}", flush=True)
            tail = log_path.read_text(errors="replace").splitlines()[-15:] if log_path.exists() else []
            for line in tail:
                print(f"      {line}")

    # A test with no result in the files, for whatever reason, did not run and fails.
    if args.taken:
        taken = {}
        for path in args.taken:
            found = read_results(path) if pathlib.Path(path).exists() else {}
            print(f"results of {len(found)} tests read from {path}" if found else f"no results in {path}")
            taken = {**found, **taken}
        for name, _ in tests:
            if name in taken:
                report(*taken[name])
            else:
                counts["failed"] += 1
                print(f"FAIL  {name}  not run, no result in {' or '.join(args.taken)}", flush=True)
    else:
        # Longest first, so that the last jobs to start are short ones.
        tests.sort(key=lambda test: weight(test[0]))
        slots = JobSlots(args.jobs)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(slots.run, run_one, name, command, log_dir, args.timeout)
                       for name, command in tests]
            for future in concurrent.futures.as_completed(futures):
                report(*future.result())
        if args.results:
            write_results(args.results, results)

    print(f"known issues: {counts['expected']} failing as listed")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
