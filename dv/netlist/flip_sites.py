#!/usr/bin/env python3
"""Write the netlist paths of the check-copy flip sites as SystemVerilog macros."""

import argparse
import re
import sys

# One register bit of each kind of check copy, named as in the RTL
SITES = {
    "AGEN": "u_seq/u_agen_check/count_q[0]",
    "PIPE": "u_seq/u_pipe/check_inv_q[0]",
    "BURST": "u_dma/u_burst_copy/total_q[0]",
    "PACK": "u_dma/u_stage/u_pack_copy/total_q[0]",
}

MODULE = re.compile(r"^\s*module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")


def read_record(path):
    record = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 5:
                sys.exit(f"{path}: unreadable line: {line.strip()}")
            source, fate, instance, pin, polarity = fields[:5]
            record[source] = (fate, instance, pin, polarity)
    return record


def plain(name):
    return name[1:] if name.startswith("\\") else name


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else f"\\{name} "


# Instances of netlist modules in each module, by instance name
def read_hierarchy(path):
    children = {}
    module = None
    with open(path) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                module = match.group(1)
                children[module] = {}
                continue
            match = INSTANCE.match(line)
            if match and module is not None:
                children[module][plain(match.group(2))] = plain(match.group(1))
    return {
        module: {name: kind for name, kind in instances.items() if kind in children}
        for module, instances in children.items()
    }


# Splits a flattened instance name at the levels the netlist kept, longest
# instance name first, since names inside a level also hold the separator
def netlist_path(hierarchy, top, instance):
    module = top
    levels = []
    rest = instance
    while True:
        below = [name for name in hierarchy[module] if rest.startswith(name + "/")]
        if not below:
            break
        name = max(below, key=len)
        levels.append(escaped(name))
        module = hierarchy[module][name]
        rest = rest[len(name) + 1:]
    return levels + [escaped(rest)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("registers", help="register record of the synthesis run")
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--scope", default="tb_top.dut")
    parser.add_argument("--top", default="ond_top")
    args = parser.parse_args()

    record = read_record(args.registers)
    hierarchy = read_hierarchy(args.netlist)
    lines = []
    for kind, source in SITES.items():
        if source not in record:
            sys.exit(f"{args.registers}: no register bit {source}")
        fate, instance, pin, _ = record[source]

        # A merged or removed copy has no flip-flop of its own to flip
        if fate != "kept":
            sys.exit(f"{source} is {fate} in the netlist, not kept")

        levels = netlist_path(hierarchy, args.top, instance)
        path = ".".join([args.scope] + levels + [pin])
        lines.append(f"`define OND_NL_SITE_{kind} {path}\n")
        lines.append(f'`define OND_NL_NAME_{kind} "{source}"\n')

    with open(args.output, "w") as handle:
        handle.writelines(lines)
    print(f"{args.output}: {len(SITES)} sites")


if __name__ == "__main__":
    main()
