#!/usr/bin/env python3
"""Summarize simulation logs: each run passes only on exit code 0 and a closing count with no failure."""

import pathlib
import re
import sys

COUNT = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)


def verdict(log: pathlib.Path) -> tuple[bool, str]:
    rc_file = log.with_name(log.name + ".rc")
    if not log.exists() or not rc_file.exists():
        return False, "no log"
    text = log.read_text(errors="replace")
    code = int(rc_file.read_text().strip() or "1")
    counts = COUNT.findall(text)
    if not counts:
        return False, f"exit {code}, no closing count"
    passed, failed = (int(x) for x in counts[-1])
    if code != 0 or failed != 0 or passed == 0:
        return False, f"exit {code}, {passed} passed, {failed} failed"
    return True, f"{passed} checks"


def main() -> int:
    known = set()
    known_file = pathlib.Path(sys.argv[1])
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line)
    passed = failed = known_failed = 0
    for name in sys.argv[2:]:
        log = pathlib.Path(name)
        test_id = f"{log.parent.name}/{log.stem}"
        # A random-start run (top_x.<start>) is covered by the listing of its test
        plain_id = test_id.split(".", 1)[0]
        ok, why = verdict(log)
        if ok:
            passed += 1
            state = "pass"
        elif test_id in known or plain_id in known:
            known_failed += 1
            state = "known issue"
        else:
            failed += 1
            state = "FAIL"
        print(f"{state:12s} {test_id:40s} {why}")
    if known_failed:
        print(f"{known_failed} failing runs are listed known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
