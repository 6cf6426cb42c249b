#!/usr/bin/env python3
"""Count the flip-flop bits of rqc_top per clock domain with Yosys and write the table of the idle-activity test.

The free-running domain is broken down by unit and register group, so the table
shows where the edges of an idle block go.
"""

import argparse
import json
import re
import subprocess
from collections import Counter
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "tests" / "cases" / "flop_domains.csv"
MACRO_LIST = ROOT / "dv" / "macros" / "macros.f"
MACRO_MODEL = "rqc_sram_macro_model"
CLOCK_GATE_CELL = "ICGx1_ASAP7_75t_R"
GATE_PREFIX = "u_power.g_gate["
FF_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr", "$dffsre", "$aldff", "$aldffe"}

# Instances of tone synthesis, flux and readout at the top
DATAPATH_PREFIXES = ("g_xy[", "g_ro[", "u_flux.", "u_readout.")
TOP_UNIT = "rqc_top"


def unit_and_group(path):
    """(unit instance, register group) of a flop path, with generate indices folded into [*]."""
    folded = re.sub(r"\[\d+\]", "[*]", path)
    if "." not in folded:
        return TOP_UNIT, folded
    unit, group = folded.split(".", 1)
    return unit, group


def yosys_script(json_path):
    macros = [Path(line.strip()).stem for line in MACRO_LIST.read_text().splitlines() if line.strip()]
    blackboxes = " ".join(f"--blackboxed-module {name}" for name in macros if name != MACRO_MODEL)
    return "\n".join([
        f"read_slang -f rtl/rqc_top.f -f {MACRO_LIST.relative_to(ROOT)} -I rtl --top rqc_top {blackboxes}",
        "hierarchy -top rqc_top",
        "proc",
        "opt_clean",
        "memory_collect",
        f"write_json {json_path}",
    ]) + "\n"


def run_yosys(work):
    json_path = work / "rqc_top.json"
    script = work / "flops.ys"
    script.write_text(yosys_script(json_path))
    result = subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), str(script)], cwd=ROOT)
    if result.returncode != 0 or not json_path.is_file():
        sys.exit(f"yosys failed, see {work / 'yosys.log'}")
    return json.loads(json_path.read_text())


def count(netlist):
    """Flop bits from the Yosys netlist of rqc_top.

    Returns {domain: [lane or None, datapath bits, all bits, parent gate]} and,
    for the free-running domain, a Counter of bits by (unit, register group)
    for each of datapath and all. The parent is the wrapper instance of the
    gate whose clock a nested gate takes, or empty for a gate on clk.
    """
    top = netlist["modules"]["rqc_top"]
    clock = top["netnames"]["clk"]["bits"][0]
    gates = {}
    gate_cells = {name: cell for name, cell in top["cells"].items() if cell["type"] == CLOCK_GATE_CELL}
    wrappers = {cell["connections"]["GCLK"][0]: name.rsplit(".", 1)[0] for name, cell in gate_cells.items()}
    parents = {}
    for name, cell in gate_cells.items():
        source = cell["connections"]["CLK"][0]
        # a gate may sit on another gate's clock, which only narrows its edges
        if source != clock:
            if source not in wrappers:
                sys.exit(f"clock gate {name} is on neither clk nor a gated clock")
            parents[cell["connections"]["GCLK"][0]] = wrappers[source]
        if name.startswith(GATE_PREFIX):
            lane = int(name[len(GATE_PREFIX):].split("]")[0])
            gates[cell["connections"]["GCLK"][0]] = (f"lane{lane}", lane)
        else:
            # a gate inside a unit is its own domain, named by its wrapper instance
            gates[cell["connections"]["GCLK"][0]] = (name.rsplit(".", 1)[0], None)
    if not gates:
        sys.exit("no lane clock gate found")

    domains = {"free": [None, 0, 0, ""]}
    free_groups = {"datapath": Counter(), "all": Counter()}
    domains.update({name: [lane, 0, 0, parents.get(gclk, "")] for gclk, (name, lane) in gates.items()})
    for name, cell in top["cells"].items():
        kind = cell["type"]
        parameters = cell["parameters"]
        if kind in FF_TYPES:
            bits = int(parameters["WIDTH"], 2)
            clock_bit = cell["connections"]["CLK"][0]
            path = name.removeprefix("$driver$")
        elif kind == "$mem_v2":
            # read-only tables are logic, and arrays past the wrapper's limit are macros outside this count
            if int(parameters["WR_PORTS"], 2) == 0:
                continue
            bits = int(parameters["SIZE"], 2) * int(parameters["WIDTH"], 2)
            write_clocks = set(cell["connections"]["WR_CLK"])
            if len(write_clocks) != 1:
                sys.exit(f"memory {name} has write ports on several clocks")
            clock_bit = write_clocks.pop()
            path = name
        elif kind.startswith("$") and ("dff" in kind or "latch" in kind or kind in ("$ff", "$sr")):
            sys.exit(f"cell {name} of type {kind} is not counted by this script")
        else:
            continue
        if clock_bit == clock:
            domain = "free"
        elif clock_bit in gates:
            domain = gates[clock_bit][0]
        else:
            sys.exit(f"{name} is clocked by neither clk nor a clock gate")
        # a top-level register on a lane clock is the lane's output stage
        datapath = path.startswith(DATAPATH_PREFIXES) or ("." not in path and domain.startswith("lane"))
        domains[domain][2] += bits
        if datapath:
            domains[domain][1] += bits
        if domain == "free":
            group = unit_and_group(path)
            free_groups["all"][group] += bits
            if datapath:
                free_groups["datapath"][group] += bits
    return domains, free_groups


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--json", type=Path, help="read this Yosys netlist instead of running Yosys")
    args = parser.parse_args()
    if args.json:
        netlist = json.loads(args.json.read_text())
    else:
        with tempfile.TemporaryDirectory() as folder:
            netlist = run_yosys(Path(folder))
    domains, free_groups = count(netlist)

    def order(item):
        name, (lane, _, _, _) = item
        return (0, 0, "") if name == "free" else (1, lane, "") if lane is not None else (2, 0, name)

    lines = [
        "# Generated by dv/scripts/flop_domains.py from the RTL with Yosys (make flop-domains); do not edit.",
        "# Flip-flop bits per clock domain: the free-running clock, the lane gates and the gates inside units,",
        "# named by their wrapper instance. The free-running domain takes one row per unit and register group,",
        "# with generate indices folded into [*]. Datapath bits are those of tone synthesis, flux and readout,",
        "# and the top's registers on a lane clock. A gate on another gate's clock names that gate's wrapper",
        "# instance as its parent.",
        "domain,lane,unit,group,datapath,all,parent",
    ]
    free_rows = sorted(free_groups["all"].items(), key=lambda item: (item[0][0], -item[1], item[0][1]))
    for (unit, group), every in free_rows:
        lines.append(f"free,,{unit},{group},{free_groups['datapath'][(unit, group)]},{every},")
    for name, (lane, datapath, every, parent) in sorted(domains.items(), key=order):
        if name == "free":
            continue
        unit = "" if lane is not None else unit_and_group(name)[0]
        lines.append(f"{name},{'' if lane is None else lane},{unit},,{datapath},{every},{parent}")
    TABLE.write_text("\n".join(lines) + "\n")
    total = sum(every for _, _, every, _ in domains.values())
    print(f"{TABLE.relative_to(ROOT)}: {len(domains)} domains, {total} flip-flop bits")


if __name__ == "__main__":
    main()
