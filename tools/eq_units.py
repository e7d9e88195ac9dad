#!/usr/bin/env python3
"""Equivalence of a netlist that keeps the top's units as modules, proved unit by unit."""

import argparse
import concurrent.futures
import gzip
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

MODULE = re.compile(r"^module (\S+)\(.*?^endmodule\n", re.S | re.M)
INSTANCE = re.compile(r"^\s+(\S+) (u_\w+) \($", re.M)
BOX_PARAMS = re.compile(r"^// (\S+): \S+ #\((.*)\)$", re.M)
PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")


def run(command, log, cwd=None):
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd).returncode


def written(path):
    return path.exists() and path.stat().st_size > 0


def modules_of(text):
    return {match.group(1): match.group(0) for match in MODULE.finditer(text)}


def closure(modules, top):
    """The module and every module of the file that it instantiates, at any depth."""
    needed, seen = [top], []
    while needed:
        name = needed.pop()
        if name in seen:
            continue
        seen.append(name)
        for other in modules:
            if other != name and re.search(r"^\s+" + re.escape(other) + r"\s", modules[name], re.M):
                needed.append(other)
    return "".join(modules[name] for name in seen)


def copy_libs(libs, folder):
    folder.mkdir(parents=True, exist_ok=True)
    names = []
    for lib in libs:
        lib = Path(lib)
        if lib.suffix == ".gz":
            target = folder / lib.stem
            with gzip.open(lib, "rb") as source, open(target, "wb") as sink:
                shutil.copyfileobj(source, sink)
        else:
            target = folder / lib.name
            shutil.copy(lib, target)
        names.append(f"in/lib/{target.name}")
    return names


def write_job(folder, golden, candidate, boxes, top1, top2, libs, findings, args):
    golden_x = "free"
    if findings.exists() and re.search(r"^(x|undriven|full_case|parallel_case) ", findings.read_text(), re.M):
        golden_x = "dont_care"
    lib_list = ", ".join(f"'{name}'" for name in libs)
    lines = [
        "input_paths:",
        f"  - ['{golden}', '{boxes}']",
        f"  - ['{candidate}', '{boxes}']",
        f"verilog_design1_top: '{top1}'",
        f"verilog_design2_top: '{top2}'",
        f"liberty_files: [{lib_list}]",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "clock: ['clk_i']",
        f"reset: {{{args.reset}: 0}}",
        "reset_cycles: 2",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.memory}",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def check(folder, name, args):
    start = time.time()
    code = run([args.eqcheck, "--config", "job.yaml"], folder / "eqcheck.out", cwd=folder.resolve())
    seconds = time.time() - start
    verdict = "none"
    report = folder / "report.json"
    if report.exists():
        try:
            verdict = json.loads(report.read_text()).get("verdict", "none")
        except json.JSONDecodeError:
            verdict = "unreadable"
    passed = code == 0 and verdict == "EQUIVALENT"
    return name, passed, code, verdict, seconds


def reference(top, params, out, findings, log, args):
    command = [args.gatesyn, "ref", "--top", top]
    for name, value in params:
        command += ["-G", f"{name}={value}"]
    command += ["--lib", args.macro_lib, "--blackbox", args.macro, "--ignore-assertions"]
    for define in args.define:
        command += ["-D", define]
    command += ["-o", str(out.resolve()), "--findings", str(findings.resolve()), "-f", args.file_list]
    return run(command, log)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True, help="unit module names, space-separated")
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--macro", required=True)
    parser.add_argument("--macro-lib", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--reset", default="rst_ni")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--memory", type=int, default=8)
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    parser.add_argument("--only", help="comma-separated instances to check, and top for the top's own logic")
    args = parser.parse_args()

    out = Path(args.out)
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    units = args.units.split()
    netlist = modules_of(Path(args.netlist).read_text())
    if args.top not in netlist:
        sys.exit(f"eq-units: no module {args.top} in {args.netlist}")
    net_instances = {instance: module for module, instance in INSTANCE.findall(netlist[args.top])}

    # TOP WITH THE UNITS AS BOXES
    # Each unit instance is proved against its RTL with the parameters that the top gives it, and the top's
    # own logic with every unit a black box compared at its pins. eqcheck runs in each folder itself.
    # Boxes are named by their parameters, so the two instances of a unit with other settings stay apart.
    glue = out / "top"
    (glue / "in").mkdir(parents=True)
    glue_ref = glue / "in" / "ref.v"
    blackboxes = []
    for unit in units:
        blackboxes += ["--blackbox", unit]
    command = [args.gatesyn, "ref", "--top", args.top, "--lib", args.macro_lib, "--blackbox", args.macro,
               *blackboxes, "--boxes-by-parameters", "--ignore-assertions"]
    for define in args.define:
        command += ["-D", define]
    command += ["-o", str(glue_ref.resolve()), "--findings", str((glue / "in" / "ref.findings").resolve()),
                "-f", args.file_list]
    glue_boxes = Path(str(glue_ref) + ".boxes")
    if run(command, glue / "ref.log") != 0 or not written(glue_ref) or not glue_boxes.exists():
        sys.exit(f"eq-units: no reference of {args.top}, see {glue / 'ref.log'}")
    ref_text = glue_ref.read_text()
    boxes_text = glue_boxes.read_text()
    ref_instances = {instance: box for box, instance in INSTANCE.findall(ref_text)}
    box_params = {box: PARAM.findall(params) for box, params in BOX_PARAMS.findall(boxes_text)}

    units_seen = [instance for instance, box in ref_instances.items() if box.split("__")[0] in units]
    missing = [instance for instance in units_seen if instance not in net_instances]
    if missing:
        sys.exit(f"eq-units: instances {' '.join(missing)} are no modules of the netlist")
    if not units_seen:
        sys.exit(f"eq-units: no instance of {args.units} in the reference of {args.top}")

    # A run limited by --only proves part of the netlist and is never a sign-off.
    chosen = ["top", *units_seen]
    if args.only is not None:
        chosen = [name for name in args.only.split(",") if name]
        unknown = [name for name in chosen if name != "top" and name not in units_seen]
        if unknown or not chosen:
            sys.exit(f"eq-units: --only names {' '.join(unknown) or 'nothing'}, not top or an instance of a unit")

    top_text = netlist[args.top]
    for instance in units_seen:
        top_text = re.sub(r"^(\s+)" + re.escape(net_instances[instance]) + " " + instance + r" \($",
                          r"\g<1>" + ref_instances[instance] + " " + instance + " (", top_text, flags=re.M)
    (glue / "in" / "netlist.v").write_text(top_text)
    libs = copy_libs(args.lib, glue / "in" / "lib")
    write_job(glue, "in/ref.v", "in/netlist.v", "in/ref.v.boxes", args.top, args.top, libs,
              glue / "in" / "ref.findings", args)

    # UNITS
    jobs = [(glue, args.top)] if "top" in chosen else []
    for instance in units_seen:
        if instance not in chosen:
            continue
        box = ref_instances[instance]
        unit = box.split("__")[0]
        folder = out / instance
        (folder / "in").mkdir(parents=True)
        ref = folder / "in" / "ref.v"
        findings = folder / "in" / "ref.findings"
        code = reference(unit, box_params.get(box, []), ref, findings, folder / "ref.log", args)
        if code != 0 or not written(ref) or not Path(str(ref) + ".boxes").exists():
            sys.exit(f"eq-units: no reference of {instance}, see {folder / 'ref.log'}")
        (folder / "in" / "netlist.v").write_text(closure(netlist, net_instances[instance]))
        libs = copy_libs(args.lib, folder / "in" / "lib")
        write_job(folder, "in/ref.v", "in/netlist.v", "in/ref.v.boxes", unit, net_instances[instance], libs,
                  findings, args)
        jobs.append((folder, instance))

    # Longest first, by netlist size
    jobs.sort(key=lambda job: -(job[0] / "in" / "netlist.v").stat().st_size)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, passed, code, verdict, seconds in pool.map(lambda job: check(job[0], job[1], args), jobs):
            results.append((name, passed))
            print(f"{'PASS' if passed else 'FAIL'}  {name:20s} {verdict:16s} exit {code}  {seconds:7.1f} s",
                  flush=True)
    failed = [name for name, passed in results if not passed]
    limited = f", limited to {args.only}" if args.only is not None else ""
    print(f"{len(results) - len(failed)} of {len(results)} proved equivalent{limited}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
