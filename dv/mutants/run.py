#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test fails at run time: a failed check, a failed
assertion or the testbench's cycle watchdog. A build error or a wall-clock
time-out is not a kill. A row may name several tests, split by commas, which
run in order until one kills it. A row that survives them all passes only if
its copy is proved equivalent (proved.txt), or it is waived or a listed known
issue.
"""

import argparse
import collections
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).parent
BUILD = "large"
# Wall-clock limits, far above a row's run time, because the rows share the
# machine with the other checks of continuous integration. A hang is caught
# by the testbench's cycle watchdog long before.
TIME_LIMIT = 1800
# A leakage row builds its own model and netlist probes and runs thousands of
# traces, so it gets longer before its wall clock counts as a time-out.
TARGET_TIME_LIMIT = 2700
# At most two leakage rows run at once, so that their long trace runs leave
# the other workers their cores.
TARGET_SLOTS = threading.Semaphore(2)
# Each copy's make runs on its own, outside the jobserver of a calling make.
# A copy has no build folder, so a relative interpreter path given to the
# calling make would name nothing there: the copy gets this interpreter's
# absolute path instead.
CHILD_ENV = {key: value for key, value in os.environ.items()
             if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
CHILD_ENV["PYTHON"] = os.path.abspath(sys.executable)
COUNT = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)

# Tests that are make targets of their own, with the lines that tell a failed
# check from a passed one; anything else is a build error
TARGETS = {
    "sampler-leak": (re.compile(r"^RESULT: leakage found", re.M), re.compile(r"^RESULT: no leakage found", re.M)),
}
LARGEST = re.compile(r"^(.*?): \d+ tests, largest \|t\| (\S+) .*?; largest in both halves (\S+)", re.M)

# Blocks of the closing counts, by the prefix of the unit name. The engine's
# units have none.
BLOCKS = {"engine": None, "sampler": "smp_", "elliptic-curve": "ec_"}


def listed(name):
    path = HERE / name
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


def proofs():
    """Rows proved equivalent: id -> (build, tops, argument)."""
    entries = {}
    for key, rest in listed("proved.txt").items():
        build, tops, argument = (rest.split(None, 2) + ["", "", ""])[:3]
        if not argument:
            sys.exit(f"proved.txt: {key} needs a build, its tops and the argument")
        entries[key] = (build, tops.split(","), argument)
    return entries


PROOFS = proofs()


def block_of(unit):
    return next((name for name, prefix in BLOCKS.items() if prefix and unit.startswith(prefix)), "engine")


def last_lines(text, count=3):
    """The last lines a failed build printed, on one line, for the verdict."""
    lines = [line.strip() for line in text.splitlines() if line.strip()]
    return " | ".join(lines[-count:]) if lines else "nothing printed"


def run(row, work):
    """Outcome (killed, proved, survived or failed) and verdict of one row."""
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "sw", "formal", "syn", "tools", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / item)

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # A line that moved since the draw is found again by its text nearby. A
    # row that changes several lines lists them split by a literal \n, each
    # found on its own.
    olds = row["old"].split(" \\n ")
    news = row["new"].split(" \\n ")
    if len(olds) != len(news):
        return "failed", "unreadable row"
    for old, new in zip(olds, news):
        index = int(row["line"]) - 1
        nearby = [i for i in range(max(0, index - 40), min(len(lines), index + 41))
                  if lines[i].strip() == old]
        if not nearby:
            return "failed", "line gone"
        index = min(nearby, key=lambda i: abs(i - (int(row["line"]) - 1)))
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new + "\n"
    target.write_text("".join(lines))

    tests = [test.strip() for test in row["test"].split(",")]
    earlier = []
    for test in tests:
        verdict = run_test(copy, test)
        if verdict.startswith("killed"):
            if len(tests) > 1:
                verdict = verdict.replace("killed", f"killed by {test}", 1)
            if earlier:
                verdict += ", after " + "; ".join(f"{name}: {given}" for name, given in earlier)
            return "killed", verdict
        earlier.append((test, verdict))
    if any(given != "survived" for _, given in earlier):
        if len(tests) == 1:
            return "failed", earlier[0][1]
        return "failed", "; ".join(f"{name}: {given}" for name, given in earlier)
    if row["id"] in PROOFS:
        build, tops, _ = PROOFS[row["id"]]
        return prove(copy, build, tops)
    return "survived", "survived"


def run_test(copy, test):
    if test in TARGETS:
        return run_target(copy, test)

    if test.startswith("sampler_unit_"):
        log = f"build/test/sampler/unit_{test[len('sampler_unit_'):]}.log"
    elif test.startswith("sampler_top_"):
        log = f"build/sampler/test/top_{test[len('sampler_top_'):]}.log"
    elif test.startswith("ec_top_"):
        log = f"build/ec/test/ec_{test[len('ec_top_'):]}.log"
    elif test.startswith("ec_unit_"):
        log = f"build/ec/test/unit_tb_ec_{test[len('ec_unit_'):]}.log"
    else:
        kind, _, name = test.partition("_")
        log = f"build/test/{BUILD}/{kind}_{name}.log"
    try:
        result = subprocess.run(["make", "-C", str(copy), log], capture_output=True, text=True,
                                timeout=TIME_LIMIT, env=CHILD_ENV)
    except subprocess.TimeoutExpired:
        return "time-out"
    (copy / f"make_{test}.log").write_text(result.stdout + result.stderr)
    text = (copy / log).read_text(errors="replace") if (copy / log).exists() else ""
    code = (copy / (log + ".rc")).read_text().strip() if (copy / (log + ".rc")).exists() else ""
    counts = COUNT.findall(text)
    if counts and int(counts[-1][1]) > 0:
        return "killed"
    # A failed check, assertion or cycle watchdog prints its message and then
    # the time of the failure. The word watchdog alone is no kill, because
    # tests and cover bins are named after the watchdog detector.
    if re.search(r"(ERROR|FATAL|Error|Fatal).*\n\s*Time:", text):
        return "killed"
    if code == "0" and counts:
        return "survived"
    return "build error: " + last_lines(result.stdout + result.stderr)


def run_target(copy, target):
    try:
        with TARGET_SLOTS:
            result = subprocess.run(["make", "-C", str(copy), target], capture_output=True, text=True,
                                    timeout=TARGET_TIME_LIMIT, env=CHILD_ENV)
    except subprocess.TimeoutExpired:
        return "time-out"
    text = result.stdout + result.stderr
    (copy / f"{target}.log").write_text(text)
    failed, passed = TARGETS[target]
    if failed.search(text):
        figures = "; ".join(f"{part} |t| {whole}, both halves {both}" for part, whole, both in LARGEST.findall(text))
        return "killed" + (f" ({figures})" if figures else "")
    if result.returncode == 0 and (passed is None or passed.search(text)):
        return "survived"
    return "build error: " + last_lines(text)


def prove(copy, build, tops):
    """Equivalence of the copy's tops with the original RTL, by make mutant-proof."""
    what = f"{' and '.join(tops)} of the {build} build"
    start = time.monotonic()
    try:
        result = subprocess.run(["make", "-C", str(copy), "mutant-proof", f"MUTANT_PROOF={build} {' '.join(tops)}",
                                 f"MUTANT_ORIGINAL={ROOT}"], capture_output=True, text=True,
                                timeout=TIME_LIMIT, env=CHILD_ENV)
    except subprocess.TimeoutExpired:
        return "failed", f"survived its test, not proved equivalent: {what}: time-out"
    seconds = round(time.monotonic() - start)
    text = result.stdout + result.stderr
    (copy / "mutant-proof.log").write_text(text)
    # Each top must print its own pass line, so that a proof that ran nothing
    # is no pass.
    passes = [top for top in tops if re.search(rf"^PASS equiv \w+ {re.escape(top)}:", text, re.M)]
    if result.returncode == 0 and len(passes) == len(tops):
        return "proved", f"survived its test, proved equivalent: {what} ({seconds} s)"
    return "failed", f"survived its test, not proved equivalent: {what} ({seconds} s): {last_lines(text)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*", default=[], help="run only these ids or units")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--work", type=pathlib.Path, default=ROOT / "build" / "mutants",
                        help="folder of the copies")
    args = parser.parse_args()
    enabled = listed("enabled.txt")
    waived = listed("waived.txt")
    known = listed("known.txt")
    with (HERE / "table.tsv").open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
        rows = [row for row in csv.DictReader(lines, delimiter="\t") if row["unit"] in enabled]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only or row["unit"] in args.only]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run(row, args.work.resolve()), rows))
    counts = {name: collections.Counter() for name in BLOCKS}
    for row, (outcome, verdict) in zip(rows, results):
        if outcome == "survived" and row["id"] in waived:
            outcome, verdict = "waived", "survived, waived: " + waived[row["id"]]
        elif outcome == "survived" and row["id"] in known:
            outcome, verdict = "known", "survived, a listed known issue: " + known[row["id"]]
        elif outcome == "survived":
            outcome = "failed"
        counts[block_of(row["unit"])].update(["rows", outcome])
        print(f"{row['id']} {row['unit']:10s} {row['test']:24s} {verdict}", flush=True)

    for name, count in counts.items():
        print(f"{name}: {count['rows']} rows, {count['killed']} killed by a test, "
              f"{count['proved']} proved equivalent, {count['waived']} waived, "
              f"{count['known']} listed as known, {count['failed']} failed")
    failed = sum(count["failed"] for count in counts.values())
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
