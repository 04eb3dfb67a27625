#!/usr/bin/env python3
# ============================================================================
# floorplan.py : square die of a unit from its cells and pins
# ============================================================================
"""Prints the die and core areas of a square unit for the layout config.
The core side is the larger of what the cell and macro area needs at the
given utilization and what the port bits need along the edges at the given
pins per micron, and no less than the smallest side the power grid takes.

  floorplan.py NETLIST TOP UTILIZATION PINS_PER_UM MARGIN_UM MIN_SIDE_UM LEF..
"""

import math
import re
import sys


def lef_sizes(paths):
    sizes = {}
    for path in paths:
        name = None
        with open(path) as lef:
            for line in lef:
                words = line.split()
                if len(words) >= 2 and words[0] == "MACRO":
                    name = words[1]
                elif name and len(words) >= 4 and words[0] == "SIZE":
                    sizes[name] = float(words[1]) * float(words[3])
    return sizes


def netlist_figures(path, top, sizes):
    text = open(path).read()
    start = text.index("module %s" % top)
    body = text[start:text.index("endmodule", start)]

    pins = 0
    for port in re.finditer(r"^\s*(input|output|inout)\s*(\[(\d+):(\d+)\])?\s*([^;]+);", body, re.M):
        width = abs(int(port.group(3)) - int(port.group(4))) + 1 if port.group(2) else 1
        pins += width * len(port.group(5).split(","))

    area = 0.0
    for cell in re.finditer(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_]\S*)\s*\(", body, re.M):
        area += sizes.get(cell.group(1), 0.0)
    return pins, area


def main():
    netlist, top = sys.argv[1], sys.argv[2]
    utilization = float(sys.argv[3]) / 100.0
    pins_per_um = float(sys.argv[4])
    margin = float(sys.argv[5])
    min_side = float(sys.argv[6])
    sizes = lef_sizes(sys.argv[7:])

    pins, area = netlist_figures(netlist, top, sizes)
    if area <= 0.0:
        sys.exit("floorplan.py: no cell of %s has a size in the LEF files" % top)

    side = max(math.sqrt(area / utilization), pins / (4.0 * pins_per_um), min_side)
    side = math.ceil(side)
    die = side + 2 * margin
    print("0 0 %.1f %.1f" % (die, die))
    print("%.1f %.1f %.1f %.1f" % (margin, margin, margin + side, margin + side))


if __name__ == "__main__":
    main()
