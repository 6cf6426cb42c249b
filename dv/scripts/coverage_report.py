#!/usr/bin/env python3
"""Coverage of the Verilator test runs: exclusions, merge and the pass check.

config OUT       writes the Verilator configuration of dv/coverage/exclusions.txt
report RUNS..    merges the clean runs with the coverage tool, totals the RTL's
                 lines and branches, and checks the test plan's cover points
"""

import argparse
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
KNOWN = ROOT / "dv" / "tests" / "known_failures.txt"
PLAN = ROOT / "doc" / "test_plan.rst"
EXCLUSION = re.compile(r'^(\S+)\s+(?:(\d+)(?:-(\d+))?|"([^"]+)")\s+(\S.*)$')


class Broken(Exception):
    pass


def read_exclusions():
    entries = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match or len(match.group(5).split()) < 4:
            raise Broken(f"exclusions.txt:{number}: needs FILE LINES or \"TEXT\", and a reason")
        name, first, last, text, reason = match.groups()
        source = (ROOT / name).read_text().splitlines()
        if text is not None:
            found = [index for index, content in enumerate(source, 1) if text in content]
            if len(found) != 1:
                raise Broken(f'exclusions.txt:{number}: "{text}" is on {len(found)} lines of {name}')
            first = last = found[0]
        first, last = int(first), int(last or first)
        if not 1 <= first <= last <= len(source):
            raise Broken(f"exclusions.txt:{number}: lines {first}-{last} are not in {name}")
        entries.append((name, first, last, reason))
    return entries


def judge(folder, known):
    """Return 'merge', 'known' (left out, listed failures) or the reason the run is broken."""
    rc = folder / "sim.rc"
    if not rc.is_file() or rc.read_text().strip() != "0":
        return "the run did not finish with exit code 0"
    try:
        cases = list(ElementTree.parse(folder / "results.xml").getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError) as error:
        return f"results.xml: {error}"
    failed = {f"{case.get('classname')}.{case.get('name')}" for case in cases
              if any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))}
    if not cases:
        return "no test case ran"
    if failed - known:
        return "failing test cases: " + ", ".join(sorted(failed - known))
    if failed:
        return "known"
    if not (folder / "coverage.dat").is_file():
        return "no coverage.dat"
    return "merge"


def tool(*command):
    result = subprocess.run([str(item) for item in command], cwd=ROOT, capture_output=True, text=True)
    if result.returncode:
        raise Broken(f"{' '.join(map(str, command))} failed:\n{result.stdout}{result.stderr}")


def read_points(path):
    """Hit counts of the merged coverage file's points, summed over instances.

    RTL points are keyed by file, line, column and label, so a line or branch
    is hit when any instance hit it. Statement blocks count as lines, and every
    other point (if and else arms, case items, sides of ?:) as a branch.
    Labelled cover properties are keyed by their label.
    """
    rtl = defaultdict(int)
    users = defaultdict(int)
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", raw)
        if not match:
            raise Broken(f"{path}:{number}: unparsed line")
        fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01") if item)
        count = int(match.group(2))
        if fields.get("t") == "user":
            users[re.sub(r"^.*\.", "", fields.get("o", ""))] += count
            continue
        name = fields.get("f", "")
        if Path(name).is_absolute():
            name = str(Path(name).resolve().relative_to(ROOT))
        if name.startswith("rtl/"):
            kind = "line" if fields.get("o") == "block" else "branch"
            rtl[(name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""), kind)] += count
    return rtl, users


def report(args):
    known = {line.partition("#")[0].strip() for line in KNOWN.read_text().splitlines()} - {""}
    merged_runs, broken, out = [], [], []
    for folder in map(Path, args.runs):
        verdict = judge(folder, known)
        if verdict == "merge":
            merged_runs.append(folder / "coverage.dat")
        elif verdict == "known":
            out.append(f"left out {folder.parent.name}: known failing test cases")
        else:
            broken.append(f"BROKEN {folder.parent.name}: {verdict}")
    if not merged_runs:
        raise Broken("no clean run to merge")

    build = Path(args.build)
    tool("verilator_coverage", "--write", build / "merged.dat", *merged_runs)
    tool("verilator_coverage", "--annotate-min", "1", "--annotate", build / "annotated", build / "merged.dat")
    rtl, points = read_points(build / "merged.dat")
    totals = {kind: [0, 0] for kind in ("line", "branch")}
    missed = defaultdict(list)
    for (name, line, _, label, kind), count in sorted(rtl.items()):
        totals[kind][0] += 1
        totals[kind][1] += count > 0
        if not count:
            missed[name].append(f"{line}" if kind == "line" else f"{line} {label}")
    line_total, line_hit = totals["line"]
    branch_total, branch_hit = totals["branch"]
    out.append(f"runs merged: {len(merged_runs)} of {len(args.runs)}")
    out += broken
    for name, first, last, reason in read_exclusions():
        out.append(f"excluded {name} {first}-{last}: {reason}")
    for name, where in sorted(missed.items()):
        out.append(f"{name}: not hit at {', '.join(where)}")

    planned = list(dict.fromkeys(re.findall(r"``(cp_[a-z0-9_]+)``", PLAN.read_text())))
    unhit = [name for name in planned if points.get(name, 0) == 0]
    for name in planned:
        out.append(f"{name:<40} {points[name] if name in points else 'not found'}")

    line_percent = 100.0 * line_hit / max(line_total, 1)
    branch_percent = 100.0 * branch_hit / max(branch_total, 1)
    out.append(f"coverage: lines {line_hit}/{line_total} ({line_percent:.1f}%), branches "
               f"{branch_hit}/{branch_total} ({branch_percent:.1f}%), cover points "
               f"{len(planned) - len(unhit)}/{len(planned)}")
    failures = [f"{len(broken)} run(s) broken"] if broken else []
    if min(line_percent, branch_percent) < args.min:
        failures.append(f"lines or branches below {args.min:g}%")
    if args.require_points and unhit:
        failures.append("cover points not hit: " + ", ".join(unhit))
    out.append("coverage FAILED: " + "; ".join(failures) if failures else "coverage passed")
    return out, not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    config = commands.add_parser("config")
    config.add_argument("output")
    runs = commands.add_parser("report")
    runs.add_argument("runs", nargs="+", help="run folders with sim.rc, results.xml and coverage.dat")
    runs.add_argument("--build", required=True, help="folder for the merged data, report and annotation")
    runs.add_argument("--min", type=float, default=90.0)
    runs.add_argument("--require-points", type=int, default=1)
    args = parser.parse_args()
    try:
        if args.command == "config":
            lines = ["`verilator_config"]
            lines += [f'coverage_off -file "*{name}" -lines {first}-{last}'
                      for name, first, last, _ in read_exclusions()]
            Path(args.output).parent.mkdir(parents=True, exist_ok=True)
            Path(args.output).write_text("\n".join(lines) + "\n")
            return 0
        out, passed = report(args)
    except (Broken, OSError, ValueError) as error:
        print(f"coverage FAILED: {error}")
        return 1
    (Path(args.build) / "report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(line for line in out if not line.startswith("rtl/") and not line.startswith("cp_")))
    print(f"full report: {Path(args.build) / 'report.txt'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
