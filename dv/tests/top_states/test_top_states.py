"""Leakage-aware active reset of all 16 qubits through a three-level device."""

import os
import random
import sys
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

import host as hostlib  # noqa: E402
import programs  # noqa: E402
import states_bench as states  # noqa: E402
from reset_bench import EPOCH, OPCODES, setup_for  # noqa: E402
from rqc_model import asm, device, dsp  # noqa: E402
from rqc_model.asm import COND_SET_2, OpEntry  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WATCHDOG_US = 300

# Pulses of every XY tone: the 0-1 pi pulse and the 1-2 pi pulse
PULSE_LENGTH = 64
PULSE_PEAK = 6000
PULSE_SIGMA = 9.0
X180_START = 0
R12_START = 64
ENVELOPE_SAMPLES = R12_START + PULSE_LENGTH
# XY tone frequencies in cycles per sample, apart from every tone's 1-2 frequency on the line
XY_BASE = (0.10, 0.30, -0.30, -0.10)

# Readout tones on bins of 1/64 cycles per sample, orthogonal over a 64-sample
# window. The spacing is uneven, because eight evenly spaced tones that start
# in phase sum to zero in every other cycle.
READOUT_BINS = (3, 11, 20, 26, 37, 45, 52, 59)

# Measurement: readout drive from T, a 64-sample window from T + 16
WINDOW = 64
WINDOW_DELAY = 16
READOUT_FLAT = WINDOW_DELAY + WINDOW - 32
# Samples between pulse starts on a line, which leaves eight idle cycles between pulses
STEP = 96
# A window from T + 16 ends in cycle T / 4 + 19, so C = W + 20 is T + 156
CONDITIONAL_WAIT = 4 * ((WINDOW_DELAY + WINDOW - 1) // 4 + 20)

OPS = {
    "MEASS": 0x40,
    "X180": 0x41,
    "L12": 0x42,
    "L01": 0x43,
}
ENTRIES = {
    OPS["MEASS"]: OpEntry(ro_en=1, ro_len=32, ro_amp=0xFFFF, ro_flat=READOUT_FLAT, acq_en=1, acq_len=WINDOW - 1,
                          acq_delay=WINDOW_DELAY),
    OPS["X180"]: OpEntry(xy_pulse_en=1, xy_start=X180_START, xy_len=PULSE_LENGTH, xy_amp=0xFFFF),
    OPS["L12"]: OpEntry(xy_pulse_en=1, xy_start=R12_START, xy_len=PULSE_LENGTH, xy_amp=0xFFFF, cond_set=COND_SET_2),
    OPS["L01"]: OpEntry(xy_pulse_en=1, xy_start=X180_START, xy_len=PULSE_LENGTH, xy_amp=0xFFFF, cond_set=COND_SET_2),
}
HIST_SELECT_COUNT = 6


def random_states(rng):
    """A state per qubit, each of 0, 1 and 2 on at least five qubits."""
    values = [0, 1, 2] * 5 + [rng.randrange(3)]
    rng.shuffle(values)
    return values


def mask_of(values, state):
    return sum(1 << qubit for qubit, value in enumerate(values) if value == state)


def uneven_subset(rng):
    """Qubits measured once more first: one to three of every XY line, so the tones of each line differ."""
    mask = 0
    for line in range(4):
        for index in rng.sample(range(4), rng.randint(1, 3)):
            mask |= 1 << (4 * line + index)
    return mask


class Plan:
    """The program text, built with the times of its bundles and the pulses that the reset must play."""

    def __init__(self):
        self.lines = []
        self.time = 0
        self.pulses = []
        self.device_pulses = []
        self.measure_times = []

    def bundle(self, wait, operations):
        self.time += wait
        self.lines.append(f"QBUNDLE {len(operations)}, wait {wait}")
        self.lines += [f"  {text}" for text in operations]
        return self.time

    def pulse(self, qubit, time, start):
        self.pulses.append((qubit // 4, qubit % 4, time, start))
        self.device_pulses.append((time, qubit, int(start == R12_START)))

    def prepare(self, values, wait):
        """0-1 pulses on the qubits to excite, then the 1-2 pulse on those to leak."""
        ones, twos = mask_of(values, 1), mask_of(values, 2)
        first = self.bundle(wait, [f"X180 0x{ones:04x}", f"L01 0x{twos:04x}"])
        second = self.bundle(STEP, [f"L12 0x{twos:04x}"])
        for qubit, value in enumerate(values):
            if value:
                self.pulse(qubit, first, X180_START)
            if value == 2:
                self.pulse(qubit, second, R12_START)

    def measure(self, wait, mask=0xFFFF, shot=True):
        time = self.bundle(wait, [f"MEASS 0x{mask:04x}"])
        self.measure_times.append((time, mask))
        if shot:
            self.lines.append("QSHOT")
        return time

    def reset_pulses(self, values, first, second):
        for qubit, value in enumerate(values):
            if value == 1:
                self.pulse(qubit, first, X180_START)
            if value == 2:
                self.pulse(qubit, first, R12_START)
                self.pulse(qubit, second, X180_START)

    def named_reset(self, values):
        """X180 if the qubit is in state 1 and L12 if in state 2 at C = W + 20, then L01 if in state 2."""
        operations = [f"X180 0x{1 << qubit:04x} if q{qubit}" for qubit in range(16)]
        operations += [f"L12 0x{1 << qubit:04x} if q{qubit}" for qubit in range(16)]
        first = self.bundle(CONDITIONAL_WAIT, operations[:4])
        for index in range(4, len(operations), 4):
            self.bundle(0, operations[index : index + 4])
        second = self.bundle(STEP, [f"L01 0x{1 << qubit:04x} if q{qubit}" for qubit in range(4)])
        for index in range(4, 16, 4):
            self.bundle(0, [f"L01 0x{1 << qubit:04x} if q{qubit}" for qubit in range(index, index + 4)])
        self.reset_pulses(values, first, second)

    def own_reset(self, values):
        first = self.bundle(CONDITIONAL_WAIT, ["X180 0xffff if own"])
        self.bundle(0, ["L12 0xffff if own"])
        second = self.bundle(STEP, ["L01 0xffff if own"])
        self.reset_pulses(values, first, second)

    def finish(self):
        for qubit in range(16):
            self.lines += [f"FMR     r1, q{qubit}", f"SW      r1, {4 * qubit}(r0)"]
        self.lines.append("HALT")
        return "\n".join(self.lines) + "\n"


def reset_setup(program, points):
    setup = setup_for("HALT", xy_tones=range(16), ro_qubits=range(16), weight_qubits=range(16))
    setup.program = asm.assemble(program, dict(OPCODES, **OPS))
    for opcode, entry in ENTRIES.items():
        setup.opcode_table[opcode] = entry
    calibration = setup.calibration
    plain, turned = states.pi_pulses(PULSE_LENGTH, PULSE_PEAK, PULSE_SIGMA)
    for qubit in range(16):
        calibration.tone_freq[qubit] = programs.cycles_per_sample(XY_BASE[qubit % 4] + 0.004 * (qubit // 4))
        calibration.tone_amp[qubit] = 0xFFFF
        calibration.tone_freq[16 + qubit] = READOUT_BINS[qubit % 8] << 26
        envelope = [(0, 0)] * dsp.ENV_SAMPLES
        envelope[X180_START : X180_START + PULSE_LENGTH] = plain
        envelope[R12_START : R12_START + PULSE_LENGTH] = turned
        setup.tone_envelopes[qubit] = envelope
    states.set_three_state(calibration, range(16), points, EPOCH & ~3, WINDOW)
    return setup


def pi_areas(setup):
    """Area of each qubit's 0-1 pulse as played, which the device takes as its pi area."""
    areas = []
    for qubit in range(16):
        gain = dsp.tone_gain(setup.calibration.tone_amp[qubit], 0xFFFF)
        area = device.drive_area(setup.tone_envelopes[qubit], X180_START, PULSE_LENGTH, 0, gain)
        areas.append(abs(area))
    return areas


async def active_reset(dut, own):
    rng = random.Random(f"{SEED}-states-{'own' if own else 'named'}")
    values = random_states(rng)
    points = states.response_points(rng)
    plan = Plan()
    extra = 0
    if own:
        extra = uneven_subset(rng)
        plan.measure(32, extra, shot=False)
        plan.prepare(values, 128)
    else:
        plan.prepare(values, 32)
    plan.measure(STEP)
    if own:
        plan.own_reset(values)
    else:
        plan.named_reset(values)
    plan.measure(STEP)
    setup = reset_setup(plan.finish(), points)
    select = rng.sample(range(16), HIST_SELECT_COUNT)
    dut._log.info(f"states {values}, extra measurement 0x{extra:04x}, histogram over {select}")

    top = states.StatesTop(dut, ENTRIES, ENVELOPE_SAMPLES)
    calibration = setup.calibration
    for qubit in range(16):
        centroids = states.window_centroids(calibration.tone_freq[16 + qubit], EPOCH & ~3, EPOCH & ~3, WINDOW,
                                            points[qubit])
        top.faults.check(f"model: centroids of qubit {qubit} classified", states.classify_centroids(
            calibration, qubit, centroids), [0, 1, 2])
    top.bench.bridge = states.ThreeLevelBridge(calibration, EPOCH & ~3, pi_areas(setup), points, seed=SEED)
    await top.bring_up(setup)
    await top.host.write64(states.HIST_CFG, states.hist_cfg(select, HIST_SELECT_COUNT, True))
    before = await top.host.lane_counts()

    cursor = await top.run()
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    bridge = top.bench.bridge

    # The device: prepared states, the pulses it saw, and state 0 after the reset
    measured = [(time - cursor, qubit, state) for time, qubit, state in bridge.measurements]
    dut._log.info(f"device measurements (time from CURSOR_START, qubit, state): {measured}")
    first_round = [state for time, _, state in measured if time == plan.measure_times[-2][0]]
    last_round = [state for time, _, state in measured if time == plan.measure_times[-1][0]]
    top.faults.check("device: states measured after the preparation", first_round, values)
    top.faults.check("device: states measured after the reset", last_round, [0] * 16)
    top.faults.check("device: pulses seen (time, qubit, transition)",
                     sorted((time - cursor, qubit, transition) for time, qubit, transition, _ in bridge.pulses),
                     sorted(plan.device_pulses))
    for text in bridge.faults:
        top.faults.add(f"device: {text}")

    # The model: XY pulses played, and the readout of both rounds
    played = sorted((pulse.lane, pulse.tone, pulse.time - cursor, pulse.start) for pulse in expected.pulses
                    if pulse.lane < 4)
    top.faults.check("model: XY pulses", played, sorted(plan.pulses))
    windows = [record for record in expected.records if record.tones == 0xFF]
    want = []
    for round_values in (values, [0] * 16):
        for line in range(2):
            tones = round_values[8 * line : 8 * line + 8]
            want.append((line, sum(1 << t for t, v in enumerate(tones) if v == 1),
                         sum(1 << t for t, v in enumerate(tones) if v == 2)))
    top.faults.check("model: state bits and leaked bits of both rounds",
                     sorted((record.line, record.bits, record.leaked) for record in windows[-4:]), sorted(want))

    # The block against the model
    top.check_records("records", await top.records(), expected.records)
    await top.check_results_full("results", expected)
    after = await top.host.lane_counts()
    top.check_counts("run", before, after, expected)
    top.faults.check("LANE_CNT late and unresolved in the run",
                     [new - old for old, new in zip(before[0] + before[1], after[0] + after[1])], [0] * 48)
    top.faults.check("ERR", sorted(await top.errors()), sorted(expected.errors))
    top.faults.check("model: ERR", sorted(expected.errors), ["HALT"])
    top.faults.check("SHOT_COUNT", await top.shot_count(), expected.shot_count)
    top.faults.check("model: SHOT_COUNT", expected.shot_count, 2)

    # FMR words: state 0 with the sequence number of the last window
    data = await top.host.read(hostlib.SCRATCHPAD, 64)
    words = [int.from_bytes(data[4 * q : 4 * q + 4], "little") for q in range(16)]
    top.faults.check("scratchpad FMR words", words, expected.scratchpad[:16])
    counts = [2 + (extra >> qubit & 1) for qubit in range(16)]
    top.faults.check("FMR words after the reset", [word & states.RESULT_FIELDS for word in words],
                     [count << 8 for count in counts])

    # Excited and leaked counts and the ternary histogram of both shots
    snapshot = await states.take_snapshot(top)
    shots = states.shot_states(expected.records, 2)
    top.faults.check("model: shot states", shots, [values, [0] * 16])
    if snapshot is not None:
        value, counted, excited, leaked, bins = snapshot
        top.faults.check("SNAPSHOT", value, 2 << 32 | states.READY)
        top.faults.check("SNAP_SHOTS", counted, 2)
        top.faults.check("EXCITED", excited, [sum(shot[q] == 1 for shot in shots) for q in range(16)])
        top.faults.check("LEAKED", leaked, [sum(shot[q] == 2 for shot in shots) for q in range(16)])
        histogram = Counter(states.ternary_bin(shot, select, HIST_SELECT_COUNT) for shot in shots)
        top.faults.check("histogram", {b: n for b, n in enumerate(bins) if n}, dict(histogram))
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.items += top.bench.faults
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def leakage_reset_named(dut):
    """Random states 0, 1 and 2 on all 16 qubits reset by named conditionals at W + 20, then measured in state 0."""
    await active_reset(dut, own=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def leakage_reset_own_uneven(dut):
    """The same reset by own-qubit conditionals after an extra measurement of some tones of every line."""
    await active_reset(dut, own=True)
