#!/usr/bin/env python3
# ============================================================================
# budgets.py : port budgets of the unit layouts from their crossings
# ============================================================================
"""Writes the port delays of every laid-out unit whose ports differ from the
even split, from the crossings that pnr/crossings.py found.

  budgets.py CROSSINGS OUT

Every border between two units shares one period. By default each side takes
half of it (input and output delays of 870 ps). A port on a path that
crosses a unit without a register takes a third instead (580 ps), so the
crossing keeps a third for itself, and the port of the neighbour that faces
it gives up a third (1,159 ps). Where two crossings meet at one border the
split is in quarters, and where more meet the border is listed as unbudgeted
in the output."""

import re
import sys

PERIOD = 1739
HALF = 870
THIRD = 580
QUARTER = 435


def unit_of(kind):
    return re.sub(r"__[0-9a-f]{8}$", "", kind)[len("vfw_"):]


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    crossing_inputs = {}
    crossing_outputs = {}
    borders = []
    kinds = {}
    for line in open(sys.argv[1]):
        words = line.split()
        if not words:
            continue
        if words[0] == "crossing":
            unit = unit_of(words[1])
            crossing_outputs.setdefault(unit, set()).add(words[2])
            crossing_inputs.setdefault(unit, set()).update(words[4:])
        elif words[0] == "border":
            borders.append((unit_of(words[1]), words[2], words[4:]))
        elif words[0] == "instance":
            kinds[(unit_of(words[1]), words[2])] = unit_of(words[3])

    # Delay of each port on the unit's side of its border
    delays = {}
    for unit, outputs in crossing_outputs.items():
        for port in outputs:
            delays[(unit, port, "output")] = THIRD
        for port in crossing_inputs[unit]:
            delays[(unit, port, "input")] = THIRD

    unbudgeted = []

    def pin(parent, name):
        """The unit and port behind a pin of a part, or a port of the parent."""
        if "." in name:
            instance, port = name.rsplit(".", 1)
            return kinds.get((parent, instance)), port
        return parent, name

    # Neighbours of crossing ports give up a third, or meet at quarters
    for parent, sink, sources in borders:
        sink_unit, sink_port = pin(parent, sink)
        if sink_unit is None:
            continue
        sink_crosses = sink_port in crossing_inputs.get(sink_unit, ())
        for source in sources:
            source_unit, source_port = pin(parent, source)
            if source_unit is None or source_port == "clk":
                continue
            source_crosses = source_port in crossing_outputs.get(source_unit, ())
            if sink_crosses and source_crosses:
                delays[(sink_unit, sink_port, "input")] = QUARTER
                delays[(source_unit, source_port, "output")] = QUARTER
                unbudgeted.append((parent, source, sink))
            elif sink_crosses:
                delays[(source_unit, source_port, "output")] = PERIOD - THIRD
            elif source_crosses:
                delays[(sink_unit, sink_port, "input")] = PERIOD - THIRD

    with open(sys.argv[2], "w") as out:
        out.write("# " + "=" * 76 + "\n")
        out.write("# vfw_budgets.sdc : unit port budgets, written by pnr/budgets.py\n")
        out.write("# " + "=" * 76 + "\n\n")
        out.write("# Generated from the crossings of the layout-size netlist (make\n")
        out.write("# pnr-crossings); do not edit. Ports not listed take the even split.\n")
        out.write("set unit_budgets {\n")
        units = sorted({unit for unit, _, _ in delays})
        for unit in units:
            out.write("  %s {\n" % unit)
            for (name, port, direction), delay in sorted(delays.items()):
                if name == unit:
                    out.write("    %-32s %-6s %4d\n" % (port, direction, delay))
            out.write("  }\n")
        out.write("}\n\n")
        out.write("# Borders where two crossings meet, split in quarters\n")
        for parent, source, sink in sorted(set(unbudgeted)):
            out.write("#   %s: %s -> %s\n" % (parent, source, sink))
    print("budgets.py: %d ports of %d units off the even split, %d borders between two crossings"
          % (len(delays), len(units), len(set(unbudgeted))))


if __name__ == "__main__":
    main()
