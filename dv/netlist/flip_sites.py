#!/usr/bin/env python3
"""Write the netlist paths of the check-copy flip sites as SystemVerilog macros."""

import argparse
import sys

# One register bit of each kind of check copy, named as in the RTL
SITES = {
    "AGEN": "u_seq/u_agen_check/count_q[0]",
    "PIPE": "u_seq/u_pipe/check_inv_q[0]",
    "BURST": "u_dma/u_burst_copy/total_q[0]",
    "PACK": "u_dma/u_stage/u_pack_copy/total_q[0]",
}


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("registers", help="register record of the synthesis run")
    parser.add_argument("output")
    parser.add_argument("--scope", default="tb_top.dut")
    args = parser.parse_args()

    record = read_record(args.registers)
    lines = []
    for kind, source in SITES.items():
        if source not in record:
            sys.exit(f"{args.registers}: no register bit {source}")
        fate, instance, pin, _ = record[source]

        # A merged or removed copy has no flip-flop of its own to flip
        if fate != "kept":
            sys.exit(f"{source} is {fate} in the netlist, not kept")

        unit, _, local = instance.partition("/")
        path = f"{args.scope}.{unit}.\\{local} .{pin}"
        lines.append(f"`define OND_NL_SITE_{kind} {path}\n")
        lines.append(f'`define OND_NL_NAME_{kind} "{source}"\n')

    with open(args.output, "w") as handle:
        handle.writelines(lines)
    print(f"{args.output}: {len(SITES)} sites")


if __name__ == "__main__":
    main()
