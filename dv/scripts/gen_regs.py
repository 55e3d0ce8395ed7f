#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : register map outputs from the register lists
# =============================================================================
"""Writes the C header, the testbench offsets, the window-0 RTL constants and
the register map tables of the specification of each block from its register
list: rtl/regs/tbr_regs_map.csv for tbr_prp and rtl/hsr_regs/tbr_hsr_regs_map.csv
for tbr_hsr. With --check it writes nothing and fails when a committed output
differs."""

import argparse
import csv
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
WINDOW_SIZE = 0x10000
ACCESS_TEXT = {"RO": "RO", "RW": "RW", "WO": "WO", "W1C": "RW1C", "WC": "RO, WC"}

# one entry per block: its list, the names of its windows and its outputs
MAPS = {
    "prp": {
        "source": "rtl/regs/tbr_regs_map.csv",
        "c_prefix": "TBR",
        "guard": "TBR_PRP_REGS_H",
        "package": "tbr_regs_map_pkg",
        "tb_prefix": {"REGS": "", "CLK": "CLK.", "CLS": "CLS.", "DD": "DD.", "SUB": "SUB.",
                      "PUB": "PUB.", "TX": "TX."},
        "unit_title": {"REGS": "tbr_regs", "CLK": "tbr_clk", "CLS": "tbr_classify",
                       "DD": "tbr_dd", "SUB": "tbr_gsub", "PUB": "tbr_gpub", "TX": "tbr_tx"},
        "outputs": {"header": "include/tbr_prp_regs.h",
                    "testbench": "dv/tb/tbr_prp_tb_regs_map.svh",
                    "rtl": "rtl/regs/tbr_regs_map_pkg.sv",
                    "tables": "doc/interface/regmap.rst"},
    },
    "hsr": {
        "source": "rtl/hsr_regs/tbr_hsr_regs_map.csv",
        "c_prefix": "TBR_HSR",
        "guard": "TBR_HSR_REGS_H",
        "package": "tbr_hsr_regs_map_pkg",
        "tb_prefix": {"REGS": "", "CLK": "CLK.", "DD": "DD."},
        "unit_title": {"REGS": "tbr_hsr_regs", "CLK": "tbr_clk", "DD": "tbr_hsr_dd"},
        "outputs": {"header": "include/tbr_hsr_regs.h",
                    "testbench": "dv/tb/hsr/tbr_hsr_tb_regs_map.svh",
                    "rtl": "rtl/hsr_regs/tbr_hsr_regs_map_pkg.sv",
                    "tables": "doc/hsr/regmap.rst"},
    },
}


def read_map(spec):
    source = spec["source"]
    with open(os.path.join(ROOT, source)) as handle:
        rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    seen = {}
    for row in rows:
        row["window"] = int(row["window"])
        for key in ("offset", "count", "stride"):
            row[key] = int(row[key], 0)
        if row["access"] not in ACCESS_TEXT:
            sys.exit(f"{source}: {row['name']}: unknown access {row['access']}")
        if row["unit"] not in spec["unit_title"]:
            sys.exit(f"{source}: {row['name']}: unknown unit {row['unit']}")
        row["address"] = row["window"] * WINDOW_SIZE + row["offset"]
        for index in range(row["count"]):
            word = row["address"] + index * row["stride"]
            if word % 4 or word in seen:
                sys.exit(f"{source}: {row['name']} overlaps {seen.get(word)} or is unaligned")
            seen[word] = row["name"]
    return rows


def fields(row):
    for item in row["fields"].split():
        name, _, bits = item.partition("=")
        high, _, low = bits.partition(":")
        yield name, int(high), int(low or high)


def c_name(spec, row):
    unit = "" if row["unit"] == "REGS" else row["unit"] + "_"
    return f"{spec['c_prefix']}_{unit}{row['name']}"


def banner(comment, name, text, end=""):
    rule = "=" * 77
    return f"{comment} {rule}\n{comment} {name} : {text}\n{comment} {rule}{end}\n"


def header(spec, rows):
    name_h = os.path.basename(spec["outputs"]["header"])
    guard = spec["guard"]
    out = ["/* " + "=" * 77, f" * {name_h} : register map, written by dv/scripts/gen_regs.py",
           " * " + "=" * 77 + " */", "", f"#ifndef {guard}", f"#define {guard}", ""]
    for unit, title in spec["unit_title"].items():
        window = next(row["window"] for row in rows if row["unit"] == unit)
        define = f"{spec['c_prefix']}_WINDOW_{unit}"
        out.append(f"#define {define:<46} 0x{window * WINDOW_SIZE:05X}u /* {title} */")
    for row in rows:
        name = c_name(spec, row)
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


def testbench(spec, rows):
    name_svh = os.path.basename(spec["outputs"]["testbench"])
    out = [banner("//", name_svh, "register offsets, written by dv/scripts/gen_regs.py"),
           "int unsigned reg_map[string];", "int unsigned reg_count[string];",
           "int unsigned reg_stride[string];", "string       reg_access[string];",
           "logic [31:0] reg_reset[string];", "",
           "function automatic void define_registers();"]
    for row in rows:
        names = [spec["tb_prefix"][row["unit"]] + row["name"]]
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


def rtl(spec, rows):
    package = spec["package"]
    out = [banner("//", f"{package}.sv", "window 0 offsets, written by dv/scripts/gen_regs.py"),
           f"package {package};", ""]
    for row in rows:
        if row["window"] == 0:
            out.append(f"  localparam logic [15:0] REG_{row['name']} = 16'h{row['offset']:04X};")
    out += ["", "endpackage", ""]
    return "\n".join(out)


def tables(spec, rows):
    out = [".. This file is written by dv/scripts/gen_regs.py from the register list", "", ""]
    for unit, title in spec["unit_title"].items():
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


WRITERS = {"header": header, "testbench": testbench, "rtl": rtl, "tables": tables}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="fail when an output is stale")
    parser.add_argument("--map", choices=sorted(MAPS), action="append",
                        help="block to handle (repeatable); every block by default")
    args = parser.parse_args()
    failed = False
    for key in args.map or list(MAPS):
        spec = MAPS[key]
        rows = read_map(spec)
        stale = []
        for kind, path in spec["outputs"].items():
            text = WRITERS[kind](spec, rows)
            full = os.path.join(ROOT, path)
            if args.check:
                if not os.path.exists(full) or open(full).read() != text:
                    stale.append(path)
            else:
                os.makedirs(os.path.dirname(full), exist_ok=True)
                with open(full, "w") as handle:
                    handle.write(text)
        if stale:
            print(f"stale outputs of {spec['source']}: {' '.join(stale)}; run dv/scripts/gen_regs.py",
                  file=sys.stderr)
            failed = True
        else:
            print(f"{len(rows)} registers of {spec['source']}: outputs "
                  + ("up to date" if args.check else "written"))
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
