#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : checks gatesyn reports and writes syn/summary.rst
# =============================================================================
"""Read the reports that tools/synth.tcl leaves in one folder per run.

--check DIR       check one run: every report is there and parses, no clock
                  was given up (FLOW-042), no endpoint has negative slack
                  at the slow corner, and an HSR run holds no fakeregfile
                  macro. The layout estimate (FLOW-040) is printed but
                  decides nothing: a run passes on its endpoints.
--write FILE ROOT write the summary of every run below ROOT into FILE.
"""

import argparse
import re
import sys
from pathlib import Path

MACRO_RE = re.compile(r"^(fakeram\w*|fakeregfile\w*)$")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)")
STARTPOINT_RE = re.compile(r"^Startpoint (\S+), rising edge of (\S+)")
CROSS_RE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)")
ESTIMATE_RE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)$")
ESTIMATE_MET_RE = re.compile(r"is met with (-?\d+) ps to spare")
ESTIMATE_MISS_RE = re.compile(r"missed by (\d+) ps")
HEADROOM_RE = re.compile(r"\[FLOW-041\] .*a build for speed would have some (-?\d+) ps to spare")

UNIT_ORDER = ["clk", "gmii_rx", "classify", "dd", "regs", "gsub", "gpub", "tx"]
HSR_UNIT_ORDER = ["hsr_parse", "hsr_dd", "hsr_fwd", "hsr_tx", "hsr_host", "hsr_regs"]

# whole-design runs: folder name, top module and the target that makes it
WHOLE_RUNS = [("top", "tbr_prp", "make synth-prp"), ("hsr", "tbr_hsr", "make synth-hsr")]


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Parsers
# -----------------------------------------------------------------------------

def read_key_values(path):
    values = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("slacks are by"):
            continue
        match = re.match(r"^([a-z_ ]+?)\s+(-?[\d.]+|none)(\s+\S+)?$", line.strip())
        if match:
            values[match.group(1)] = match.group(2)
        elif line.startswith("target "):
            values["target"] = line[len("target "):].strip()
        elif line.startswith("sources "):
            values["sources"] = line[len("sources "):].strip()
        elif re.match(r"^effort \w+$", line):
            values["effort"] = line.split()[1]
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    return values


def read_cells(path):
    """Cells and area of each module, and cell counts of the whole design."""
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (\S+(?: \S+)?) ===$", line)
        if header:
            current = {"cells": None, "area": None, "types": {}}
            modules[header.group(1)] = current
            continue
        if current is None:
            continue
        total = re.match(r"^\s+(\d+)\s+([\d.]+) cells$", line)
        if total:
            current["cells"] = int(total.group(1))
            current["area"] = float(total.group(2))
            continue
        cell = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if cell:
            current["types"][cell.group(3)] = int(cell.group(1))
    if not modules or any(m["cells"] is None for m in modules.values()):
        raise ReportError(f"{path}: no cell totals")
    whole = modules.get("design hierarchy")
    if whole is None:
        if len(modules) != 1:
            raise ReportError(f"{path}: several modules and no design total")
        whole = next(iter(modules.values()))
    return modules, whole


def read_worst_path(path):
    """Worst endpoint of one capture clock, or None where no path ends there."""
    text = path.read_text()
    lines = text.splitlines()
    for index, line in enumerate(lines):
        match = ENDPOINT_RE.match(line)
        if match:
            start = None
            if index + 1 < len(lines):
                start_match = STARTPOINT_RE.match(lines[index + 1])
                if start_match:
                    start = start_match.group(1)
            return {"end": match.group(1), "slack": float(match.group(2)), "start": start}
    if text.strip() and "No paths" not in text and "no path" not in text.lower():
        raise ReportError(f"{path}: no endpoint line")
    return None


def read_crossings(path):
    rows = []
    for line in path.read_text().splitlines():
        match = CROSS_RE.match(line)
        if match:
            rows.append((match.group(3), match.group(1), float(match.group(2))))
        elif line.strip() and "No paths" not in line and "no path" not in line.lower():
            raise ReportError(f"{path}: unparsed line: {line}")
    return rows


def read_memories(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^(\S+) (\S+): (\d+) x (\d+) = (\d+) bits", line)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line}")
        rows.append((match.group(2), int(match.group(3)), int(match.group(4))))
    return rows


def read_log(path):
    text = path.read_text()
    estimate = None
    for line in text.splitlines():
        match = ESTIMATE_RE.search(line)
        if match:
            verdict = match.group(4)
            met = ESTIMATE_MET_RE.search(verdict)
            miss = ESTIMATE_MISS_RE.search(verdict)
            if met:
                spare = int(met.group(1))
            elif miss:
                spare = -int(miss.group(1))
            else:
                raise ReportError(f"{path}: estimate line not understood: {line}")
            estimate = {"cells": int(match.group(1)), "registers": int(match.group(2)),
                        "area": float(match.group(3)), "spare": spare}
        headroom = HEADROOM_RE.search(line)
        if headroom and estimate is not None:
            estimate["headroom"] = int(headroom.group(1))
    if estimate is None:
        raise ReportError(f"{path}: no layout estimate line")
    given_up = [line for line in text.splitlines() if "FLOW-042" in line]
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    return estimate, given_up, errors


def read_run(folder):
    folder = Path(folder)
    for name in ["results.rpt", "cells.rpt", "clocks.txt", "memories.rpt", "runtime.txt",
                 "synth.log", "netlist.v", "negative.rpt"]:
        if not (folder / name).is_file():
            raise ReportError(f"{folder}: {name} is missing")
    run = {"name": folder.name}
    run["results"] = read_key_values(folder / "results.rpt")
    run["runtime"] = read_key_values(folder / "runtime.txt")
    for key in ["target", "sources"]:
        if key not in run["runtime"]:
            raise ReportError(f"{folder}: runtime.txt has no {key}")
    run["modules"], run["whole"] = read_cells(folder / "cells.rpt")
    run["memories"] = read_memories(folder / "memories.rpt")
    run["estimate"], run["given_up"], run["errors"] = read_log(folder / "synth.log")
    run["clocks"] = {}
    clock_names = (folder / "clocks.txt").read_text().split()
    if not clock_names:
        raise ReportError(f"{folder}: no clock")
    for clock in clock_names:
        report = folder / f"paths_{clock}.rpt"
        if not report.is_file():
            raise ReportError(f"{report} is missing")
        run["clocks"][clock] = read_worst_path(report)
    run["negative"] = read_crossings(folder / "negative.rpt")
    run["crossings"] = {}
    for source in clock_names:
        for sink in clock_names:
            if source != sink:
                report = folder / f"cross_{source}_{sink}.rpt"
                if not report.is_file():
                    raise ReportError(f"{report} is missing")
                run["crossings"][(source, sink)] = read_crossings(report)
    run["macros"] = {cell: count for cell, count in run["whole"]["types"].items()
                     if MACRO_RE.match(cell)}
    return run


# -----------------------------------------------------------------------------
# Check of one run
# -----------------------------------------------------------------------------

def failures(run):
    """Reasons the run fails, empty when it passes."""
    reasons = []
    for line in run["given_up"]:
        reasons.append(f"clock given up: {line.strip()}")
    for line in run["errors"]:
        reasons.append(line.strip())
    for clock, worst in run["clocks"].items():
        if worst is not None and worst["slack"] < 0:
            reasons.append(f"{clock} worst slack {worst['slack']:.1f} ps")
    if run["negative"]:
        reasons.append(f"{len(run['negative'])} endpoints with negative slack, worst "
                       f"{min(slack for _, _, slack in run['negative']):.1f} ps")
    # the HSR node takes no small register-file macros, whose pins the router
    # could not reach in the layouts of tbr_prp
    if run["name"].split("-")[0] in ["hsr"] + HSR_UNIT_ORDER:
        for cell, count in sorted(run["macros"].items()):
            if cell.startswith("fakeregfile"):
                reasons.append(f"{cell} x {count} in an HSR netlist")
    return reasons


def check(folder):
    try:
        run = read_run(folder)
    except ReportError as error:
        print(f"FAIL {error}")
        return 1
    status = 0
    results = run["results"]
    print(f"{run['runtime']['target']}: {results['cells']} cells, {results['registers']} "
          f"registers, area {results['area']} um2, {results['cpu']} s CPU, "
          f"{results['peak memory']} MB, {run['runtime'].get('wall_seconds', '?')} s wall, "
          f"sources {run['runtime']['sources']}")
    for clock, worst in run["clocks"].items():
        if worst is None:
            print(f"  {clock}: no path")
            continue
        verdict = "met" if worst["slack"] >= 0 else "negative"
        print(f"  {clock}: worst slack {worst['slack']:.1f} ps ({verdict}) "
              f"{worst['start']} -> {worst['end']}")
    estimate = run["estimate"]
    print(f"  layout estimate (no verdict): {estimate['spare']} ps to spare on the tightest"
          " clock" + (f", some {estimate['headroom']} ps for a speed build"
                      if "headroom" in estimate else ""))
    for reason in failures(run):
        print(f"  FAIL {reason}")
        status = 1
    if run["macros"]:
        print("  macros: " + ", ".join(f"{name} x{count}" for name, count in
                                         sorted(run["macros"].items())))
    return status


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

def table(caption, header, rows):
    lines = [caption, "", ".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}" for cell in row[1:])
    lines.append("")
    return lines


def group_name(pin):
    """A register pin with its bit indexes and cell tag folded, as u_x.q[*]/D."""
    pin = re.sub(r"\$[A-Za-z0-9_]+", "", pin)
    return re.sub(r"\[\d+\]", "[*]", pin)


def slack_text(worst):
    if worst is None:
        return "no path"
    return f"{worst['slack']:.1f}"


def module_table(top, top_module, target):
    """Cells, area and macros of each kept module of one whole-design run."""
    if top is None:
        return [f"The whole design ``{top_module}`` has not been synthesized (``{target}``),",
                "so there is no area by unit within it.", ""]
    rows = []
    names = [name for name in top["modules"] if name != "design hierarchy"]
    plain = {name: re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", name) for name in names}
    seen = {}
    for name in sorted(names, key=lambda name: (plain[name] == top_module, plain[name])):
        module = top["modules"][name]
        label = f"``{plain[name]}``"
        if list(plain.values()).count(plain[name]) > 1:
            seen[plain[name]] = seen.get(plain[name], 0) + 1
            label += f" (copy {seen[plain[name]]})"
        if plain[name] == top_module:
            label += " (top level only)"
        macros = ", ".join(f"``{cell}`` x {count}" for cell, count in
                           sorted(module["types"].items()) if MACRO_RE.match(cell))
        rows.append([label, module["cells"], f"{module['area']:.1f}", macros or "none"])
    rows.append(["whole design", top["whole"]["cells"], f"{top['whole']['area']:.1f}",
                 ", ".join(f"``{cell}`` x {count}" for cell, count in
                           sorted(top["macros"].items())) or "none"])
    return table(f"Within the whole design (``{top['runtime']['target']}``), each unit is"
                 " kept as a module; its row counts its own cells, macros included.",
                 ["Module", "Cells", "Area", "Macros"], rows)


# The section headed "Run record" (title and "=" rule) closes the summary. It
# is written by hand and kept as it stands when the tables are written again.
RECORD_TITLE = "Run record"


def run_record(summary):
    path = Path(summary)
    if not path.is_file():
        return []
    lines = path.read_text(encoding="utf-8").splitlines()
    for index in range(len(lines) - 1):
        if lines[index] == RECORD_TITLE and lines[index + 1] == "=" * len(RECORD_TITLE):
            return lines[index:]
    return []


def write(summary, root):
    root = Path(root)
    runs = []
    for folder in sorted(root.iterdir()):
        if folder.is_dir() and (folder / "runtime.txt").is_file():
            runs.append(read_run(folder))
    if not runs:
        raise ReportError(f"{root}: no synthesis run")
    names = [name for unit in ["top"] + UNIT_ORDER + ["hsr"] + HSR_UNIT_ORDER
             for name in (unit, f"{unit}-high")]
    order = {name: index for index, name in enumerate(names)}
    runs.sort(key=lambda run: order.get(run["name"], len(order)))

    lines = ["=================", "Synthesis results", "=================", "",
             "This file is written by ``make synth-summary`` from the reports of the",
             "targets named in each table (the tools are described in ``tools/``). The",
             "libraries are the ASAP7 slow-corner (SS) RVT cells and the fakeram macros,",
             "at a core clock of 1,739 ps (575 MHz) and GMII clocks of 8,000 ps.",
             "Each run names the commit of its sources, marked where rtl/ had local",
             "changes at the start of the run.",
             "Slack is in ps and area in square micrometres. The closing Run record",
             "is written by hand and kept as it stands.", "",
             "A run passes only when no endpoint has negative slack at the slow corner",
             "with the clocks at these periods, and no clock was relaxed by synthesis.",
             "The layout estimate is given for information and decides nothing. A run",
             "whose clock was relaxed to cover one long path gives no estimate of the",
             "stated clock, and a met estimate does not make up for a negative endpoint.",
             ""]

    lines += ["1. Timing", "=========", ""]
    lines += ["The slack of each endpoint is timed with ideal clocks and wires by",
              "fan-out. The layout estimate counts wires, the clock tree and port buffers,",
              "and builds paths between registers 5% longer than the libraries say, as",
              "margin for layout. It gives the slack of the tightest clock, so the two",
              "figures differ.", ""]
    rows = []
    for run in runs:
        estimate = run["estimate"]
        worst = [w["slack"] for w in run["clocks"].values() if w is not None]
        rows.append([f"``{run['runtime']['target']}``",
                     "fail" if failures(run) else "pass", len(run["negative"]),
                     f"{min(worst):.1f}" if worst else "no path", f"{estimate['spare']}",
                     str(estimate.get("headroom", "not given"))])
    lines += table("The table gives the verdict of each run, its number of endpoints with"
                   " negative slack and its worst slack, then the layout estimate and the"
                   " time that a build for speed would have to spare by a guess without"
                   " loads.",
                   ["Target", "Verdict", "Negative endpoints", "Worst slack",
                    "Estimate slack", "Speed build spare"], rows)
    rows = []
    for run in runs:
        for clock, worst in run["clocks"].items():
            path = "" if worst is None else f"``{worst['start']}`` to ``{worst['end']}``"
            rows.append([f"``{run['runtime']['target']}``", clock, slack_text(worst), path])
    lines += table("The table gives the worst path into each clock.",
                   ["Target", "Clock", "Slack", "Worst path"], rows)

    rows = []
    for run in runs:
        groups = {}
        for start, end, slack in run["negative"]:
            key = (group_name(start), group_name(end))
            count, worst = groups.get(key, (0, 0.0))
            groups[key] = (count + 1, min(worst, slack))
        for (start, end), (count, worst) in sorted(groups.items(), key=lambda item: item[1][1]):
            rows.append([f"``{run['runtime']['target']}``", f"``{start}`` to ``{end}``", count,
                         f"{worst:.1f}"])
    if rows:
        lines += table("The table groups the endpoints with negative slack by register"
                       " (bits folded), with their count and worst slack.",
                       ["Target", "Path", "Endpoints", "Worst slack"], rows)
    else:
        lines += ["No endpoint has negative slack.", ""]

    lines += ["2. Cells and area", "=================", ""]
    rows = []
    for run in runs:
        results = run["results"]
        rows.append([f"``{run['runtime']['target']}``", run["runtime"]["sources"],
                     results["cells"], results["registers"],
                     f"{float(results['area']):.1f}", results["cpu"],
                     run["runtime"].get("wall_seconds", "not recorded"),
                     results["peak memory"]])
    lines += table("The table gives each run's sources (commit), netlist and cost.",
                   ["Target", "Sources", "Cells", "Registers", "Area", "CPU s", "Wall s",
                    "Peak MB"], rows)

    for folder, top_module, target in WHOLE_RUNS:
        lines += module_table(next((run for run in runs if run["name"] == folder), None),
                              top_module, target)

    lines += ["3. Macros and memories", "======================", ""]
    rows = []
    for run in runs:
        macros = ", ".join(f"``{name}`` x {count}" for name, count in
                           sorted(run["macros"].items())) or "none"
        memories = ", ".join(f"``{name}`` {depth} x {width}" for name, depth, width in
                             run["memories"]) or "none"
        rows.append([f"``{run['runtime']['target']}``", macros, memories])
    lines += table("The table gives the macros in each netlist and the memories built from"
                   " registers.", ["Target", "Macros", "Memories in registers"], rows)

    lines += run_record(summary)
    Path(summary).write_text("\n".join(lines).rstrip() + "\n", encoding="utf-8")


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--check", metavar="DIR")
    parser.add_argument("--write", nargs=2, metavar=("FILE", "ROOT"))
    args = parser.parse_args()
    if args.check:
        return check(args.check)
    if args.write:
        try:
            write(*args.write)
        except ReportError as error:
            print(f"FAIL {error}")
            return 1
        return 0
    parser.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
