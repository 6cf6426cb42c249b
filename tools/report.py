#!/usr/bin/env python3
"""Summaries of the synthesis and layout runs.

synth BUILD TOPS..  reads BUILD/TOP of each synthesis run and writes
                    BUILD/summary.txt
pnr BUILD UNITS..   reads BUILD/UNIT of each layout run, writes
                    BUILD/UNIT/summary.txt and gathers every unit's summary
                    in BUILD/summary.txt

A missing file or a line that cannot be read is never taken for a result. In
synthesis it ends the run with exit code 2. In layout it marks that unit as
broken, and any unit that is broken or misses a sign-off criterion gives exit
code 1 once every summary is written.
"""

import json
import re
import sys
from pathlib import Path


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def find(pattern, text, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise Missing(f"{source}: no line matches {pattern!r}")
    return match


def synth_top(folder):
    results = read(folder / "results.txt")
    log = read(folder.parent / f"{folder.name}.log")
    cells = read(folder / "cells.txt")
    blocks = read(folder / "blocks.txt")
    read(folder / "block_paths.txt")
    read(folder / "netlist.v")

    figures = {
        name: find(rf"^{name} (\S+)$", results, folder / "results.txt").group(1)
        for name in ("cells", "registers", "area", "worst slack", "total negative slack")
    }
    estimate = find(r"\[FLOW-040\] .*the clock of \S+ ps is (met with|missed by) (\S+) ps", log, "synthesis log")
    estimate_slack = float(estimate.group(2)) * (1 if estimate.group(1).startswith("met") else -1)

    modules = []
    for match in re.finditer(r"^=== (\S+) ===$\n(?:.*\n)*?\s*(\d+)\s+(\S+) cells$", cells, re.MULTILINE):
        modules.append((match.group(1), int(match.group(2)), float(match.group(3))))
    if not modules:
        raise Missing(f"{folder / 'cells.txt'}: no module sections")

    block_rows = []
    for line in blocks.splitlines():
        match = re.fullmatch(r"block (\S+) worst (\S+) endpoint (\S+)", line)
        if not match:
            raise Missing(f"{folder / 'blocks.txt'}: cannot read {line!r}")
        block_rows.append((match.group(1), float(match.group(2)), match.group(3)))
    if not block_rows:
        raise Missing(f"{folder / 'blocks.txt'} is empty")

    lines = [
        f"== {folder.name}",
        f"cells {figures['cells']}, registers {figures['registers']}, area {figures['area']} um2",
        f"setup slack by the layout estimate {estimate_slack:.0f} ps",
        f"setup slack by ideal clocks and fan-out wires {float(figures['worst slack']):.0f} ps, "
        f"total {float(figures['total negative slack']):.0f} ps",
        "",
        f"{'module':<28} {'cells':>9} {'area um2':>11}",
    ]
    lines += [f"{name:<28} {count:>9} {area:>11.1f}" for name, count, area in modules]
    lines += ["", f"{'block':<40} {'worst ps':>9}  endpoint"]
    lines += [f"{name:<40} {slack:>9.1f}  {end}" for name, slack, end in sorted(block_rows, key=lambda row: row[1])]
    return lines


def pnr_unit(folder):
    unit = folder.name
    base = f"asap7/{unit}/base"
    synth = read(folder / "synth" / "results.txt")
    synth_cells = int(find(r"^cells (\d+)$", synth, "synthesis results").group(1))
    final = json.loads(read(folder / "logs" / base / "6_report.json"))
    route = json.loads(read(folder / "logs" / base / "5_2_route.json"))
    signoff = read(folder / "reports" / base / "6_signoff.rpt")
    drc_report = read(folder / "reports" / base / "5_route_drc.rpt")
    eq_rc = int(read(folder / "equivalence" / "rc").strip())
    eq_log = read(folder / "equivalence" / "equivalence.out")
    runtime = read(folder / "runtime.txt")

    timing = {}
    for corner, delay, worst, total in re.findall(
        r"^timing (\S+) (max|min) worst (\S+) total (\S+)", signoff, re.MULTILINE
    ):
        timing[corner, delay] = (float(worst), float(total))
    for key in (("WC", "max"), ("WC", "min"), ("BC", "max"), ("BC", "min")):
        if key not in timing:
            raise Missing(f"6_signoff.rpt: no timing line for {key[0]} {key[1]}")
    nets, unrouted = map(int, find(r"^routing nets (\d+) unrouted (\d+)$", signoff, "6_signoff.rpt").groups())

    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        raise Missing("5_2_route.json has no DRC count")
    drc_listed = len(re.findall(r"violation type", drc_report))
    verdict = find(r"Verdict: (.*)$", eq_log, "eqcheck output").group(1)
    seconds = {step: int(value) for step, value in re.findall(r"^(\w+) (\d+)$", runtime, re.MULTILINE)}
    for step in ("synth", "layout", "equivalence"):
        if step not in seconds:
            raise Missing(f"runtime.txt has no {step} time")

    failures = []
    for (corner, delay), (worst, _) in timing.items():
        if worst < 0:
            failures.append(f"{'setup' if delay == 'max' else 'hold'} at {corner}")
    if unrouted:
        failures.append(f"{unrouted} nets unrouted")
    if drc or drc_listed:
        failures.append(f"{max(drc, drc_listed)} DRC violations")
    if eq_rc != 0:
        failures.append(f"equivalence exit {eq_rc}")

    cells = final.get("finish__design__instance__count__stdcell")
    macros = final.get("finish__design__instance__count__macros")
    lines = [
        f"== {unit} {read(folder / 'params.txt').strip() or 'full size'}",
        f"cells after synthesis {synth_cells}, after layout {cells} standard cells and {macros} macros",
        f"setup WC worst {timing['WC', 'max'][0]:.1f} ps total {timing['WC', 'max'][1]:.1f} ps, "
        f"BC worst {timing['BC', 'max'][0]:.1f} ps total {timing['BC', 'max'][1]:.1f} ps",
        f"hold  WC worst {timing['WC', 'min'][0]:.1f} ps total {timing['WC', 'min'][1]:.1f} ps, "
        f"BC worst {timing['BC', 'min'][0]:.1f} ps total {timing['BC', 'min'][1]:.1f} ps",
        f"routing {nets} nets, {unrouted} unrouted, {drc} router DRC violations",
        f"equivalence exit {eq_rc}: {verdict}",
        "runtime " + ", ".join(f"{step} {value} s" for step, value in seconds.items()),
        "result " + ("pass" if not failures else "FAIL: " + ", ".join(failures)),
    ]
    return lines, not failures


def main():
    mode, build, names = sys.argv[1], Path(sys.argv[2]), sys.argv[3:]
    try:
        if mode == "synth":
            lines = []
            for name in names:
                lines += synth_top(build / name) + [""]
            (build / "summary.txt").write_text("\n".join(lines))
            print("\n".join(lines))
            return 0
        if mode == "pnr":
            lines, passed = [], True
            for name in names:
                try:
                    unit_lines, unit_passed = pnr_unit(build / name)
                except Missing as error:
                    unit_lines, unit_passed = [f"== {name}", f"result BROKEN: {error}"], False
                (build / name / "summary.txt").write_text("\n".join(unit_lines) + "\n")
                lines += unit_lines + [""]
                passed = passed and unit_passed
            every = [path.read_text() for path in sorted(build.glob("*/summary.txt"))]
            (build / "summary.txt").write_text("\n".join(every))
            print("\n".join(lines))
            return 0 if passed else 1
    except Missing as error:
        print(f"report: {error}", file=sys.stderr)
        return 2
    print(f"report: unknown mode {mode}", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
