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
LATENCY_LINE = re.compile(r"^(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?) latency$")
COMPONENTS_LINE = re.compile(r"^COMPONENTS (\d+) ;$")
COMPONENT_LINE = re.compile(r"^- (\S+) (\S+)")

# Hold repair names its buffers hold1, hold2 and so on. In a netlist whose units are modules of their own, a
# buffer placed inside a unit carries the unit's path in front (u_regs/hold512).
HOLD_BUFFER = re.compile(r"^(?:\S+/)?hold\d+$")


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


def table_rows(path, lines, header, pattern, what):
    if len(lines) < 3 or lines[0].split() != header or set(lines[1]) != {"-"}:
        raise ReportError(f"{path}: no {what} table")
    rows = []
    for line in lines[2:]:
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        rows.append(match)
    return rows


def worst_slack(path):
    rows = table_rows(path, read_lines(path), ["Group", "Slack"], GROUP_LINE, "slack")
    return min(float(match.group(2)) for match in rows)


def failing_paths(path):
    lines = read_lines(path)
    if lines == ["No paths found."]:
        return []
    rows = table_rows(path, lines, ["Startpoint", "Endpoint", "Slack"], PATH_LINE, "path")
    return [(match.group(1), match.group(2), float(match.group(3))) for match in rows]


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


# Rising edge of the clock at its sinks, earliest and latest.
def clock_latency(path):
    lines = read_lines(path)
    if "rise -> rise" not in lines:
        raise ReportError(f"{path}: no rising edge")
    for line in lines[lines.index("rise -> rise"):]:
        match = LATENCY_LINE.match(line.strip())
        if match:
            return float(match.group(1)), float(match.group(2))
    raise ReportError(f"{path}: no latency line")


# Components of the final DEF, counted against the total that the section declares.
def hold_buffers(path):
    if not path.is_file():
        raise ReportError(f"missing layout {path}")
    declared = None
    components = 0
    holds = 0
    with path.open() as lines:
        for line in lines:
            line = line.strip()
            if declared is None:
                match = COMPONENTS_LINE.match(line)
                if match:
                    declared = int(match.group(1))
                continue
            if line == "END COMPONENTS":
                break
            if not line.startswith("- "):
                continue
            match = COMPONENT_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line}'")
            components += 1
            if HOLD_BUFFER.match(match.group(1)):
                if not match.group(2).startswith("BUF"):
                    raise ReportError(f"{path}: {match.group(1)} is a {match.group(2)}")
                holds += 1
    if declared is None:
        raise ReportError(f"{path}: no COMPONENTS section")
    if components != declared:
        raise ReportError(f"{path}: {components} of {declared} components read")
    return holds


def summarize(block_dir):
    block = block_dir.name
    logs = block_dir / "logs" / PLATFORM / block / VARIANT
    reports = block_dir / "reports" / PLATFORM / block / VARIANT
    results = block_dir / "results" / PLATFORM / block / VARIANT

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
    row["holds"] = hold_buffers(results / "6_final.def")
    for corner in ("WC", "BC"):
        row[f"{corner}_latency"] = clock_latency(reports / f"6_clock_latency_{corner}.rpt")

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

    header = ("block", "cells", "hold buffers", "macros", "area um2", "util", "WC setup WNS ps", "WC setup TNS ps",
              "BC hold WNS ps", "BC setup WNS ps", "WC hold WNS ps", "WC clock ps", "BC clock ps", "routed nets",
              "DRC", "slew/cap limits", "result")
    table = [header]
    for row in rows:
        table.append((row["block"], str(row["cells"]), str(row["holds"]), str(row["macros"]), f"{row['area']:.1f}",
                      f"{100 * row['utilization']:.1f}%", f"{row['WC_setup_wns']:.1f}", f"{row['WC_setup_tns']:.1f}",
                      f"{row['BC_hold_wns']:.1f}", f"{row['BC_setup_wns']:.1f}", f"{row['WC_hold_wns']:.1f}",
                      "{:.0f}-{:.0f}".format(*row["WC_latency"]), "{:.0f}-{:.0f}".format(*row["BC_latency"]),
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
