#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original module with eqy.

The mutated file is compared with the original as the module it holds, with
the RAM wrapper as a black box. The proof passes only when eqy proves every
partition; anything else fails.
"""
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants" / "eqy"


def main(ids):
    rows = {row["id"]: row for row in csv.DictReader(TABLE.open(), delimiter="\t")}
    # Without ids, every row the table marks as equivalent
    ids = ids or [key for key, row in rows.items() if row["waiver"].startswith("equivalent")]
    failed = 0
    for mutant in ids:
        row = rows[mutant]
        source = ROOT / row["file"]
        lines = source.read_text().splitlines()
        hits = [index for index, text in enumerate(lines) if text.split("//")[0] == row["old"]]
        index = hits[int(row["nth"]) - 1]
        lines[index] = row["new"] + lines[index][len(row["old"]):]
        folder = WORK / mutant
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "gate.v").write_text("\n".join(lines) + "\n")
        top = re.search(r"^module\s+(\w+)", source.read_text(), re.M).group(1)
        blackbox = ROOT / "dv" / "mutants" / "ram_blackbox.v"
        config = "\n".join([
            "[gold]", f"read_verilog -I{ROOT / 'rtl'} {blackbox} {source}", f"prep -top {top}", "",
            "[gate]", f"read_verilog -I{ROOT / 'rtl'} {blackbox} {folder / 'gate.v'}", f"prep -top {top}", "",
            "[strategy sby]", "use sby", "depth 2", "engine smtbmc bitwuzla", ""])
        (folder / "proof.eqy").write_text(config)
        run = subprocess.run(["eqy", "-f", "-d", "run", "proof.eqy"], cwd=folder, capture_output=True, text=True)
        proved = run.returncode == 0 and "Successfully proved designs equivalent" in run.stdout
        print(f"{mutant}: {'proved equivalent' if proved else 'NOT proved'}")
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
