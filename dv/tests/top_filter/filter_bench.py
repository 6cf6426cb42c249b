"""Programs, calibration and checks shared by the flux predistortion tests at the top level."""

import copy
import math
import sys
from dataclasses import replace
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
for folder in ("top", "top_review", "top_reset"):
    if str(TESTS / folder) not in sys.path:
        sys.path.insert(0, str(TESTS / folder))

import host as hostlib  # noqa: E402
import test_top_review as review  # noqa: E402
from ports import PortMonitor  # noqa: E402
from rqc_model import asm, dsp, flux_bus  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.filter import FluxFilter, coefficients_from_line  # noqa: E402

EPOCH = review.EPOCH
CHANNELS = 16

# Flux envelope of every channel: a flat-top CZ shape, a short bump and a step
CZ_START = 0
CZ_LENGTH = 16
BUMP_START = 32
BUMP_LENGTH = 8
STEP_START = 64
STEP_LEVEL = 32000
ENVELOPE_SAMPLES = 72

OPCODES = dict(
    review.OPCODES,
    CZ=0x40,
    BUMP=0x41,
    STEP=0x42,
    LONGSTEP=0x43,
    LINESTEP=0x44,
    HOT=0x45,
)
LINE_FLAT = 4000
ENTRIES = {
    OPCODES["CZ"]: OpEntry(flux_en=1, flux_start=CZ_START, flux_len=CZ_LENGTH, flux_amp=0xC000, flux_flat=40),
    OPCODES["BUMP"]: OpEntry(flux_en=1, flux_start=BUMP_START, flux_len=BUMP_LENGTH, flux_amp=0xFFFF),
    OPCODES["STEP"]: OpEntry(flux_en=1, flux_start=STEP_START, flux_len=3, flux_amp=0x8000, flux_flat=60),
    OPCODES["LONGSTEP"]: OpEntry(flux_en=1, flux_start=STEP_START, flux_len=3, flux_amp=0xFFFF, flux_flat=400),
    OPCODES["LINESTEP"]: OpEntry(flux_en=1, flux_start=STEP_START, flux_len=3, flux_amp=0xFFFF, flux_flat=LINE_FLAT),
    OPCODES["HOT"]: OpEntry(flux_en=1, flux_start=STEP_START, flux_len=3, flux_amp=0xFFFF, flux_flat=40),
}


def flux_envelope():
    """Every shape starts off zero and ends at zero, so a pulse always leaves the held value at its first sample."""
    samples = [0] * dsp.ENV_SAMPLES
    half = CZ_LENGTH // 2
    for n in range(half):
        samples[CZ_START + n] = int(round(16000 * math.sin(math.pi / 2 * (n + 1) / half)))
        samples[CZ_START + half + n] = int(round(16000 * math.sin(math.pi / 2 * (half - 1 - n) / (half - 1))))
    for n in range(BUMP_LENGTH):
        samples[BUMP_START + n] = int(round(12000 * math.sin(math.pi * (n + 1) / BUMP_LENGTH)))
    samples[STEP_START : STEP_START + 3] = [STEP_LEVEL, STEP_LEVEL, 0]
    return samples


def assemble(text):
    return asm.assemble(text, OPCODES)


def set_filter(calibration, channel, stages, enable=1, fir=None):
    taps, sections = coefficients_from_line(stages, fir)
    calibration.filter_taps[channel] = list(taps)
    calibration.filter_sections[channel] = list(sections)
    calibration.filter_enable[channel] = enable


def filter_setup(program, filters, disabled=(), weight_qubits=()):
    """A review-test setup with flux envelopes on every channel and filters as ``filters`` gives them.

    ``filters`` maps a channel to its line stages, or to (stages, fir); the
    channels in ``disabled`` keep their registers but have the enable clear.
    """
    setup = review.review_setup("HALT", xy_tones=(0,), ro_qubits=(0,), weight_qubits=weight_qubits)
    setup.program = assemble(program)
    setup.version = 2
    for opcode, entry in ENTRIES.items():
        setup.opcode_table[opcode] = entry
    setup.flux_envelopes = {channel: flux_envelope() for channel in range(CHANNELS)}
    for channel in range(CHANNELS):
        setup.calibration.flux_scale[channel] = (0x4000 if channel % 3 else -0x3000) & 0xFFFF
    for channel, stages in filters.items():
        fir = None
        if isinstance(stages, tuple):
            stages, fir = stages
        set_filter(setup.calibration, channel, stages, int(channel not in disabled), fir)
    return setup


def with_program(setup, program):
    return replace(setup, program=assemble(program))


def settled_value(calibration, channel, x):
    enable, taps, sections = calibration.filter_setting(channel)
    if not enable:
        return x
    return FluxFilter(list(taps), list(sections)).settled_value(x)


def samples(word):
    return [dsp.signed(word >> (16 * k), 16) for k in range(4)]


def flat_word(value):
    return (value & 0xFFFF) * 0x0001_0001_0001_0001


class FilterBlock(review.Block):
    """The review tests' block with this folder's opcodes, the flux envelopes and the filter registers."""

    def __init__(self, dut):
        super().__init__(dut)
        self.ports = PortMonitor(self.bench)

    async def load(self, setup, weights=review.WEIGHTS_SHORT):
        await super().load(setup, weights)
        host = self.host
        for opcode in sorted(ENTRIES):
            await host.write(hostlib.OPTABLE + 32 * opcode, setup.opcode_table[opcode].to_bytes())
        for channel, envelope in sorted(setup.flux_envelopes.items()):
            data = b"".join((value & 0xFFFF).to_bytes(2, "little") for value in envelope[:ENVELOPE_SAMPLES])
            await host.write(hostlib.FLUX_ENV + 0x1000 * channel, data)
        quiet = copy.deepcopy(setup.calibration)
        quiet.filter_enable = [0] * CHANNELS
        await host.load_filters(quiet, self.filter_channels(setup.calibration))

    @staticmethod
    def filter_channels(calibration):
        return [channel for channel in range(CHANNELS)
                if any(calibration.filter_words(channel).values())]

    async def bring_up(self, setup, weights=review.WEIGHTS_SHORT):
        """Reset, load and SYNC, with the filters enabled by a commit of their own.

        A filter enabled in the commit that also moves its offset from zero
        takes the old word and then corrects the offset as a step, so the
        offsets go first and the filters start settled on them.
        """
        await self.bench.start()
        self.ports.start()
        await self.load(setup, weights)
        await self.commit_loaded(setup)
        await self.bench.sync(EPOCH)
        await self.host.clear_errors()

    async def commit_loaded(self, setup):
        self.faults.check("VERSION after the first commit", await self.host.commit(), setup.version - 1)
        for channel in range(CHANNELS):
            if setup.calibration.filter_enable[channel]:
                await self.write_register(setup.calibration, channel, 0)
        self.faults.check("VERSION after the commit of the filters", await self.host.commit(), setup.version)

    # Filter registers

    async def write_register(self, calibration, channel, offset):
        """One filter register of a channel (``flux_bus.TAPS_LO``, for example) in a single beat."""
        address = flux_bus.filter_offset(channel) + offset
        await self.host.write64(hostlib.CAL_SHADOW + address, calibration.filter_words(channel)[address])

    async def filter_dirty(self):
        return await self.host.read64(hostlib.CAL_SHADOW + flux_bus.FILTER_DIRTY) & 0xFFFF

    async def filter_settling(self):
        """FILTER_SETTLING with the bench cycles in which its AR was accepted and its data returned."""
        mark = self.ports.mark()
        value = await self.host.read64(hostlib.CAL_SHADOW + flux_bus.FILTER_SETTLING) & 0xFFFF
        accepted = self.ports.transfers("ar", mark)
        return value, accepted[0].cycle if accepted else None, self.bench.cycle

    def check_settling(self, label, expected, read):
        """The read against the model over the cycles in which it can have been served.

        A read of the calibration window reaches the bank in the third cycle
        after its AR beat when nothing holds the register bus, and later
        otherwise, so it is served between that cycle and the cycle its data
        returns. Only channels whose bit is the same over that span are
        compared.
        """
        value, accepted, returned = read
        if accepted is None:
            self.faults.add(f"{label}: no AR beat seen for the FILTER_SETTLING read")
            return
        cycles = range(self.bench.timebase_cycle(accepted + 3), self.bench.timebase_cycle(returned) + 1)
        masks = [expected.settling_register(cycle) for cycle in cycles]
        stable = ~0
        for mask in masks:
            stable &= ~(mask ^ masks[0])
        stable &= 0xFFFF
        if (value ^ masks[0]) & stable:
            self.faults.add(f"{label}: FILTER_SETTLING 0x{value:04x}, the model 0x{masks[0]:04x} "
                            f"over cycles {cycles.start} to {cycles.stop - 1}")

    async def write_cycle(self, offset, value, window=hostlib.CSR):
        """One single-beat write; return its write cycle by the Write timing rule, from the pins."""
        mark = self.ports.mark()
        await self.host.write64(window + offset, value)
        aw = self.ports.transfers("aw", mark)
        w = self.ports.transfers("w", mark)
        if len(aw) != 1 or len(w) != 1:
            self.faults.add(f"write to 0x{window + offset:05x}: {len(aw)} AW and {len(w)} W beats")
            return None
        return max(aw[0].cycle + 2, w[0].cycle + 1)

    def flux_samples(self, channel, first, last):
        """The bus samples of a channel from bench cycle ``first`` to ``last``."""
        values = []
        for cycle in range(first, last + 1):
            values += samples(self.bench.flux_word(cycle, channel))
        return values

    def held_from(self, channel, first, last, word):
        """First bench cycle from which the channel's word is ``word`` up to ``last``, if it ends there."""
        start = None
        for cycle in range(first, last + 1):
            if self.bench.flux_word(cycle, channel) != word:
                start = None
            elif start is None:
                start = cycle
        return start

    def first_cycle_of(self, channel, first, last, word):
        """First bench cycle in ``first`` to ``last`` whose flux word of ``channel`` is ``word``."""
        for cycle in range(first, last + 1):
            if self.bench.flux_word(cycle, channel) == word:
                return cycle
        return None

    def check_first_samples(self, expected, cursor, least):
        """Every pulse on a filtered channel that starts from a flat bus leaves it at exactly its own sample.

        A pulse is checked when the eight bus samples before it are equal;
        its first sample must differ from them. At least ``least`` pulses must
        be checked, so that the test cannot pass on none.
        """
        checked = 0
        for pulse in expected.pulses:
            channel = pulse.lane - 6
            if not 0 <= channel < CHANNELS or pulse.length == 0:
                continue
            cycle = self.bench.bench_cycle(pulse.time >> 2)
            position = pulse.time & 3
            stream = self.flux_samples(channel, cycle - 3, cycle)
            index = 12 + position
            before = stream[index - 8 : index]
            if len(set(before)) != 1:
                continue
            checked += 1
            if stream[index] == before[-1]:
                self.faults.add(f"flux channel {channel}: pulse at t={pulse.time} (cursor + {pulse.time - cursor}) "
                                f"does not leave the held value {before[-1]} at its first sample")
        if checked < least:
            self.faults.add(f"only {checked} pulses start from a flat bus, expected at least {least}")
        return checked
