"""Power tests at the top: flop table, activity counters and identical bring-ups."""

import csv
import os
import sys
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(TESTS / "top"))
sys.path.insert(0, str(TESTS / "top_review"))
sys.path.insert(0, str(TESTS.parent / "scripts"))

from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge  # noqa: E402

import flop_domains  # noqa: E402
import host as hostlib  # noqa: E402
import programs  # noqa: E402
from bridge import DeviceBridge  # noqa: E402
from flux_filters import FILTER_DIRTY, filter_channels, load_filters  # noqa: E402
from test_top_review import EPOCH, OPCODES, Block, opcode_table, review_setup  # noqa: E402
from rqc_model import asm  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402

FLOP_TABLE = TESTS / "cases" / "flop_domains.csv"
LANES = 24
XY_LANES = range(4)

# Opcodes of the power programs, on top of the review ones
POWER_OPCODES = dict(OPCODES, X90F=0x40, FLUX=0x41, Z90=0x42, STEP=0x43)
X90_START = 0
DRIVE_LENGTH = 24
# A flux step: a 16-sample rise to a level the channel then holds
STEP_START = 16
STEP_LENGTH = 16
STEP_LEVEL = 24000


def power_table():
    table = opcode_table()
    drive = dict(xy_pulse_en=1, xy_len=DRIVE_LENGTH, xy_amp=0xC000)
    table[POWER_OPCODES["X90F"]] = OpEntry(xy_start=X90_START, xy_flat=40, **drive)
    table[POWER_OPCODES["FLUX"]] = OpEntry(flux_en=1, flux_len=16, flux_amp=0x6000, flux_flat=12)
    table[POWER_OPCODES["Z90"]] = OpEntry(xy_phase_en=1, xy_phase=0x4000)
    table[POWER_OPCODES["STEP"]] = OpEntry(flux_en=1, flux_start=STEP_START, flux_len=STEP_LENGTH, flux_amp=0xFFFF)
    return table


def step_envelope(samples):
    """The review tests' flux pulse at 0 and the step's rise at STEP_START."""
    samples = list(samples)
    for n in range(STEP_LENGTH):
        samples[STEP_START + n] = STEP_LEVEL * (n + 1) // STEP_LENGTH
    return samples


def power_setup(program):
    setup = review_setup("HALT\n", xy_tones=range(16), ro_qubits=range(16), weight_qubits=range(16),
                         flux_channels=range(16))
    setup.program = asm.assemble(program, POWER_OPCODES)
    setup.opcode_table = power_table()
    for tone in range(16):
        setup.calibration.tone_amp[tone] = 0x4000
    for channel in range(16):
        setup.flux_envelopes[channel] = step_envelope(setup.flux_envelopes[channel])
    return setup


def check_flop_sources():
    """Fail unless the flop table's header names exactly the sources that this test's build reads.

    The generator records a SHA-256 of its top, parameters, file lists and
    every file they read. The same digest is worked out here from the top,
    the file lists and the parameters that make hands the simulator (the
    bound checkers are not lists and add no flops), so an RTL change after
    the table was made fails here instead of miscounting.
    """
    with FLOP_TABLE.open() as handle:
        header = [line.rstrip("\n") for line, _ in zip(handle, range(2))]
    if not header or header[0] != flop_domains.GENERATED:
        raise AssertionError(f"flop table {FLOP_TABLE.name} does not start with the generator's line; "
                             "run make flop-domains")
    if len(header) < 2 or not flop_domains.SOURCES.fullmatch(header[1]):
        raise AssertionError(f"flop table {FLOP_TABLE.name} has no digest of its sources; run make flop-domains")
    missing = [name for name in ("COCOTB_TOPLEVEL", "TEST_SOURCES", "TEST_PARAMS") if name not in os.environ]
    if missing:
        raise AssertionError(f"{', '.join(missing)} not set, so the flop table cannot be checked against this "
                             "build; run the test through make")
    lists = [item for item in os.environ["TEST_SOURCES"].split() if item.endswith(".f")]
    parameters = os.environ["TEST_PARAMS"].split()
    try:
        build = flop_domains.sources_line(os.environ["COCOTB_TOPLEVEL"], lists, parameters)
    except (OSError, ValueError) as error:
        raise AssertionError(f"the sources of this build cannot be read for the flop table check: {error}")
    if header[1] != build:
        prefix = len("# Sources: ")
        raise AssertionError(f"flop table {FLOP_TABLE.name} is stale: made from {header[1][prefix:]}, but this "
                             f"build reads {build[prefix:]}; run make flop-domains")


def read_flop_table():
    """The generated flop table as ({domain: (lane or None, datapath flops, all flops)}, free rows, parents).

    Domain "free" is the free-running clock, a domain with a lane is that
    lane's gate, and any other domain is a clock gate inside a unit, named by
    its wrapper instance. The free domain comes in rows per unit and register
    group, which are summed here and also returned as (unit, group, all flops).
    ``parents`` maps a gate that sits on another gate's clock to that gate's
    wrapper instance. A missing, unreadable or stale table raises, so a test
    that needs it fails.
    """
    if not FLOP_TABLE.is_file():
        raise AssertionError(f"no flop table {FLOP_TABLE.name}; run make flop-domains")
    check_flop_sources()
    domains = {}
    free_rows = []
    parents = {}
    with FLOP_TABLE.open() as handle:
        rows = csv.DictReader(line for line in handle if not line.startswith("#"))
        if "parent" not in (rows.fieldnames or ()):
            raise AssertionError(f"flop table {FLOP_TABLE.name} has no parent column; run make flop-domains")
        for row in rows:
            name = row["domain"]
            lane = row["lane"].strip()
            datapath, every = int(row["datapath"]), int(row["all"])
            if name == "free":
                free_rows.append((row["unit"], row["group"], every))
            elif row["parent"].strip():
                parents[name] = row["parent"].strip()
            if name in domains:
                if name != "free":
                    raise AssertionError(f"flop table {FLOP_TABLE.name} repeats domain {name}")
                _, datapath_before, every_before = domains[name]
                datapath, every = datapath + datapath_before, every + every_before
            domains[name] = (int(lane) if lane else None, datapath, every)
    if "free" not in domains or len(domains) < 2:
        raise AssertionError(f"flop table {FLOP_TABLE.name} has no free-running or no gated domain")
    return domains, free_rows, parents


def unit_of_domain(name, lane):
    """Unit instance of a gated domain: the lanes together, or the first part of a gate's path."""
    return "lane gates" if lane is not None else name.split(".", 1)[0]


def check_placement(block, expected):
    for kind, where in expected.uncertain:
        if kind == "queue full, issue stalls":
            block.log.info(f"queue full in the model, issue stalls: {where}")
        else:
            block.faults.add(f"the model cannot place these events exactly: {kind} at {where}")


async def activity(host):
    """ACTIVITY[0..23] as (enabled cycles, pulses and windows started)."""
    data = await host.read(hostlib.CSR + hostlib.ACTIVITY, 8 * LANES)
    words = [int.from_bytes(data[8 * lane : 8 * lane + 8], "little") for lane in range(LANES)]
    return [word & 0xFFFFFFFF for word in words], [word >> 32 for word in words]


class PowerBlock(Block):
    """The block with every opcode of the power programs loaded and CTRL written with GATE_FORCE as chosen."""

    def __init__(self, dut, force=False):
        super().__init__(dut)
        self.force = force

    @property
    def ctrl_level(self):
        return hostlib.CTRL_GATE_FORCE if self.force else 0

    async def load(self, setup, weights=64):
        await super().load(setup, weights)
        for name in ("X90F", "FLUX", "Z90", "STEP"):
            opcode = POWER_OPCODES[name]
            await self.host.write(hostlib.OPTABLE + 32 * opcode, setup.opcode_table[opcode].to_bytes())

    async def ctrl(self, bits):
        await self.host.set_csr(hostlib.CTRL, bits | self.ctrl_level)

    async def commit(self):
        busy = hostlib.STATUS_COMMIT_PENDING | hostlib.STATUS_COPY_BUSY
        await self.ctrl(hostlib.CTRL_COMMIT)
        await self.host.wait_status(lambda status: not status & busy, "the commit")

    async def bring_up(self, setup, bridge=True, restart=False):
        """Reset, load, commit and SYNC with the same host traffic whatever ``force`` is."""
        if restart:
            await self.restart()
        else:
            await self.bench.start()
        await self.ctrl(0)
        await self.load(setup)
        await self.commit()
        if filter_channels(setup.calibration):
            await load_filters(self.host, setup.calibration)
            await self.commit()
        self.faults.check("VERSION after the commits", await self.host.csr(hostlib.VERSION), setup.version)
        self.faults.check("FILTER_DIRTY after the commits", await self.host.read64(FILTER_DIRTY), 0)
        if bridge:
            self.bench.bridge = DeviceBridge(setup.calibration, EPOCH & ~3, programs.pi_areas(setup), seed=1)
        await self.host.set_csr(hostlib.EPOCH, EPOCH)
        await self.ctrl(hostlib.CTRL_SYNC_ARM)
        self.bench.epoch = EPOCH & ~3
        self.bench._sync_request = True
        while self.bench.sync_cycle is None:
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 4)
        await self.host.clear_errors()

    async def restart(self, cycles=8):
        """rst_n for a few cycles on the running clock; bench cycles count from 1 again."""
        bench = self.bench
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        bench.sync_cycle = None
        bench.capture = {}
        bench.adc_words = {}
        bench.bridge = None
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        while bench.cycle is None:
            await RisingEdge(self.dut.clk)
            await ReadOnly()

    def expect(self, setup, cursor, last=None, exact=True):
        """The model's run, where a full queue in the model only logs.

        A full queue only delays the write of events far ahead of their time,
        and a wrong placement would show in the compared outputs. Any other
        event the model cannot place fails.
        """
        expected = super().expect(setup, cursor, last, exact=False)
        check_placement(self, expected)
        return expected

    async def run(self):
        """RUN with the CTRL level kept; return CURSOR_START."""
        await self.ctrl(hostlib.CTRL_RUN)
        await self.host.wait_status(lambda status: status & 3 != hostlib.STOPPED, "the core to leave STOPPED")
        return await self.host.csr(hostlib.CURSOR_START)


def instance(dut, path):
    """The handle of a hierarchical instance path such as u_timeline.g_lane[3].u_gate."""
    handle = dut
    for part in path.split("."):
        name, _, index = part.partition("[")
        handle = getattr(handle, name)
        if index:
            handle = handle[int(index.rstrip("]"))]
    return handle


async def count_gate_cycles(dut, paths, cycles, parents=None):
    """Cycles of the next ``cycles`` in which each clock gate of ``paths`` lets an edge through.

    The gate's latch takes its enables while the clock is low, so they are
    sampled at every falling edge for the rising edge that follows. A gate on
    another gate's clock (``parents``) passes an edge only when every gate
    above it does as well.
    """
    parents = parents or {}

    def chain(path):
        handles = [instance(dut, path)]
        while path in parents:
            path = parents[path]
            handles.append(instance(dut, path))
        return handles

    gates = [(path, chain(path)) for path in paths]
    counts = dict.fromkeys(paths, 0)
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        for path, handles in gates:
            if all(int(gate.en.value) or int(gate.test_en.value) for gate in handles):
                counts[path] += 1
    return counts
