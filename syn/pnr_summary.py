#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
FAILING_SHOWN = 10
USAGE = "usage: pnr_summary.py BLOCK_DIR...  (the flow's work folder of each block, named after its top)"

GROUP_LINE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
PATH_LINE = re.compile(r"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?\d+(?:\.\d+)?)$")
COUNT_LINE = re.compile(r"^(signal|routed) nets (\d+)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return [line.rstrip() for line in path.read_text().splitlines() if line.strip()]


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return float(metrics[key])


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def worst_slack(path):
    lines = read_lines(path)
    if len(lines) < 3 or lines[0].split() != ["Group", "Slack"] or set(lines[1]) != {"-"}:
        raise ReportError(f"{path}: no slack table")
    slacks = []
    for line in lines[2:]:
        match = GROUP_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        slacks.append(float(match.group(2)))
    return min(slacks)


def failing_paths(path):
    lines = read_lines(path)
    if lines == ["No paths found."]:
        return []
    if len(lines) < 3 or lines[0].split() != ["Startpoint", "Endpoint", "Slack"] or set(lines[1]) != {"-"}:
        raise ReportError(f"{path}: no path table")
    paths = []
    for line in lines[2:]:
        match = PATH_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        paths.append((match.group(1), match.group(2), float(match.group(3))))
    return paths


def routed_nets(path):
    counts = {}
    for line in read_lines(path):
        match = COUNT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        counts[match.group(1)] = int(match.group(2))
    if set(counts) != {"signal", "routed"}:
        raise ReportError(f"{path}: incomplete")
    return counts["routed"], counts["signal"]


def summarize(block_dir):
    block = block_dir.name
    logs = block_dir / "logs" / PLATFORM / block / VARIANT
    reports = block_dir / "reports" / PLATFORM / block / VARIANT

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)

    row = {
        "block": block,
        "cells": int(metric(finish, finish_path, "finish__design__instance__count__stdcell")),
        "macros": int(metric(finish, finish_path, "finish__design__instance__count__macros")),
        "area": metric(finish, finish_path, "finish__design__instance__area"),
        "utilization": metric(finish, finish_path, "finish__design__instance__utilization"),
        "drc": int(metric(route, route_path, "detailedroute__route__drc_errors")),
        "slew": int(metric(finish, finish_path, "finish__timing__drv__max_slew")),
        "cap": int(metric(finish, finish_path, "finish__timing__drv__max_cap")),
    }
    if not (reports / "5_route_drc.rpt").is_file():
        raise ReportError(f"missing report {reports / '5_route_drc.rpt'}")
    row["routed"], row["nets"] = routed_nets(reports / "6_routed_nets.rpt")

    failing = []
    for corner in ("WC", "BC"):
        for check, delay in (("setup", "max"), ("hold", "min")):
            name = reports / f"6_timing_{corner}_{delay}"
            row[f"{corner}_{check}_wns"] = worst_slack(name.with_name(name.name + ".rpt"))
            paths = failing_paths(name.with_name(name.name + "_failing.rpt"))
            row[f"{corner}_{check}_tns"] = sum(slack for _, _, slack in paths)
            failing += [(block, corner, check, start, end, slack) for start, end, slack in paths]

    timing_met = not failing and all(
        row[f"{corner}_{check}_wns"] >= 0 for corner in ("WC", "BC") for check in ("setup", "hold"))
    row["pass"] = timing_met and row["drc"] == 0 and row["routed"] == row["nets"]
    return row, failing


# A failing block exits with 1, a missing or unreadable report with 2. Pins over their slew or load limit are
# shown but do not fail a block.
def main():
    if len(sys.argv) < 2:
        print(USAGE, file=sys.stderr)
        return 2

    rows = []
    failing = []
    try:
        for name in sys.argv[1:]:
            row, paths = summarize(Path(name))
            rows.append(row)
            failing += paths
    except ReportError as error:
        print(f"pnr_summary: {error}", file=sys.stderr)
        return 2

    header = ("block", "cells", "macros", "area um2", "util", "WC setup WNS ps", "WC setup TNS ps",
              "BC hold WNS ps", "BC setup WNS ps", "WC hold WNS ps", "routed nets", "DRC", "slew/cap limits", "result")
    table = [header]
    for row in rows:
        table.append((row["block"], str(row["cells"]), str(row["macros"]), f"{row['area']:.1f}",
                      f"{100 * row['utilization']:.1f}%", f"{row['WC_setup_wns']:.1f}", f"{row['WC_setup_tns']:.1f}",
                      f"{row['BC_hold_wns']:.1f}", f"{row['BC_setup_wns']:.1f}", f"{row['WC_hold_wns']:.1f}",
                      f"{row['routed']}/{row['nets']}", str(row["drc"]), f"{row['slew']}/{row['cap']}", "pass" if row["pass"] else "FAIL"))
    widths = [max(len(line[column]) for line in table) for column in range(len(header))]
    for line in table:
        print("  ".join(cell.rjust(width) for cell, width in zip(line, widths)))

    if failing:
        print(f"\n{len(failing)} failing endpoints; the worst {FAILING_SHOWN}:")
        for block, corner, check, start, end, slack in sorted(failing, key=lambda path: path[5])[:FAILING_SHOWN]:
            print(f"{block} {corner} {check} {slack:.1f} ps from {start} to {end}")

    return 0 if all(row["pass"] for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
