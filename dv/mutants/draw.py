#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table.

Candidate lines are the statements of the unit RTL files. Each line is
classed as control (conditions, handshakes, states, counters) or datapath,
the lines are drawn with shuf from a fixed random source, and each drawn line
gets the first operator of a fixed list that applies to it. Rows already in
the table are kept; a later draw only adds rows. With --since, only lines
added or changed since that commit are candidates, so a release draws over
its own new RTL. With --drop-gone, rows whose line no longer exists leave the
table and are listed.
"""
import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "nth", "kind", "operator", "old", "new", "test", "waiver"]

# unit -> (files, test case that should catch a fault in them)
UNITS = {
    "host_port": ("rqc_host_port rqc_axi_burst rqc_axi_read rqc_axi_write rqc_csr "
                  "rqc_host_decode rqc_host_fifo rqc_host_lmem rqc_host_mem rqc_host_regbus",
                  "host_port:random_bursts_with_backpressure"),
    "calib_bank": ("rqc_calib_bank rqc_calib_regs rqc_calib_table rqc_calib_filter rqc_calib_filter_channel "
                   "rqc_calib_derive", "calib_bank:commit_waits_for_a_safe_point"),
    "classical": ("rqc_classical rqc_alu rqc_decode rqc_regfile rqc_loop_counters", "classical:random_programs"),
    "quantum_issue": ("rqc_quantum_issue rqc_issue_fifo rqc_issue_expand rqc_issue_group",
                      "quantum_issue:masks_and_bundles"),
    "timeline": ("rqc_timeline rqc_timebase rqc_event_queue rqc_arm_stage rqc_lane_counters "
                 "rqc_window_merge rqc_phase_merge rqc_pulse_merge", "timeline:test_random_streams"),
    "tone_synth": ("rqc_tone_synth rqc_phase_acc rqc_sincos rqc_tone_player rqc_tone_mix rqc_tone_phase",
                   "tone_synth:random_pulses"),
    "flux": ("rqc_flux rqc_flux_channel rqc_flux_filter rqc_flux_section", "flux_filtered:filtered_random_pulses"),
    "readout": ("rqc_readout rqc_feedline rqc_acq_tone rqc_acq_sample rqc_discriminator", "readout:random_windows"),
    "results": ("rqc_results rqc_record_fifo rqc_record_stage rqc_shot_stats rqc_shot_fifo rqc_histogram "
                "rqc_snapshot_read", "results:random_traffic"),
    "power": ("rqc_power", "power:test_wake_lead"),
}

# Modules whose own testbench catches more than the unit's default case
MODULE_TESTS = {
    "rqc_flux_filter": "flux_filter:random_coefficients_and_pulses",
    "rqc_flux_section": "flux_filter:random_coefficients_and_pulses",
    "rqc_calib_filter": "calib_filter:dirty_bits_follow_writes_and_commits",
    "rqc_calib_filter_channel": "calib_filter:filter_registers_read_back",
    "rqc_calib_derive": "calib_filter:derived_coefficients_match",
    "rqc_discriminator": "readout_three_state:three_state_random_windows",
    "rqc_shot_stats": "results_ternary:states_ahead_and_core_resets",
    "rqc_histogram": "results_ternary:ternary_count_above_six",
    "rqc_snapshot_read": "results_stats:snapshot_fields",
    "rqc_arm_stage": "timeline_states:test_random_streams_with_states",
}

# Fixed operator list, tried in order; the first that matches is applied once
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("land-to-lor", r"&&", "||"),
    ("lor-to-land", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?!\|)", ""),
    ("and-to-or", r"(?<![&])&(?![&])", "|"),
    ("or-to-and", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-and", r"\^", "&"),
    ("shift-right-left", r">>>", "<<<"),
]

# A bare "en" must end the word or its part, so that env and entry stay datapath
CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|busy|enable|req|ack|full|empty|count|pending|late|"
    r"stall|flush|hold|wake|start|done|credit|head|tail|ptr|pointer)\w*\b|\ben\b|\b\w*_(valid|ready|"
    r"en(?![a-z])|req|ack|state|count|busy|full|empty|pending|ptr|stall)\w*\b")


def candidate(text):
    stripped = text.strip()
    if not stripped or stripped.startswith("//") or stripped.startswith("`"):
        return False
    if re.match(r"^(module|endmodule|input|output|inout|wire|reg|integer|localparam|parameter|genvar|"
                r"begin|end|else|endcase|endgenerate|generate|default:|\)|\(|assert|property|function|"
                r"endfunction)\b", stripped):
        return False
    if re.match(r"^\.\w+\s*\(", stripped) or re.match(r"^for\s*\(", stripped):
        return False
    # The middle line of a for header split over three lines
    if stripped.split("//")[0].count(";") > 1:
        return False
    return "=" in stripped or stripped.startswith("if") or stripped.startswith("else if")


def lines_since(commit, path):
    """Numbers of the lines of path (as it is on disk) added or changed since commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", str(path.relative_to(ROOT))], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def line_gone(row):
    path = ROOT / row["file"]
    if not path.exists():
        return True
    hits = [text for text in path.read_text().splitlines() if text.split("//")[0] == row["old"]]
    return len(hits) < int(row.get("nth") or 1)


def bracket_depth(code, position):
    """Nesting depth of [] and replication {N{ at a position, to skip widths and selects."""
    depth = code[:position].count("[") - code[:position].count("]")
    for match in re.finditer(r"(?=(\{[^{},;]*\{))", code):
        if match.start() < position < match.start() + len(match.group(1)):
            depth += 1
    return depth


def operator_for(text):
    code = text.split("//")[0]
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            start, end = match.span()
            if bracket_depth(code, start) > 0:
                continue
            new_code = code[:start] + replacement + code[end:]
            return name, new_code
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--control", type=int, default=15, help="rows to draw from control lines")
    parser.add_argument("--datapath", type=int, default=15, help="rows to draw from datapath lines")
    parser.add_argument("--seed-text", default="roanoke-qcp-mutants")
    parser.add_argument("--since", metavar="COMMIT", help="draw only from lines added or changed since COMMIT")
    parser.add_argument("--drop-gone", action="store_true", help="remove rows whose line no longer exists")
    args = parser.parse_args()
    if args.since:
        subprocess.run(["git", "rev-parse", "--verify", f"{args.since}^{{commit}}"], cwd=ROOT,
                       capture_output=True, check=True)

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.drop_gone:
        for row in [row for row in rows if line_gone(row)]:
            print(f"{row['id']} leaves the table, its line is gone: {row['file']}: {row['old'].strip()}")
            rows.remove(row)
    taken = {(row["file"], row["old"]) for row in rows}
    seen = set()

    pools = {"control": [], "datapath": []}
    for unit, (modules, test) in UNITS.items():
        for module in modules.split():
            path = ROOT / "rtl" / f"{module}.v"
            if not path.exists():
                continue
            lines = path.read_text().splitlines()
            added = lines_since(args.since, path) if args.since else None
            for number, text in enumerate(lines, 1):
                if added is not None and number not in added:
                    continue
                if not candidate(text):
                    continue
                name, new = operator_for(text)
                if name is None or (f"rtl/{module}.v", text.split("//")[0]) in taken:
                    continue
                code = text.split("//")[0]
                if CONTROL_WORDS.search(code):
                    kind = "control"
                elif re.search(r"(<=|=)\s*[^;]*[-+*^&|~?]|>>>|<<", code) and not re.search(
                        r"(<=|=)\s*\{?\s*\w*\s*\{?\d*'[bdh]\w*\}*\s*;", code):
                    kind = "datapath"
                else:
                    continue
                nth = sum(1 for other in lines[:number - 1] if other.split("//")[0] == code) + 1
                if (module, number) in seen:
                    continue
                seen.add((module, number))
                pools[kind].append((unit, f"rtl/{module}.v", number, nth, code, name, new,
                                    MODULE_TESTS.get(module, test)))

    drawn = []
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        if count == 0:
            continue
        listing = "\n".join(f"{index}" for index in range(len(pools[kind]))) + "\n"
        source = subprocess.run(["bash", "-c", f"yes {args.seed_text} | head -c 65536"],
                                capture_output=True, check=True).stdout
        seed_path = ROOT / "build" / "mutants" / "seed.bin"
        seed_path.parent.mkdir(parents=True, exist_ok=True)
        seed_path.write_bytes(source)
        picks = subprocess.run(["shuf", f"--random-source={seed_path}", "-n", str(count)],
                               input=listing, capture_output=True, text=True, check=True).stdout.split()
        drawn += [(kind, pools[kind][int(index)]) for index in picks]

    # Rows whose line is gone leave the table, so ids continue from the largest
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind, (unit, file, number, nth, old, name, new, test) in drawn:
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": number, "nth": nth,
                     "kind": kind, "operator": name,
                     "old": old, "new": new, "test": test, "waiver": ""})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows added from {len(pools['control'])} control and {len(pools['datapath'])} "
          f"datapath candidates, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
