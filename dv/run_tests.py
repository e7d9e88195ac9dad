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
    args = parser.parse_args()

    tests = [t for t in read_list(args.list) if args.only in t[0]]
    known = read_known(args.known)
    log_dir = pathlib.Path(args.logs)
    log_dir.mkdir(parents=True, exist_ok=True)
    if not tests:
        print("no tests selected")
        return 1

    # Longest first, so that the last jobs to start are short ones.
    tests.sort(key=lambda test: weight(test[0]))
    slots = JobSlots(args.jobs)
    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(slots.run, run_one, name, command, log_dir, args.timeout)
                   for name, command in tests]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds, log_path = future.result()
            if status == "pass":
                passed += 1
                note = "  (listed as a known issue, now passes)" if name in known else ""
                print(f"PASS  {name}  {seconds:.0f} s{note}", flush=True)
            elif name in known:
                expected += 1
                print(f"KNOWN {name}  {status}  ({known[name]})  log {log_path}", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name}  {status}  log {log_path}", flush=True)
                tail = log_path.read_text(errors="replace").splitlines()[-15:]
                for line in tail:
                    print(f"      {line}")

    print(f"known issues: {expected} failing as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
