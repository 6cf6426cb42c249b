"""The C register header agrees with the shared Verilog include on every offset and field."""

import re
import shutil
import subprocess
import tempfile
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "rqc_regs.h"
DEFS = ROOT / "rtl" / "rqc_defs.vh"

# Defines software sees: window bases, register offsets, fields, strides,
# halt causes and core states. Names ending in _W are widths, not fields.
VISIBLE = re.compile(
    r"RQC_(BASE|CSR|CTRL|STAT|ERR|RES|RR|REC|OP|CAL|HALT|CORE|START_PC|EPOCH|TIMEBASE|CURSOR|LATE_INFO"
    r"|SAT|RECORD_CFG|VERSION_VALUE|ERR_INFO|REBASE|LANE_CNT|ACTIVITY|SHOT_COUNT_VALUE)(_\w+)?$"
    r"|RQC_(TONE_ENV|FLUX_ENV|WEIGHT)_STRIDE$"
)
# Sizes and timing constants that are no register field
NOT_IN_HEADER = {
    "RQC_OP_DEPTH",
    "RQC_REBASE_LEAD",
}

VERILOG_NUMBER = re.compile(r"^(?:(\d+)'([hdb]))?([0-9a-fA-F_]+)$")
RANGE = re.compile(r"^(\d+):(\d+)$")


class HeaderMismatch(AssertionError):
    pass


def parse_defs(path):
    """{name: ("const", value) | ("field", shift, mask)} for the visible defines."""
    entries = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.match(r"\s*`define\s+(RQC_\w+)\s*(.*?)\s*(//.*)?$", line)
        if not match:
            continue
        name, text = match.group(1), match.group(2)
        if name.endswith("_W") or name in NOT_IN_HEADER or not VISIBLE.match(name) or not text:
            continue
        field = RANGE.match(text)
        literal = VERILOG_NUMBER.match(text)
        if field:
            high, low = int(field.group(1)), int(field.group(2))
            entries[name] = ("field", low, (1 << (high - low + 1)) - 1)
        elif literal and literal.group(2):
            base = {"h": 16, "d": 10, "b": 2}[literal.group(2)]
            entries[name] = ("const", int(literal.group(3).replace("_", ""), base))
        elif literal:
            entries[name] = ("field", int(literal.group(3)), 1)
        else:
            raise HeaderMismatch(f"{path.name}:{number}: cannot read `define {name} {text}")
    return entries


def header_values(path, workdir):
    """{name: value} of every object-like macro, as the C compiler evaluates it."""
    names = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.startswith("#define"):
            continue
        match = re.match(r"#define\s+(RQC_\w+)\s+(\S.*)$", line)
        if not match:
            if re.match(r"#define\s+RQC_REGS_H\s*$", line):
                continue
            raise HeaderMismatch(f"{path.name}:{number}: cannot read {line!r}")
        names.append(match.group(1))
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        raise HeaderMismatch("no C compiler to evaluate the header")
    source = Path(workdir) / "values.c"
    body = "\n".join(f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));' for name in names)
    source.write_text(f'#include <stdio.h>\n#include "{path.name}"\nint main(void) {{\n{body}\n  return 0;\n}}\n')
    binary = Path(workdir) / "values"
    subprocess.run(
        [compiler, "-std=c99", "-Wall", "-Werror", "-I", str(path.parent), str(source), "-o", str(binary)],
        check=True,
        capture_output=True,
        text=True,
    )
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.split()
        values[name] = int(value)
    if len(values) != len(names):
        raise HeaderMismatch("duplicate names in the header")
    return values


def compare(defs, values):
    """List of disagreements between the include and the header."""
    problems = []
    expected = {}
    for name, entry in defs.items():
        if entry[0] == "const":
            expected[name] = entry[1]
        else:
            expected[name + "_SHIFT"] = entry[1]
            expected[name + "_MASK"] = entry[2]
    for name, value in sorted(expected.items()):
        if name not in values:
            problems.append(f"{name} missing from the header")
        elif values[name] != value:
            problems.append(f"{name} is 0x{values[name]:x} in the header, 0x{value:x} in the include")
    for name in sorted(set(values) - set(expected)):
        problems.append(f"{name} in the header has no define in the include")
    return problems


def check(header, defs_path, workdir):
    problems = compare(parse_defs(defs_path), header_values(header, workdir))
    if problems:
        raise HeaderMismatch("; ".join(problems))


@cocotb.test()
async def header_matches_include(dut):
    """Every offset and field of sw/rqc_regs.h equals rtl/rqc_defs.vh."""
    await Timer(1, unit="ns")
    defs = parse_defs(DEFS)
    assert len(defs) > 120, f"only {len(defs)} visible defines read"

    # The parser reads the include as the simulator evaluates it
    samples = {
        "RQC_BASE_TONE_ENV": ("const", int(dut.base_tone_env.value)),
        "RQC_CSR_ERR_INFO": ("const", int(dut.csr_err_info.value)),
        "RQC_CSR_ID_VALUE": ("const", int(dut.id_value.value)),
        "RQC_CTRL_GATE_FORCE": ("field", int(dut.ctrl_gate_force.value), 1),
        "RQC_HALT_SPAD": ("const", int(dut.halt_spad.value)),
    }
    for name, low, high in (("RQC_REC_SHOT", "rec_shot_lo", "rec_shot_hi"),
                            ("RQC_OP_ACQ_DELAY", "acq_delay_lo", "acq_delay_hi"),
                            ("RQC_LATE_INFO_LANE", "late_lane_lo", "late_lane_hi")):
        low_value, high_value = int(getattr(dut, low).value), int(getattr(dut, high).value)
        samples[name] = ("field", low_value, (1 << (high_value - low_value + 1)) - 1)
    for name, entry in samples.items():
        assert defs[name] == entry, f"{name}: parsed {defs[name]}, simulator {entry}"

    with tempfile.TemporaryDirectory() as workdir:
        check(HEADER, DEFS, workdir)


@cocotb.test()
async def check_finds_faults(dut):
    """A header with a wrong field, a missing define or an extra define fails the check."""
    await Timer(1, unit="ns")
    text = HEADER.read_text()
    faults = {
        "wrong value": (text.replace("#define RQC_CSR_VERSION             0x068u", "#define RQC_CSR_VERSION             0x060u"), "RQC_CSR_VERSION is"),
        "wrong mask": (text.replace("#define RQC_REC_SHOT_MASK           0x7fffffffull", "#define RQC_REC_SHOT_MASK           0xffffffffull"), "RQC_REC_SHOT_MASK is"),
        "missing": (text.replace("#define RQC_ERR_WINDOW_GAP_SHIFT    12\n", ""), "RQC_ERR_WINDOW_GAP_SHIFT missing"),
        "extra": (text.replace("#endif", "#define RQC_CSR_SPARE 0x078u\n#endif"), "RQC_CSR_SPARE in the header"),
    }
    for what, (faulty, message) in faults.items():
        assert faulty != text, f"fault '{what}' did not change the header"
        with tempfile.TemporaryDirectory() as workdir:
            copy = Path(workdir) / "rqc_regs.h"
            copy.write_text(faulty)
            try:
                check(copy, DEFS, workdir)
            except HeaderMismatch as error:
                dut._log.info("%s: %s", what, error)
                assert str(error).startswith(message), f"{what}: reported {error}"
            else:
                raise AssertionError(f"the check passed a header with a {what} define")
