#!/usr/bin/env python3
# ============================================================================
# crossings.py : combinational paths across unit borders in a netlist
# ============================================================================
"""Finds, in a synthesized netlist with units kept as modules, the paths
that cross a unit without a register. For each module it lists the output
ports that an input port reaches through logic alone. For each module that
holds parts it lists the nets between its ports and its parts' pins, as
"border" where its own logic lies on them and as "wire" where none does,
and the ports that the layout's cut of the parts gives it. It also gives
an estimate of the delay of each such path, and of the paths between each
port and the module's own registers, and the size of each module's own
logic (cell area and port bits, with those that the cut adds).

  crossings.py NETLIST TOP LIBERTY..

Registers, latches and RAM macros end and start paths. A port of a module
is named by its bus, so one bit that crosses marks the whole bus."""

import gzip
import re
import sys

sys.path.insert(0, __file__.rsplit("/", 1)[0])
from cut_parts import expand, instances, modules, own_logic, port_name, port_widths  # noqa: E402


# ============================================================================
# Cell library
# ============================================================================

# Delays are read from each arc's table at this input slew, and at a load
# of this much per fanout pin, which stands for the pin and its share of
# wire. The layout buffers a net of more fanout than FANOUT_CAP, so no net
# is taken to load its driver with more pins than that.
SLEW_PS = 20
LOAD_PER_PIN_FF = 1.0
FANOUT_CAP = 8


def table_value(index_1, index_2, values, slew, load):
    """A table's value at the given input slew and load, both in the
    library's units, by linear interpolation and held at the ends. A table
    of one index gives its largest value."""
    rows = [[float(v) for v in row.split(",")] for row in values]
    if not index_1 or not index_2:
        return max(max(row) for row in rows)

    def interpolate(axis, points, x):
        if len(axis) == 1 or x <= axis[0]:
            return points[0]
        for i in range(1, len(axis)):
            if x <= axis[i]:
                t = (x - axis[i - 1]) / (axis[i] - axis[i - 1])
                return points[i - 1] + t * (points[i] - points[i - 1])
        return points[-1]

    column = [interpolate(index_2, row, load) for row in rows]
    return interpolate(index_1, column, slew)


def read_liberty(paths):
    """Pin directions of every cell, whether it holds state, the delay
    tables of its outputs and its setup time. Times are kept in ps and
    loads in fF."""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        name = None
        pin = None
        time_scale = 1.0
        load_scale = 1.0
        table = None
        timing_type = ""
        with opener(path, "rt", errors="replace") as lib:
            for line in lib:
                if table is not None:
                    # Inside a table: its indices and the rows of its values
                    match = re.match(r'\s*index_([12])\s*\(\s*"([^"]*)"', line)
                    if match:
                        table["index_" + match.group(1)] = [float(v) for v in match.group(2).split(",")]
                        continue
                    table["text"] += line
                    if ");" in line or re.match(r"\s*}", line):
                        rows = re.findall(r'"([^"]*)"', table["text"])
                        if rows:
                            finish_table(cells[name], pin, table, rows, time_scale, load_scale)
                        table = None
                    continue
                match = re.match(r'\s*time_unit\s*:\s*"1(\w+)"', line)
                if match:
                    time_scale = {"ps": 1.0, "ns": 1000.0}[match.group(1)]
                    continue
                match = re.match(r"\s*capacitive_load_unit\s*\(\s*1\s*,\s*(\w+)", line)
                if match:
                    load_scale = {"ff": 1.0, "pf": 1000.0}[match.group(1).lower()]
                    continue
                match = re.match(r"\s*cell\s*\(\s*\"?([^\")\s]+)\"?\s*\)", line)
                if match:
                    name = match.group(1)
                    pin = None
                    cells[name] = {"pins": {}, "state": name.startswith("fake"), "delay": {}, "setup": 0.0,
                                   "area": 0.0}
                    continue
                if name is None:
                    continue
                match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if match and pin is None:
                    cells[name]["area"] = float(match.group(1))
                    continue
                match = re.match(r"\s*(pin|bus)\s*\(\s*\"?([^\")\s]+)\"?\s*\)", line)
                if match:
                    pin = match.group(2)
                    continue
                match = re.match(r"\s*direction\s*:\s*\"?(\w+)", line)
                if match and pin:
                    cells[name]["pins"][pin] = match.group(1)
                    continue
                match = re.match(r"\s*timing_type\s*:\s*\"?(\w+)", line)
                if match:
                    timing_type = match.group(1)
                    continue
                if re.match(r"\s*timing\s*\(", line):
                    timing_type = "combinational"
                    continue
                match = re.match(r"\s*(cell_rise|cell_fall|rise_constraint|fall_constraint)\s*\(", line)
                if match and pin:
                    kind = "delay" if match.group(1).startswith("cell") else timing_type
                    if kind == "delay" or kind.startswith("setup"):
                        table = {"kind": kind, "index_1": [], "index_2": [], "text": ""}
                        if "values" in line:
                            table["text"] = line
                    continue
                if re.match(r"\s*(ff|latch|ff_bank|latch_bank|statetable)\s*\(", line):
                    cells[name]["state"] = True
    return cells


def finish_table(cell, pin, table, rows, time_scale, load_scale):
    """Keeps an output's delay table (the worst of its arcs, by the value at
    a mid load) and a cell's worst setup time."""
    if table["kind"] == "delay":
        entry = (table["index_1"], table["index_2"], rows, time_scale, load_scale)
        mid = table_value(entry[0], entry[1], rows, SLEW_PS / time_scale, 4.0 / load_scale) * time_scale
        known = cell["delay"].get(pin)
        if known is None or mid > known[0]:
            cell["delay"][pin] = (mid, entry)
    else:
        value = table_value(table["index_1"], table["index_2"], rows, SLEW_PS / time_scale,
                            4.0 / load_scale) * time_scale
        cell["setup"] = max(cell["setup"], value)


def cell_delay(cell, pin, fanout):
    """Delay of one output of a cell that drives the given number of pins."""
    known = cell["delay"].get(pin)
    if known is None:
        return 0.0
    index_1, index_2, rows, time_scale, load_scale = known[1]
    return table_value(index_1, index_2, rows, SLEW_PS / time_scale,
                       min(fanout, FANOUT_CAP) * LOAD_PER_PIN_FF / load_scale) * time_scale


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


CLOCK_PINS = ("CLK", "clk", "rclk", "wclk")
REGISTERS = "@reg"


def analyse(body, cells, parts):
    """Labels that reach each sink through logic alone, those of them that
    pass at least one cell on the way, and the latest arrival of each label
    at each sink in ps. Sources are input ports, part outputs and the
    module's registers (REGISTERS, from their clock), sinks output ports,
    part inputs and the registers' inputs (with their setup time)."""
    widths, directions = port_widths(body)
    labels = []
    index = {}

    def label(name):
        if name not in index:
            index[name] = len(labels)
            labels.append(name)
        return 1 << index[name]

    reach = {}
    through = {}
    arrive = {}
    for port, direction in directions.items():
        if direction == "input":
            mask = label(port)
            for i in range(widths[port]):
                reach["%s[%d]" % (port, i)] = mask
                arrive["%s[%d]" % (port, i)] = {mask: 0.0}
            reach[port] = mask
            arrive[port] = {mask: 0.0}
    register = label(REGISTERS)

    # Loads of each bit, for the delay of the cell that drives it
    instances_found = cell_pins(body)
    fanout = {}
    for kind, name, pins in instances_found:
        for pin, bits in pins.items():
            if kind in parts:
                if parts[kind][1][pin] == "output":
                    continue
            elif kind not in cells or cells[kind]["pins"].get(pin) != "input":
                continue
            for bit in bits:
                fanout[bit] = fanout.get(bit, 0) + 1

    # Combinational cells in topological order of their inputs
    logic = []
    sinks = []
    register_sinks = []
    for kind, name, pins in instances_found:
        if kind in parts:
            part_widths, part_directions = parts[kind]
            for pin, bits in pins.items():
                for bit in bits:
                    if part_directions[pin] == "output":
                        mask = label("%s.%s" % (name, pin))
                        reach[bit] = reach.get(bit, 0) | mask
                        arrive.setdefault(bit, {})[mask] = 0.0
                    else:
                        sinks.append(("%s.%s" % (name, pin), bit))
            continue
        cell = cells.get(kind)
        if cell is None:
            sys.exit("crossings.py: no library cell %s" % kind)
        if cell["state"]:
            for pin, bits in pins.items():
                direction = cell["pins"].get(pin)
                if direction == "output":
                    for bit in bits:
                        delay = cell_delay(cell, pin, fanout.get(bit, 1))
                        times = arrive.setdefault(bit, {})
                        times[register] = max(times.get(register, 0.0), delay)
                elif direction == "input" and pin not in CLOCK_PINS:
                    register_sinks += [(bit, cell["setup"]) for bit in bits]
            continue
        inputs = [b for p, bits in pins.items() if cell["pins"].get(p) == "input" for b in bits]
        outputs = [(b, cell_delay(cell, p, fanout.get(b, 1)))
                   for p, bits in pins.items() if cell["pins"].get(p) == "output" for b in bits]
        logic.append((inputs, outputs))

    drivers = {}
    for number, (inputs, outputs) in enumerate(logic):
        for bit, _ in outputs:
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
            latest = {}
            for bit in logic[top][0]:
                mask |= reach.get(bit, 0)
                for source, time in arrive.get(bit, {}).items():
                    if time > latest.get(source, -1.0):
                        latest[source] = time
            for bit, delay in logic[top][1]:
                reach[bit] = reach.get(bit, 0) | mask
                through[bit] = through.get(bit, 0) | mask
                times = arrive.setdefault(bit, {})
                for source, time in latest.items():
                    if time + delay > times.get(source, -1.0):
                        times[source] = time + delay
            done[top] = True
            stack.pop()

    for number in range(len(logic)):
        settle(number)

    # A bit that no cell drives joins its source straight along a net
    for port, direction in directions.items():
        if direction != "output":
            continue
        bits = [port] if widths[port] == 1 else ["%s[%d]" % (port, i) for i in range(widths[port])]
        sinks += [(port, bit) for bit in bits]
    logic_masks = {}
    wire_masks = {}
    delays = {}
    for sink, bit in sinks:
        logic_masks[sink] = logic_masks.get(sink, 0) | through.get(bit, 0)
        wire_masks[sink] = wire_masks.get(sink, 0) | (reach.get(bit, 0) & ~through.get(bit, 0))
        times = delays.setdefault(sink, {})
        for source, time in arrive.get(bit, {}).items():
            times[source] = max(times.get(source, 0.0), time)
    times = delays.setdefault(REGISTERS, {})
    for bit, setup in register_sinks:
        for source, time in arrive.get(bit, {}).items():
            if source != register:
                times[source] = max(times.get(source, 0.0), time + setup)

    def names(mask):
        return [labels[i] for i in range(len(labels)) if mask >> i & 1]

    found = {sink: (names(logic_masks[sink]), names(wire_masks[sink])) for sink in logic_masks
             if sink != REGISTERS}
    estimates = {sink: {labels[source.bit_length() - 1]: time for source, time in times.items()}
                 for sink, times in delays.items()}
    return found, estimates


def cut_ports(body, parts):
    """The ports that pnr/cut_parts.py gives a module that holds parts, each
    with the part pins on its nets, named as the cut names them, and the
    part inputs on nets that are output ports of the module already."""
    widths, top_directions = port_widths(body)
    boxes = instances(body, list(parts))
    _, own = own_logic(body, boxes)
    nets = {}
    shared = {}
    for kind, name, _, _, pins in boxes:
        directions = parts[kind][1]
        for pin, expression in pins.items():
            for bit in expand(expression):
                port = bit.split("[")[0].strip()
                if directions[pin] == "input" and top_directions.get(port) == "output":
                    shared.setdefault(port, set()).add("%s.%s" % (name, pin))
                if bit.startswith("1'b") or port in widths or bit not in own:
                    continue
                net = nets.setdefault(bit, {"driver": None, "pins": []})
                net["pins"].append("%s.%s" % (name, pin))
                if directions[pin] == "output":
                    net["driver"] = (name, pin)
    ports = {}
    for net in nets.values():
        if net["driver"]:
            port = port_name(*net["driver"]) + "_in"
        else:
            port = port_name(*net["pins"][0].rsplit(".", 1)) + "_out"
        ports.setdefault(port, set()).update(net["pins"])
    return ports, shared


def module_size(body, cells, parts):
    """Cell and macro area of a module's own logic in um2, parts left out,
    and its port bits."""
    widths, _ = port_widths(body)
    area = sum(cells[kind]["area"] for kind, _, _ in cell_pins(body) if kind not in parts and kind in cells)
    return area, sum(width for port, width in widths.items() if port != "clk")


def cut_port_bits(body, parts):
    """Port bits that the cut of its parts adds to a module, one for each
    net between a part and the module's own logic."""
    widths, _ = port_widths(body)
    boxes = instances(body, list(parts))
    _, own = own_logic(body, boxes)
    nets = set()
    for kind, name, _, _, pins in boxes:
        for pin, expression in pins.items():
            for bit in expand(expression):
                if bit.startswith("1'b") or bit.split("[")[0].strip() in widths or bit not in own:
                    continue
                nets.add(bit)
    return len(nets)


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
        result, estimates = analyse(found[name].group(3), cells, holds)
        for kind, instance, _ in cell_pins(found[name].group(3)):
            if kind in holds:
                print("instance %s %s %s" % (name, instance, kind))
        outputs = set(port for port, direction in port_widths(found[name].group(3))[1].items()
                      if direction == "output")
        for sink, (sources, _) in sorted(result.items()):
            ports = sorted(s for s in sources if "." not in s)
            if sink in outputs and ports:
                print("crossing %s %s <- %s" % (name, sink, " ".join(ports)))
        for sink, (sources, wired) in sorted(result.items()):
            sources = sorted(s for s in sources if "." in s or sink not in outputs)
            if sources:
                print("border %s %s <- %s" % (name, sink, " ".join(sources)))
            if wired:
                print("wire %s %s <- %s" % (name, sink, " ".join(sorted(wired))))
        for sink, times in sorted(estimates.items()):
            for source, time in sorted(times.items()):
                if not (sink == REGISTERS and source == REGISTERS) and source != "clk":
                    print("delay %s %s %s %d" % (name, sink, source, round(time)))
        cut_bits = 0
        if holds:
            ports, shared = cut_ports(found[name].group(3), holds)
            for port, pins in sorted(ports.items()):
                print("cut %s %s %s" % (name, port, " ".join(sorted(pins))))
            for port, pins in sorted(shared.items()):
                print("shared %s %s %s" % (name, port, " ".join(sorted(pins))))
            cut_bits = cut_port_bits(found[name].group(3), holds)
        area, bits = module_size(found[name].group(3), cells, holds)
        print("size %s %.1f %d" % (name, area, bits + cut_bits))


if __name__ == "__main__":
    main()
