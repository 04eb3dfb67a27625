#!/usr/bin/env python3
# ============================================================================
# area_report.py : SRAM bits and cell count from a cell count table
# ============================================================================
"""Sum standard cells and SRAM macro bits of a synthesized netlist.

The input is the per-cell count table of the synthesis run. A macro's size
is taken from its name (rows x bits). The run fails when the table has no
total line, or when the figures pass the caps given on the command line.
"""

import argparse
import re
import sys

MACRO = re.compile(r"^fake(?:ram7|regfile)_(\d+)x(\d+)$")
ROW = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)\s*$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("counts")
    parser.add_argument("--max-cells", type=int, default=400000)
    parser.add_argument("--max-sram-bits", type=int, default=7000000)
    args = parser.parse_args()

    total_cells = None
    cells = 0
    flops = 0
    sram_bits = 0
    macros = {}
    for line in open(args.counts):
        match = ROW.match(line)
        if not match:
            continue
        count, _, name = int(match.group(1)), match.group(2), match.group(3)
        if name == "cells":
            total_cells = count
            continue
        macro = MACRO.match(name)
        if macro:
            bits = int(macro.group(1)) * int(macro.group(2))
            macros[name] = count
            sram_bits += count * bits
        else:
            cells += count
            if name.startswith("DFF") or name.startswith("DHL") or name.startswith("DLL"):
                flops += count

    if total_cells is None:
        print("area report: no total line in the count table", file=sys.stderr)
        return 1

    print(f"standard cells : {cells}")
    print(f"flip-flops     : {flops}")
    print(f"SRAM bits      : {sram_bits}")
    for name in sorted(macros):
        print(f"  {name:24s} {macros[name]}")
    failed = False
    if cells > args.max_cells:
        print(f"standard cells over the cap of {args.max_cells}")
        failed = True
    if sram_bits > args.max_sram_bits:
        print(f"SRAM bits over the cap of {args.max_sram_bits}")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
