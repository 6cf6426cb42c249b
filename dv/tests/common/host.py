"""Host driver: the block's AXI windows, loading, commit, SYNC and RUN."""

import logging
import random

from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBus, AxiMaster, AxiResp

from rqc_model import dsp

# Windows
CSR = 0x00000
CAL_SHADOW = 0x01000
CAL_ACTIVE = 0x01800
OPTABLE = 0x02000
RESULTS = 0x04000
HISTOGRAM = 0x06000
SCRATCHPAD = 0x08000
PROGRAM = 0x10000
FLUX_ENV = 0x20000
WEIGHTS = 0x30000
TONE_ENV = 0x40000

# Registers (CSR window)
ID = 0x000
CTRL = 0x008
START_PC = 0x010
STATUS = 0x018
ERR = 0x020
IRQ_EN = 0x028
HALT_INFO = 0x030
EPOCH = 0x038
TIMEBASE = 0x040
CURSOR_START = 0x048
LATE_INFO = 0x050
SAT = 0x058
RECORD_CFG = 0x060
VERSION = 0x068
ERR_INFO = 0x070
REBASE = 0x078
LANE_CNT = 0x100
ACTIVITY = 0x200

# Results window
RESULT = 0x000
RECORD_LO = 0x100
RECORD_HI = 0x108
RECORD_COUNT = 0x110
SHOT_COUNT = 0x118

CTRL_RUN = 1 << 0
CTRL_STOP = 1 << 1
CTRL_CORE_RESET = 1 << 2
CTRL_COMMIT = 1 << 3
CTRL_SYNC_ARM = 1 << 4
CTRL_GATE_FORCE = 1 << 8

STATUS_DRAINED = 1 << 2
STATUS_COMMIT_PENDING = 1 << 3
STATUS_SYNC_ARMED = 1 << 4
STATUS_COPY_BUSY = 1 << 5

ERR_NAMES = [
    "HALT",
    "ILLEGAL",
    "SPAD",
    "LATE",
    "UNRESOLVED",
    "DUP_QUBIT",
    "CUT",
    "REPLACED",
    "RECORD_DROP",
    "SAT",
    "SYNC_IGNORED",
    "BUSY_WRITE",
    "WINDOW_GAP",
    "SYNC_DONE",
    "COMMIT_DONE",
]

STOPPED = 0
RUNNING = 1
HALTED = 2


def err_names(value):
    return {name for bit, name in enumerate(ERR_NAMES) if value >> bit & 1}


class HostError(AssertionError):
    pass


class Host:
    """One AXI master on the block's slave port, with the block's access rules."""

    def __init__(self, dut, clock, reset):
        self.dut = dut
        self.clock = clock
        logging.getLogger(f"cocotb.{dut._name}.s_axi").setLevel(logging.WARNING)
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), clock, reset, reset_active_level=False)

    def backpressure(self, seed, busy=0.3):
        """Random stalls on every channel the master drives or accepts."""
        rng = random.Random(seed)

        def pauses():
            while True:
                yield rng.random() < busy

        write, read = self.axi.write_if, self.axi.read_if
        for channel in (write.aw_channel, write.w_channel, write.b_channel, read.ar_channel, read.r_channel):
            channel.set_pause_generator(pauses())

    # Raw access

    async def write(self, address, data, expect=AxiResp.OKAY):
        response = await self.axi.write(address, bytes(data))
        if expect is not None and response.resp != expect:
            raise HostError(f"write 0x{address:05x}: {response.resp!r}, expected {expect!r}")
        return response.resp

    async def read(self, address, length, expect=AxiResp.OKAY):
        response = await self.axi.read(address, length)
        if expect is not None and response.resp != expect:
            raise HostError(f"read 0x{address:05x}: {response.resp!r}, expected {expect!r}")
        return bytes(response.data)

    async def write64(self, address, value, expect=AxiResp.OKAY):
        return await self.write(address, (value & (1 << 64) - 1).to_bytes(8, "little"), expect)

    async def read64(self, address, expect=AxiResp.OKAY):
        return int.from_bytes(await self.read(address, 8, expect), "little")

    async def csr(self, offset):
        return await self.read64(CSR + offset)

    async def set_csr(self, offset, value):
        await self.write64(CSR + offset, value)

    # Loading

    async def load_program(self, words, base=0):
        data = b"".join((word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)
        if len(data) % 8:
            data += bytes(8 - len(data) % 8)
        await self.write(PROGRAM + 4 * base, data)

    async def load_scratchpad(self, words):
        """Write the whole scratchpad, zero where ``words`` has no entry, since it powers up undefined."""
        image = [words.get(address, 0) & 0xFFFFFFFF for address in range(1024)]
        await self.write(SCRATCHPAD, b"".join(word.to_bytes(4, "little") for word in image))

    async def load_opcode_table(self, table):
        data = b"".join((entry if isinstance(entry, int) else entry.encode()).to_bytes(32, "little") for entry in table)
        await self.write(OPTABLE, data)

    async def load_calibration(self, calibration):
        words = calibration.register_words()
        data = b"".join(words[offset].to_bytes(8, "little") for offset in sorted(words))
        assert sorted(words) == list(range(0, 8 * len(words), 8))
        await self.write(CAL_SHADOW, data)

    async def load_filters(self, calibration, channels=range(16)):
        """Write the filter registers of ``channels``, which sets their FILTER_DIRTY bits."""
        for channel in channels:
            words = calibration.filter_words(channel)
            data = b"".join(words[offset].to_bytes(8, "little") for offset in sorted(words))
            await self.write(CAL_SHADOW + min(words), data)

    async def load_tone_envelope(self, tone, samples):
        await self.write(TONE_ENV + 0x2000 * tone, _complex_bytes(samples, dsp.ENV_SAMPLES))

    async def load_flux_envelope(self, channel, samples):
        data = b"".join((value & 0xFFFF).to_bytes(2, "little") for value in _padded(samples, dsp.ENV_SAMPLES, 0))
        await self.write(FLUX_ENV + 0x1000 * channel, data)

    async def load_weights(self, qubit, weights):
        await self.write(WEIGHTS + 0x1000 * qubit, _complex_bytes(weights, dsp.WEIGHT_SAMPLES))

    async def load(self, setup):
        """Write everything of a top-level Setup into the shadow copies and memories."""
        await self.load_program(setup.program)
        await self.load_scratchpad(setup.scratchpad)
        await self.load_opcode_table(setup.opcode_table)
        await self.load_calibration(setup.calibration)
        for tone, samples in sorted(setup.tone_envelopes.items()):
            await self.load_tone_envelope(tone, samples)
        for channel, samples in sorted(setup.flux_envelopes.items()):
            await self.load_flux_envelope(channel, samples)
        for qubit, weights in sorted(setup.weights.items()):
            await self.load_weights(qubit, weights)
        await self.set_csr(START_PC, setup.start_pc)
        await self.set_csr(RECORD_CFG, setup.record_reserve)

    # Control

    async def wait_status(self, predicate, what, limit=200_000):
        for _ in range(limit):
            status = await self.csr(STATUS)
            if predicate(status):
                return status
            await ClockCycles(self.clock, 4)
        raise HostError(f"timed out waiting for {what}; STATUS 0x{status:x}")

    async def commit(self):
        """Request a commit and wait until it has taken effect; return VERSION."""
        before = await self.csr(VERSION)
        await self.set_csr(CTRL, CTRL_COMMIT)
        await self.wait_status(lambda status: not status & STATUS_COMMIT_PENDING and not status & STATUS_COPY_BUSY, "commit")
        version = await self.csr(VERSION)
        if version != (before + 1) & 0xFFFF:
            raise HostError(f"VERSION {version} after a commit from {before}")
        errors = err_names(await self.csr(ERR))
        if "COMMIT_DONE" not in errors:
            raise HostError(f"ERR has no COMMIT_DONE after a commit: {sorted(errors)}")
        return version

    async def arm_sync(self, epoch):
        await self.set_csr(EPOCH, epoch)
        await self.set_csr(CTRL, CTRL_SYNC_ARM)

    async def run(self):
        """Start the core; return CURSOR_START."""
        await self.set_csr(CTRL, CTRL_RUN)
        await self.wait_status(lambda status: status & 3 != STOPPED, "the core to leave STOPPED")
        return await self.csr(CURSOR_START)

    async def wait_drained(self, limit=200_000):
        return await self.wait_status(lambda status: status & 3 != RUNNING and status & STATUS_DRAINED, "drained", limit)

    async def results(self):
        data = await self.read(RESULTS + RESULT, 8 * 16)
        return [int.from_bytes(data[8 * qubit : 8 * qubit + 8], "little") for qubit in range(16)]

    async def pop_records(self, limit=64):
        """Read and pop records until the FIFO reads empty."""
        records = []
        for _ in range(limit):
            low = await self.read64(RESULTS + RECORD_LO)
            high = await self.read64(RESULTS + RECORD_HI)
            record = low | high << 64
            if not record >> 127:
                return records
            records.append(record)
        raise HostError(f"more than {limit} records")

    async def lane_counts(self):
        data = await self.read(CSR + LANE_CNT, 8 * 24)
        words = [int.from_bytes(data[8 * lane : 8 * lane + 8], "little") for lane in range(24)]
        return [word & 0xFFFFFFFF for word in words], [word >> 32 for word in words]

    async def clear_errors(self):
        await self.set_csr(ERR, (1 << len(ERR_NAMES)) - 1)


def _padded(items, length, fill):
    items = list(items)[:length]
    return items + [fill] * (length - len(items))


def _complex_bytes(samples, length):
    return b"".join(
        ((q & 0xFFFF) << 16 | (i & 0xFFFF)).to_bytes(4, "little") for i, q in _padded(samples, length, (0, 0))
    )
