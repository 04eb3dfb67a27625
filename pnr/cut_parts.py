#!/usr/bin/env python3
# ============================================================================
# cut_parts.py : parts cut out of a unit's netlist and put back
# ============================================================================
"""Lays out the logic of a unit between its parts. The synthesized netlist
keeps the parts as modules of their own. The cut writes the top module
alone, with every part instance removed and every net between a part and the
unit's own logic turned into a port named after the part's pin. Nets that
join parts alone are left out. The restore puts the instances back into the
routed top module, so that the whole can be compared with the RTL.

  cut_parts.py cut NETLIST TOP MAP OUT PART..
  cut_parts.py restore ROUTED NETLIST TOP MAP OUT
  cut_parts.py kinds ELABORATED TOP PART..
  cut_parts.py boxed ROUTED ELABORATED TOP MAP OUT PART..

For a proof with the parts as black boxes, kinds lists the modules of the
parts as the elaborated RTL names them, and boxed puts the instances back
under those names without their modules, which the box list gives.
"""

import json
import re
import sys

TOKEN = re.compile(r"\\\S+\s(?:\s*\[\d+\])?|[A-Za-z_][A-Za-z0-9_$]*(?:\s*\[\d+\])?|\d+'[bhdo][0-9a-fA-FxXzZ_]+")
HEADER = re.compile(r"^\s*(input|output|inout|wire)\s*(\[(\d+):(\d+)\])?\s*(.+?);\s*$")


# ============================================================================
# Netlist reading
# ============================================================================

def modules(text):
    found = {}
    for match in re.finditer(r"^module\s+(\S+)\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M):
        found[match.group(1)] = match
    return found


def port_widths(body):
    widths, directions = {}, {}
    for line in body.splitlines():
        match = HEADER.match(line)
        if not match or match.group(1) == "wire":
            continue
        width = abs(int(match.group(3)) - int(match.group(4))) + 1 if match.group(2) else 1
        for name in match.group(5).split(","):
            widths[name.strip()] = width
            directions[name.strip()] = match.group(1)
    return widths, directions


def normal(token):
    token = token.strip()
    if token.startswith("\\"):
        name, _, index = token.partition(" ")
        index = index.strip()
        return name + " " + index if index else name + " "
    return re.sub(r"\s+", "", token)


def expand(expression):
    """The bits of a connection, most significant first."""
    bits = []
    for token in TOKEN.findall(expression):
        constant = re.match(r"(\d+)'([bhdo])(.+)", token)
        if constant:
            width, base, digits = int(constant.group(1)), constant.group(2), constant.group(3)
            value = int(digits.replace("_", ""), {"b": 2, "h": 16, "d": 10, "o": 8}[base])
            bits += ["1'b%d" % ((value >> i) & 1) for i in reversed(range(width))]
        else:
            bits.append(normal(token))
    return bits


def instances(body, kinds):
    """Instances of the given modules, as (kind, name, start, end, pins)."""
    found = []
    pattern = re.compile(r"^  (%s)\s+(\\\S+\s|\S+)\s*\((.*?)\n  \);\n" % "|".join(map(re.escape, kinds)),
                         re.S | re.M)
    for match in pattern.finditer(body):
        pins = {}
        for pin in re.finditer(r"\.(\w+)\((.*?)\)(?=,\s*\n|\s*\n\s*$|\s*$)", match.group(3), re.S):
            pins[pin.group(1)] = pin.group(2)
        found.append((match.group(1), match.group(2).strip(), match.start(), match.end(), pins))
    return found


def own_logic(body, boxes):
    """A module's text without its part instances, and the nets read or
    driven by its own cells."""
    rest = body
    for _, _, start, end, _ in reversed(boxes):
        rest = rest[:start] + rest[end:]
    own = set()
    for match in re.finditer(r"\.\w+\((.*?)\)(?=,\s*\n|\s*\n)", rest, re.S):
        own.update(expand(match.group(1)))
    return rest, own


def port_name(instance, pin):
    return "part_" + re.sub(r"[^A-Za-z0-9]+", "_", instance.lstrip("\\")).strip("_") + "_" + pin


# ============================================================================
# Cut
# ============================================================================

def cut(netlist, top, map_path, out_path, parts):
    text = open(netlist).read()
    found = modules(text)
    body = found[top].group(3)
    top_widths, _ = port_widths(body)
    # Every module beside the top is a kept part, or a copy of one that
    # differs in its parameters
    kinds = [name for name in found if name != top]
    for part in parts:
        if not any(kind == part or kind.startswith(part + "_") for kind in kinds):
            sys.exit("cut_parts.py: part %s is not a module of %s" % (part, netlist))
    part_ports = {kind: port_widths(found[kind].group(3)) for kind in kinds}

    boxes = instances(body, kinds)
    if not boxes:
        sys.exit("cut_parts.py: no part found in %s" % top)

    rest, own = own_logic(body, boxes)

    def top_port(bit):
        return bit.split("[")[0].strip() in top_widths

    # One port per net between a part and the unit's own logic
    nets = {}
    record = []
    for kind, name, _, _, pins in boxes:
        widths, directions = part_ports[kind]
        entry = {"kind": kind, "name": name, "pins": {}}
        for pin, expression in pins.items():
            bits = expand(expression)
            if len(bits) != widths[pin]:
                sys.exit("cut_parts.py: %s.%s has %d bits, %d expected" % (name, pin, len(bits), widths[pin]))
            entry["pins"][pin] = bits
            for bit in bits:
                if bit.startswith("1'b") or top_port(bit) or bit not in own:
                    continue
                net = nets.setdefault(bit, {"driver": None, "pins": []})
                net["pins"].append((name, pin))
                if directions[pin] == "output":
                    net["driver"] = (name, pin)
        record.append(entry)

    # Ports grouped by the part pin that drives each net, or else by the
    # first part pin that reads it
    groups = {}
    for bit, net in nets.items():
        name, pin = net["driver"] or net["pins"][0]
        groups.setdefault((name, pin, net["driver"] is not None), []).append(bit)
    renames = {}
    new_ports = []
    for (name, pin, driven), bits in groups.items():
        port = port_name(name, pin) + ("_in" if driven else "_out")
        for index, bit in enumerate(bits):
            renames[bit] = "%s[%d]" % (port, len(bits) - 1 - index)
        new_ports.append(("input" if driven else "output", port, len(bits)))

    # Top module without the parts, nets renamed to the new ports
    def rename(match):
        token = normal(match.group(0))
        return renames.get(token, match.group(0))

    lines = []
    for line in rest.splitlines():
        declared = HEADER.match(line)
        if declared and declared.group(1) == "wire":
            names = [n.strip() for n in declared.group(5).split(",")]
            if not declared.group(2) and all(normal(n) in renames for n in names):
                continue
            lines.append(line)
        elif line.lstrip().startswith("."):
            lines.append(TOKEN.sub(rename, line))
        else:
            lines.append(line)

    header = found[top].group(2).strip()
    ports = header + ", " + ", ".join(port for _, port, _ in new_ports)
    declarations = ["  %s [%d:0] %s;" % (kind, width - 1, port) for kind, port, width in new_ports]
    module = "module %s(%s);\n%s\n%s\nendmodule\n" % (top, ports, "\n".join(declarations), "\n".join(lines))
    with open(out_path, "w") as out:
        out.write(module)
    with open(map_path, "w") as out:
        json.dump({"top": top, "parts": record, "renames": renames,
                   "ports": [list(p) for p in new_ports]}, out, indent=1)
    print("cut_parts.py: %d parts cut from %s, %d port bits added in %d ports"
          % (len(boxes), top, len(renames), len(new_ports)))


# ============================================================================
# Restore
# ============================================================================

def restored_top(routed, top, cut_map, kind_of):
    """The routed top module with the part instances put back, each of the
    module that kind_of gives for its entry."""
    text = open(routed).read()
    found = modules(text)
    match = found[top]
    body = match.group(3)
    new_ports = {port: (kind, width) for kind, port, width in cut_map["ports"]}

    # The added ports become wires again
    header = [p.strip() for p in match.group(2).split(",") if p.strip() not in new_ports]
    lines = []
    for line in body.splitlines():
        declared = HEADER.match(line)
        if declared and declared.group(1) != "wire" and declared.group(5).strip() in new_ports:
            lines.append("  wire %s %s;" % (declared.group(2) or "", declared.group(5).strip()))
        else:
            lines.append(line)

    # Nets between parts alone are declared again, since the router's
    # netlist drops wires that no cell uses
    known = set()
    for line in lines:
        declared = HEADER.match(line)
        if declared:
            known.update(n.strip() for n in declared.group(5).split(","))
    scalars, vectors = [], {}
    for entry in cut_map["parts"]:
        for bits in entry["pins"].values():
            for bit in bits:
                if bit.startswith("1'b") or bit in cut_map["renames"]:
                    continue
                name, _, index = bit.partition("[")
                name = name.strip()
                if name in known:
                    continue
                if index:
                    vectors.setdefault(name, set()).add(int(index.rstrip("]")))
                elif name not in scalars:
                    scalars.append(name)
    lines += ["  wire %s ;" % name for name in scalars]
    lines += ["  wire [%d:0] %s ;" % (max(indexes), name) for name, indexes in vectors.items()]

    for entry in cut_map["parts"]:
        pins = []
        for pin, bits in entry["pins"].items():
            mapped = [cut_map["renames"].get(bit, bit) for bit in bits]
            pins.append("    .%s({ %s })" % (pin, ", ".join(mapped)))
        lines.append("  %s %s (\n%s\n  );" % (kind_of(entry), entry["name"], ",\n".join(pins)))
    return "module %s(%s);\n%s\nendmodule\n" % (top, ", ".join(header), "\n".join(lines))


def restore(routed, netlist, top, map_path, out_path):
    cut_map = json.load(open(map_path))
    module = restored_top(routed, top, cut_map, lambda entry: entry["kind"])
    parts_text = open(netlist).read()
    part_modules = modules(parts_text)
    kinds = sorted({entry["kind"] for entry in cut_map["parts"]})
    others = "".join(part_modules[kind].group(0) + "\n" for kind in kinds)
    with open(out_path, "w") as out:
        out.write(module + others)
    print("cut_parts.py: %d parts restored in %s" % (len(cut_map["parts"]), top))


# ============================================================================
# Parts as black boxes
# ============================================================================

def instance_key(name):
    return name.strip().lstrip("\\").strip()


def part_kinds(elaborated, top, parts):
    """Instance name and module of every part that the elaborated top holds.
    A module with parameters is written there once for each set of values,
    as the part's name with a suffix."""
    found = modules(open(elaborated).read())
    if top not in found:
        sys.exit("cut_parts.py: no module %s in %s" % (top, elaborated))
    kinds = [name for name in found if name != top]
    boxes = {}
    for kind, name, _, _, _ in instances(found[top].group(3), kinds):
        if any(kind == part or kind.startswith(part + "__") for part in parts):
            boxes[instance_key(name)] = kind
    for part in parts:
        if not any(kind == part or kind.startswith(part + "__") for kind in boxes.values()):
            sys.exit("cut_parts.py: part %s is not instantiated in %s" % (part, top))
    return boxes


def kinds(elaborated, top, parts):
    for kind in sorted(set(part_kinds(elaborated, top, parts).values())):
        print(kind)


def boxed(routed, elaborated, top, map_path, out_path, parts):
    cut_map = json.load(open(map_path))
    boxes = part_kinds(elaborated, top, parts)

    def kind_of(entry):
        key = instance_key(entry["name"])
        if key not in boxes:
            sys.exit("cut_parts.py: no instance %s in the elaborated %s" % (key, top))
        return boxes[key]

    module = restored_top(routed, top, cut_map, kind_of)
    with open(out_path, "w") as out:
        out.write(module)
    print("cut_parts.py: %d parts restored as black boxes in %s" % (len(cut_map["parts"]), top))


def main():
    if len(sys.argv) >= 6 and sys.argv[1] == "cut":
        cut(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5], sys.argv[6:])
    elif len(sys.argv) == 7 and sys.argv[1] == "restore":
        restore(*sys.argv[2:7])
    elif len(sys.argv) >= 5 and sys.argv[1] == "kinds":
        kinds(sys.argv[2], sys.argv[3], sys.argv[4:])
    elif len(sys.argv) >= 8 and sys.argv[1] == "boxed":
        boxed(*sys.argv[2:7], sys.argv[7:])
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
