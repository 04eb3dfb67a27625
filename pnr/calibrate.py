#!/usr/bin/env python3
# ============================================================================
# calibrate.py : wire allowances of the budgets from routed port paths
# ============================================================================
"""Compares, for every port bus of the routed units given, the time that
its paths took at WC with the delay estimate of pnr/crossings.py, and prints
what the estimate left out against the side of each unit's die.

  calibrate.py CROSSINGS UNIT_DIR..

A unit folder is that of make pnr-<unit>, or a folder with the reports of
a unit timed again (reports/) beside the constraints it was timed with
(sdc/), named after the unit. The time a path took is the time
that its port budgets gave it, less its slack: the period less the output
delay for a path from a register to an output, the period less the input
delay for a path from an input to a register, and the period less both for
a path across the unit. Only paths within TIGHT_PS of failing count. The budgets are read from the copy of the budget
file that the run kept, with 870 ps for a port that it does not list."""

import math
import os
import sys

sys.path.insert(0, __file__.rsplit("/", 1)[0])
from budget_check import DEFAULT, read_budgets  # noqa: E402
from budgets import PERIOD, read_graph  # noqa: E402

MARGIN_UM = 2

# Only paths this close to failing count: layout repair stops once a path
# meets its budget, so a path with more slack took what it was given
TIGHT_PS = 100


def quantile(values, share):
    ordered = sorted(values)
    return ordered[min(len(ordered) - 1, int(share * len(ordered)))]


def unit_rows(graph, unit_dir):
    unit = os.path.basename(os.path.normpath(unit_dir))
    reports = os.path.join(unit_dir, "reports")
    if not os.path.isdir(reports):
        reports = os.path.join(unit_dir, "flow/reports/asap7", unit, "base")
    budgets = read_budgets(os.path.join(unit_dir, "sdc/vfw_budgets.sdc"))
    figures = {}
    for line in open(os.path.join(reports, "unit_figures.txt")):
        name, value = line.split()
        figures[name] = float(value)
    side = math.sqrt(figures["die_area_um2"]) - 2 * MARGIN_UM

    def delay(port, direction):
        found = budgets.get((unit, port), (direction, DEFAULT))
        return found[1] if found[0] == direction else DEFAULT

    rows = []
    for line in open(os.path.join(reports, "unit_ports.txt")):
        corner, bus, direction, kind, slack, start, end = line.split()
        if corner != "wc":
            continue
        slack = float(slack)
        node = (unit, bus)
        if kind == "own":
            if node not in graph.own:
                continue
            taken = PERIOD - delay(bus, direction) - slack
            rows.append(("own", bus, graph.own[node], taken, slack))
        elif direction == "output":
            source = (unit, start)
            if (source, node) not in graph.estimate:
                continue
            taken = PERIOD - delay(start, "input") - delay(bus, "output") - slack
            rows.append(("cross", "%s>%s" % (start, bus), graph.estimate[(source, node)], taken, slack))
    return unit, side, rows


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    graph = read_graph(sys.argv[1])
    print("%-20s %6s %5s %6s %6s %6s %5s %6s %6s %6s" % (
        "Unit", "Side", "Own", "p50", "p90", "Max", "Cross", "p50", "p90", "Max"))
    worst = []
    for unit_dir in sys.argv[2:]:
        unit, side, rows = unit_rows(graph, unit_dir)
        line = "%-20s %6.0f" % (unit, side)
        for kind in ("own", "cross"):
            left_out = [taken - estimate for row_kind, _, estimate, taken, slack in rows
                        if row_kind == kind and slack < TIGHT_PS]
            if left_out:
                line += " %5d %6.0f %6.0f %6.0f" % (len(left_out), quantile(left_out, 0.5),
                                                   quantile(left_out, 0.9), max(left_out))
            else:
                line += " %5d %6s %6s %6s" % (0, "-", "-", "-")
        print(line)
        worst += [(taken - estimate, unit, side, kind, name, estimate, taken, slack)
                  for kind, name, estimate, taken, slack in rows if slack < TIGHT_PS]
    print()
    print("%-20s %6s %-5s %-48s %8s %6s %6s %9s" % ("Unit", "Side", "Kind", "Port", "Estimate", "Taken",
                                                   "Slack", "Left out"))
    for left_out, unit, side, kind, name, estimate, taken, slack in sorted(worst, reverse=True)[:40]:
        print("%-20s %6.0f %-5s %-48s %8d %6.0f %6.0f %9.0f" % (unit, side, kind, name, estimate, taken,
                                                             slack, left_out))


if __name__ == "__main__":
    main()
