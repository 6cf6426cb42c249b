#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test reports a failed testcase or the simulator
stops on a failed assertion. A copy that does not build is reported as such
and is not a kill. Units named in enabled.txt take part; the others are
listed as not run. The run fails if any enabled mutant survives, unless the
table's waiver column gives a reason.
"""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WORK = ROOT / "build" / "mutants"
COPIED = ["Makefile", "tools", "rtl", "dv"]


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    hits = [index for index, text in enumerate(lines) if text.split("//")[0].rstrip("\n") == row["old"]]
    nth = int(row.get("nth") or 1)
    if len(hits) < nth:
        return f"line found {len(hits)} times, occurrence {nth} wanted"
    index = hits[nth - 1]
    comment = lines[index][len(row["old"]):]
    lines[index] = row["new"] + comment
    path.write_text("".join(lines))
    return None


def verdict(test_dir):
    results = list(test_dir.glob("*/results.xml"))
    codes = list(test_dir.glob("*/sim.rc"))
    if not results:
        return "no build"
    root = ElementTree.parse(results[0]).getroot()
    cases = root.findall(".//testcase")
    failed = [case for case in cases if case.find("failure") is not None or case.find("error") is not None]
    if not cases:
        return "no build"
    if failed:
        return "killed"
    if codes and codes[0].read_text().strip() not in ("0", ""):
        return "killed" if codes[0].read_text().strip() != "124" else "timeout"
    return "survived"


def run_one(row, venv, timeout):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__", "mutants.tsv"))
        else:
            shutil.copy2(source, tree / name)
    problem = apply(row, tree)
    if problem:
        return row, f"not applied ({problem})"
    test, _, testcase = row["test"].partition(":")
    command = ["make", "--no-print-directory", f"VENV={venv}", f"run-sim-{test}", f"{test}_TIMEOUT={timeout}"]
    if testcase:
        command.append(f"TESTCASE={testcase}")
    subprocess.run(command, cwd=tree, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                   stdin=subprocess.DEVNULL, check=False)
    return row, verdict(tree / "build" / "test" / test)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--all", action="store_true", help="run every unit, not only the enabled ones")
    parser.add_argument("--only", nargs="*", default=[], help="run only these mutant ids")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    enabled = set()
    if ENABLED.exists():
        enabled = {line.split("#")[0].strip() for line in ENABLED.read_text().splitlines()} - {""}
    chosen = [row for row in rows if args.all or row["unit"] in enabled]
    if args.only:
        chosen = [row for row in chosen if row["id"] in args.only]
    skipped = [row for row in rows if row not in chosen]

    venv = (ROOT / "build" / "venv").resolve()
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda row: run_one(row, venv, args.timeout), chosen):
            outcomes.append((row, outcome))
            print(f"{row['id']} {row['unit']:14} {outcome:10} {row['file']}: {row['old'].strip()} -> "
                  f"{row['new'].strip()}")
    for row in skipped:
        print(f"{row['id']} {row['unit']:14} not run    (unit not enabled)")

    killed = sum(1 for _, outcome in outcomes if outcome == "killed")
    bad = [(row, outcome) for row, outcome in outcomes
           if outcome != "killed" and not row.get("waiver", "").strip()]
    print(f"mutants: {killed} killed of {len(outcomes)} run, {len(skipped)} not run")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
