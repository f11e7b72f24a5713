#!/usr/bin/env python3
"""Print line and branch coverage of the RTL per unit, and the testbench's cover points."""

import argparse
import collections
import os
import sys

# Folders of rtl/ left out of the totals, each with its reason
EXCLUDED_UNITS = {
    "macros": "simulation models of the platform's SRAM macros, replaced by the macros in layout",
}

CONSTANT_FUNCTION = (
    "constant function, called only from localparam initializers and generate "
    "conditions, so it runs at elaboration and never in simulation"
)
TWO_STATE_GUARD = (
    "assertion guard on unknown inputs, whose else path needs an X that the two-state "
    "coverage simulator never has, and which is compiled out for synthesis"
)

# Code that no simulation can reach, as (file, first text, last text, reason).
# The lines from the one holding the first text to the next one holding the
# last text (or the first line alone) are left out, with every branch on them.
# Each first text must be found exactly once, and an excluded point that is
# hit fails the run, so a stale or wrong exclusion is seen.
EXCLUDED_CODE = [
    ("common/ond_secded_enc.sv", "] check_masks()", "endfunction", CONSTANT_FUNCTION),
    ("common/ond_secded_dec.sv", "] check_masks()", "endfunction", CONSTANT_FUNCTION),
    ("common/ond_secded_dec.sv", "] positions()", "endfunction", CONSTANT_FUNCTION),
    ("common/ond_secded_dec.sv", "if (!$isunknown(code_i))", None, TWO_STATE_GUARD),
    ("common/ond_residue.sv", "function automatic int unsigned terms_at", "endfunction", CONSTANT_FUNCTION),
    ("common/ond_residue.sv", "if (!$isunknown(value_i))", None, TWO_STATE_GUARD),
]

# Covergroups of the test plan, whose bins must all be hit
PLAN_COVERGROUPS = ["record_cg", "scenario_cg"]

RTL_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl")


def rtl_path(path):
    """Path below rtl/, or None for a file outside it."""
    parts = os.path.normpath(path).split(os.sep)
    if "rtl" not in parts:
        return None
    return "/".join(parts[parts.index("rtl") + 1 :])


def rtl_unit(relative):
    folders = relative.split("/")
    return folders[0] if len(folders) > 1 else "top"


def read_points(path):
    """Every point of the merged data as (fields, count)."""
    points = []
    with open(path, errors="replace") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            points.append((fields, int(count)))
    return points


def read_lines(path):
    """Line hits of the lcov file as {(rtl file, line): hits}, and the set of rtl files."""
    lines = {}
    sources = set()
    relative = None
    with open(path) as info:
        for row in info:
            row = row.strip()
            if row.startswith("SF:"):
                relative = rtl_path(row[3:])
                if relative is not None:
                    sources.add(relative)
            elif relative is not None and row.startswith("DA:"):
                number, hits = row[3:].split(",")[:2]
                key = (relative, int(number))
                lines[key] = max(lines.get(key, 0), int(hits))
    return lines, sources


def read_branches(points):
    """Branch points as {(rtl file, line, column, kind): taken}.

    Parameter variants of one module give one point each, merged here, so a
    branch counts once per source location as a line does.
    """
    branches = {}
    for fields, count in points:
        if fields.get("t") != "branch":
            continue
        relative = rtl_path(fields.get("f", ""))
        if relative is None:
            continue
        key = (relative, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        branches[key] = max(branches.get(key, 0), count)
    return branches


def find_code(sources, errors):
    """Excluded lines as {(rtl file, line): reason}."""
    lines = {}
    for relative, first, last, reason in EXCLUDED_CODE:
        if relative not in sources:
            errors.append(f"excluded file {relative} not in the coverage data")
            continue
        with open(os.path.join(RTL_DIR, relative)) as source:
            text = source.read().split("\n")
        starts = [number for number, line in enumerate(text, 1) if first in line]
        if len(starts) != 1:
            errors.append(f"exclusion '{first}' found {len(starts)} times in {relative}")
            continue
        end = starts[0]
        if last is not None:
            ends = [number for number in range(starts[0], len(text) + 1) if last in text[number - 1]]
            if not ends:
                errors.append(f"end '{last}' of exclusion '{first}' not found in {relative}")
                continue
            end = ends[0]
        for number in range(starts[0], end + 1):
            lines[(relative, number)] = reason
    return lines


def read_cover_points(points):
    """Covergroup bins as {group: {bin: count}}."""
    groups = collections.defaultdict(dict)
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        name = fields.get("h", "")
        group = fields.get("page", "").split("/")[-1]
        groups[group][name] = groups[group].get(name, 0) + count
    return groups


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def plan_group(group):
    """Test-plan covergroup that a data group belongs to, or None."""
    for name in PLAN_COVERGROUPS:
        if group == name or group.endswith("_" + name):
            return name
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lcov")
    parser.add_argument("data")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--list", action="store_true", help="print every point not hit")
    args = parser.parse_args()

    errors = []
    points = read_points(args.data)
    lines, sources = read_lines(args.lcov)
    branches = read_branches(points)
    if not lines or not branches:
        print("no RTL line or branch in the coverage data")
        return 1
    excluded = find_code(sources, errors)

    # Excluded points must never be reached
    for key, hits in sorted(lines.items()):
        if key in excluded and hits:
            errors.append(f"excluded line {key[0]}:{key[1]} was hit ({hits})")
    for key, taken in sorted(branches.items()):
        if key[:2] in excluded and taken:
            errors.append(f"excluded branch {key[0]}:{key[1]} {key[3]} was taken ({taken})")

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = []
    for key, hits in lines.items():
        counts = per_unit[rtl_unit(key[0])]
        if key in excluded:
            counts[4] += 1
            continue
        counts[1] += 1
        counts[0] += bool(hits)
        if not hits:
            missed.append(f"line {key[0]}:{key[1]}")
    for key, taken in branches.items():
        counts = per_unit[rtl_unit(key[0])]
        if key[:2] in excluded:
            counts[5] += 1
            continue
        counts[3] += 1
        counts[2] += bool(taken)
        if not taken:
            missed.append(f"branch {key[0]}:{key[1]} {key[3]}")

    print(f"{'unit':12s} {'lines':>18s} {'branches':>18s} {'excluded':>9s}")
    totals = [0, 0, 0, 0, 0, 0]
    for unit in sorted(per_unit):
        counts = per_unit[unit]
        note = "  left out: " + EXCLUDED_UNITS[unit] if unit in EXCLUDED_UNITS else ""
        print(
            f"{unit:12s} {counts[0]:5d}/{counts[1]:<5d} {percent(counts[0], counts[1]):5.1f}% "
            f"{counts[2]:5d}/{counts[3]:<5d} {percent(counts[2], counts[3]):5.1f}% "
            f"{counts[4]:4d} {counts[5]:4d}{note}"
        )
        if unit not in EXCLUDED_UNITS:
            totals = [total + count for total, count in zip(totals, counts)]
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(
        f"{'total':12s} {totals[0]:5d}/{totals[1]:<5d} {line_percent:5.1f}% "
        f"{totals[2]:5d}/{totals[3]:<5d} {branch_percent:5.1f}% {totals[4]:4d} {totals[5]:4d}"
    )

    reasons = collections.Counter(excluded[key] for key in lines if key in excluded)
    reasons.update(excluded[key[:2]] for key in branches if key[:2] in excluded)
    for reason, count in sorted(reasons.items()):
        print(f"excluded, {count} lines and branches: {reason}")
    if args.list:
        for item in sorted(missed):
            print(f"  not hit: {item}")

    # COVER POINTS
    groups = read_cover_points(points)
    plan_bins = {}
    for group, bins in groups.items():
        name = plan_group(group)
        if name is not None:
            for bin_name, count in bins.items():
                plan_bins[bin_name] = plan_bins.get(bin_name, 0) + count
    for name in PLAN_COVERGROUPS:
        if not any(plan_group(group) == name for group in groups):
            errors.append(f"covergroup {name} of the test plan not in the coverage data")
    covered = sorted(name for name, count in plan_bins.items() if count)
    not_hit = sorted(name for name, count in plan_bins.items() if not count)
    print(f"cover points: {len(covered)} of {len(plan_bins)} bins hit")
    for name in not_hit:
        print(f"  not hit: {name}")
    if not_hit:
        errors.append(f"{len(not_hit)} cover point bins of the test plan not hit")

    short = [
        name
        for name, value in (("lines", line_percent), ("branches", branch_percent))
        if value < args.minimum
    ]
    if short:
        errors.append(f"coverage of {' and '.join(short)} below {args.minimum:.0f}%")
    for error in errors:
        print(f"error: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
