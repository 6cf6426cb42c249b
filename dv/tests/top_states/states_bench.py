"""Three-state bench helpers: readout lines, a three-level device on the pins, and the statistics reader."""

import sys
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
for folder in ("top", "top_reset", "top_latency"):
    if str(TESTS / folder) not in sys.path:
        sys.path.insert(0, str(TESTS / folder))

import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import host as hostlib  # noqa: E402
from bridge import AREA_PER_DAC, PHASE_SCALE, READOUT_ON, TWO_PI  # noqa: E402
from reset_bench import Top, review  # noqa: E402
from rqc_model import device, dsp, three_state  # noqa: E402
from rqc_model.device import Device, pack_adc_word  # noqa: E402

# State sets of COND_SET 0 to 3, where 3 is reserved and acts as 0
STATE_SETS = {0: {1}, 1: {2}, 2: {1, 2}, 3: {1}}

RESULT_FIELDS = 0xFF0F
READOUT_WEIGHT = 8000
RESPONSE_RADIUS = 150.0

# Statistics words of the results window
HIST_CFG = hostlib.RESULTS + 0x120
SNAPSHOT = hostlib.RESULTS + 0x128
SNAP_SHOTS = hostlib.RESULTS + 0x130
EXCITED = hostlib.RESULTS + 0x200
LEAKED = hostlib.RESULTS + 0x300
HIST_BINS = 1024
TAKE = 1
BUSY = 2
READY = 1


def plays(state, cond_set, polarity):
    return (state in STATE_SETS[cond_set & 3]) == bool(polarity)


def response_points(rng):
    """Three readout points per qubit on a circle, at a random angle each."""
    points = []
    for _ in range(16):
        angle = rng.uniform(0.0, 2 * np.pi)
        points.append(tuple(RESPONSE_RADIUS * np.exp(1j * (angle + 2 * np.pi * state / 3)) for state in range(3)))
    return points


def window_centroids(frequency, sync_time, time, length, points, weight=READOUT_WEIGHT):
    """Mean accumulators I + jQ of a window on one readout tone for each of its three points.

    The kernel is taken exactly as the feedline forms it, and each cycle's
    shift right by 9 is counted as a bias of half a unit.
    """
    times = np.arange(length, dtype=np.int64) + time - sync_time
    phases = (frequency * times) % (1 << 32)
    sin, cos = dsp.sincos_array(phases)
    k_i, k_q = dsp.kernel_array(weight, 0, sin, cos)
    kernel = k_i + 1j * k_q
    carrier = np.exp(2j * np.pi * phases / 2.0**32)
    cycles = length // dsp.SAMPLES
    return [(point * carrier * kernel).sum() / 2.0**9 - 0.5 * (1 + 1j) * cycles for point in points]


def set_three_state(calibration, qubits, points, sync_time, length):
    """Both lines of every tone in ``qubits`` from the model's centroid routine, in three-state mode."""
    for qubit in qubits:
        frequency = calibration.tone_freq[16 + qubit] & 0xFFFFFFFF
        centroids = window_centroids(frequency, sync_time, sync_time, length, points[qubit])
        (cos1, sin1, thr1), (cos2, sin2, thr2) = three_state.lines_from_centroids(centroids)
        calibration.disc_cos[qubit] = cos1 & 0xFFFF
        calibration.disc_sin[qubit] = sin1 & 0xFFFF
        calibration.disc_thr[qubit] = thr1 & 0xFFFFFFFF
        calibration.disc2_cos[qubit] = cos2 & 0xFFFF
        calibration.disc2_sin[qubit] = sin2 & 0xFFFF
        calibration.disc2_thr[qubit] = thr2 & 0xFFFFFFFF
        calibration.disc_mode[qubit] = 1


def classify_centroids(calibration, qubit, centroids):
    """States that the registered lines give the three centroids, by the model's classifier."""
    line1 = (calibration.disc_cos[qubit], calibration.disc_sin[qubit], calibration.disc_thr[qubit])
    line2 = (calibration.disc2_cos[qubit], calibration.disc2_sin[qubit], calibration.disc2_thr[qubit])
    states = []
    for centroid in centroids:
        acc_i = int(round(centroid.real)) & 0xFFFFFFFF
        acc_q = int(round(centroid.imag)) & 0xFFFFFFFF
        states.append(dsp.classify(acc_i, acc_q, line1, line2, bool(calibration.disc_mode[qubit]))[0])
    return states


async def load_three_state(host, calibration):
    """DISC_MODE and every DISC2 into the shadow copy."""
    words = calibration.three_state_words()
    for offset in sorted(words):
        await host.write64(hostlib.CAL_SHADOW + offset, words[offset])


class StatesTop(Top):
    """The reset bench's block with extra opcode entries, full XY envelopes and the three-state registers."""

    def __init__(self, dut, entries, envelope_samples=review.TONE_SAMPLES):
        super().__init__(dut)
        self.entries = entries
        self.envelope_samples = envelope_samples

    async def load(self, setup, weights=review.WEIGHTS_SHORT):
        await super().load(setup, weights)
        for opcode in sorted(self.entries):
            await self.host.write(hostlib.OPTABLE + 32 * opcode, setup.opcode_table[opcode].to_bytes())
        if self.envelope_samples > review.TONE_SAMPLES:
            for tone, samples in sorted(setup.tone_envelopes.items()):
                if tone < 16:
                    data = review.complex_bytes(samples[: self.envelope_samples])
                    await self.host.write(hostlib.TONE_ENV + 0x2000 * tone, data)
        await load_three_state(self.host, setup.calibration)

    async def check_results_full(self, label, expected):
        """Every RESULT field, the leaked bit included, against the model."""
        seen = await self.host.results()
        for qubit in range(16):
            self.faults.check(f"{label}: RESULT[{qubit}]", seen[qubit] & RESULT_FIELDS, expected.registers[qubit])
        return seen


class ThreeLevelBridge:
    """Closes the loop through a three-level device at the converter pins.

    Each XY line is demodulated at every tone's qubit frequency and at that
    frequency plus the anharmonicity, and the areas are summed over a run of
    cycles in which the line is not idle. When the line has been idle for
    IDLE_CYCLES, each qubit of the line takes the run's areas as one pulse,
    which drives the transition it is the larger share of a pi pulse on.
    The readout side is that of the two-level bridge: a qubit is measured
    when its readout drive comes on, and the feedline returns the point of
    the measured state while the drive stays on. A tone counts as on until
    its line goes idle, because the other tones of the line can cancel its
    demodulated level in a single cycle.
    """

    IDLE_CYCLES = 2
    # A run that holds more than this share of a pi pulse on both transitions of one qubit is a plan fault
    MIXED_SHARE = 0.1

    def __init__(self, calibration, sync_time, pi_area, points, seed, noise_sigma=40.0):
        self.device = Device(seed=seed, pi_area=pi_area, response=points, noise_sigma=noise_sigma,
                             deterministic=True)
        self.freq = np.array([value & 0xFFFFFFFF for value in calibration.tone_freq], dtype=np.float64)
        self.turn = np.array([dsp.signed(value, 32) for value in self.device.anharmonicity], dtype=np.float64)
        self.sync_time = sync_time
        self.driven = [False] * 16
        self.state = [0] * 16
        self.runs = [None] * 4
        self.idle = [0] * 4
        self.measurements = []
        self.pulses = []
        self.faults = []

    def _carriers(self, frequencies, time):
        offsets = np.arange(4, dtype=np.float64) + (time - self.sync_time)
        phases = np.mod(np.outer(frequencies, offsets), PHASE_SCALE)
        return np.exp(-1j * TWO_PI * phases / PHASE_SCALE)

    def _close(self, line):
        first, areas = self.runs[line]
        self.runs[line] = None
        for index in range(4):
            qubit = 4 * line + index
            area, area_12 = areas[index]
            shares = (abs(area) / self.device.pi_area[qubit], abs(area_12) / self.device.pi_area_12[qubit])
            if min(shares) > self.MIXED_SHARE:
                self.faults.append(f"qubit {qubit}: the drive from t={first} turns both transitions {shares}")
            if max(shares) < 1e-9:
                continue
            transition = self.device.drive_pulse(qubit, area, area_12)
            if max(shares) > 0.5:
                self.pulses.append((first, qubit, transition, shares[transition]))

    def step(self, time, xy_words, ro_words):
        for line, word in enumerate(xy_words):
            if not word:
                if self.runs[line] is not None:
                    self.idle[line] += 1
                    if self.idle[line] >= self.IDLE_CYCLES:
                        self._close(line)
                continue
            self.idle[line] = 0
            if self.runs[line] is None:
                self.runs[line] = (time, [[0j, 0j] for _ in range(4)])
            samples = np.array([complex(i, q) for i, q in dsp.unpack_complex_word(word)])
            tones = list(range(4 * line, 4 * line + 4))
            plain = self._carriers(self.freq[tones], time)
            turned = self._carriers(self.freq[tones] + self.turn[tones], time)
            for index in range(4):
                areas = self.runs[line][1][index]
                areas[0] += (samples * plain[index]).sum() * AREA_PER_DAC
                areas[1] += (samples * turned[index]).sum() * AREA_PER_DAC

        adc = []
        for line, word in enumerate(ro_words):
            tones = list(range(16 + 8 * line, 24 + 8 * line))
            offsets = np.arange(4, dtype=np.float64) + (time - self.sync_time)
            phases = np.mod(np.outer(self.freq[tones], offsets), PHASE_SCALE)
            samples = np.array([complex(i, q) for i, q in dsp.unpack_complex_word(word)])
            drive = np.zeros((8, 4))
            for tone in range(8):
                qubit = 8 * line + tone
                if not word:
                    on = False
                elif self.driven[qubit]:
                    on = True
                else:
                    level = abs((samples * np.exp(-1j * TWO_PI * phases[tone] / PHASE_SCALE)).sum())
                    on = level > READOUT_ON
                if on and not self.driven[qubit]:
                    if self.runs[qubit // 4] is not None:
                        self.faults.append(f"qubit {qubit} measured at t={time} while its XY line still drives")
                    self.state[qubit] = self.device.measure(qubit)
                    self.measurements.append((time, qubit, self.state[qubit]))
                self.driven[qubit] = on
                drive[tone, :] = 1.0 if on else 0.0
            states = self.state[8 * line : 8 * line + 8]
            adc.append(pack_adc_word(self.device.feedline_adc(line, phases, drive, states)))
        return adc


def gaussian(length, peak, sigma):
    centre = (length - 1) / 2
    return [peak * np.exp(-0.5 * ((n - centre) / sigma) ** 2) for n in range(length)]


def pi_pulses(length, peak, sigma):
    """Envelope samples of a 0-1 pi pulse on I and of the 1-2 pulse, which turns at the anharmonicity.

    The 1-2 pulse has 1/sqrt(2) of the amplitude, because the device's 1-2
    matrix element is sqrt(2) times the 0-1 one.
    """
    shape = gaussian(length, peak, sigma)
    plain = [(int(np.floor(value + 0.5)), 0) for value in shape]
    turned = device.turning_envelope([value / np.sqrt(2.0) for value in shape], device.ANHARMONICITY)
    return plain, turned


# Statistics


def hist_cfg(select, count, ternary):
    word = count << 40 | int(ternary) << 48
    for index, qubit in enumerate(select):
        word |= qubit << (4 * index)
    return word


def ternary_bin(states, select, count):
    return sum(states[qubit] * 3**index for index, qubit in enumerate(select[: min(count, 6)]))


async def take_snapshot(top, limit=8000, poll=16):
    """TAKE, wait for BUSY to drop; return (SNAPSHOT, SNAP_SHOTS, EXCITED, LEAKED, bins) or None on time-out."""
    host = top.host
    await host.write64(SNAPSHOT, TAKE)
    waited = 0
    value = await host.read64(SNAPSHOT)
    while value & BUSY:
        if waited >= limit:
            top.faults.add(f"snapshot still BUSY after {waited} cycles: SNAPSHOT 0x{value:x}")
            return None
        await ClockCycles(top.dut.clk, poll)
        waited += poll
        value = await host.read64(SNAPSHOT)
    shots = await host.read64(SNAP_SHOTS)
    data = await host.read(EXCITED, 8 * 16)
    excited = [int.from_bytes(data[8 * q : 8 * q + 8], "little") for q in range(16)]
    data = await host.read(LEAKED, 8 * 16)
    leaked = [int.from_bytes(data[8 * q : 8 * q + 8], "little") for q in range(16)]
    data = await host.read(hostlib.HISTOGRAM, 4 * HIST_BINS)
    bins = [int.from_bytes(data[4 * b : 4 * b + 4], "little") for b in range(HIST_BINS)]
    return value, shots, excited, leaked, bins


def shot_states(records, shots):
    """The 16 states of each shot from records, the last window of a tone in the shot counting."""
    states = [[0] * 16 for _ in range(shots)]
    for record in records:
        if record.shot >= shots:
            continue
        for tone in range(8):
            if record.tones >> tone & 1:
                state = 2 if record.leaked >> tone & 1 else record.bits >> tone & 1
                states[record.shot][8 * record.line + tone] = state
    return states
