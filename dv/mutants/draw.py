#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults of a unit into the mutant table
# =============================================================================
"""Draws a unit's share of the 30 mutants of its block and appends them to mutants.tsv.

Lines are drawn once with shuf on a fixed random source. Each drawn line gets
the first operator of the fixed list that applies to it. Half of a unit's
share (rounded up) is drawn from control lines, the rest from data lines.
Rows are only ever added; a unit that already has rows is refused.

A row whose line is gone leaves the table; --add N then draws N more rows
of that unit, further down the same shuffled order, so the unit keeps its
share.

usage: draw.py UNIT TEST [--add N]
"""

import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SEED = 1729

# Share of the 30 mutants of tbr_prp, in proportion to the planned lines of each unit
# (tx 1,800, gsub 1,300, regs 1,200, dd 900, gpub 900, classify 600,
# gmii_rx 600, clk 400), at least two each.
SHARE = {"tx": 7, "gsub": 5, "regs": 5, "dd": 4, "gpub": 3,
         "classify": 2, "gmii_rx": 2, "clk": 2,
         # tbr_hsr: 30 more rows over its new units (dd 1,200, host 1,200,
         # tx 800, fwd 800, regs 700, parse 200 planned lines)
         "hsr_dd": 7, "hsr_host": 7, "hsr_tx": 5, "hsr_fwd": 5, "hsr_regs": 4,
         "hsr_parse": 2}

# Fixed operator list: (name, pattern, replacement), tried in this order.
OPERATORS = [
    ("eq_to_ne",   r" == ",        " != "),
    ("ne_to_eq",   r" != ",        " == "),
    ("and_to_or",  r" && ",        " || "),
    ("or_to_and",  r" \|\| ",      " && "),
    ("lt_to_le",   r" < ",         " <= "),
    ("ge_to_gt",   r" >= ",        " > "),
    ("gt_to_ge",   r" > ",         " >= "),
    ("inc_to_dec", r" \+ 1'b1",    " - 1'b1"),
    ("add_to_sub", r" \+ ",        " - "),
    ("sub_to_add", r" - ",         " + "),
    ("one_to_zero", r"1'b1",       "1'b0"),
    ("zero_to_one", r"1'b0",       "1'b1"),
    ("drop_not",   r"!(?!=)",      ""),
    ("band_to_bor", r" & ",        " | "),
    ("bor_to_band", r" \| ",       " & "),
    ("xor_to_or",  r" \^ ",        " | "),
    ("drop_inv",   r"~",           ""),
]

CONTROL_RE = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|state|_en\b|req|ack|busy|full|empty|"
                        r"flush|stale|cancel|hit|accept|commit|start|done|last|first|sof|eof")
SKIP_RE = re.compile(r"^\s*(//|logic\b|localparam\b|parameter\b|input\b|output\b|typedef\b|"
                     r"import\b|module\b|endmodule|`|\)|\(|function\b|package\b)")


def candidates(unit):
    folder = os.path.join(ROOT, "rtl", unit)
    rows = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        in_checks = False
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                if "ifndef SYNTHESIS" in text:
                    in_checks = True
                if in_checks:
                    if "endif" in text:
                        in_checks = False
                    continue
                code = text.split("//", 1)[0].rstrip("\n")
                if not code.strip() or SKIP_RE.match(code):
                    continue
                for op_name, pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        new = re.sub(pattern, replacement, code, count=1)
                        kind = "control" if CONTROL_RE.search(code) else "data"
                        rel = os.path.relpath(path, ROOT)
                        rows.append((rel, number, kind, op_name, code.strip(), new.strip()))
                        break
    return rows


def shuffled(items):
    with tempfile.NamedTemporaryFile() as source:
        source.write(str(SEED).encode() * 65536)
        source.flush()
        proc = subprocess.run(["shuf", f"--random-source={source.name}"],
                              input="\n".join(str(i) for i in range(len(items))),
                              capture_output=True, text=True, check=True)
    return [items[int(i)] for i in proc.stdout.split()]


def main():
    add = 0
    if len(sys.argv) == 5 and sys.argv[3] == "--add":
        add = int(sys.argv[4])
    elif len(sys.argv) != 3:
        sys.exit(__doc__)
    if sys.argv[1] not in SHARE:
        sys.exit(__doc__)
    unit, test = sys.argv[1], sys.argv[2]
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    have = [row for row in existing if len(row) > 6 and row[1] == unit]
    if have and not add:
        sys.exit(f"{unit} already has rows; later draws only add rows of new units")
    if add and len(have) + add > SHARE[unit]:
        sys.exit(f"{unit} would have more than its share of {SHARE[unit]}")

    taken = {(row[2], row[6]) for row in have}
    rows = [row for row in candidates(unit) if (row[0], row[4]) not in taken]
    share = add if add else SHARE[unit]
    want = {"control": (share + 1) // 2, "data": share // 2}
    picked = []
    for row in shuffled(rows):
        if want[row[2]] > 0:
            want[row[2]] -= 1
            picked.append(row)
    for row in shuffled(rows):
        if len(picked) < share and row not in picked:
            picked.append(row)

    next_id = max([int(row[0][1:]) for row in existing if row and row[0].startswith("M")] + [0]) + 1
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
            handle.write("# id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\twaiver\n")
        for rel, number, kind, op_name, old, new in picked:
            handle.write(f"M{next_id:02d}\t{unit}\t{rel}\t{number}\t{kind}\t{op_name}\t{old}\t{new}\t{test}\t-\n")
            next_id += 1
    print(f"drew {len(picked)} rows for {unit}")


if __name__ == "__main__":
    main()
