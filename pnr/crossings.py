#!/usr/bin/env python3
# ============================================================================
# crossings.py : combinational paths across unit borders in a netlist
# ============================================================================
"""Finds, in a synthesized netlist with units kept as modules, the paths
that cross a unit without a register. For each module it lists the output
ports that an input port reaches through logic alone. For the top module it
lists the nets between units and whether logic of the top lies on them.

  crossings.py NETLIST TOP LIBERTY..

Registers, latches and RAM macros end and start paths. A port of a module
is named by its bus, so one bit that crosses marks the whole bus."""

import gzip
import re
import sys

sys.path.insert(0, __file__.rsplit("/", 1)[0])
from cut_parts import expand, instances, modules, port_widths  # noqa: E402


# ============================================================================
# Cell library
# ============================================================================

def read_liberty(paths):
    """Pin directions of every cell, and whether it holds state."""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        name = None
        pin = None
        with opener(path, "rt", errors="replace") as lib:
            for line in lib:
                match = re.match(r"\s*cell\s*\(\s*\"?([^\")\s]+)\"?\s*\)", line)
                if match:
                    name = match.group(1)
                    cells[name] = {"pins": {}, "state": name.startswith("fake")}
                    continue
                if name is None:
                    continue
                match = re.match(r"\s*(pin|bus)\s*\(\s*\"?([^\")\s]+)\"?\s*\)", line)
                if match:
                    pin = match.group(2)
                    continue
                match = re.match(r"\s*direction\s*:\s*\"?(\w+)", line)
                if match and pin:
                    cells[name]["pins"][pin] = match.group(1)
                    continue
                if re.match(r"\s*(ff|latch|ff_bank|latch_bank|statetable)\s*\(", line):
                    cells[name]["state"] = True
    return cells


# ============================================================================
# One module
# ============================================================================

def cell_pins(body):
    """Every instance of the module as (kind, name, {pin: [bits]})."""
    found = []
    for match in re.finditer(r"^  (\S+)\s+(\\\S+\s|\S+)\s*\((.*?)\n?\s*\);\n", body, re.S | re.M):
        if match.group(1) in ("input", "output", "inout", "wire", "assign"):
            continue
        pins = {}
        for pin in re.finditer(r"\.(\w+)\((.*?)\)(?=\s*,|\s*$)", match.group(3), re.S):
            pins[pin.group(1)] = expand(pin.group(2))
        found.append((match.group(1), match.group(2).strip(), pins))
    return found


def analyse(body, cells, parts):
    """Labels that reach each sink through logic alone. Sources are input
    ports and part outputs, sinks output ports and part inputs."""
    widths, directions = port_widths(body)
    labels = []
    index = {}

    def label(name):
        if name not in index:
            index[name] = len(labels)
            labels.append(name)
        return 1 << index[name]

    reach = {}
    for port, direction in directions.items():
        if direction == "input":
            bits = [port] if widths[port] == 1 and not re.search(r"\[", port) else None
            mask = label(port)
            for i in range(widths[port]):
                reach["%s[%d]" % (port, i)] = mask
            reach[port] = mask

    # Combinational cells in topological order of their inputs
    logic = []
    sinks = []
    for kind, name, pins in cell_pins(body):
        if kind in parts:
            part_widths, part_directions = parts[kind]
            for pin, bits in pins.items():
                for bit in bits:
                    if part_directions[pin] == "output":
                        reach[bit] = reach.get(bit, 0) | label("%s.%s" % (name, pin))
                    else:
                        sinks.append(("%s.%s" % (name, pin), bit))
            continue
        cell = cells.get(kind)
        if cell is None:
            sys.exit("crossings.py: no library cell %s" % kind)
        if cell["state"]:
            continue
        inputs = [b for p, bits in pins.items() if cell["pins"].get(p) == "input" for b in bits]
        outputs = [b for p, bits in pins.items() if cell["pins"].get(p) == "output" for b in bits]
        logic.append((inputs, outputs))

    drivers = {}
    for number, (inputs, outputs) in enumerate(logic):
        for bit in outputs:
            drivers[bit] = number
    done = {}

    def settle(number):
        stack = [number]
        while stack:
            top = stack[-1]
            if top in done:
                stack.pop()
                continue
            pending = [drivers[b] for b in logic[top][0] if b in drivers and drivers[b] not in done]
            if pending:
                stack.extend(pending)
                continue
            mask = 0
            for bit in logic[top][0]:
                mask |= reach.get(bit, 0)
            for bit in logic[top][1]:
                reach[bit] = reach.get(bit, 0) | mask
            done[top] = True
            stack.pop()

    for number in range(len(logic)):
        settle(number)

    result = {}
    for port, direction in directions.items():
        if direction != "output":
            continue
        bits = [port] if widths[port] == 1 else ["%s[%d]" % (port, i) for i in range(widths[port])]
        for bit in bits:
            result.setdefault(port, 0)
            result[port] |= reach.get(bit, 0)
    for sink, bit in sinks:
        result.setdefault(sink, 0)
        result[sink] |= reach.get(bit, 0)

    named = {}
    for sink, mask in result.items():
        named[sink] = [labels[i] for i in range(len(labels)) if mask >> i & 1]
    return named


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    netlist, top = sys.argv[1], sys.argv[2]
    cells = read_liberty(sys.argv[3:])
    text = open(netlist).read()
    found = modules(text)
    parts = {name: port_widths(match.group(3)) for name, match in found.items() if name != top}

    # Output ports that inputs reach through logic alone, and the nets
    # between the parts that a module holds
    for name in sorted(found):
        holds = {kind: parts[kind] for kind in parts
                 if re.search(r"^  %s\s" % re.escape(kind), found[name].group(3), re.M)}
        result = analyse(found[name].group(3), cells, holds)
        for kind, instance, _ in cell_pins(found[name].group(3)):
            if kind in holds:
                print("instance %s %s %s" % (name, instance, kind))
        outputs = set(port for port, direction in port_widths(found[name].group(3))[1].items()
                      if direction == "output")
        for sink, sources in sorted(result.items()):
            ports = sorted(s for s in sources if "." not in s)
            if sink in outputs and ports:
                print("crossing %s %s <- %s" % (name, sink, " ".join(ports)))
        for sink, sources in sorted(result.items()):
            if sink not in outputs and sources:
                print("border %s %s <- %s" % (name, sink, " ".join(sorted(sources))))


if __name__ == "__main__":
    main()
