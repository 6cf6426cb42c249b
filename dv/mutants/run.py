#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

Each row names one test case, and only that case runs. A mutant is killed
when the case fails or the simulator stops on a failed assertion. A copy that
does not build, or a case that does not run, is reported as such and is not a
kill. Units named in enabled.txt take part; the others are listed as not run.
The make target runs each mutant as a job of its own and then the report,
which fails if any enabled mutant is not killed, unless it ran, survived and
the table's waiver column gives a reason. Every named case also runs once on
an unmutated copy, and a mutant whose case fails there counts as not killed.
"""
import argparse
import csv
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
WAIVABLE = ("survived", "timeout")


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
        return "no case ran"
    if failed:
        return "killed"
    if codes and codes[0].read_text().strip() not in ("0", ""):
        return "killed" if codes[0].read_text().strip() != "124" else "timeout"
    return "survived"


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__", "mutants.tsv"))
        else:
            shutil.copy2(source, tree / name)


def run_case(tree, named, venv, timeout):
    test, _, testcase = named.partition(":")
    # The filter is searched in module.case, so anchor it to the whole case name
    # BUILD is pinned, because a BUILD given to the parent make reaches this one
    # through the environment and the verdict is read from the copy's build/
    command = ["make", "--no-print-directory", "BUILD=build", f"VENV={venv}", f"run-sim-{test}",
               f"{test}_TIMEOUT={timeout}",
               f"TESTCASE=\\.{testcase}\\b"]
    subprocess.run(command, cwd=tree, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                   stdin=subprocess.DEVNULL, check=False)
    return verdict(tree / "build" / "test" / test)


def run_one(row, venv, timeout):
    tree = WORK / row["id"]
    copy_tree(tree)
    problem = apply(row, tree)
    if problem:
        return f"not applied ({problem})"
    if not row["test"].partition(":")[2]:
        return "no case named"
    return run_case(tree, row["test"], venv, timeout)


def base_key(named):
    return named.replace(":", ".")


def run_base(key, venv, timeout):
    """Run a named case on an unmutated copy; it must pass for its mutants to count."""
    tree = WORK / "base" / key
    copy_tree(tree)
    outcome = run_case(tree, key.replace(".", ":", 1), venv, timeout)
    return "passed" if outcome == "survived" else outcome


def read_rows(args):
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    enabled = set()
    if ENABLED.exists():
        enabled = {line.split("#")[0].strip() for line in ENABLED.read_text().splitlines()} - {""}
    chosen = [row for row in rows if args.all or row["unit"] in enabled]
    if args.only:
        chosen = [row for row in chosen if row["id"] in args.only]
    return rows, chosen


def describe(row, outcome):
    return (f"{row['id']} {row['unit']:14} {outcome:10} {row['file']}: {row['old'].strip()} -> "
            f"{row['new'].strip()}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["list", "bases", "clear", "one", "base", "report"],
                        help="list the chosen ids or their cases, clear the last outcomes, run one mutant or one "
                             "case unmutated, or total the outcomes")
    parser.add_argument("ids", nargs="*", help="mutant id for one")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--all", action="store_true", help="run every unit, not only the enabled ones")
    parser.add_argument("--only", nargs="*", default=[], help="take only these mutant ids")
    args = parser.parse_args()
    rows, chosen = read_rows(args)

    if args.command == "list":
        print(" ".join(row["id"] for row in chosen))
        return 0

    if args.command == "bases":
        print(" ".join(sorted({base_key(row["test"]) for row in chosen if ":" in row["test"]})))
        return 0

    if args.command == "clear":
        for path in list(WORK.glob("*.outcome")) + list(WORK.glob("base/*.outcome")):
            path.unlink()
        return 0

    if args.command == "base":
        for key in args.ids:
            outcome = run_base(key, (ROOT / "build" / "venv").resolve(), args.timeout)
            (WORK / "base" / f"{key}.outcome").write_text(outcome + "\n")
            print(f"unmutated {key}: {outcome}")
        return 0

    if args.command == "one":
        found = [row for row in rows if row["id"] in args.ids]
        if len(found) != 1:
            print(f"mutant {' '.join(args.ids)}: one id of the table is needed")
            return 1
        row = found[0]
        outcome = run_one(row, (ROOT / "build" / "venv").resolve(), args.timeout)
        (WORK / f"{row['id']}.outcome").write_text(outcome + "\n")
        print(describe(row, outcome))
        return 0

    outcomes = []
    for row in chosen:
        path = WORK / f"{row['id']}.outcome"
        outcome = path.read_text().strip() if path.is_file() else "no outcome"
        base = WORK / "base" / f"{base_key(row['test'])}.outcome"
        base_outcome = base.read_text().strip() if base.is_file() else "no outcome"
        if outcome == "killed" and base_outcome != "passed":
            outcome = f"case {base_outcome} unmutated"
        outcomes.append((row, outcome))
        print(describe(row, outcome))
    skipped = [row for row in rows if row not in chosen]
    for row in skipped:
        reason = "not in --only" if args.only else "unit not enabled"
        print(f"{row['id']} {row['unit']:14} not run    ({reason})")

    killed = sum(1 for _, outcome in outcomes if outcome == "killed")
    # A waiver covers a mutant that runs and survives, never one that did not run
    bad = [(row, outcome) for row, outcome in outcomes
           if outcome != "killed" and not (outcome in WAIVABLE and row.get("waiver", "").strip())]
    print(f"mutants: {killed} killed of {len(outcomes)} run, {len(skipped)} not run")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
