#!/usr/bin/env python3
"""Copy a netlist, adding a bus of the old name for every port written bit by bit."""

import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\S+)")
BIT_PORT = re.compile(r"^\s*(input|output|inout)\s+\\(\w+)\[(\d+)\]\s*;")
PLAIN_NAME = re.compile(r"^\s*(?:input|output|inout|wire)\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;")


# The bus only reads the port bits, so no cell or connection changes. Bits that
# synthesis removed stay undriven.
def bus_lines(buses, plain_names):
    lines = []
    for name in sorted(buses):
        if name in plain_names:
            continue
        bits = sorted(buses[name])
        lines.append(f"  wire [{bits[-1]}:{bits[0]}] {name};\n")
        for index in bits:
            lines.append(f"  assign {name}[{index}] = \\{name}[{index}] ;\n")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    added = 0
    module = None
    buses = {}
    plain_names = set()
    with open(args.netlist) as source, open(args.output, "w") as target:
        for line in source:
            match = MODULE.match(line)
            if match:
                module = match.group(1)
                buses = {}
                plain_names = set()
            elif module is not None:
                match = BIT_PORT.match(line)
                if match:
                    buses.setdefault(match.group(2), set()).add(int(match.group(3)))
                else:
                    match = PLAIN_NAME.match(line)
                    if match:
                        plain_names.add(match.group(1))
                if line.strip() == "endmodule":
                    views = bus_lines(buses, plain_names)
                    added += sum(1 for view in views if view.lstrip().startswith("wire"))
                    target.writelines(views)
                    module = None
            target.write(line)

    if module is not None:
        sys.exit(f"{args.netlist}: module {module} has no endmodule")
    print(f"{args.output}: {added} bus views added")


if __name__ == "__main__":
    main()
