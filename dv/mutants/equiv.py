#!/usr/bin/env python3
# =============================================================================
# equiv.py : equivalence check of a waived mutant against the original
# =============================================================================
"""Runs by hand, not in CI: python3 dv/mutants/equiv.py [ID ...]

Without IDs it takes every row of mutants.tsv that carries a waiver. The
mutated line is applied to a copy of the RTL, as run.py does, and the module
of that file is compared with the original by eqy, partition by partition
with the sby strategy (k-induction over 20 steps from the matched inputs of
each partition). The result of each mutant is the line printed for it.
"""

import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutants_equiv")
KEYS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]


def load():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            rows.append(dict(zip(KEYS, line.rstrip("\n").split("\t"))))
    return rows


def file_list(unit):
    """Packages, wrappers, macro models and the unit's own files, in order."""
    files = ["rtl/pkg/tbr_pkg.sv"]
    for name in ("rtl/macros/macros_sim.f", "rtl/common/tbr_common.f", f"rtl/{unit}/tbr_{unit}.f"):
        with open(os.path.join(ROOT, name)) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith(("#", "//", "+", "-")) and line not in files:
                    files.append(line)
    return files


def mutate(row, side):
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(side, "rtl"))
    path = os.path.join(side, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].split("//", 1)[0].strip() != row["old"]:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def design(side, files, top):
    paths = " ".join(os.path.join(side, name) for name in files)
    return (f"read_slang -D SYNTHESIS --top {top} {paths}\n"
            f"prep -top {top}\n"
            "memory_map\n"
            "opt_clean\n")


def check(row):
    work = os.path.join(BUILD, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gold = os.path.join(work, "gold")
    gate = os.path.join(work, "gate")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(gold, "rtl"))
    if not mutate(row, gate):
        return "line changed, no proof run"
    top = os.path.splitext(os.path.basename(row["file"]))[0]
    files = file_list(row["unit"])
    config = os.path.join(work, f"{row['id']}.eqy")
    with open(config, "w") as handle:
        handle.write("[gold]\n" + design(gold, files, top) + "\n")
        handle.write("[gate]\n" + design(gate, files, top) + "\n")
        # The sat strategy is left out: it passed a register whose reset value
        # differs, which the sby strategy finds.
        handle.write("[strategy sby]\nuse sby\ndepth 20\nengine smtbmc bitwuzla\n")
    log = os.path.join(work, "eqy.log")
    with open(log, "w") as handle:
        proc = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "eqy"), config],
                              cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                              env=dict(os.environ, TMPDIR="/tmp"))
    with open(log) as handle:
        text = handle.read()
    proved = len(set(re.findall(r"Proved equivalence of partition '([^']+)'", text)))
    failed = sorted(set(re.findall(r"Could not prove equivalence of partition '([^']+)'"
                                   r" using strategy '\w+': ([^\n]+)", text)))
    if proc.returncode == 0 and "Successfully proved" in text:
        verdict = f"equivalent ({proved} partitions proved)"
    else:
        verdict = (f"not proven (eqy exit {proc.returncode}, {proved} partitions proved, "
                   "open: " + "; ".join(f"{name} ({why})" for name, why in failed) + ")")
    return f"{verdict}, see {os.path.relpath(log, ROOT)}"


def main():
    rows = load()
    wanted = sys.argv[1:] or [row["id"] for row in rows if row.get("waiver", "-") != "-"]
    status = 0
    for ident in wanted:
        row = next((row for row in rows if row["id"] == ident), None)
        if row is None:
            print(f"{ident}: no such row")
            status = 1
            continue
        result = check(row)
        print(f"{ident} {row['file']}:{row['line']}: {result}")
        if not result.startswith("equivalent"):
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
