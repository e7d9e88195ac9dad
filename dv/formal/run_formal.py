#!/usr/bin/env python3
"""Run the SymbiYosys proofs and print one result line per proof."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
from job_slots import JobSlots  # noqa: E402

# name, sby file, task. The unbounded pool proof is the longest, so it starts first.
PROOFS = [
    ("pool_tail_okay", "pool.sby", "tail_okay"),
    ("wr_engine_order", "wr_engine.sby", "order"),
    ("wr_engine_stream", "wr_engine.sby", "stream"),
    ("wr_engine_partial", "wr_engine.sby", "partial"),
    ("wr_engine_partial_reach", "wr_engine.sby", "partial_reach"),
    ("wr_engine_partial_hdr", "wr_engine.sby", "partial_hdr"),
    ("wr_engine_partial_hdr_reach", "wr_engine.sby", "partial_hdr_reach"),
    ("wr_engine_compact", "wr_engine.sby", "compact"),
    ("wr_engine_compact_w", "wr_engine.sby", "compact_w"),
    ("wr_engine_compact_reach", "wr_engine.sby", "compact_reach"),
    ("tile_round_trip_n4", "tile_round_trip.sby", "width4"),
    ("tile_round_trip_n5", "tile_round_trip.sby", "width5"),
    ("tile_round_trip_n8", "tile_round_trip.sby", "width8"),
    ("tile_round_trip_y10", "tile_round_trip.sby", "y10"),
    ("tile_round_trip_uv10", "tile_round_trip.sby", "uv10"),
    ("xform_predict_r8", "xform_predict.sby", "r8"),
    ("xform_predict_rgb10a2", "xform_predict.sby", "rgb10a2"),
    ("fifo_depth2", "fifo.sby", "depth2"),
    ("fifo_depth3", "fifo.sby", "depth3"),
    ("pool_tail_recover_d14", "pool.sby", "tail_recover_d14"),
    ("pool_handout_d14", "pool.sby", "handout_d14"),
    ("pool_refill_d14", "pool.sby", "refill_d14"),
    ("pool_full_d14", "pool.sby", "full_d14"),
    ("pool_distinct_d14", "pool.sby", "distinct_d14"),
    ("pool_ports_d14", "pool.sby", "ports_d14"),
    ("pool_two_d10", "pool.sby", "two_d10"),
    ("pool_reach_d15", "pool.sby", "reach_d15"),
    ("pool_reprogram_d18", "pool.sby", "reprogram_d18"),
    ("mst_arb_routing_d10", "mst_arb.sby", "routing_d10"),
    ("mst_arb_reach_d10", "mst_arb.sby", "routing_reach"),
    ("tex_buf_order_d14", "tex_buf.sby", "order_d14"),
    ("tex_buf_reach_d14", "tex_buf.sby", "order_reach"),
]


def task_options(sby_path, task):
    """Mode and depth that apply to one task of an sby file."""
    mode, depth = None, None
    section = None
    for line in sby_path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            section = stripped
            continue
        if section != "[options]" or not stripped:
            continue
        match = re.match(r"(?:([\w ]+):\s*)?(mode|depth)\s+(\S+)", stripped)
        if not match:
            continue
        tasks, key, value = match.groups()
        if tasks and task not in tasks.split():
            continue
        if key == "mode":
            mode = value
        else:
            depth = int(value)
    return mode, depth


def run_proof(proof, out_dir, limit):
    name, sby_file, task = proof
    sby_path = HERE / sby_file
    work = out_dir / f"{sby_path.stem}_{task}"
    log = out_dir / f"{name}.log"
    shutil.rmtree(work, ignore_errors=True)
    start = time.monotonic()
    command = ["sby", "-f", "-d", str(work), sby_path.name, task]
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=limit, check=False, cwd=HERE)
        code = result.returncode
        status_file = work / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    except FileNotFoundError:
        code, status = 127, "NO-TOOL"
    except subprocess.TimeoutExpired:
        code, status = 124, "TIMEOUT"
    seconds = time.monotonic() - start
    mode, depth = task_options(sby_path, task)
    if status == "PASS" and code == 0:
        verdict = "PASS"
        if mode == "prove":
            reach = "unbounded"
        elif mode == "cover":
            reach = f"all covers reached, depth {depth}"
        else:
            reach = f"bounded, depth {depth}"
    else:
        verdict = "FAIL"
        reach = status.lower() if depth is None else f"{status.lower()} at depth {depth}"
    return name, verdict, reach, seconds, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/formal", help="work folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    # The longest proofs take about 250 s alone on this machine's cores; under the full CI load they have taken
    # more than 540 s, so each gets 900 s before it counts as failed.
    parser.add_argument("--limit", type=int, default=900, help="seconds per proof")
    parser.add_argument("proofs", nargs="*", help="names to run (default: all)")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("FAIL  formal  sby not found")
        return 1

    selected = [p for p in PROOFS if not args.proofs or p[0] in args.proofs]
    if not selected:
        print("FAIL  formal  no proof matches " + " ".join(args.proofs))
        return 1
    out_dir = pathlib.Path(args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)

    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda p: slots.run(run_proof, p, out_dir, args.limit), selected))

    failed = 0
    for name, verdict, reach, seconds, log in results:
        line = f"{verdict}  {name:<28} {reach:<32} {seconds:6.1f} s"
        if verdict != "PASS":
            failed += 1
            line += f"  see {log}"
        print(line)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
