#!/usr/bin/env python3
# ============================================================================
# budget_check.py : port budgets summed along every crossing path
# ============================================================================
"""Sums, along every path of the crossings that pnr/crossings.py found, the
time that the unit layouts are given: the source side (period less the
output delay of the first port), each segment (period less its input and
output delays) and the sink side (period less the input delay of the last
port). The delays are read back from the budget file as the constraints
apply them, with 870 ps for a port that it does not list. A path that starts
or ends at an engine port takes the engine's port delay from syn/vfw.sdc
there, whatever the budget file gives that port.

  budget_check.py CROSSINGS BUDGETS

Prints the worst path through every segment, then by unit the segments,
their largest delay estimate, their smallest budget and the largest sum
over a path through one of them, and exits 1 if any path takes more than
one period."""

import re
import sys

sys.path.insert(0, __file__.rsplit("/", 1)[0])
from budgets import PERIOD, port_order, read_graph  # noqa: E402

DEFAULT = 870


def read_budgets(path):
    budgets = {}
    unit = None
    for line in open(path):
        words = line.split()
        if len(words) == 2 and words[1] == "{" and words[0] != "set":
            unit = words[0]
        elif len(words) == 3 and unit and re.fullmatch(r"\d+", words[2]):
            budgets[(unit, words[0])] = (words[1], int(words[2]))
        elif words == ["}"]:
            unit = None
    return budgets


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    graph = read_graph(sys.argv[1])
    budgets = read_budgets(sys.argv[2])

    def delay(node):
        # A delay of the other direction is not applied to the port
        direction, value = budgets.get(node, (graph.direction[node], DEFAULT))
        return value if direction == graph.direction[node] else DEFAULT

    def arrival(node):
        """The time that a port's own unit assumes at it."""
        if graph.direction[node] == "input":
            return delay(node)
        return PERIOD - delay(node)

    def segment(source, sink):
        return arrival(sink) - arrival(source)

    incoming, order = port_order(graph, "budget_check.py")

    def far_side(node):
        return graph.engine.get(node, delay(node))

    # Time taken from the first register up to each port, and from each
    # port to the last register
    before = {}
    for node in order:
        if graph.direction[node] == "output":
            times = [PERIOD - delay(node)]
        else:
            times = [] if incoming[node] else [far_side(node)]
        for source, kind in incoming[node]:
            times.append(before[source] + (segment(source, node) if kind == "segment" else 0))
        before[node] = max(times)
    after = {}
    for node in reversed(order):
        if graph.direction[node] == "input":
            times = [PERIOD - delay(node)]
        else:
            times = [] if graph.edges[node] else [far_side(node)]
        for sink, kind in graph.edges[node]:
            times.append(after[sink] + (segment(node, sink) if kind == "segment" else 0))
        after[node] = max(times)

    # Worst path through every segment and every wire between units
    rows = []
    for unit, source, sink in sorted(set(graph.segments)):
        total = before[source] + segment(source, sink) + after[sink]
        rows.append((unit, "%s -> %s" % (source[1], sink[1]), before[source],
                     segment(source, sink), after[sink], total))
    over = [row for row in rows if row[5] > PERIOD]
    wires = 0
    for source, targets in graph.edges.items():
        for sink, kind in targets:
            if kind == "wire":
                wires += 1
                if before[source] + after[sink] > PERIOD:
                    over.append(("wire", "%s.%s -> %s.%s" % (source + sink), before[source], 0,
                                 after[sink], before[source] + after[sink]))

    print("%-20s %-72s %6s %7s %6s %6s" % ("Unit", "Segment", "Before", "Segment", "After", "Sum"))
    for row in rows:
        print("%-20s %-72s %6d %7d %6d %6d" % row)
    print()
    print("%-20s %8s %8s %8s %8s" % ("Unit", "Segments", "Estimate", "Smallest", "Worst"))
    for unit in sorted({row[0] for row in rows}):
        mine = [row for row in rows if row[0] == unit]
        estimates = [graph.estimate[(source, sink)] for name, source, sink in set(graph.segments)
                     if name == unit]
        print("%-20s %8d %8d %8d %8d" % (unit, len(mine), max(estimates), min(row[3] for row in mine),
                                         max(row[5] for row in mine)))
    print("budget_check.py: %d segments and %d wires, worst path %d ps of %d, %d over"
          % (len(rows), wires, max(row[5] for row in rows), PERIOD, len(over)))
    for row in over:
        print("over: %s %s %d" % (row[0], row[1], row[5]))
    sys.exit(1 if over else 0)


if __name__ == "__main__":
    main()
