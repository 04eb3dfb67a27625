#!/usr/bin/env python3
# ============================================================================
# netlist_fault.py : copy of a netlist with one register unreset
# ============================================================================
"""Write a copy of a flat netlist in which the flip-flops of one register lose
their asynchronous reset and set (both pins are tied inactive). The copy is a
deliberate test bug for the X-start check and is never used as the product.
The run fails when no flip-flop of the register is found.
"""

import argparse
import re
import sys

INSTANCE = re.compile(r"^\s+(\S+)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
RESET_PIN = re.compile(r"^(\s+\.(?:RESETN|SETN)\()([^)]*)(\),?\s*)$")


def register_of(name):
    """Register path of a flip-flop instance, without its bit index."""
    name = name.lstrip("\\").split("$")[0]
    return re.sub(r"\[\d+\]$", "", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("register")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    changed = 0
    inside = False
    with open(args.netlist) as source, open(args.output, "w") as copy:
        for line in source:
            match = INSTANCE.match(line)
            if match:
                inside = register_of(match.group(2)) == args.register
            elif inside:
                pin = RESET_PIN.match(line)
                if pin and pin.group(2) != "1'b1":
                    line = pin.group(1) + "1'b1" + pin.group(3)
                    changed += 1
                elif line.strip() == ");":
                    inside = False
            copy.write(line)

    if changed == 0:
        sys.exit(f"no reset or set pin of register {args.register} in {args.netlist}")
    print(f"FAULT: {args.register}, {changed} reset and set pins tied inactive")


if __name__ == "__main__":
    main()
