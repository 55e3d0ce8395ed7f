#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy of the RTL and run its test
# =============================================================================
"""Runs every row of mutants.tsv. A mutant is killed when its test fails in
the simulator (a failed check, assertion or the cycle watchdog). A mutant
whose copy does not build, or whose line has changed, is reported and fails
the run until its row is removed. A surviving mutant fails the run unless its
row carries a waiver with a reason; a waiver that begins "proved equivalent"
records an equivalence proof and is not one of the two waivers allowed.
"""

import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutants")


def load():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            keys = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]
            rows.append(dict(zip(keys, fields)))
    return rows


def run_row(row):
    work = os.path.join(BUILD, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder),
                        ignore=shutil.ignore_patterns("build", "__pycache__"))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].split("//", 1)[0].strip() != row["old"]:
        return row, "line changed"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    runner = [sys.executable, "dv/scripts/run_tests.py", "--only", f"^{row['test']}$", "--jobs", "1"]
    build = subprocess.run(runner + ["--elab-only", "--build", os.path.join(work, "elab")],
                           cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return row, "no build"
    proc = subprocess.run(runner + ["--build", os.path.join(work, "test")],
                          cwd=work, capture_output=True, text=True)
    log = os.path.join(work, "test", row["test"], "sim.log")
    text = open(log).read() if os.path.exists(log) else ""
    if "TIMEOUT after" in text:
        return row, "survived (wall-clock time-out is no kill)"
    return row, "killed" if proc.returncode != 0 else "survived"


def main():
    rows = load()
    if not rows:
        print("mutant table is empty")
        return 1
    os.makedirs(BUILD, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        for row, outcome in pool.map(run_row, rows):
            results.append((row, outcome))
            print(f"{row['id']} {row['unit']:9s} {row['file']}:{row['line']} {row['operator']:12s} {outcome}",
                  flush=True)
    killed = sum(1 for _, outcome in results if outcome == "killed")
    # a survivor proved equivalent is no waiver and does not count to the two
    proved = [(r, o) for r, o in results
              if o.startswith("survived") and r["waiver"].startswith("proved equivalent")]
    waived = [(r, o) for r, o in results if o.startswith("survived") and r["waiver"] != "-" and
              (r, o) not in proved]
    bad = [(r, o) for r, o in results if o != "killed" and (r, o) not in waived and (r, o) not in proved]
    for row, outcome in proved:
        print(f"equivalent: {row['id']} {outcome}: {row['waiver']}")
    for row, outcome in waived:
        print(f"waived: {row['id']} {outcome}: {row['waiver']}")
    for row, outcome in bad:
        print(f"failed: {row['id']} {outcome}")
    print(f"mutants: {killed} killed, {len(proved)} proved equivalent, {len(waived)} waived, "
          f"{len(bad)} not killed")
    if len(waived) > 2:
        print("more than two waivers")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
