#!/usr/bin/env python3
"""Write the glitch-extended probes of a synthesized netlist.

A probe is placed on the data input of every register cell and sees every
register bit and data input bit in that input's combinational fan-in. Each
output line is the register bit's name followed by its members, named as in
the register record, so the leakage harness can read them from the RTL
simulation. Cells with the same fan-in share one line.
"""

import argparse
import collections
import gzip
import pathlib
import re
import sys

CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w.]+)\"?\s*\)")
PIN = re.compile(r"^\s*pin\s*\(\s*\"?(\w+)\"?\s*\)")
DIRECTION = re.compile(r"^\s*direction\s*:\s*(\w+)")
STATE = re.compile(r"^\s*(ff|latch|ff_bank|latch_bank)\s*\(")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)$", re.S)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "assign", "reg"}
CLOCK_PINS = {"CLK", "CLKN", "RESETN", "SETN", "RESET", "SET", "SE", "SI"}


def read_liberty(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if str(path).endswith(".gz") else open
        cell = pin = None
        with opener(path, "rt") as handle:
            for line in handle:
                match = CELL.match(line)
                if match:
                    cell = cells.setdefault(match.group(1), {"outputs": set(), "inputs": set(), "state": False})
                    pin = None
                    continue
                match = PIN.match(line)
                if match and cell is not None:
                    pin = match.group(1)
                    continue
                match = DIRECTION.match(line)
                if match and cell is not None and pin is not None:
                    cell["outputs" if match.group(1) == "output" else "inputs"].add(pin)
                    continue
                if STATE.match(line) and cell is not None:
                    cell["state"] = True
    return cells


def plain(name):
    name = name.strip()
    return name[1:].strip() if name.startswith("\\") else name


def read_netlist(path, library):
    """Cells of a flat netlist: name -> (type, {pin: net}), and net aliases."""
    text = re.sub(r"/\*.*?\*/", "", pathlib.Path(path).read_text(), flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    modules = re.findall(r"\bmodule\b.*?\bendmodule\b", text, flags=re.S)
    if len(modules) != 1:
        sys.exit(f"{path}: expected one flat module, found {len(modules)}")
    cells = {}
    aliases = {}
    ports = {"input": [], "output": []}
    for statement in modules[0].split(";"):
        statement = statement.strip()
        if not statement:
            continue
        word = statement.split()[0]
        if word == "module" or word == "endmodule":
            continue
        if word in ports:
            declared = statement[len(word):].strip()
            width = re.match(r"\[(\d+):(\d+)\]\s*(.*)", declared)
            names = (width.group(3) if width else declared).split(",")
            for name in names:
                name = plain(name)
                if width:
                    high, low = int(width.group(1)), int(width.group(2))
                    for bit in range(min(high, low), max(high, low) + 1):
                        ports[word].append(f"{name}[{bit}]")
                else:
                    ports[word].append(name)
            continue
        if word in ("inout", "wire", "reg"):
            continue
        if word == "assign":
            target, _, source = statement[len("assign"):].partition("=")
            aliases[plain(target)] = plain(source)
            continue
        match = INSTANCE.match(statement)
        if not match or match.group(1) in KEYWORDS:
            sys.exit(f"{path}: unparsed statement: {statement[:120]}")
        kind, name = plain(match.group(1)), plain(match.group(2))
        if kind not in library:
            sys.exit(f"{path}: cell {name} of type {kind} is in no Liberty file given")
        pins = {pin: plain(net) for pin, net in CONNECTION.findall(match.group(3))}
        cells[name] = (kind, pins)
    return cells, aliases, set(ports["input"]), ports["output"]


def read_record(path):
    """Register cell instance -> source bit of the RTL."""
    sources = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 5:
                sys.exit(f"{path}: unreadable line: {line.strip()}")
            source, fate, instance = fields[0], fields[1], fields[2]
            if instance == "-":
                continue
            if fate in ("kept", "alike") or instance not in sources:
                sources[instance] = source
    return sources


def register_of(source):
    """u_b2a/z_q[3] -> u_b2a/z_q; the last index is the bit."""
    return re.sub(r"\[\d+\]$", "", source)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("record")
    parser.add_argument("output")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--observed", nargs="+", default=["in_share0_i", "in_share1_i"],
                        help="data inputs that the harness drives and reads")
    parser.add_argument("--skip", nargs="*", default=[],
                        help="register name prefixes whose cells get no probe of their own")
    parser.add_argument("--outputs", action="store_true",
                        help="also place a probe on every output port bit, for a unit whose outputs "
                             "feed registers of the next unit")
    args = parser.parse_args()

    library = read_liberty(args.liberty)
    cells, aliases, inputs, outputs = read_netlist(args.netlist, library)
    record = read_record(args.record)

    # Net drivers: a cell output pin, or a top input
    drivers = {}
    for name, (kind, pins) in cells.items():
        for pin, net in pins.items():
            if pin in library[kind]["outputs"]:
                drivers[net] = name

    def resolve(net):
        seen = set()
        while net in aliases and net not in seen:
            seen.add(net)
            net = aliases[net]
        return net

    registers = {name for name, (kind, _) in cells.items() if library[kind]["state"]}
    unnamed = sorted(name for name in registers if name not in record)
    if unnamed:
        sys.exit(f"register cells missing from the record: {', '.join(unnamed[:10])}")

    # Leaves of the combinational fan-in of a net, memoized per cell
    memo = {}

    def leaves(net, stack):
        net = resolve(net)
        if net in inputs:
            return {net}
        driver = drivers.get(net)
        if driver is None:
            if re.fullmatch(r"\d+'[bh][0-9a-fA-F]+", net) or net == "":
                return set()
            sys.exit(f"net {net} has no driver")
        if driver in registers:
            return {record[driver]}
        if driver in memo:
            return memo[driver]
        if driver in stack:
            sys.exit(f"combinational loop through {driver}")
        stack.add(driver)
        kind, pins = cells[driver]
        found = set()
        for pin, source in pins.items():
            if pin in library[kind]["inputs"]:
                found |= leaves(source, stack)
        stack.discard(driver)
        memo[driver] = frozenset(found)
        return memo[driver]

    sys.setrecursionlimit(100000)
    probes = collections.defaultdict(set)
    dropped = set()

    def add_leaves(target, net):
        for leaf in leaves(net, set()):
            if leaf in inputs and register_of(leaf) not in args.observed:
                dropped.add(register_of(leaf))
            else:
                probes[target].add(leaf)

    for name in sorted(registers):
        source = record[name]
        if any(source.startswith(prefix) for prefix in args.skip):
            continue
        kind, pins = cells[name]
        for pin, net in pins.items():
            if pin in library[kind]["inputs"] and pin not in CLOCK_PINS:
                add_leaves(source, net)
    if args.outputs:
        for port in outputs:
            add_leaves(port, port)

    # One line per distinct fan-in; registers with the same fan-in share it
    by_members = collections.OrderedDict()
    for target in sorted(probes):
        key = tuple(sorted(probes[target]))
        by_members.setdefault(key, []).append(target)
    with open(args.output, "w") as handle:
        handle.write(f"# Written by probes.py from {pathlib.Path(args.netlist).name}; inputs left out: "
                     f"{' '.join(sorted(dropped)) or 'none'}\n")
        for members, targets in by_members.items():
            handle.write(targets[0] + " " + " ".join(members) + "\n")
    widest = max((len(members) for members in by_members), default=0)
    print(f"{len(registers)} register cells, {len(probes)} probed, "
          f"{len(by_members)} distinct probes, widest {widest} bits")
    if not by_members:
        sys.exit("no probe written")


if __name__ == "__main__":
    main()
