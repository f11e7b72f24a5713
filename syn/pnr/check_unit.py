#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DESIGN_KEYS = ("cells", "macros", "area", "nets", "unrouted")
NUMBER = r"[-+]?\d+(?:\.\d+)?"


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


# DESIGN FIGURES
def read_design(path):
    values = {}
    for number, line in enumerate(read_lines(path), 1):
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line.strip())
        if not match or match.group(1) not in DESIGN_KEYS:
            raise ReportError(f"unparsed line {path}:{number}: {line!r}")
        values[match.group(1)] = float(match.group(2))
    missing = [key for key in DESIGN_KEYS if key not in values]
    if missing:
        raise ReportError(f"missing {', '.join(missing)} in {path}")
    return values


# WORST SLACK
# One line per path group (clk, asynchronous), worst taken over all of them
def read_slack(path):
    lines = read_lines(path)
    slacks = []
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text or re.fullmatch(r"-+", text) or re.fullmatch(r"Group\s+Slack", text):
            continue
        match = re.fullmatch(rf"(\S+)\s+({NUMBER})", text)
        if not match:
            raise ReportError(f"unparsed line {path}:{number}: {line!r}")
        slacks.append(float(match.group(2)))
    if not slacks:
        raise ReportError(f"no path group in {path}")
    return min(slacks)


# ROUTER DRC
def count_drc(path):
    lines = read_lines(path)
    count = sum(1 for line in lines if line.startswith("violation type:"))
    if count == 0 and any(line.strip() for line in lines):
        raise ReportError(f"unparsed DRC report {path}")
    return count


def check(build, unit, folder):
    reports = folder / "reports" / "asap7" / "ondangwa" / build
    results = folder / "results" / "asap7" / "ondangwa" / build
    failures = []

    design = read_design(reports / "unit_design.rpt")
    setup = {corner: read_slack(reports / f"unit_max_{corner}.rpt") for corner in CORNERS}
    hold = {corner: read_slack(reports / f"unit_min_{corner}.rpt") for corner in CORNERS}
    drc = count_drc(reports / "5_route_drc.rpt")
    for name in ("6_final.v", "6_final.gds"):
        if not (results / name).is_file():
            failures.append(f"missing {name}")

    run_time = folder / "run_time_s"
    seconds = int(run_time.read_text()) if run_time.is_file() else None

    for corner in CORNERS:
        if setup[corner] < 0:
            failures.append(f"setup slack {setup[corner]:+.1f} ps at {corner}")
        if hold[corner] < 0:
            failures.append(f"hold slack {hold[corner]:+.1f} ps at {corner}")
    if design["unrouted"] > 0:
        failures.append(f"{int(design['unrouted'])} unrouted nets")
    if drc > 0:
        failures.append(f"{drc} router DRC violations")

    time_text = f"{seconds} s" if seconds is not None else "unknown"
    print(
        f"{build:5} {unit:16} cells {int(design['cells']):6} macros {int(design['macros']):2} "
        f"area {design['area']:9.1f} "
        f"setup WC {setup['WC']:+7.1f} BC {setup['BC']:+7.1f} "
        f"hold WC {hold['WC']:+6.1f} BC {hold['BC']:+6.1f} "
        f"unrouted {int(design['unrouted'])} drc {drc} time {time_text} "
        f"{'FAIL' if failures else 'PASS'}"
    )
    for failure in failures:
        print(f"FAIL {build} {unit}: {failure}")
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Check the layout reports of one unit")
    parser.add_argument("--build", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("folder", type=Path)
    args = parser.parse_args()
    try:
        passed = check(args.build, args.unit, args.folder)
    except ReportError as error:
        print(f"FAIL {args.build} {args.unit}: {error}")
        return 1
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
