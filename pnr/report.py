#!/usr/bin/env python3
# =============================================================================
# report.py : pass check and summary of the layout runs
# =============================================================================
"""Check layout runs and write their summary.

report.py --check RUN_DIR               one run; exit 1 on any miss
report.py --write OUT.rst RUN_DIR...    the summary table of several runs

A run passes when the flow finished, every net is routed, the router left no
DRC violation, and no endpoint has negative setup or hold slack at the WC and
BC corners. A report or section that is missing or cannot be read is a miss.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK_LINE = re.compile(r"\s(-?\d+(?:\.\d+)?)\s+\((MET|VIOLATED)\)\s*$")
DESIGN_AREA = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.")
CELL_ROW = re.compile(r"^\s+(.+?)\s+(\d+)\s+(\d+(?:\.\d+)?)\s*$")
DRC_COUNT = re.compile(r"Number of violations = (\d+)")
MACRO_INSTANCE = re.compile(r"^\s*(fakeram\w*|fakeregfile\w*)\s+\S+\s*\(")
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
STOPPED_STEP = re.compile(r"\[\S*Makefile:\d+: do-(\S+?)\] Error")
SDC_PORTS = re.compile(r"\[get_ports \{([^}]*)\}\]")


class Miss(Exception):
    """A report that is missing or cannot be read."""


# =============================================================================
# Readers
# =============================================================================


def read_text(path):
    if not path.is_file():
        raise Miss(f"missing {path}")
    return path.read_text(errors="replace")


def read_run_file(run_dir):
    fields = {}
    for line in read_text(run_dir / "run.txt").splitlines():
        key, _, value = line.partition(" ")
        fields[key] = value.strip()
    for key in ("target", "size", "sources", "flow_status", "wall_seconds"):
        if key not in fields:
            raise Miss(f"{run_dir}/run.txt has no {key}")
    return fields


def read_slacks(path):
    """Slacks of an end-format report; None where it found no path."""
    text = read_text(path)
    if "No paths found." in text:
        return None
    slacks = []
    for line in text.splitlines():
        match = SLACK_LINE.search(line)
        if match:
            slacks.append(float(match.group(1)))
    if not slacks:
        raise Miss(f"no slack read in {path}")
    return slacks


def read_timing(report_dir):
    timing = {}
    for corner in CORNERS:
        for check in CHECKS:
            prefix = report_dir / f"6_check_{corner}_{check}"
            worst = read_slacks(Path(f"{prefix}_worst.rpt"))
            if worst is None:
                raise Miss(f"no {check} path timed at {corner} in {prefix}_worst.rpt")
            negative = read_slacks(Path(f"{prefix}_negative.rpt")) or []
            negative = [slack for slack in negative if slack < 0]
            timing[(corner, check)] = {
                "worst": min(worst),
                "wns": min([0.0] + negative),
                "tns": sum(negative),
                "failing": len(negative),
            }
    return timing


def read_drc(log_dir, report_dir):
    counts = DRC_COUNT.findall(read_text(log_dir / "5_2_route.log"))
    if not counts:
        raise Miss(f"no violation count in {log_dir}/5_2_route.log")
    markers = read_text(report_dir / "5_route_drc.rpt").count("violation type")
    return max(int(counts[-1]), markers)


def read_wiring(report_dir):
    fields = {}
    for line in read_text(report_dir / "6_check_wiring.rpt").splitlines():
        key, _, value = line.partition(" ")
        fields.setdefault(key, value)
    if "unrouted_nets" not in fields or "signal_nets" not in fields:
        raise Miss(f"no net count in {report_dir}/6_check_wiring.rpt")
    return int(fields["signal_nets"]), int(fields["unrouted_nets"])


def read_cells(log_dir):
    text = read_text(log_dir / "6_report.log")
    area = None
    for line in text.splitlines():
        match = DESIGN_AREA.match(line)
        if match:
            area = (float(match.group(1)), float(match.group(2)))
    if area is None:
        raise Miss(f"no design area in {log_dir}/6_report.log")
    rows = {}
    table = text.split("Cell type report:")
    if len(table) < 2:
        raise Miss(f"no cell type report in {log_dir}/6_report.log")
    for line in table[-1].splitlines()[1:]:
        match = CELL_ROW.match(line)
        if not match:
            break
        rows[match.group(1)] = int(match.group(2))
    if "Total" not in rows:
        raise Miss(f"no cell total in {log_dir}/6_report.log")
    cells = rows["Total"] - rows.get("Fill cell", 0) - rows.get("Tap cell", 0)
    return cells, area


def read_macros(netlist):
    return sum(1 for line in read_text(netlist).splitlines() if MACRO_INSTANCE.match(line))


def read_port_delays(results_dir):
    """Data ports of the routed netlist that lack a minimum or a maximum delay."""
    ports = []
    for line in read_text(results_dir / "6_final.v").splitlines():
        match = PORT_DECLARATION.match(line)
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                ports.append(name)
            else:
                step = 1 if int(high) >= int(low) else -1
                ports += [f"{name}[{bit}]" for bit in range(int(low), int(high) + step, step)]
    if not ports:
        raise Miss(f"no port read in {results_dir}/6_final.v")

    clock_ports = set()
    delays = {}
    for line in read_text(results_dir / "6_final.sdc").splitlines():
        names = [name for group in SDC_PORTS.findall(line) for name in group.split()]
        if line.startswith("create_clock"):
            clock_ports.update(names)
        elif line.startswith(("set_input_delay", "set_output_delay")):
            sides = {"min", "max"}
            if " -min " in line and " -max " not in line:
                sides = {"min"}
            elif " -max " in line and " -min " not in line:
                sides = {"max"}
            for name in names:
                delays.setdefault(name, set()).update(sides)
    return [port for port in ports
            if port not in clock_ports and delays.get(port, set()) != {"min", "max"}]


def read_run(run_dir):
    """Figures of one run and the list of its misses."""
    unit = run_dir.name
    report_dir = run_dir / "reports" / "asap7" / unit / "base"
    log_dir = run_dir / "logs" / "asap7" / unit / "base"
    results_dir = run_dir / "results" / "asap7" / unit / "base"
    run = {"unit": unit, "target": f"make pnr-{unit}", "misses": []}
    readers = (
        ("run", lambda: read_run_file(run_dir)),
        ("timing", lambda: read_timing(report_dir)),
        ("drc", lambda: read_drc(log_dir, report_dir)),
        ("wiring", lambda: read_wiring(report_dir)),
        ("cells", lambda: read_cells(log_dir)),
        ("macros", lambda: read_macros(results_dir / "6_final.v")),
        ("undelayed", lambda: read_port_delays(results_dir)),
    )
    for key, reader in readers:
        try:
            run[key] = reader()
        except Miss as miss:
            run[key] = None
            run["misses"].append(str(miss))

    if run["run"] and run["run"]["flow_status"] != "0":
        run["misses"].insert(0, f"the flow stopped with status {run['run']['flow_status']}"
                             f"{stopped_step(run_dir / 'flow.log')}")
    if run["timing"]:
        for (corner, check), figures in run["timing"].items():
            if figures["failing"] or figures["worst"] < 0:
                run["misses"].append(
                    f"{check} at {corner}: {figures['failing']} endpoints negative, "
                    f"worst {figures['worst']:.2f} ps"
                )
    if run["drc"]:
        run["misses"].append(f"{run['drc']} router DRC violations")
    if run["undelayed"]:
        shown = ", ".join(run["undelayed"][:4])
        run["misses"].append(
            f"{len(run['undelayed'])} data ports without both a minimum and a maximum delay ({shown})"
        )
    if run["wiring"] and run["wiring"][1]:
        run["misses"].append(f"{run['wiring'][1]} unrouted nets")
    run["misses"] = list(dict.fromkeys(run["misses"]))
    return run


def stopped_step(flow_log):
    """The flow step that failed, as the flow's make names it."""
    if not flow_log.is_file():
        return ""
    match = STOPPED_STEP.search(flow_log.read_text(errors="replace"))
    return f" at step {match.group(1)}" if match else ""


# =============================================================================
# Summary
# =============================================================================


def cell(value, fmt="{}"):
    return "not read" if value is None else fmt.format(value)


def list_table(intro, header, rows):
    lines = [intro, "", ".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {item}" for item in row[1:])
    lines.append("")
    return lines


# The section headed "Run record" (title and "=" rule) closes the summary. It
# is written by hand and kept as it stands when the tables are written again.
RECORD_TITLE = "Run record"


def run_record(out_path):
    path = Path(out_path)
    if not path.is_file():
        return []
    lines = path.read_text(encoding="utf-8").splitlines()
    for index in range(len(lines) - 1):
        if lines[index] == RECORD_TITLE and lines[index + 1] == "=" * len(RECORD_TITLE):
            return lines[index:]
    return []


def write_summary(out_path, runs):
    lines = [
        "==============",
        "Layout results",
        "==============",
        "",
        "This file is written by ``make pnr-summary`` (``pnr/report.py``) from the",
        "reports of the layout runs in ``build/pnr``. Each unit is synthesized,",
        "then placed and routed in the ASAP7 flow with ``pnr/config.mk`` and",
        "``syn/tbr_unit.sdc``, at a core clock of 1,739 ps (575 MHz) and GMII",
        "clocks of 8,000 ps (125 MHz). The tools are described in ``tools/``.",
        "The closing Run record is written by hand and kept as it stands.",
        "Slack is in ps, area in square micrometres and run time in seconds.",
        "",
        "A run passes only when every net is routed, the router leaves no DRC",
        "violation, and no endpoint has negative setup or hold slack at the slow",
        "(WC) and fast (BC) corners, timed on the extracted parasitics of the",
        "routed design. Every port but the clocks must carry a minimum and a",
        "maximum delay in the routed design's constraints.",
        "",
        "1. Runs",
        "=======",
        "",
    ]
    rows = []
    for run in runs:
        info = run["run"] or {}
        cells = run["cells"]
        rows.append([
            f"``{run['target']}``",
            info.get("size", "not read"),
            info.get("sources", "not read"),
            cell(cells and cells[0], "{:,}"),
            cell(run["macros"]),
            cell(cells and cells[1][0], "{:,.0f}"),
            cell(cells and cells[1][1], "{:.0f} %"),
            info.get("wall_seconds", "not read"),
            "pass" if not run["misses"] else "fail",
        ])
    lines += list_table(
        "The table gives the size of each unit, the commit of its sources, its standard cells without fill and tap cells, its macros, area and utilization, the run time of synthesis and layout together, and the verdict.",
        ["Target", "Size", "Sources", "Cells", "Macros", "Area", "Utilization", "Run time", "Verdict"],
        rows,
    )

    lines += ["2. Timing", "=========", ""]
    rows = []
    for run in runs:
        row = [f"``{run['target']}``"]
        for check in CHECKS:
            for corner in CORNERS:
                figures = run["timing"] and run["timing"][(corner, check)]
                row.append(
                    "not read" if not figures
                    else f"{figures['worst']:.1f} / {figures['tns']:.1f}"
                )
        rows.append(row)
    lines += list_table(
        "The table gives the worst slack and the total negative slack of each check at each corner, as worst / total.",
        ["Target", "Setup WC", "Setup BC", "Hold WC", "Hold BC"],
        rows,
    )

    lines += ["3. Routing", "==========", ""]
    rows = []
    for run in runs:
        wiring = run["wiring"]
        rows.append([
            f"``{run['target']}``",
            cell(wiring and wiring[0], "{:,}"),
            cell(wiring and wiring[1]),
            cell(run["drc"]),
            cell(run["undelayed"] if run["undelayed"] is None else len(run["undelayed"])),
        ])
    lines += list_table(
        "The table gives the signal nets of each unit, those left without a wire, the DRC violations that the router reports at its end, and the data ports that lack a minimum or a maximum delay.",
        ["Target", "Signal nets", "Unrouted nets", "DRC violations", "Ports without delays"],
        rows,
    )

    misses = [(run, miss) for run in runs for miss in run["misses"]]
    if misses:
        lines += ["4. Misses", "=========", "", "The runs that fail miss the following checks.", ""]
        lines += [f"* ``{run['target']}``: {miss}" for run, miss in misses]
        lines.append("")
    lines += run_record(out_path)
    Path(out_path).write_text("\n".join(lines).rstrip("\n") + "\n", encoding="utf-8")


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    mode = parser.add_mutually_exclusive_group(required=True)
    mode.add_argument("--check", metavar="RUN_DIR")
    mode.add_argument("--write", metavar="OUT")
    parser.add_argument("run_dirs", nargs="*")
    args = parser.parse_args()

    run_dirs = [args.check] if args.check else args.run_dirs
    if not run_dirs:
        parser.error("no run folder given")
    runs = [read_run(Path(run_dir)) for run_dir in run_dirs]

    if args.write:
        write_summary(args.write, runs)
    for run in runs:
        verdict = "pass" if not run["misses"] else "FAIL"
        timing = run["timing"] or {}
        figures = " ".join(
            f"{check}_{corner} {timing[(corner, check)]['worst']:.1f}"
            for corner in CORNERS for check in CHECKS if (corner, check) in timing
        )
        print(f"{run['target']}: {verdict} {figures}")
        for miss in run["misses"]:
            print(f"  {miss}")
    return 0 if all(not run["misses"] for run in runs) else 1


if __name__ == "__main__":
    sys.exit(main())
