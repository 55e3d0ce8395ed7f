#!/usr/bin/env python3
# =============================================================================
# eqcheck.py : eqcheck of one unit netlist against its RTL
# =============================================================================
"""Only exit 0 of eqcheck passes. Whatever the outcome, result.txt in the job
folder holds the verdict, the exit code, the cells and the wall time.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# physical cells of a routed netlist, with no logic function
PHYSICAL_CELLS = ("TAPCELL_ASAP7*", "FILLER*", "DECAP*")
INSTANCE_RE = re.compile(r"^\s*(\w+)\s+(\S+)\s*\(", re.M)
EXIT_WORDS = {0: "equivalent", 1: "not equivalent", 2: "no answer", 3: "candidate refused",
              4: "job, library or golden refused", 5: "tool could not run"}


def list_files(list_file):
    files = []
    with open(os.path.join(ROOT, list_file)) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                files += list_files(line[3:].strip())
            else:
                files.append(os.path.join(ROOT, line))
    return files


def count_cells(netlist, macros):
    counts = {"cells": 0, "macros": 0, "physical": 0}
    with open(netlist) as handle:
        text = handle.read()
    for match in INSTANCE_RE.finditer(text):
        cell = match.group(1)
        if cell in ("module", "input", "output", "wire", "assign", "inout"):
            continue
        if cell in macros:
            counts["macros"] += 1
        elif "_ASAP7_" in cell:
            if cell.startswith(("TAPCELL_ASAP7", "FILLER", "DECAP")):
                counts["physical"] += 1
            else:
                counts["cells"] += 1
    return counts


def quote_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True, help="job folder, made anew")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--hints", default="", help="folder of synthesize -stages")
    parser.add_argument("--sources", nargs="+", required=True, help="file lists of the RTL")
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--macros", nargs="*", default=[])
    parser.add_argument("--defines", nargs="*", default=[], help="macros of a reduced size")
    parser.add_argument("--parameters", nargs="*", default=[], help="top parameters, NAME=VALUE")
    parser.add_argument("--clocks", nargs="+", required=True)
    parser.add_argument("--wall", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=4)
    args = parser.parse_args()

    # eqcheck refuses paths through symbolic links, and inputs beside the job
    work = os.path.realpath(args.work)
    inputs = os.path.join(work, "in")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(inputs)
    result_path = os.path.join(work, "result.txt")
    netlist_source = os.path.realpath(args.netlist)

    def record(code, verdict, seconds, counts):
        with open(result_path, "w") as handle:
            handle.write(f"top {args.top}\n")
            handle.write(f"netlist {netlist_source}\n")
            handle.write(f"size {' '.join(args.defines + args.parameters) or 'full'}\n")
            handle.write(f"cells {counts.get('cells', 0)}\n")
            handle.write(f"macros {counts.get('macros', 0)}\n")
            handle.write(f"physical {counts.get('physical', 0)}\n")
            handle.write(f"exit {code}\n")
            handle.write(f"verdict {verdict}\n")
            handle.write(f"wall_seconds {seconds:.0f}\n")
        print(f"eqcheck {args.top}: {verdict} (exit {code}), {counts.get('cells', 0)} cells, "
              f"{counts.get('macros', 0)} macros, {seconds:.0f} s; {result_path}")

    if not os.path.isfile(netlist_source):
        record(5, f"netlist {netlist_source} not found", 0, {})
        return 1

    # reference: the RTL as word-level cells, macros as boxes
    sources = []
    for list_file in args.sources:
        sources += list_files(list_file)
    ref_cmd = ["gatesyn", "ref", "--top", args.top, "-o", os.path.join(inputs, "ref.v"),
               "--findings", os.path.join(inputs, "ref.findings")]
    for macro in args.macros:
        ref_cmd += ["--blackbox", macro]
    for define in args.defines:
        ref_cmd += ["-D", define]
    for parameter in args.parameters:
        ref_cmd += ["-G", parameter]
    ref_cmd += sources
    with open(os.path.join(work, "ref.log"), "w") as log:
        status = subprocess.run(ref_cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        record(4, f"reference not written (gatesyn ref exit {status}, see ref.log)", 0, {})
        return 1

    # findings that let an x of the reference be read as any value
    kinds = set()
    with open(os.path.join(inputs, "ref.findings")) as handle:
        for line in handle:
            fields = line.split()
            if fields and not line.startswith(("generated-by", "#")):
                kinds.add(fields[0])
    if "stop" in kinds:
        record(4, "reference stopped (findings: stop)", 0, {})
        return 1
    loose = sorted(kinds & {"x", "undriven", "full_case", "parallel_case", "z", "latch"})

    shutil.copyfile(netlist_source, os.path.join(inputs, "net.v"))
    counts = count_cells(os.path.join(inputs, "net.v"), set(args.macros))
    hints = []
    if args.hints and os.path.isdir(args.hints):
        shutil.copytree(os.path.realpath(args.hints), os.path.join(inputs, "stages"))
        hints = ["in/stages"]

    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quote_list(args.libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quote_list(args.clocks)}",
    ]
    # with several clocks the pulse guard is off, so crossings stay unchecked
    if len(args.clocks) > 1:
        job.append("control_rule: off")
    if counts["physical"] > 0:
        job.append(f"ignored_cells: {quote_list(PHYSICAL_CELLS)}")
    if hints:
        job.append(f"hints: {quote_list(hints)}")
    job += [
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    with open(os.path.join(work, "job.yaml"), "w") as handle:
        handle.write("\n".join(job) + "\n")

    start = time.time()
    with open(os.path.join(work, "run.log"), "w") as log:
        try:
            code = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=args.wall + 300).returncode
        except subprocess.TimeoutExpired:
            code = -1
    seconds = time.time() - start
    verdict = EXIT_WORDS.get(code, "killed after the wall budget" if code == -1 else "unknown exit")
    with open(os.path.join(work, "run.log")) as handle:
        lines = [line.strip() for line in handle if "Verdict:" in line]
    if lines:
        verdict += "; " + lines[-1].split("Verdict:", 1)[1].strip()
    if loose:
        verdict += f"; reference findings: {', '.join(loose)}"
    record(code, verdict, seconds, counts)
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
