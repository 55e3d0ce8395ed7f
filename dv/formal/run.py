#!/usr/bin/env python3
# =============================================================================
# run.py : run the listed proofs in parallel, each under its time limit
# =============================================================================
"""Runs the proofs of proofs.tsv with SymbiYosys. A proof passes only when sby
exits 0 and reports PASS before its time limit; a time-out, an undecided
result, an error or a missing tool fails. A .sby file under dv/formal without
a row runs in the set ci under the default limit, so no proof is left out,
and a row without its file fails. Rows of another set than the one asked for
are reported as skipped, with their set.
"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "formal", "proofs.tsv")
SETS = ("ci", "long")
DEFAULT_LIMIT = 600


def load():
    rows = []
    with open(TABLE) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 3 or fields[2] not in SETS or not fields[1].isdigit():
                sys.exit(f"proofs.tsv:{number}: unparsed row: {line.rstrip()}")
            rows.append({"sby": fields[0], "limit": int(fields[1]), "set": fields[2]})
    return rows


def missing_tools(sby):
    """Programs the proof needs that are not on PATH."""
    need = ["sby", "yosys", "yosys-smtbmc"]
    section = ""
    with open(os.path.join(ROOT, sby)) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line.startswith("["):
                section = line
            elif section == "[engines]" and line:
                words = line.split()
                if words[0] == "abc":
                    need.append("yosys-abc")
                elif words[0] == "smtbmc":
                    solver = next((word for word in words[1:] if not word.startswith("-")),
                                  "yices")
                    need.append({"yices": "yices-smt2"}.get(solver, solver))
    return [tool for tool in need if shutil.which(tool) is None]


def run_proof(row, build):
    name = os.path.splitext(os.path.basename(row["sby"]))[0]
    work = os.path.join(build, name)
    log = os.path.join(build, name + ".log")
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    absent = missing_tools(row["sby"])
    if absent:
        return name, "FAIL", 0.0, "missing tool: " + ", ".join(absent)
    with open(log, "w") as handle:
        proc = subprocess.Popen(["sby", "-f", "-d", work, row["sby"]], cwd=ROOT, env=env,
                                stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=row["limit"])
        except subprocess.TimeoutExpired:
            # sby ends its solvers, which run in process groups of their own,
            # when it is terminated
            proc.terminate()
            try:
                proc.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
            code = None
    seconds = time.monotonic() - start
    if code is None:
        return name, "FAIL", seconds, f"time limit of {row['limit']} s reached"
    with open(log) as handle:
        text = handle.read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    if code == 0 and done and done[-1][0] == "PASS":
        # process time covers the solvers, as each level waits for its children
        cpu = sum(int(value) for value in re.findall(r"Elapsed process time .*\((\d+)\)", text))
        return name, "PASS", seconds, f"(process time {cpu} s)"
    status = done[-1][0] if done else "no result"
    return name, "FAIL", seconds, f"sby {status}, exit {code}, see {os.path.relpath(log, ROOT)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--set", default="ci", choices=SETS + ("all",))
    parser.add_argument("--only", default="", help="regular expression on proof names")
    args = parser.parse_args()

    rows = load()
    listed = {row["sby"] for row in rows}
    found = {os.path.relpath(path, ROOT)
             for path in glob.glob(os.path.join(ROOT, "dv", "formal", "*", "*.sby"))}
    failed = [f"{path}: listed but missing" for path in sorted(listed - found)]
    for path in sorted(found - listed):
        print(f"NOTE {path}: not listed in proofs.tsv, runs in set ci under {DEFAULT_LIMIT} s")
        rows.append({"sby": path, "limit": DEFAULT_LIMIT, "set": "ci"})

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    chosen = [row for row in rows if row["sby"] in found and
              (args.set == "all" or row["set"] == args.set) and
              re.search(args.only, row["sby"])]
    skipped = [row for row in rows if row["sby"] in found and row not in chosen]
    if not chosen:
        failed.append("no proof chosen")

    start = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # longest limits first, so the slow proofs start at once
        jobs = [pool.submit(run_proof, row, build)
                for row in sorted(chosen, key=lambda row: -row["limit"])]
        for job in concurrent.futures.as_completed(jobs):
            name, verdict, seconds, reason = job.result()
            results.append((name, verdict))
            print(f"{verdict} {name} {seconds:.0f} s {reason}".rstrip(), flush=True)
    wall = time.monotonic() - start

    for row in skipped:
        print(f"SKIP {os.path.basename(row['sby'])}: set {row['set']}, not asked for")
    for reason in failed:
        print(f"FAIL {reason}")
    passed = sum(1 for _, verdict in results if verdict == "PASS")
    fails = len(results) - passed + len(failed)
    print(f"formal wall time {wall:.0f} s on {args.jobs} jobs")
    print(f"formal: {passed} passed, {fails} failed, {len(skipped)} skipped")
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
