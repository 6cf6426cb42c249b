"""Bring-up and checks shared by the timebase wrap and record reserve tests."""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_review"))

from cocotb.triggers import ClockCycles  # noqa: E402

import host as hostlib  # noqa: E402
import programs  # noqa: E402
from test_top_review import TAIL_CYCLES, Block, ConstantAdc, calibration  # noqa: E402
from rqc_model import asm, dsp  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.top import Setup, TopModel  # noqa: E402
from test_top import adc_source  # noqa: E402

WRAP = 1 << 48

# Opcodes, all among the entries that Block.load writes
OPCODES = {"PULSE": 0x01, "WINDOW": 0x02, "MEAS": 0x10, "FARWIN": 0x11, "NEARWIN": 0x12}
PULSE_LENGTH = 48
WINDOW_LENGTH = 201
FAR_DELAY = 1000
NEAR_DELAY = 24
WEIGHTS_LOADED = 256
ADC_SAMPLE = (400, -300)


def pulse_envelope():
    envelope = [(0, 0)] * dsp.ENV_SAMPLES
    centre = (PULSE_LENGTH - 1) / 2
    for n in range(PULSE_LENGTH):
        envelope[n] = (int(round(20000 * math.exp(-0.5 * ((n - centre) / 9.0) ** 2))), 0)
    return envelope


def time_setup(program):
    """Opcode 1 a 48-sample XY pulse, opcode 2 a 201-sample window on readout tone 0 of feedline 0."""
    table = [OpEntry() for _ in range(256)]
    table[OPCODES["PULSE"]] = OpEntry(xy_pulse_en=1, xy_start=0, xy_len=PULSE_LENGTH, xy_amp=0xFFFF)
    table[OPCODES["WINDOW"]] = OpEntry(acq_en=1, acq_len=WINDOW_LENGTH - 1, acq_delay=0)
    table[OPCODES["MEAS"]] = OpEntry(acq_en=1, acq_len=31)
    table[OPCODES["FARWIN"]] = OpEntry(acq_en=1, acq_len=31, acq_delay=FAR_DELAY)
    table[OPCODES["NEARWIN"]] = OpEntry(acq_en=1, acq_len=31, acq_delay=NEAR_DELAY)
    cal = calibration()
    # A slow kernel on tone 0, so that windows starting at different phases integrate to different states
    cal.tone_freq[16] = programs.cycles_per_sample(0.0013)
    return Setup(
        program=asm.assemble(program, OPCODES),
        opcode_table=table,
        calibration=cal,
        tone_envelopes={0: pulse_envelope()},
        weights={qubit: [(8000, 0)] * dsp.WEIGHT_SAMPLES for qubit in (0, 1)},
    )


def straddles(times):
    """True when some of the 48-bit times lie before the wrap and some after it."""
    before = [time for time in times if time >= WRAP // 2]
    return bool(before) and len(before) < len(times)


class TimeBlock(Block):
    """The review bench with SYNC to any epoch, RUN right behind it and a watchdog in cycles."""

    async def bring_up_at(self, setup, epoch):
        """Load, commit, SYNC to ``epoch`` and RUN at once; return CURSOR_START."""
        self.bench.bridge = ConstantAdc(ADC_SAMPLE)
        await self.bench.start()
        await self.load(setup, weights=WEIGHTS_LOADED)
        self.faults.check("VERSION after the commit", await self.host.commit(), setup.version)
        self.lanes_before = await self.host.lane_counts()
        await self.bench.sync(epoch)
        return await self.run()

    async def wait_done(self, cycles):
        """Wait up to ``cycles`` bench cycles for HALTED and DRAINED; return (done, STATUS, last cycle)."""
        deadline = self.bench.cycle + cycles
        status = await self.host.csr(hostlib.STATUS)
        while self.bench.cycle < deadline:
            if status & 3 == hostlib.HALTED and status & hostlib.STATUS_DRAINED:
                await ClockCycles(self.dut.clk, TAIL_CYCLES)
                return True, status, self.bench.cycle
            status = await self.host.csr(hostlib.STATUS)
        self.faults.add(f"STATUS 0x{status:x} after {cycles} cycles, not HALTED and DRAINED")
        return False, status, self.bench.cycle

    def model(self, setup, cursor, last, rebase=None):
        """The model's run from RUN to bench cycle ``last``, with the REBASE values given."""
        model = TopModel(setup, adc=adc_source(self.bench), sync_cycle=self.bench.epoch >> 2, rebase=rebase)
        expected = model.run(cursor, end_cycle=self.bench.timebase_cycle(last))
        if expected.uncertain:
            self.faults.add(f"the model cannot place these events exactly: {expected.uncertain}")
        if expected.rebase_faults:
            self.faults.add(f"REBASE values that no shot boundary can give (number, value, cursor, floor): "
                            f"{[tuple(hex(item) for item in fault) for fault in expected.rebase_faults]}")
        return expected

    async def check_end(self, expected, status, last):
        """DAC words from SYNC to ``last``, STATUS, ERR, lane counts, LATE_INFO, results and records."""
        self.compare_dac(expected, self.bench.sync_cycle, last)
        self.faults.check("core state", status & 3, hostlib.HALTED)
        self.faults.check("DRAINED", status >> 2 & 1, 1)
        self.faults.check("ERR", sorted(await self.errors()), sorted(expected.errors))
        self.check_counts("run", self.lanes_before, await self.host.lane_counts(), expected)
        late_info = 0 if expected.late_info is None else expected.late_info[0] | expected.late_info[1] << 48
        self.faults.check("LATE_INFO", hex(await self.host.csr(hostlib.LATE_INFO)), hex(late_info))
        await self.check_results("end", expected)
        records = await self.records()
        self.check_records("records", records, expected.records)
        return records
