#!/usr/bin/env python3
# ============================================================================
# area_report.py : cells, SRAM bits and flop groups of a netlist
# ============================================================================
"""Sum standard cells and SRAM macro bits of a synthesized netlist.

The input is the per-cell count table of the synthesis run. A macro's size
is taken from its name (rows x bits). With the netlist, the flip-flops are
also grouped by register name (the instance path and the register, without
bit and element indexes, and with generate indexes folded), and with --units
every cell is counted under its unit, which needs a netlist whose cell names
carry the unit path. The run fails when the table has no total line, when
the netlist has no instance, or when the figures pass the caps given on the
command line.
"""

import argparse
import collections
import re
import sys

MACRO = re.compile(r"^fake(?:ram7|regfile)_(\d+)x(\d+)$")
ROW = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)\s*$")
INSTANCE = re.compile(r"^\s+([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
FLOP_PREFIXES = ("DFF", "DHL", "DLL")
GROUPS_SHOWN = 30


def is_flop(cell):
    return cell.startswith(FLOP_PREFIXES)


def register_group(name):
    """Register name without its bit, element and generate indexes."""
    name = name.lstrip("\\").split("$")[0]
    name = re.sub(r"(\[\d+\])+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def unit_of(name):
    """Unit and sub-unit of a cell, from the instance path in its name."""
    parts = name.lstrip("\\").split(".")
    if len(parts) == 1:
        return "(top)", "(top)"
    depth = 2 if parts[0].startswith("g_") else 1
    unit = re.sub(r"\[\d+\]", "[*]", ".".join(parts[:depth]))
    sub = unit
    inner = parts[depth:-1]
    for level, part in enumerate(inner):
        if part.startswith("u_"):
            sub = unit + "." + re.sub(r"\[\d+\]", "[*]", ".".join(inner[:level + 1]))
            break
    return unit, sub


def read_counts(path):
    total_cells = None
    cells = 0
    flops = 0
    sram_bits = 0
    macros = {}
    for line in open(path):
        match = ROW.match(line)
        if not match:
            continue
        count, name = int(match.group(1)), match.group(3)
        if name == "cells":
            total_cells = count
            continue
        macro = MACRO.match(name)
        if macro:
            macros[name] = count
            sram_bits += count * int(macro.group(1)) * int(macro.group(2))
        else:
            cells += count
            if is_flop(name):
                flops += count
    return total_cells, cells, flops, sram_bits, macros


def read_netlist(path):
    """Cell and name of every instance in the netlist."""
    instances = []
    for line in open(path):
        match = INSTANCE.match(line)
        if match and match.group(1) != "module":
            instances.append((match.group(1), match.group(2)))
    return instances


def print_flop_groups(instances):
    groups = collections.Counter()
    for cell, name in instances:
        if is_flop(cell):
            groups[register_group(name)] += 1
    print(f"largest flop groups (of {sum(groups.values())} flip-flops):")
    for name, count in groups.most_common(GROUPS_SHOWN):
        print(f"  {count:7d}  {name}")


def print_units(instances):
    cells = collections.Counter()
    flops = collections.Counter()
    macros = collections.Counter()
    subs = collections.defaultdict(set)
    for cell, name in instances:
        unit, sub = unit_of(name)
        subs[unit].add(sub)
        for key in {unit, sub}:
            if MACRO.match(cell):
                macros[key] += 1
            else:
                cells[key] += 1
                if is_flop(cell):
                    flops[key] += 1
    print("cells by unit (unit, then its own logic and its sub-units):")
    print(f"  {'unit':42s} {'cells':>8s} {'flops':>8s} {'macros':>7s}")
    for unit in sorted(subs, key=lambda key: -cells[key]):
        print(f"  {unit:42s} {cells[unit]:8d} {flops[unit]:8d} {macros[unit]:7d}")
        if len(subs[unit]) == 1:
            continue
        for sub in sorted(subs[unit], key=lambda key: -cells[key]):
            label = "(own)" if sub == unit else sub[len(unit) + 1:]
            own_cells = cells[sub]
            own_flops = flops[sub]
            own_macros = macros[sub]
            if sub == unit:
                others = [key for key in subs[unit] if key != unit]
                own_cells -= sum(cells[key] for key in others)
                own_flops -= sum(flops[key] for key in others)
                own_macros -= sum(macros[key] for key in others)
            print(f"    {label:40s} {own_cells:8d} {own_flops:8d} {own_macros:7d}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("counts")
    parser.add_argument("--netlist")
    parser.add_argument("--units", action="store_true")
    parser.add_argument("--no-caps", action="store_true")
    parser.add_argument("--max-cells", type=int, default=400000)
    parser.add_argument("--max-sram-bits", type=int, default=7000000)
    args = parser.parse_args()

    total_cells, cells, flops, sram_bits, macros = read_counts(args.counts)
    if total_cells is None:
        print("area report: no total line in the count table", file=sys.stderr)
        return 1

    print(f"standard cells : {cells}")
    print(f"flip-flops     : {flops}")
    print(f"SRAM bits      : {sram_bits}")
    for name in sorted(macros):
        print(f"  {name:24s} {macros[name]}")

    if args.netlist:
        instances = read_netlist(args.netlist)
        if not instances:
            print("area report: no instance in the netlist", file=sys.stderr)
            return 1
        netlist_flops = sum(1 for cell, _ in instances if is_flop(cell))
        if netlist_flops != flops:
            print(f"area report: {netlist_flops} flip-flops in the netlist, {flops} in the table",
                  file=sys.stderr)
            return 1
        print_flop_groups(instances)
        if args.units:
            print_units(instances)

    if args.no_caps:
        return 0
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
