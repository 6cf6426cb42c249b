#!/usr/bin/env python3
"""Print the eqcheck job that proves in/net.v equal to the reference in/ref.v.

usage: eq_job.py TOP REFERENCE BUDGET LIBERTY..

The clocks are clk and every bit of lane_clk that the reference declares.
Units behind the power manager get their gated lane clocks on lane_clk ports,
and eqcheck only takes several clocks with the control rule off, so glitches
on clocks and resets go unchecked for units with more than one. These are
tone synthesis, flux and readout, whose clk also drives a clock gate of the
unit's own.
"""

import re
import sys

# Tone synthesis at four tones is over eqcheck's default size of 2^27, so we
# raise the limit.
MAX_SIZE = 2**29


def clocks(reference):
    text = open(reference).read()
    found = []
    for name in ("clk", "lane_clk"):
        match = re.search(rf"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?{name};", text, re.MULTILINE)
        if not match:
            continue
        if match.group(1) is None:
            found.append(name)
        else:
            high, low = int(match.group(1)), int(match.group(2))
            found += [f"{name}[{bit}]" for bit in range(low, high + 1)]
    if not found:
        sys.exit(f"eq_job: {reference} declares neither clk nor lane_clk")
    return found


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    top, reference, budget = sys.argv[1:4]
    libraries = sys.argv[4:]
    clock_names = clocks(reference)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: {quoted(libraries)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quoted(clock_names)}",
        "hints: ['in/stages']",
        f"budget_wall_s: {budget}",
        f"max_size: {MAX_SIZE}",
        "report_json: 'report.json'",
    ]
    if len(clock_names) > 1:
        lines.append("control_rule: off")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
