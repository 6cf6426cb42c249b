#!/usr/bin/env python3
"""Check the cocotb results of test runs and print the totals."""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

KNOWN_FILE = Path(__file__).resolve().parents[1] / "tests" / "known_failures.txt"


def read_known():
    """Known failing test cases, one per line as 'module.testcase  # reason'."""
    known = {}
    if KNOWN_FILE.is_file():
        for line in KNOWN_FILE.read_text().splitlines():
            name, _, reason = line.partition("#")
            if name.strip():
                known[name.strip()] = reason.strip()
    return known


KNOWN = read_known()
KNOWN_SEEN = []


def read_exit_code(folder):
    path = folder / "sim.rc"
    if not path.is_file():
        return None, "no exit code (the run did not finish)"
    text = path.read_text().strip()
    try:
        return int(text), None
    except ValueError:
        return None, f"unreadable exit code {text!r}"


def check_folder(folder):
    """Return (passed, failed, problems) for a folder of results.xml and sim.rc.

    The simulator can exit 0 after a failed test and exit 1 after a failed
    assertion in a passing test, so both the results and the exit code count.
    """
    passed = 0
    failed = 0
    problems = []

    exit_code, error = read_exit_code(folder)
    if error:
        problems.append(error)
    elif exit_code == 124:
        problems.append("time-out")
    elif exit_code != 0:
        problems.append(f"simulator exited with {exit_code} (see sim.log)")

    results = folder / "results.xml"
    if not results.is_file():
        problems.append("no results.xml")
        return passed, failed, problems
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError as parse_error:
        problems.append(f"results.xml does not parse: {parse_error}")
        return passed, failed, problems

    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            if name in KNOWN:
                KNOWN_SEEN.append(name)
                print(f"  KNOWN FAIL {name} ({KNOWN[name]})")
                continue
            failed += 1
            print(f"  FAIL {name}")
        elif case.find("skipped") is not None:
            failed += 1
            print(f"  SKIPPED {name} (counted as a failure)")
        else:
            passed += 1

    if passed + failed == 0:
        problems.append("no test ran")
    return passed, failed, problems


def main(folders):
    if not folders:
        print("check_results: no run folders given")
        return 1

    total_passed = 0
    total_failed = 0
    broken_runs = 0
    for name in folders:
        folder = Path(name)
        passed, failed, problems = check_folder(folder)
        total_passed += passed
        total_failed += failed
        status = "ok" if failed == 0 and not problems else "FAILED"
        print(f"{folder}: {passed} passed, {failed} failed: {status}")
        for problem in problems:
            print(f"  {problem}")
        if problems:
            broken_runs += 1

    # A run that broke without a failing test case still counts as one failure
    if broken_runs:
        print(f"{broken_runs} run(s) broken")
    total_failed_shown = total_failed + broken_runs
    if KNOWN_SEEN:
        print(f"{len(KNOWN_SEEN)} known failure(s), listed in the README's known issues")
    print(f"{total_passed} passed, {total_failed_shown} failed")
    return 0 if total_failed_shown == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
