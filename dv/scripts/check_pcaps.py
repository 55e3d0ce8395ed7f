#!/usr/bin/env python3
# =============================================================================
# check_pcaps.py : decode every transmitted frame of the top-level tests
# =============================================================================
"""Runs tshark's GOOSE, PRP and HSR dissectors over the pcap files that each
top-level test of dv/tb/tests.txt and dv/tb/*/tests.txt wrote into its +out
folder, and fails on a malformed packet or
an expert item of warning severity or above. A passed test without its
capture files fails too. Tests listed in dv/known_issues.txt are skipped and
said to be.
"""

import glob
import os
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BAD = '_ws.malformed || _ws.expert.severity >= "Warning"'


def tshark_count(path, display_filter):
    proc = subprocess.run(["tshark", "-n", "-r", path, "-Y", display_filter],
                          capture_output=True, text=True)
    if proc.returncode != 0:
        raise RuntimeError(f"tshark failed on {path}: {proc.stderr.strip()}")
    return [line for line in proc.stdout.splitlines() if line.strip()]


def main():
    known = set()
    known_path = os.path.join(ROOT, "dv", "known_issues.txt")
    if os.path.exists(known_path):
        with open(known_path) as handle:
            known = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}

    failures, files, frames, goose, prp, hsr, skipped = [], 0, 0, 0, 0, 0, []
    lists = [os.path.join(ROOT, "dv", "tb", "tests.txt")]
    lists += sorted(glob.glob(os.path.join(ROOT, "dv", "tb", "*", "tests.txt")))
    lines = []
    for path in lists:
        with open(path) as handle:
            lines += handle.readlines()
    for line in lines:
        fields = shlex.split(line.split("#", 1)[0])
        if not fields:
            continue
        name = fields[0]
        outs = [f.split("=", 1)[1] for f in fields if f.startswith("+out=")]
        if name in known:
            skipped.append(name)
            continue
        if not outs:
            failures.append(f"{name}: no +out folder")
            continue
        pcaps = sorted(glob.glob(os.path.join(ROOT, outs[0], "*.pcap")))
        if not pcaps:
            failures.append(f"{name}: no capture file in {outs[0]}")
            continue
        for path in pcaps:
            files += 1
            frames += len(tshark_count(path, "frame"))
            goose += len(tshark_count(path, "goose"))
            prp += len(tshark_count(path, "prp"))
            hsr += len(tshark_count(path, "hsr"))
            for bad in tshark_count(path, BAD):
                failures.append(f"{os.path.relpath(path, ROOT)}: {bad.strip()}")

    for name in skipped:
        print(f"pcap check skipped for known issue {name}")
    for failure in failures:
        print(f"pcap: {failure}")
    print(f"pcap: {files} files, {frames} frames, {goose} GOOSE, {prp} with PRP trailer, "
          f"{hsr} with HSR tag, {len(failures)} faults")
    return 1 if failures or files == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
