#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : register map outputs from tbr_regs_map.csv
# =============================================================================
"""Writes the C header, the testbench offsets, the window-0 RTL constants and
the register map tables of the specification from rtl/regs/tbr_regs_map.csv.
With --check it writes nothing and fails when a committed output differs."""

import argparse
import csv
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SOURCE = "rtl/regs/tbr_regs_map.csv"
WINDOW_SIZE = 0x10000
TB_PREFIX = {"REGS": "", "CLK": "CLK.", "CLS": "CLS.", "DD": "DD.", "SUB": "SUB.",
             "PUB": "PUB.", "TX": "TX."}
UNIT_TITLE = {"REGS": "tbr_regs", "CLK": "tbr_clk", "CLS": "tbr_classify", "DD": "tbr_dd",
              "SUB": "tbr_gsub", "PUB": "tbr_gpub", "TX": "tbr_tx"}
ACCESS_TEXT = {"RO": "RO", "RW": "RW", "WO": "WO", "W1C": "RW1C", "WC": "RO, WC"}


def read_map():
    with open(os.path.join(ROOT, SOURCE)) as handle:
        rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    seen = {}
    for row in rows:
        row["window"] = int(row["window"])
        for key in ("offset", "count", "stride"):
            row[key] = int(row[key], 0)
        if row["access"] not in ACCESS_TEXT:
            sys.exit(f"{SOURCE}: {row['name']}: unknown access {row['access']}")
        row["address"] = row["window"] * WINDOW_SIZE + row["offset"]
        for index in range(row["count"]):
            word = row["address"] + index * row["stride"]
            if word % 4 or word in seen:
                sys.exit(f"{SOURCE}: {row['name']} overlaps {seen.get(word)} or is unaligned")
            seen[word] = row["name"]
    return rows


def fields(row):
    for item in row["fields"].split():
        name, _, bits = item.partition("=")
        high, _, low = bits.partition(":")
        yield name, int(high), int(low or high)


def c_name(row):
    unit = "" if row["unit"] == "REGS" else row["unit"] + "_"
    return f"TBR_{unit}{row['name']}"


def banner(comment, name, text, end=""):
    rule = "=" * 77
    return f"{comment} {rule}\n{comment} {name} : {text}\n{comment} {rule}{end}\n"


def header(rows):
    out = ["/* " + "=" * 77, " * tbr_prp_regs.h : register map, written by dv/scripts/gen_regs.py",
           " * " + "=" * 77 + " */", "", "#ifndef TBR_PRP_REGS_H", "#define TBR_PRP_REGS_H", ""]
    for unit, title in UNIT_TITLE.items():
        window = next(row["window"] for row in rows if row["unit"] == unit)
        out.append(f"#define {'TBR_WINDOW_' + unit:<46} 0x{window * WINDOW_SIZE:05X}u /* {title} */")
    for row in rows:
        name = c_name(row)
        out.append("")
        out.append(f"/* {row['description']} */")
        if row["count"] > 1:
            out.append(f"#define {name}(i){'':<{max(1, 44 - len(name))}}"
                       f"(0x{row['address']:05X}u + 0x{row['stride']:X}u * (i))")
            out.append(f"#define {name + '_COUNT':<46} {row['count']}u")
        else:
            out.append(f"#define {name:<46} 0x{row['address']:05X}u")
        if row["reset"] != "-":
            out.append(f"#define {name + '_RESET':<46} 0x{int(row['reset'], 0):08X}u")
        for field, high, low in fields(row):
            mask = ((1 << (high - low + 1)) - 1) << low
            out.append(f"#define {name + '_' + field + '_SHIFT':<46} {low}u")
            out.append(f"#define {name + '_' + field + '_MASK':<46} 0x{mask:08X}u")
    out += ["", "#endif", ""]
    return "\n".join(out)


def testbench(rows):
    out = [banner("//", "tbr_prp_tb_regs_map.svh", "register offsets, written by dv/scripts/gen_regs.py"),
           "int unsigned reg_map[string];", "int unsigned reg_count[string];",
           "int unsigned reg_stride[string];", "string       reg_access[string];",
           "logic [31:0] reg_reset[string];", "",
           "function automatic void define_registers();"]
    for row in rows:
        names = [TB_PREFIX[row["unit"]] + row["name"]]
        if row["count"] > 1:
            names.append(names[0] + "0")
        for name in names:
            key = f'"{name}"'
            out.append(f"  reg_map[{key:<24}] = 'h{row['window']:X}_{row['offset']:04X};")
        key = f'"{names[0]}"'
        out.append(f"  reg_access[{key:<21}] = \"{row['access']}\";")
        if row["count"] > 1:
            out.append(f"  reg_count[{key:<22}] = {row['count']};")
            out.append(f"  reg_stride[{key:<21}] = {row['stride']};")
        if row["reset"] != "-":
            out.append(f"  reg_reset[{key:<22}] = 32'h{int(row['reset'], 0):08X};")
    out += ["endfunction", ""]
    return "\n".join(out)


def rtl(rows):
    out = [banner("//", "tbr_regs_map_pkg.sv", "window 0 offsets, written by dv/scripts/gen_regs.py"),
           "package tbr_regs_map_pkg;", ""]
    for row in rows:
        if row["window"] == 0:
            out.append(f"  localparam logic [15:0] REG_{row['name']} = 16'h{row['offset']:04X};")
    out += ["", "endpackage", ""]
    return "\n".join(out)


def tables(rows):
    out = [".. This file is written by dv/scripts/gen_regs.py from the register list", "", ""]
    for unit, title in UNIT_TITLE.items():
        unit_rows = [row for row in rows if row["unit"] == unit]
        window = unit_rows[0]["window"]
        heading = f"Window {window} (``{title}``)"
        out += [heading, "~" * len(heading), "",
                f"The table lists the registers of window {window} at their AXI4-Lite addresses.", "",
                ".. list-table::", "   :header-rows: 1", "   :widths: 18 26 10 14 32", "",
                "   * - Address", "     - Name", "     - Access", "     - Reset", "     - Content"]
        for row in unit_rows:
            address = f"0x{row['address']:05X}"
            name = row["name"]
            if row["count"] > 1:
                address += f" + 0x{row['stride']:X}·i"
                name += f" (i = 0 to {row['count'] - 1})"
            reset = "undefined or changing" if row["reset"] == "-" else f"0x{int(row['reset'], 0):08X}"
            out += [f"   * - {address}", f"     - {name}", f"     - {ACCESS_TEXT[row['access']]}",
                    f"     - {reset}", f"     - {row['description']}"]
        out.append("")
    return "\n".join(out)


OUTPUTS = {"include/tbr_prp_regs.h": header, "dv/tb/tbr_prp_tb_regs_map.svh": testbench,
           "rtl/regs/tbr_regs_map_pkg.sv": rtl, "doc/interface/regmap.rst": tables}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="fail when an output is stale")
    args = parser.parse_args()
    rows = read_map()
    stale = []
    for path, writer in OUTPUTS.items():
        text = writer(rows)
        full = os.path.join(ROOT, path)
        if args.check:
            if not os.path.exists(full) or open(full).read() != text:
                stale.append(path)
        else:
            with open(full, "w") as handle:
                handle.write(text)
    if stale:
        sys.exit(f"stale outputs of {SOURCE}: {' '.join(stale)}; run dv/scripts/gen_regs.py")
    print(f"{len(rows)} registers of {SOURCE}: outputs " + ("up to date" if args.check else "written"))


if __name__ == "__main__":
    main()
