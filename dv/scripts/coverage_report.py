#!/usr/bin/env python3
"""Merge the coverage of the Verilator test runs and summarize it per RTL file and unit."""

import argparse
import re
import shlex
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
KNOWN_FILE = ROOT / "dv" / "tests" / "known_failures.txt"
COVER_POINT_NAME = re.compile(r"``(cp_[a-z0-9_]+)``")
EXCLUSION_LINE = re.compile(r'^(\S+)\s+(?:(\d+)(?:-(\d+))?|"([^"]+)")\s+(.*\S)\s*$')
MIN_REASON_WORDS = 4


class ReportError(Exception):
    pass


# Run selection

def read_known():
    known = set()
    if KNOWN_FILE.is_file():
        for line in KNOWN_FILE.read_text().splitlines():
            name = line.partition("#")[0].strip()
            if name:
                known.add(name)
    return known


def judge_run(folder, known):
    """Return (merge, broken, note) for one run folder.

    Only a run whose every test case passed is merged. A run whose failures
    are all listed as known is left out without breaking the target.
    """
    rc_path = folder / "sim.rc"
    if not rc_path.is_file():
        return False, True, "no exit code (the run did not finish)"
    rc_text = rc_path.read_text().strip()
    if rc_text != "0":
        reason = "time-out" if rc_text == "124" else f"exit code {rc_text}"
        if (folder / "build.log").is_file() and not (folder / "sim.log").is_file():
            reason = "Verilator build failed (see build.log)"
        return False, True, reason

    results = folder / "results.xml"
    if not results.is_file():
        return False, True, "no results.xml"
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError as error:
        return False, True, f"results.xml does not parse: {error}"

    cases = 0
    failed_known = []
    failed_other = []
    for case in root.iter("testcase"):
        cases += 1
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        if bad:
            (failed_known if name in known else failed_other).append(name)
    if cases == 0:
        return False, True, "no test case ran"
    if failed_other:
        return False, True, "failing test cases: " + ", ".join(failed_other)
    if failed_known:
        return False, False, "known failing test cases: " + ", ".join(failed_known)
    if not (folder / "coverage.dat").is_file():
        return False, True, "no coverage.dat"
    return True, False, f"{cases} test cases passed"


# Coverage data

def parse_points(path):
    """Yield (fields, count) from a Verilator coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        yield fields, int(match.group(2))


def point_lines(fields):
    text = fields.get("S", "")
    if not text:
        return {int(fields["l"])}
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def source_name(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return name
    return name


class FileCoverage:
    def __init__(self):
        self.line_hits = {}
        self.branches = {}

    def add_line(self, line, count):
        self.line_hits[line] = max(self.line_hits.get(line, 0), count)

    def add_branch(self, key, count):
        self.branches[key] = self.branches.get(key, 0) + count


def collect(merged, rtl):
    """Group the points by source, summing over instances and parameter sets.

    A line counts as hit when any line or branch point that spans it was hit.
    Verilator files case items and the arms of some if and else-if chains
    as line points, so every point that is not a plain block is a branch.
    Also count the RTL's points per elaborated instance, for reference.
    """
    grouped = defaultdict(lambda: [0, set()])
    users = defaultdict(int)
    instances = defaultdict(lambda: [0, 0])
    for fields, count in parse_points(merged):
        kind = fields.get("t")
        if kind == "user":
            users[fields.get("o", "")] += count
            continue
        if kind not in ("line", "branch"):
            continue
        name = source_name(fields["f"])
        key = (name, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        grouped[key][0] += count
        grouped[key][1] |= point_lines(fields)
        if name.startswith(f"{rtl}/"):
            role = "line" if kind == "line" and fields.get("o") == "block" else "branch"
            instances[role][0] += 1
            instances[role][1] += count > 0

    files = defaultdict(FileCoverage)
    for (name, line, column, kind, label), (count, lines) in grouped.items():
        coverage = files[name]
        for spanned in lines:
            coverage.add_line(spanned, count)
        if kind == "branch" or label != "block":
            coverage.add_branch((line, column, label), count)
    return files, users, instances


# Units and exclusions

def read_list(path, seen=None):
    seen = seen or set()
    if path in seen:
        return []
    seen.add(path)
    names = []
    for raw in path.read_text().splitlines():
        item = raw.split("//")[0].strip()
        if not item:
            continue
        if item.startswith("-f"):
            names += read_list(ROOT / item[2:].strip(), seen)
        elif item.endswith(".v"):
            names.append(item)
    return names


def read_units(rtl_dir):
    """Map every RTL file to the units whose file list names it.

    Files of the common list (the wrappers) belong to common alone, and files
    named only by the top list belong to top.
    """
    lists = {path.stem.removeprefix("rqc_"): read_list(path) for path in sorted(rtl_dir.glob("*.f"))}
    common = set(lists.pop("common", []))
    top = lists.pop("top", [])
    units = defaultdict(list)
    for name in common:
        units[name].append("common")
    for unit, names in lists.items():
        for name in names:
            if name not in common and unit not in units[name]:
                units[name].append(unit)
    for name in top:
        if name not in units:
            units[name].append("top")
    return units


def read_exclusions(path):
    """Return {file: [(first, last, reason)]} after checking every entry."""
    exclusions = defaultdict(list)
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION_LINE.match(line)
        where = f"{path.name}:{number}"
        if not match:
            raise ReportError(f'{where}: expected FILE LINE[-LINE] REASON or FILE "TEXT" REASON')
        name, first, last, text, reason = match.groups()
        if len(reason.split()) < MIN_REASON_WORDS:
            raise ReportError(f"{where}: the reason is missing or too short")
        source = ROOT / name
        if not source.is_file():
            raise ReportError(f"{where}: {name} does not exist")
        source_lines = source.read_text().splitlines()
        if text is not None:
            found = [index for index, content in enumerate(source_lines, 1) if text in content]
            if len(found) != 1:
                raise ReportError(f'{where}: "{text}" is on {len(found)} lines of {name}, not on exactly one')
            first = last = found[0]
        else:
            first = int(first)
            last = int(last or first)
        if not 1 <= first <= last <= len(source_lines):
            raise ReportError(f"{where}: lines {first}-{last} are not in {name} ({len(source_lines)} lines)")
        exclusions[name].append((first, last, reason))
    return exclusions


def write_config(exclusions, path):
    """Write the Verilator configuration that turns coverage off on the excluded lines."""
    lines = ["`verilator_config"]
    for name in sorted(exclusions):
        for first, last, _ in exclusions[name]:
            lines.append(f'coverage_off -file "*{name}" -lines {first}-{last}')
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


def excluded(ranges, line):
    return any(first <= line <= last for first, last, _ in ranges)


# Summary

class Tally:
    def __init__(self):
        self.lines = 0
        self.lines_hit = 0
        self.branches = 0
        self.branches_hit = 0

    def add(self, other):
        self.lines += other.lines
        self.lines_hit += other.lines_hit
        self.branches += other.branches
        self.branches_hit += other.branches_hit

    @staticmethod
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def line_percent(self):
        return self.percent(self.lines_hit, self.lines)

    def branch_percent(self):
        return self.percent(self.branches_hit, self.branches)

    def row(self, name, width):
        return (f"{name:<{width}}  {self.lines_hit:>6}/{self.lines:<6} {self.line_percent():6.1f}%"
                f"  {self.branches_hit:>6}/{self.branches:<6} {self.branch_percent():6.1f}%")


def group_lines(missed, measured):
    """Join missed lines into ranges that no measured, hit line interrupts."""
    groups = []
    order = sorted(measured)
    position = {line: index for index, line in enumerate(order)}
    for line in sorted(missed):
        if groups and position[line] == position[groups[-1][1]] + 1:
            groups[-1][1] = line
        else:
            groups.append([line, line])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in groups)


def summarize(files, exclusions):
    """Return {file: (tally, missed lines, missed branches, excluded counts)}."""
    summary = {}
    for name, coverage in files.items():
        ranges = exclusions.get(name, [])
        tally = Tally()
        missed_lines = []
        measured = []
        dropped_lines = 0
        for line, count in coverage.line_hits.items():
            if excluded(ranges, line):
                dropped_lines += 1
                continue
            measured.append(line)
            tally.lines += 1
            if count > 0:
                tally.lines_hit += 1
            else:
                missed_lines.append(line)
        missed_branches = []
        dropped_branches = 0
        for (line, _, label), count in sorted(coverage.branches.items()):
            if excluded(ranges, line):
                dropped_branches += 1
                continue
            tally.branches += 1
            if count > 0:
                tally.branches_hit += 1
            else:
                missed_branches.append(f"{line} {label}")
        summary[name] = (tally, group_lines(missed_lines, measured), missed_branches,
                         (dropped_lines, dropped_branches))
    return summary


def read_plan_points(plan):
    if not plan.is_file():
        raise ReportError(f"{plan} is missing")
    names = []
    for name in COVER_POINT_NAME.findall(plan.read_text()):
        if name not in names:
            names.append(name)
    if not names:
        raise ReportError(f"{plan} names no cover points")
    return names


def run_command(command, args):
    full = shlex.split(command) + [str(item) for item in args]
    result = subprocess.run(full, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"{' '.join(full)} failed:\n{result.stdout}{result.stderr}")


def build_report(args):
    out = []
    known = read_known()

    # Runs
    merged_runs = []
    broken = []
    left_out = []
    for folder in map(Path, args.runs):
        merge, is_broken, note = judge_run(folder, known)
        name = folder.parent.name
        if merge:
            merged_runs.append(folder / "coverage.dat")
        elif is_broken:
            broken.append(f"{name}: {note}")
        else:
            left_out.append(f"{name}: {note}")
    out.append(f"Runs merged: {len(merged_runs)} of {len(args.runs)}")
    for item in broken:
        out.append(f"  BROKEN {item}")
    for item in left_out:
        out.append(f"  left out {item}")
    if not merged_runs:
        raise ReportError("no clean run to merge\n" + "\n".join(out))

    # Merge with the tool, then read the merged file
    merged = Path(args.merged)
    merged.parent.mkdir(parents=True, exist_ok=True)
    run_command(args.merge_command, [merged] + merged_runs)
    files, users, instances = collect(merged, args.rtl)
    files = {name: data for name, data in files.items() if name.startswith(f"{args.rtl}/")}
    if args.annotate_command:
        run_command(args.annotate_command, [args.annotate_dir, merged])

    exclusions = read_exclusions(Path(args.exclusions))
    summary = summarize(files, exclusions)
    units = read_units(ROOT / args.rtl)

    # Exclusions
    count = sum(len(items) for items in exclusions.values())
    out.append("")
    out.append(f"Exclusions applied: {count} (from {Path(args.exclusions).name})")
    for name in sorted(exclusions):
        for first, last, reason in exclusions[name]:
            span = str(first) if first == last else f"{first}-{last}"
            out.append(f"  {name} {span}: {reason}")
    leftover = sum(item[3][0] + item[3][1] for item in summary.values())
    if leftover:
        out.append(f"  {leftover} points on excluded lines were still measured and are left out "
                   "(a run built without the exclusions)")

    # Per unit
    width = max([len(name) for name in files] + [24])
    unit_tallies = defaultdict(Tally)
    total = Tally()
    for name, (tally, _, _, _) in summary.items():
        total.add(tally)
        for unit in units.get(name, ["not in a file list"]):
            unit_tallies[unit].add(tally)
    header = f"{'':<{width}}  {'lines':>20}  {'branches':>20}"
    out.append("")
    out.append("Per unit (a file that two unit lists name counts in both)")
    out.append(header)
    for unit in sorted(unit_tallies):
        out.append(unit_tallies[unit].row(unit, width))
    out.append(total.row("total", width))
    out.append("Lines and branches are counted per source line, hit when any instance hit them.")
    line_points, line_hit = instances["line"]
    branch_points, branch_hit = instances["branch"]
    out.append(f"Counted per instance instead: line points {line_hit}/{line_points} "
               f"({Tally.percent(line_hit, line_points):.1f}%), branch points {branch_hit}/{branch_points} "
               f"({Tally.percent(branch_hit, branch_points):.1f}%), for reference only.")

    # Files without any point
    listed = sorted(units)
    whole = {name for name, ranges in exclusions.items()
             if any(first == 1 and last >= len((ROOT / name).read_text().splitlines()) for first, last, _ in ranges)}
    missing = [name for name in listed if name not in files and name not in whole]
    if missing:
        out.append("")
        out.append("RTL files with no coverage point in the merged runs (only wiring, or not elaborated):")
        for name in missing:
            out.append(f"  {name}")

    # Per file
    per_file = []
    per_file.append("")
    per_file.append("Per file")
    per_file.append(header)
    for name in sorted(summary):
        per_file.append(summary[name][0].row(name, width))

    # Least covered
    ranked = sorted(summary.items(),
                    key=lambda item: min(item[1][0].line_percent(), item[1][0].branch_percent()))
    least = []
    least.append("")
    least.append("Least-covered files, with their missed lines and branches")
    shown = 0
    for name, (tally, missed_lines, missed_branches, _) in ranked:
        if shown == args.least or (not missed_lines and not missed_branches):
            break
        shown += 1
        least.append(tally.row(name, width))
        if missed_lines:
            least.append(f"    lines: {missed_lines}")
        if missed_branches:
            least.append(f"    branches: {', '.join(missed_branches)}")

    # Cover points of the test plan
    points = read_plan_points(Path(args.plan))
    hit = [name for name in points if users.get(name, 0) > 0]
    absent = [name for name in points if name not in users]
    unhit = [name for name in points if name in users and users[name] == 0]
    cover = []
    cover.append("")
    cover.append(f"Cover points of the test plan: {len(hit)} of {len(points)} hit, "
                 f"{len(unhit)} never hit, {len(absent)} not found in any merged run")
    cover_short = list(cover)
    for name in points:
        if name in users:
            cover.append(f"  {name:<40} {users[name]}")
        else:
            cover.append(f"  {name:<40} not found")
    for label, names in (("never hit", unhit), ("not found", absent)):
        if names:
            cover_short.append(f"  {label}: " + ", ".join(names))

    # Verdict
    goal = args.min
    below = [label for label, value in (("lines", total.line_percent()),
                                        ("branches", total.branch_percent())) if value < goal]
    verdict = []
    verdict.append("")
    verdict.append(f"coverage: lines {total.line_percent():.1f}%, branches {total.branch_percent():.1f}% "
                   f"(goal 90%, checked against {goal:g}%), cover points {len(hit)}/{len(points)}")
    failures = []
    if broken:
        failures.append(f"{len(broken)} run(s) broken")
    if below:
        failures.append(f"{' and '.join(below)} below {goal:g}%")
    if args.require_points and len(hit) < len(points):
        failures.append(f"{len(points) - len(hit)} cover point(s) not hit")
    verdict.append("coverage FAILED: " + "; ".join(failures) if failures else "coverage passed")

    full = out + per_file + least + cover + verdict
    short = out + least + cover_short + verdict
    return full, short, not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    commands = parser.add_subparsers(dest="command", required=True)

    config = commands.add_parser("config", help="write the Verilator configuration of the exclusions")
    config.add_argument("output")

    report = commands.add_parser("report", help="merge the runs and summarize")
    report.add_argument("runs", nargs="+", help="run folders holding sim.rc, results.xml and coverage.dat")
    report.add_argument("--merged", required=True, help="merged coverage file to write")
    report.add_argument("--merge-command", required=True, help="command that merges: OUTPUT INPUTS...")
    report.add_argument("--annotate-command", default="", help="command that annotates: DIR MERGED")
    report.add_argument("--annotate-dir", default="")
    report.add_argument("--report", required=True, help="full report to write")
    report.add_argument("--rtl", default="rtl")
    report.add_argument("--plan", default=str(ROOT / "doc" / "test_plan.rst"))
    report.add_argument("--min", type=float, default=90.0)
    report.add_argument("--require-points", type=int, default=1)
    report.add_argument("--least", type=int, default=10)
    args = parser.parse_args()

    try:
        if args.command == "config":
            write_config(read_exclusions(Path(args.exclusions)), Path(args.output))
            return 0
        full, short, passed = build_report(args)
    except ReportError as error:
        print(f"coverage FAILED: {error}")
        return 1
    Path(args.report).write_text("\n".join(full) + "\n")
    print("\n".join(short))
    print(f"full report: {args.report}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
