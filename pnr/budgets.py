#!/usr/bin/env python3
# ============================================================================
# budgets.py : port budgets of the unit layouts from their crossings
# ============================================================================
"""Writes the port delays of every laid-out unit whose ports differ from the
even split, from the crossings that pnr/crossings.py found.

  budgets.py CROSSINGS OUT [CHAINS]

Every path from a register to a register is cut into segments, one for each
laid-out unit whose logic it passes: the source unit, every unit that it
crosses without a register (the logic of a unit between its parts among
them) and the sink unit. Each segment, and each path between a port and its
unit's own registers, weighs its delay estimate from pnr/crossings.py plus
an allowance for the wire and buffers that the estimate leaves out, which
grows with the side of the unit's die. A port is placed on the period in
proportion to the heaviest chains before and after it, and its delays follow
from that place, so that the segments of any one path share at most one
period and a border's two sides together take at most one period. The far
side of an engine port takes the engine's own port delay from syn/vfw.sdc
as a fixed time, and the units on its chains share the rest of the period.
CHAINS gets every chain heavier than the period, with its segments."""

import math
import re
import sys

sys.path.insert(0, __file__.rsplit("/", 1)[0])
from cut_parts import port_name  # noqa: E402

PERIOD = 1739
HALF = 870

# Wire and buffers that the estimate leaves out, fitted to the routed units'
# port paths (pnr/calibrate.py). A register side has one border, from the
# register to its pin or back, and a segment two, from pin to pin. The time
# left out showed no clear growth with the die side from 97 um to 311 um,
# so the term in the side is small.
REGISTER_PS = 120
REGISTER_PS_PER_UM = 0.1
SEGMENT_PS = 100
SEGMENT_PS_PER_UM = 0.1

# Weight of the far side of a port that faces neither a known unit nor an
# engine constraint (a neighbour that the crossings do not reach), a register
# and a few gates
UNKNOWN_SIDE_PS = 350

# Die sides as the layout config sizes them (pnr/floorplan.py)
CONFIG = __file__.rsplit("/", 1)[0] + "/config.mk"

# Engine constraints, whose port delays fix the far side of every engine port
ENGINE_SDC = __file__.rsplit("/", 1)[0] + "/../syn/vfw.sdc"


def engine_constraints(path=ENGINE_SDC):
    """Maximum input and output delay of the engine's data ports, and the
    ports under a false path, as the engine constraints set them."""
    text = open(path).read()
    body = re.search(r"proc\s+vfw_engine_ports\s*\{[^}]*\}\s*\{(.*?)\n\}", text, re.S)
    if not body:
        sys.exit("%s: no proc vfw_engine_ports" % path)
    found = {}
    for direction in ("input", "output"):
        values = set(re.findall(r"set_%s_delay\s+-max\s+(\d+)" % direction, body.group(1)))
        if len(values) != 1:
            sys.exit("%s: expected one maximum %s delay in vfw_engine_ports, found %s"
                     % (path, direction, sorted(values) or "none"))
        found[direction] = int(values.pop())
    false_paths = set(re.findall(r"set_false_path\s+-from\s+\[get_ports\s+(\w+)\]", body.group(1)))
    return found, false_paths


def layout_settings(path=CONFIG):
    settings = {}
    for line in open(path):
        match = re.match(r"\s*(PNR_\w+)\s*:=\s*(\S+)\s*$", line)
        if match:
            settings[match.group(1)] = match.group(2)
    return settings


def die_side(unit, area, bits, settings):
    """Core side in um of a unit with the given cell and macro area (um2)
    and port bits, as pnr/floorplan.py works it out."""
    utilization = float(settings.get("PNR_UTILIZATION_" + unit, settings["PNR_UTILIZATION_DEFAULT"])) / 100
    return max(math.sqrt(area / utilization), bits / (4.0 * float(settings["PNR_PINS_PER_UM"])),
               float(settings["PNR_MIN_SIDE_UM"]))


def register_allowance(side):
    return REGISTER_PS + REGISTER_PS_PER_UM * side


def segment_allowance(side):
    return SEGMENT_PS + SEGMENT_PS_PER_UM * side


def unit_of(kind):
    return re.sub(r"__[0-9a-f]{8}$", "", kind)[len("vfw_"):]


# ============================================================================
# Graph of ports
# ============================================================================

class Ports:
    """Ports of the laid-out units as nodes (unit, port). An edge is a
    segment, logic of one unit between two of its ports, or a wire between
    an output and an input, on which no logic lies."""

    def __init__(self):
        self.direction = {}
        self.edges = {}
        self.segments = []
        self.estimate = {}
        self.unit = {}
        self.own = {}
        self.side = {}
        self.engine = {}
        self.engine_delay = {}

    def node(self, unit, port, direction):
        key = (unit, port)
        self.direction.setdefault(key, direction)
        self.edges.setdefault(key, [])
        return key

    def add(self, source, sink, kind, unit=None, delay=0):
        if source == sink:
            return
        self.edges[source].append((sink, kind))
        if kind == "segment":
            self.segments.append((unit, source, sink))
            self.estimate[(source, sink)] = max(self.estimate.get((source, sink), 0), delay)
            self.unit[(source, sink)] = unit

    def own_side(self, node, delay):
        """Delay between a port and its own unit's registers, the longest of
        the estimates that name it."""
        self.own[node] = max(self.own.get(node, 0), delay)

    def segment_weight(self, source, sink):
        return self.estimate[(source, sink)] + segment_allowance(self.side.get(self.unit[(source, sink)], 0))

    def own_weight(self, node):
        return self.own.get(node, 0) + register_allowance(self.side.get(node[0], 0))


def read_graph(path):
    """Ports, segments and wires from the output of pnr/crossings.py."""
    lines = [line.split() for line in open(path) if line.strip()]
    kinds = {}
    cuts = {}
    shares = {}
    estimate = {}
    sizes = {}
    for words in lines:
        if words[0] == "size":
            sizes[unit_of(words[1])] = (float(words[2]), int(words[3]))
        elif words[0] == "delay":
            estimate[(unit_of(words[1]), words[2], words[3])] = int(words[4])
        elif words[0] == "instance":
            kinds[(unit_of(words[1]), words[2])] = unit_of(words[3])
        elif words[0] == "cut":
            cuts.setdefault(unit_of(words[1]), {})[words[2]] = words[3:]
        elif words[0] == "shared":
            shares.setdefault(unit_of(words[1]), {})[words[2]] = words[3:]
    graph = Ports()
    settings = layout_settings()
    for unit, (area, bits) in sizes.items():
        graph.side[unit] = die_side(unit, area, bits, settings)

    def pin(parent, name, direction):
        """A part's pin as the port of its unit, or a port of the parent."""
        if "." in name:
            instance, port = name.rsplit(".", 1)
            return graph.node(kinds[(parent, instance)], port, direction)
        return graph.node(parent, name, direction)

    # Ports of a unit between parts that the cut of its parts adds, joined
    # to the part pins on their nets
    pins_in = {}
    pins_out = {}
    for parent, ports in cuts.items():
        for port, pins in ports.items():
            if port.endswith("_in"):
                node = graph.node(parent, port, "input")
                for name in pins:
                    if port_name(*name.rsplit(".", 1)) + "_in" == port:
                        graph.add(pin(parent, name, "output"), node, "wire")
                        pins_in.setdefault((parent, name), []).append(node)
            else:
                node = graph.node(parent, port, "output")
                for name in pins:
                    graph.add(node, pin(parent, name, "input"), "wire")
                    pins_out.setdefault((parent, name), []).append(node)

    # A part input on a net that is an output port of its parent already,
    # where the parent's logic that drives it is timed
    for parent, ports in shares.items():
        for port, pins in ports.items():
            node = graph.node(parent, port, "output")
            for name in pins:
                graph.add(node, pin(parent, name, "input"), "wire")
                pins_out.setdefault((parent, name), []).append(node)

    for words in lines:
        if words[0] == "crossing":
            unit = unit_of(words[1])
            sink = graph.node(unit, words[2], "output")
            for source in words[4:]:
                graph.add(graph.node(unit, source, "input"), sink, "segment", unit,
                          estimate.get((unit, words[2], source), 0))
        elif words[0] == "wire":
            parent = unit_of(words[1])
            if words[2] == "clk" or words[2].endswith(".clk"):
                continue
            sink = pin(parent, words[2], "input" if "." in words[2] else "output")
            for source in words[4:]:
                if source.endswith(".clk") or source == "clk":
                    continue
                graph.add(pin(parent, source, "output" if "." in source else "input"), sink, "wire")
        elif words[0] == "border":
            # Logic of the parent lies between its ports, cut ports among them
            parent = unit_of(words[1])
            if "." in words[2]:
                sinks = pins_out.get((parent, words[2])) or [pin(parent, words[2], "input")]
            else:
                sinks = [graph.node(parent, words[2], "output")]
            for source in words[4:]:
                if source.endswith(".clk") or source == "clk":
                    continue
                # A part output on a net that is a port of the parent has no
                # cut port, and the segment starts at the pin itself
                if "." in source:
                    starts = pins_in.get((parent, source)) or [pin(parent, source, "output")]
                else:
                    starts = [graph.node(parent, source, "input")]
                for start in starts:
                    for sink in sinks:
                        graph.add(start, sink, "segment", parent,
                                  estimate.get((parent, words[2], source), 0))

    # Each port's own side, from the registers of its unit (an output) or to
    # them (an input). A port of the cut takes the side of the parent's
    # logic on the part pins of its net.
    for (unit, sink, source), delay in estimate.items():
        if source == "@reg" and "." not in sink:
            graph.own_side(graph.node(unit, sink, "output"), delay)
        elif sink == "@reg" and "." not in source:
            graph.own_side(graph.node(unit, source, "input"), delay)
    for (parent, name), nodes in pins_out.items():
        for node in nodes:
            graph.own_side(node, estimate.get((parent, name, "@reg"), 0))
    for (parent, name), nodes in pins_in.items():
        for node in nodes:
            graph.own_side(node, estimate.get((parent, "@reg", name), 0))

    # Engine ports: the top module's own ports, less the cut's and those
    # under a false path
    delay, false_paths = engine_constraints()
    graph.engine_delay = delay
    tops = {parent for parent, _ in kinds} - set(kinds.values())
    for (unit, port), direction in graph.direction.items():
        if unit in tops and port not in cuts.get(unit, {}) and port not in false_paths:
            graph.engine[(unit, port)] = delay[direction]
    return graph


# ============================================================================
# Place of each port on the period
# ============================================================================

def port_order(graph, script):
    """Edges into each port, and the ports in an order in which every edge
    runs forward (Kahn's order, which also finds loops between buses)."""
    incoming = {node: [] for node in graph.edges}
    for source, targets in graph.edges.items():
        for sink, kind in targets:
            incoming[sink].append((source, kind))
    order = []
    pending = {node: len(incoming[node]) for node in graph.edges}
    ready = [node for node, count in pending.items() if count == 0]
    while ready:
        node = ready.pop()
        order.append(node)
        for sink, _ in graph.edges[node]:
            pending[sink] -= 1
            if pending[sink] == 0:
                ready.append(sink)
    if len(order) != len(graph.edges):
        looped = sorted("%s.%s" % node for node, count in pending.items() if count > 0)
        sys.exit("%s: loop between ports: %s" % (script, " ".join(looped)))
    return incoming, order


def side_weight(graph, node, direction, linked, engine=True):
    """Weight of a chain's end at a port: its own registers, or the far side
    of a port that nothing reaches, which for an engine port is the engine's
    port delay (nothing when ENGINE is false)."""
    if graph.direction[node] == direction:
        return graph.own_weight(node)
    if linked:
        return 0
    if node in graph.engine:
        return graph.engine[node] if engine else 0
    return UNKNOWN_SIDE_PS


def step_weight(graph, source, sink, kind):
    return graph.segment_weight(source, sink) if kind == "segment" else 0


def chains(graph, engine=True):
    """Heaviest chains before (ahead) and after (behind) each port, in ps of
    estimated delay. A chain starts and ends at a register side: an output's
    own registers ahead of it, an input's own registers behind it, on the
    far side of an engine port the engine's port delay (or nothing, when
    ENGINE is false), and on the far side of any other port that nothing
    reaches, UNKNOWN_SIDE_PS. Also gives the ports from or to which a chain
    passes a segment."""
    incoming, order = port_order(graph, "budgets.py")
    ahead = {}
    on_chain = set()
    for node in order:
        ahead[node] = max([side_weight(graph, node, "output", incoming[node], engine)]
                          + [ahead[s] + step_weight(graph, s, node, kind) for s, kind in incoming[node]])
        if any(kind == "segment" or s in on_chain for s, kind in incoming[node]):
            on_chain.add(node)
    behind = {}
    after_chain = set()
    for node in reversed(order):
        behind[node] = max([side_weight(graph, node, "input", graph.edges[node], engine)]
                           + [behind[s] + step_weight(graph, node, s, kind) for s, kind in graph.edges[node]])
        if any(kind == "segment" or s in after_chain for s, kind in graph.edges[node]):
            after_chain.add(node)
    return ahead, behind, on_chain | after_chain


def heaviest_walk(graph, port, links, weights, backward):
    """From one port, the heaviest links taken while they outweigh the
    port's own side, as the port that the walk stops at and the segments
    passed, in the order that they were passed. A backward walk follows the
    edges into each port, with the weights ahead, and a forward walk the
    edges out of it, with the weights behind."""
    direction = "output" if backward else "input"
    segments = []
    current = port
    while True:
        best = side_weight(graph, current, direction, links[current])
        choice = None
        for node, kind in links[current]:
            edge = (node, current) if backward else (current, node)
            value = weights[node] + step_weight(graph, edge[0], edge[1], kind)
            if value > best:
                best, choice = value, (node, kind, edge)
        if choice is None:
            return current, segments
        if choice[1] == "segment":
            segments.append(choice[2])
        current = choice[0]


def heaviest_chain(graph, incoming, ahead, behind, source, sink):
    """The segments of the heaviest chain through one segment, in order,
    with the port that the chain starts at and the port that it ends at."""
    start, before = heaviest_walk(graph, source, incoming, ahead, backward=True)
    end, after = heaviest_walk(graph, sink, graph.edges, behind, backward=False)
    return start, before[::-1] + [(source, sink)] + after, end


def write_chains(graph, ahead, behind, path):
    """Every distinct chain heavier than the period, with its sides and
    segments, heaviest first."""
    incoming, _ = port_order(graph, "budgets.py")
    found = {}
    for unit, source, sink in set(graph.segments):
        total = ahead[source] + step_weight(graph, source, sink, "segment") + behind[sink]
        if total <= PERIOD:
            continue
        start, segments, end = heaviest_chain(graph, incoming, ahead, behind, source, sink)
        found[tuple(segments)] = (total, start, end)
    with open(path, "w") as out:
        for segments, (total, start, end) in sorted(found.items(), key=lambda item: -item[1][0]):
            out.write("chain %d ps, %d segments\n" % (total, len(segments)))
            out.write("  %-20s registers to %-40s %5d\n" % (
                start[0], start[1], side_weight(graph, start, "output", incoming[start])))
            for source, sink in segments:
                out.write("  %-20s %s to %s: %d + %d\n" % (
                    graph.unit[(source, sink)], ".".join(source), ".".join(sink),
                    graph.estimate[(source, sink)],
                    step_weight(graph, source, sink, "segment") - graph.estimate[(source, sink)]))
            out.write("  %-20s %-40s to registers %5d\n" % (
                end[0], end[1], side_weight(graph, end, "input", graph.edges[end])))
    return len(found)


def engine_reach(graph):
    """Ports that an engine input reaches through segments and wires, and
    ports that reach an engine output."""
    incoming, order = port_order(graph, "budgets.py")
    after_input = set()
    for node in order:
        if (node in graph.engine and graph.direction[node] == "input") or \
                any(source in after_input for source, _ in incoming[node]):
            after_input.add(node)
    before_output = set()
    for node in reversed(order):
        if (node in graph.engine and graph.direction[node] == "output") or \
                any(sink in before_output for sink, _ in graph.edges[node]):
            before_output.add(node)
    return after_input, before_output


def delays(graph):
    """Input delay of an input port (the time ahead of it) and output delay
    of an output port (the time behind it). A port's place on the period is
    its share of the heaviest chain through it. The engine's port delays
    are fixed times at the ends of the period: an engine port takes exactly
    that delay, and a port that an engine input reaches, or that reaches an
    engine output, is placed on the rest of the period by the weights of
    its chains without the engine's side. Each delay is rounded up, so that
    a border's two sides take at most one period. A port on no chain of
    segments is placed in the same way, by the register sides of its
    wire."""
    ahead, behind, _ = chains(graph)
    own_ahead, own_behind, _ = chains(graph, engine=False)
    after_input, before_output = engine_reach(graph)
    result = {}
    for node, direction in graph.direction.items():
        start = graph.engine_delay["input"] if node in after_input else 0
        end = PERIOD - graph.engine_delay["output"] if node in before_output else PERIOD
        total = own_ahead[node] + own_behind[node]
        place = start + (end - start) * (own_ahead[node] / total if total else 0)
        if node in graph.engine:
            result[node] = graph.engine[node]
        elif direction == "input":
            result[node] = math.ceil(place)
        else:
            result[node] = math.ceil(PERIOD - place)
    return result, ahead, behind


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit(__doc__)
    graph = read_graph(sys.argv[1])
    result, ahead, behind = delays(graph)
    budgeted = {node: delay for node, delay in result.items() if delay != HALF}
    longest = max(ahead[node] + behind[node] for node in graph.edges)

    with open(sys.argv[2], "w") as out:
        out.write("# " + "=" * 76 + "\n")
        out.write("# vfw_budgets.sdc : unit port budgets, written by pnr/budgets.py\n")
        out.write("# " + "=" * 76 + "\n\n")
        out.write("# Generated from the crossings of the layout-size netlist (make\n")
        out.write("# pnr-crossings); do not edit. Ports not listed take the even split.\n")
        out.write("set unit_budgets {\n")
        units = sorted({unit for unit, _ in budgeted})
        for unit in units:
            out.write("  %s {\n" % unit)
            for (name, port), delay in sorted(budgeted.items()):
                if name == unit:
                    out.write("    %-36s %-6s %4d\n" % (port, graph.direction[(name, port)], delay))
            out.write("  }\n")
        out.write("}\n")
    print("budgets.py: %d ports of %d units off the even split, %d segments, heaviest path %d ps"
          % (len(budgeted), len(units), len(set(graph.segments)), longest))
    if graph.engine:
        weight, port = max((ahead[node] + behind[node], node[1]) for node in graph.engine)
        print("budgets.py: heaviest chain through an engine port %d ps (%s)" % (weight, port))
    if len(sys.argv) == 4:
        print("budgets.py: %d chains over the period" % write_chains(graph, ahead, behind, sys.argv[3]))


if __name__ == "__main__":
    main()
