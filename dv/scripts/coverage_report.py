#!/usr/bin/env python3
"""Print line and branch coverage of the RTL per unit, and the testbench's cover points."""

import argparse
import collections
import os
import sys

# Folders of rtl/ left out of the totals, each with its reason
EXCLUDED = {
    "macros": "simulation models of the platform's SRAM macros, replaced by the macros in layout",
}


def rtl_unit(path):
    parts = os.path.normpath(path).split(os.sep)
    if "rtl" not in parts:
        return None
    rest = parts[parts.index("rtl") + 1 :]
    return rest[0] if len(rest) > 1 else "top"


def read_lcov(path):
    """Per unit: {(file, line): hits} and {(file, line, block, branch): taken}."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    unit = source = None
    with open(path) as info:
        for row in info:
            row = row.strip()
            if row.startswith("SF:"):
                source = os.path.normpath(row[3:])
                unit = rtl_unit(source)
            elif unit is None:
                continue
            elif row.startswith("DA:"):
                number, hits = row[3:].split(",")[:2]
                key = (source, int(number))
                lines[unit][key] = max(lines[unit].get(key, 0), int(hits))
            elif row.startswith("BRDA:"):
                number, block, branch, taken = row[5:].split(",")
                key = (source, int(number), block, branch)
                count = 0 if taken == "-" else int(taken)
                branches[unit][key] = max(branches[unit].get(key, 0), count)
    return lines, branches


def read_cover_points(path):
    """Covergroup bins as {(group, bin): count}."""
    bins = {}
    with open(path, errors="replace") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "covergroup":
                continue
            name = fields.get("h", "")
            bins[name] = bins.get(name, 0) + int(count)
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lcov")
    parser.add_argument("data")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    lines, branches = read_lcov(args.lcov)
    units = sorted(set(lines) | set(branches))
    if not units:
        print("no RTL file in the coverage data")
        return 1

    print(f"{'unit':12s} {'lines':>16s} {'branches':>16s}")
    line_hit = line_total = branch_hit = branch_total = 0
    for unit in units:
        hit_l = sum(1 for hits in lines[unit].values() if hits)
        all_l = len(lines[unit])
        hit_b = sum(1 for taken in branches[unit].values() if taken)
        all_b = len(branches[unit])
        note = "  excluded: " + EXCLUDED[unit] if unit in EXCLUDED else ""
        print(
            f"{unit:12s} {hit_l:5d}/{all_l:<5d} {percent(hit_l, all_l):5.1f}% "
            f"{hit_b:5d}/{all_b:<5d} {percent(hit_b, all_b):5.1f}%{note}"
        )
        if unit not in EXCLUDED:
            line_hit += hit_l
            line_total += all_l
            branch_hit += hit_b
            branch_total += all_b
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(
        f"{'total':12s} {line_hit:5d}/{line_total:<5d} {line_percent:5.1f}% "
        f"{branch_hit:5d}/{branch_total:<5d} {branch_percent:5.1f}%"
    )

    bins = read_cover_points(args.data)
    covered = sorted(name for name, count in bins.items() if count)
    missed = sorted(name for name, count in bins.items() if not count)
    print(f"cover points: {len(covered)} of {len(bins)} bins hit")
    for name in missed:
        print(f"  not hit: {name}")

    short = [
        name
        for name, value in (("lines", line_percent), ("branches", branch_percent))
        if value < args.minimum
    ]
    if short:
        print(f"coverage of {' and '.join(short)} below {args.minimum:.0f}%")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
