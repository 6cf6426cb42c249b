"""Shared set-up of the reset, STOP, latency and error tests at the top level."""

import sys
from dataclasses import replace
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
for folder in ("top", "top_review"):
    if str(TESTS / folder) not in sys.path:
        sys.path.insert(0, str(TESTS / folder))

from cocotb.triggers import ClockCycles, FallingEdge  # noqa: E402

import host as hostlib  # noqa: E402
import test_top_review as review  # noqa: E402
from ports import PortMonitor  # noqa: E402
from rqc_model import asm  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402

EPOCH = review.EPOCH

# Opcodes of these tests on top of the review tests' table
OPCODES = dict(
    review.OPCODES,
    XLONG=0x30,
    FLUXLONG=0x31,
    RODRIVE=0x32,
    X180=0x33,
    FLAG=0x34,
    FLUX=0x35,
    XFULL=0x36,
    MEAS64=0x37,
)
LONG_FLAT = 400
EXTRA_ENTRIES = {
    OPCODES["XLONG"]: OpEntry(
        xy_pulse_en=1, xy_start=review.X90_START, xy_len=review.DRIVE_LENGTH, xy_amp=0x8000, xy_flat=LONG_FLAT
    ),
    OPCODES["FLUXLONG"]: OpEntry(flux_en=1, flux_len=16, flux_amp=0x7000, flux_flat=LONG_FLAT),
    OPCODES["RODRIVE"]: OpEntry(ro_en=1, ro_len=review.READOUT_SAMPLES, ro_amp=0xFFFF, ro_flat=LONG_FLAT),
    OPCODES["X180"]: OpEntry(xy_pulse_en=1, xy_start=review.X90_START, xy_len=review.DRIVE_LENGTH, xy_amp=0x4000),
    OPCODES["FLAG"]: OpEntry(xy_pulse_en=1, xy_start=review.Y90_START, xy_len=review.DRIVE_LENGTH, xy_amp=0x3000),
    OPCODES["FLUX"]: OpEntry(flux_en=1, flux_len=16, flux_amp=0x7000),
    OPCODES["XFULL"]: OpEntry(xy_pulse_en=1, xy_start=review.X90_START, xy_len=review.DRIVE_LENGTH, xy_amp=0xFFFF,
                              xy_flat=8),
    OPCODES["MEAS64"]: OpEntry(acq_en=1, acq_len=63),
}

ALL_ERRORS = (1 << len(hostlib.ERR_NAMES)) - 1

# An unresolved pulse before a fetch and a late one after it, all on XY line 0
FETCH_THEN_LATE = """
        QBUNDLE 2, wait 0
          MEAS    0x0001
          X90     0x0002 if q0
        FMR     r1, q0
        QBUNDLE 1, wait 0
          X90     0x0004
"""

CSR_NAMES = ("ID", "CTRL", "START_PC", "STATUS", "ERR", "IRQ_EN", "HALT_INFO", "EPOCH", "TIMEBASE", "CURSOR_START",
             "LATE_INFO", "SAT", "RECORD_CFG", "VERSION", "ERR_INFO")


async def read_csrs(host):
    """Every register of the CSR table up to ERR_INFO by name, plus LANE_CNT as (late, unresolved)."""
    data = await host.read(hostlib.CSR, 8 * len(CSR_NAMES))
    values = {name: int.from_bytes(data[8 * index : 8 * index + 8], "little") for index, name in enumerate(CSR_NAMES)}
    values["LANE_CNT"] = await host.lane_counts()
    return values


def assemble(text):
    return asm.assemble(text, OPCODES)


def setup_for(program, **kwargs):
    """A review-test setup with this folder's opcodes in its table."""
    setup = review.review_setup("HALT", **kwargs)
    setup.program = assemble(program)
    for opcode, entry in EXTRA_ENTRIES.items():
        setup.opcode_table[opcode] = entry
    return setup


def with_program(setup, program):
    """The same setup with another program."""
    return replace(setup, program=assemble(program))


class Top(review.Block):
    """The review tests' block plus a pin monitor and this folder's opcode entries."""

    def __init__(self, dut):
        super().__init__(dut)
        self.ports = PortMonitor(self.bench)

    async def load(self, setup, weights=review.WEIGHTS_SHORT):
        await super().load(setup, weights)
        for opcode in sorted(EXTRA_ENTRIES):
            await self.host.write(hostlib.OPTABLE + 32 * opcode, setup.opcode_table[opcode].to_bytes())

    async def bring_up(self, setup, weights=review.WEIGHTS_SHORT):
        await self.bench.start()
        self.ports.start()
        await self.load(setup, weights)
        self.faults.check("VERSION after the first commit", await self.host.commit(), setup.version)
        await self.bench.sync(EPOCH)
        await self.host.clear_errors()

    async def falling(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def settle(self, cycles=4):
        await ClockCycles(self.dut.clk, cycles)

    def irq_pin(self):
        return int(self.dut.irq.value)

    async def check_irq(self, label, *names):
        """Each ERR bit of ``names`` reaches irq through its own IRQ_EN bit, and clearing it drops irq."""
        host = self.host
        bits = {name: 1 << hostlib.ERR_NAMES.index(name) for name in names}
        named = sum(bits.values())
        await host.set_csr(hostlib.ERR, ALL_ERRORS & ~named)
        await host.set_csr(hostlib.IRQ_EN, ALL_ERRORS & ~named)
        await self.settle()
        self.faults.check(f"{label}: ERR with only {sorted(names)} left", hostlib.err_names(await host.csr(hostlib.ERR)),
                          set(names))
        self.faults.check(f"{label}: irq with every other bit enabled", self.irq_pin(), 0)
        for name, bit in bits.items():
            await host.set_csr(hostlib.IRQ_EN, bit)
            await self.settle()
            self.faults.check(f"{label}: irq with IRQ_EN.{name}", self.irq_pin(), 1)
            await host.set_csr(hostlib.ERR, bit)
            await self.settle()
            self.faults.check(f"{label}: ERR after clearing {name}", await host.csr(hostlib.ERR) & bit, 0)
            self.faults.check(f"{label}: irq after clearing {name}", self.irq_pin(), 0)
        await host.set_csr(hostlib.IRQ_EN, 0)
