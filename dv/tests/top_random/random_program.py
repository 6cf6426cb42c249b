"""Constrained-random programs for the top level, with their setup and ADC stimulus."""

import math
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_power"))

from flux_filters import random_setting, set_filter, setup_version  # noqa: E402
from rqc_model import asm, dsp  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.device import pack_adc_word  # noqa: E402
from rqc_model.three_state import lines_from_centroids  # noqa: E402
from rqc_model.top import Calibration, Setup, TopModel  # noqa: E402

# Loaded part of each lane memory, which every pulse and window stays inside
TONE_SAMPLES = 64
FLUX_SAMPLES = 64
WEIGHT_SAMPLES = 96

# Issue lead, in cycles between the cursor and the cycle issue writes at it.
# The estimate below counts one cycle per instruction and a few per issue
# step, which the model then confirms with its own lower bound.
LEAD_MIN = 44
LEAD_MAX = 110
SHOT_LEAD = 96
FMR_LATENCY = 24
RESULT_LATENCY = 10
MAX_WINDOWS = 26
# Cursor advance between two bundles with windows, so no window starts within
# the window gap of an earlier one on its tone (longest delay and window plus 16)
WINDOW_SPACING = 180

# Registers the generator keeps for itself
FETCHED = 20
SCRATCH = 21
WAIT = 22
BASE = 23
DATA_REGISTERS = list(range(1, 20))

XY_OPS = (0x01, 0x02, 0x03, 0x04)
PHASE_OP = 0x05
FLUX_OPS = (0x06, 0x07)
COMBINED_OP = 0x08
MEAS_OPS = (0x10, 0x11)
ACQ_OP = 0x12
DRIVE_OP = 0x13
SINGLE_QUBIT_OPS = XY_OPS + (PHASE_OP,)

ILLEGAL_WORD = 0x0E << 26

# Channels whose predistortion filter a program enables, drawn from this
# many; the rest keep the filter disabled
FILTERED_CHANNELS = (0, 4)

# Three-state cases, all drawn from generators of their own. Each readout
# tone is in three-state mode with these odds, and its qubit answers on the
# feedline with one of three readout points that makes an equilateral
# triangle about a small offset from zero. The state changes every slot of
# 64 cycles and is 2 with the leakage probability.
THREE_STATE_SHARE = 0.75
STATE_PATTERN_LEVEL = 700
STATE_RADIUS = 250
STATE_OFFSET = 0.25
STATE_SLOT_SAMPLES = 256
LEAKAGE = 0.45
# Weights of a three-state block: random magnitudes at one angle per tone, so
# the readout points keep their shape in every window
STATE_WEIGHTS = (3000, 8000)
# Second lines drawn at random instead of from the points, and their thresholds
RANDOM_LINES = 0.2
RANDOM_THRESHOLD = 60000
# Window length for which the lines are placed, in samples
STATE_WINDOW = 56
# COND_SET of each opcode, mostly sets with state 2; 3 is reserved and gives {1}
COND_SETS = (0, 1, 1, 2, 2, 3)
ADC_LIMIT = (1 << (dsp.ADC_W - 1)) - 1


@dataclass
class Case:
    seed: int
    setup: Setup
    source: str
    adc: object
    epoch: int
    windows: int
    blocks: list = field(default_factory=list)
    rebase: bool = False
    # How the case follows the one before without rst_n: None, "run" or "core_reset"
    follow: str = None


class PatternAdc:
    """Seeded pseudo-random ADC samples, a function of the timebase cycle only.

    The same function feeds the pins and the model, so the model can run a
    program before the simulator does.
    """

    def __init__(self, seed, level=1500):
        self.seed = seed
        self.level = level

    def samples(self, timebase_cycle, line):
        state = _mix(self.seed * 0x9E3779B97F4A7C15 + 2 * timebase_cycle + line)
        samples = []
        for _ in range(4):
            state = _mix(state)
            i = (state & 0xFFFF) % (2 * self.level + 1) - self.level
            q = (state >> 16 & 0xFFFF) % (2 * self.level + 1) - self.level
            samples.append((i, q))
        return samples

    def words(self, timebase_cycle):
        return [pack_adc_word(self.samples(timebase_cycle, line)) for line in range(2)]


class StatePatternAdc(PatternAdc):
    """The seeded pattern plus the readout point of every three-state tone's qubit, in step with its readout drive.

    A qubit's state is drawn for each slot of STATE_SLOT_SAMPLES from the
    pattern's seed, so the samples stay a function of the timebase alone.
    The point turns with the readout-drive phase, which is zero at the SYNC
    that ``sync_time`` names, so a window accumulates it whatever its time.
    """

    def __init__(self, seed, freq, points, sync_time, leakage=LEAKAGE, level=STATE_PATTERN_LEVEL):
        super().__init__(seed, level)
        self.freq = dict(freq)
        self.points = dict(points)
        self.sync_time = sync_time
        self.leakage = leakage

    def state(self, qubit, slot):
        draw = (_mix(self.seed * 0xD6E8FEB86659FD93 + 977 * slot + qubit) >> 11) / float(1 << 53)
        if draw < self.leakage:
            return 2
        return int(draw < self.leakage + (1 - self.leakage) / 2)

    def samples(self, timebase_cycle, line):
        samples = [complex(i, q) for i, q in super().samples(timebase_cycle, line)]
        time = 4 * timebase_cycle - self.sync_time
        for qubit, points in self.points.items():
            if qubit // 8 != line:
                continue
            point = points[self.state(qubit, time // STATE_SLOT_SAMPLES)]
            for k in range(4):
                phase = self.freq[qubit] * (time + k) % (1 << 32)
                samples[k] += point * complex(math.cos(2 * math.pi * phase / 2**32), math.sin(2 * math.pi * phase / 2**32))
        return [(_clip(sample.real), _clip(sample.imag)) for sample in samples]


def _clip(value):
    return max(-ADC_LIMIT - 1, min(ADC_LIMIT, int(math.floor(value + 0.5))))


def _mix(value):
    value = (value + 0x9E3779B97F4A7C15) & (1 << 64) - 1
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & (1 << 64) - 1
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & (1 << 64) - 1
    return value ^ (value >> 31)


# Setup


def _opcode_table(rng):
    table = [OpEntry() for _ in range(256)]

    def pulse_fields(kind, lengths, samples, lowest_amp, flat):
        length = rng.randint(*lengths)
        return {
            "xy_pulse_en" if kind == "xy" else f"{kind}_en": 1,
            f"{kind}_start": rng.randint(0, samples - length),
            f"{kind}_len": length,
            f"{kind}_amp": rng.randint(lowest_amp, 0xFFFF),
            f"{kind}_flat": flat(),
        }

    def xy_fields():
        return pulse_fields("xy", (8, 40), TONE_SAMPLES, 0x2000, lambda: rng.choice((0, 0, rng.randint(1, 24))))

    def flux_fields():
        return pulse_fields("flux", (8, 32), FLUX_SAMPLES, 0x1000, lambda: rng.choice((0, rng.randint(1, 16))))

    def ro_fields():
        return pulse_fields("ro", (16, 32), TONE_SAMPLES, 0x4000, lambda: rng.randint(8, 48))

    def acq_fields():
        length = rng.randint(32, 80)
        return dict(
            acq_en=1,
            acq_len=length - 1,
            acq_wstart=rng.randint(0, WEIGHT_SAMPLES - length),
            acq_delay=rng.randint(0, 64),
        )

    for opcode in XY_OPS:
        fields = xy_fields()
        if rng.random() < 0.5:
            fields.update(xy_phase_en=1, xy_phase=rng.randrange(1 << 16))
        table[opcode] = OpEntry(**fields)
    table[PHASE_OP] = OpEntry(xy_phase_en=1, xy_phase=rng.randrange(1 << 16))
    for opcode in FLUX_OPS:
        table[opcode] = OpEntry(**flux_fields())
    table[COMBINED_OP] = OpEntry(**xy_fields(), **flux_fields())
    for opcode in MEAS_OPS:
        table[opcode] = OpEntry(**ro_fields(), **acq_fields())
    table[ACQ_OP] = OpEntry(**acq_fields())
    table[DRIVE_OP] = OpEntry(**ro_fields())
    return table


def _calibration(rng):
    cal = Calibration()
    for tone in range(32):
        cal.tone_freq[tone] = rng.randrange(1 << 32)
        cal.tone_amp[tone] = rng.randint(0x4000, 0xFFFF)
    for channel in range(16):
        cal.flux_scale[channel] = rng.choice((1, -1)) * rng.randint(0x2000, 0x7FFF) & 0xFFFF
        cal.flux_offset[channel] = rng.randint(-3000, 3000) & 0xFFFF
    for qubit in range(16):
        angle = rng.uniform(0, 2 * math.pi)
        cal.disc_cos[qubit] = int(round(32767 * math.cos(angle))) & 0xFFFF
        cal.disc_sin[qubit] = int(round(32767 * math.sin(angle))) & 0xFFFF
        cal.disc_thr[qubit] = rng.randint(-40000, 40000) & 0xFFFFFFFF
    return cal


def _filters(cal, rng):
    """Enable the predistortion filter on a few random channels, with settings from the whole supported range."""
    for channel in rng.sample(range(16), rng.randint(*FILTERED_CHANNELS)):
        set_filter(cal, channel, *random_setting(rng))


def _complex_envelope(rng, count, level):
    return [(rng.randint(-level, level), rng.randint(-level, level)) for _ in range(count)] + [(0, 0)] * (
        dsp.ENV_SAMPLES - count
    )


@dataclass
class Memories:
    """Lane memory contents, loaded once and kept through rst_n."""

    tone_envelopes: dict
    flux_envelopes: dict
    weights: dict


def random_memories(seed, three_state=False):
    """Lane memories of a block; a three-state block replaces the weights from a generator of its own."""
    rng = random.Random(seed)
    tone_envelopes = {tone: _complex_envelope(rng, TONE_SAMPLES, 7000) for tone in range(16)}
    tone_envelopes.update({16 + qubit: _complex_envelope(rng, TONE_SAMPLES, 3500) for qubit in range(16)})
    flux_envelopes = {
        channel: [rng.randint(-16000, 16000) for _ in range(FLUX_SAMPLES)] + [0] * (dsp.ENV_SAMPLES - FLUX_SAMPLES)
        for channel in range(16)
    }
    weights = {
        qubit: [(rng.randint(-8000, 8000), rng.randint(-8000, 8000)) for _ in range(WEIGHT_SAMPLES)]
        + [(0, 0)] * (dsp.WEIGHT_SAMPLES - WEIGHT_SAMPLES)
        for qubit in range(16)
    }
    if three_state:
        weights = _state_weights(random.Random(f"{seed}-weights"))
    return Memories(tone_envelopes, flux_envelopes, weights)


def _state_weights(rng):
    weights = {}
    for qubit in range(16):
        angle = rng.uniform(0, 2 * math.pi)
        magnitudes = [rng.randint(*STATE_WEIGHTS) for _ in range(WEIGHT_SAMPLES)]
        weights[qubit] = [(int(round(a * math.cos(angle))), int(round(a * math.sin(angle)))) for a in magnitudes]
        weights[qubit] += [(0, 0)] * (dsp.WEIGHT_SAMPLES - WEIGHT_SAMPLES)
    return weights


def _three_state(cal, memories, rng):
    """Three-state mode, readout points and lines on a random set of tones; returns {qubit: points}.

    The lines come from the points as the window accumulates them, through
    the tone's mean weight, or now and then at random.
    """
    points = {}
    for qubit in range(16):
        if rng.random() >= THREE_STATE_SHARE:
            continue
        turn = rng.uniform(0, 2 * math.pi)
        centre = STATE_OFFSET * STATE_RADIUS * complex(math.cos(rng.uniform(0, 2 * math.pi)),
                                                       math.sin(rng.uniform(0, 2 * math.pi)))
        points[qubit] = tuple(centre + STATE_RADIUS * complex(math.cos(turn + 2 * math.pi * k / 3),
                                                              math.sin(turn + 2 * math.pi * k / 3))
                              for k in range(3))
        weights = memories.weights[qubit][:WEIGHT_SAMPLES]
        mean = complex(sum(i for i, _ in weights), sum(q for _, q in weights)) / len(weights)
        centroids = [point * mean * STATE_WINDOW / 2.0**9 for point in points[qubit]]
        first, second = lines_from_centroids(centroids)
        if rng.random() < RANDOM_LINES:
            angle = rng.uniform(0, 2 * math.pi)
            second = (int(round(32767 * math.cos(angle))), int(round(32767 * math.sin(angle))),
                      rng.randint(-RANDOM_THRESHOLD, RANDOM_THRESHOLD))
        cal.disc_cos[qubit], cal.disc_sin[qubit], cal.disc_thr[qubit] = (first[0] & 0xFFFF, first[1] & 0xFFFF,
                                                                         first[2] & 0xFFFFFFFF)
        cal.disc2_cos[qubit], cal.disc2_sin[qubit], cal.disc2_thr[qubit] = (second[0] & 0xFFFF, second[1] & 0xFFFF,
                                                                            second[2] & 0xFFFFFFFF)
        cal.disc_mode[qubit] = 1
    return points


def _state_sets(table, rng):
    """A COND_SET on every entry that has pulses or phase updates."""
    for entry in table:
        if entry.xy_pulse_en or entry.xy_phase_en or entry.flux_en or entry.ro_en:
            entry.cond_set = rng.choice(COND_SETS)


def op_duration(entry):
    """Samples from an operation's time to the end of its last pulse or window."""
    spans = [0]
    if entry.xy_pulse_en:
        spans.append(entry.xy_len + entry.xy_flat)
    if entry.flux_en:
        spans.append(entry.flux_len + entry.flux_flat)
    if entry.ro_en:
        spans.append(entry.ro_len + entry.ro_flat)
    if entry.acq_en:
        spans.append(entry.acq_delay + entry.acq_len + 1)
    return max(spans)


# Program


class ProgramBuilder:
    """Writes a program block by block and keeps an estimate of the issue lead."""

    def __init__(self, rng, table, rebase=False, states=None):
        self.rng = rng
        # A three-state case's own generator, None otherwise
        self.states = states
        self.table = table
        self.rebase = rebase
        self.lines = []
        self.lead = 48
        self.windows = 0
        self.labels = 0
        self.masks = [None] * 8
        # Mask registers written before this program, still held or cleared since
        self.carried = [0] * 8
        self.repeat = 1
        self.blocks = []
        self.since_window = WINDOW_SPACING
        self.in_loop = False

    def emit(self, text, cost=1):
        self.lines.append(text)
        self.lead -= cost

    def label(self):
        self.labels += 1
        return f"L{self.labels}"

    def advance(self, samples):
        """QWAITR by ``samples`` through the wait register."""
        self.emit(f"ADDI r{WAIT}, r0, {samples}")
        self.emit(f"QWAITR r{WAIT}")
        self.lead += samples / 4
        self.since_window += samples

    def reach(self, lead):
        if self.lead < lead:
            self.advance(4 * int(math.ceil(lead - self.lead)) + self.rng.randint(0, 3))

    # Operations

    def random_mask(self, full=False):
        rng = self.rng
        if full:
            return 0xFFFF
        choice = rng.random()
        if choice < 0.4:
            return 1 << rng.randrange(16)
        if choice < 0.7:
            return rng.randrange(1, 1 << 16)
        bits = rng.sample(range(16), rng.randint(2, 5))
        return sum(1 << bit for bit in bits)

    def operand(self, mask):
        """An immediate mask or a mask register that holds it."""
        rng = self.rng
        if rng.random() < 0.3:
            held = [index for index, value in enumerate(self.masks) if value == mask]
            if held:
                return f"m{rng.choice(held)}"
        return f"0x{mask:04x}"

    def condition(self):
        rng = self.rng
        if rng.random() < 0.7:
            return ""
        word = "if" if rng.random() < 0.5 else "ifnot"
        target = "own" if rng.random() < 0.5 else f"q{rng.randrange(16)}"
        return f" {word} {target}"

    def bundle(self, ops, gap=None, conditional=True, operands=None):
        """A bundle of (opcode, mask) pairs after a wait that keeps the lead in range."""
        rng = self.rng
        steps = 0
        windows = False
        for opcode, mask in ops:
            entry = self.table[opcode]
            windows = windows or bool(entry.acq_en)
            groups = bin(mask).count("1") if entry.xy_phase_en or entry.xy_pulse_en else 1
            steps += (2 if entry.xy_phase_en and entry.xy_pulse_en else 1) * min(groups, 4)
            if entry.acq_en:
                self.windows += self.repeat * (int(mask & 0xFF != 0) + int(mask >> 8 != 0))
        cost = len(ops) + 1 + steps
        if gap is None:
            gap = rng.choice((8, 16, 24, 32, 48, 64, 96, 160)) + rng.randint(0, 3)
        wait = max(gap, 4 * int(math.ceil(LEAD_MIN + cost - self.lead)) + rng.randint(0, 3))
        if self.lead + wait / 4 - cost > LEAD_MAX:
            wait = max(0, 4 * int(LEAD_MAX - self.lead + cost) + rng.randint(0, 3))
        if self.in_loop:
            wait = max(wait, 4 * (cost + 8))
        if windows:
            wait = max(wait, WINDOW_SPACING - self.since_window)
        self.since_window = 0 if windows else self.since_window + wait
        self.emit(f"QBUNDLE {len(ops)}, wait {wait}", 0)
        for index, (opcode, mask) in enumerate(ops):
            cond = self.condition() if conditional else ""
            operand = operands[index] if operands else self.operand(mask)
            self.emit(f"  0x{opcode:02x} {operand}{cond}", 0)
        self.lead += wait / 4 - cost
        return wait

    def random_ops(self, count):
        rng = self.rng
        ops = []
        used = 0
        for _ in range(count):
            opcode = rng.choice(SINGLE_QUBIT_OPS * 3 + FLUX_OPS * 2 + (COMBINED_OP, ACQ_OP, DRIVE_OP) + MEAS_OPS)
            mask = self.random_mask()
            if self.table[opcode].acq_en and self.windows + 2 * self.repeat > MAX_WINDOWS:
                opcode = PHASE_OP
            if rng.random() < 0.9:
                mask &= ~used
                if not mask:
                    continue
            used |= mask
            ops.append((opcode, mask))
        return ops or [(PHASE_OP, 1 << rng.randrange(16))]

    # Blocks

    def block_alu(self):
        rng = self.rng
        for _ in range(rng.randint(1, 4)):
            rd, rs1, rs2 = (rng.choice(DATA_REGISTERS) for _ in range(3))
            kind = rng.random()
            if kind < 0.4:
                name = rng.choice(list(asm.ALU_FUNCT))
                self.emit(f"{name} r{rd}, r{rs1}, r{rs2}")
            elif kind < 0.7:
                name = rng.choice(("ADDI", "ANDI", "ORI", "XORI", "SLTI", "SLTIU"))
                self.emit(f"{name} r{rd}, r{rs1}, {rng.randint(-32768, 32767)}")
            elif kind < 0.85:
                name = rng.choice(("SLLI", "SRLI", "SRAI"))
                self.emit(f"{name} r{rd}, r{rs1}, {rng.randrange(32)}")
            elif kind < 0.95:
                self.emit(f"LUI r{rd}, 0x{rng.randrange(1 << 16):x}")
            else:
                self.emit(f"LGET r{rd}, lc{rng.randrange(4)}")

    def block_memory(self):
        rng = self.rng
        for _ in range(rng.randint(1, 3)):
            register = rng.choice(DATA_REGISTERS)
            if rng.random() < 0.5:
                self.emit(f"ADDI r{BASE}, r0, {4 * rng.randrange(512)}")
                offset = 4 * rng.randrange(512)
                base = f"r{BASE}"
            else:
                offset = 4 * rng.randrange(1024)
                base = "r0"
            name = rng.choice(("LW", "SW"))
            self.emit(f"{name} r{register}, {offset}({base})", 2)
            if name == "LW" and rng.random() < 0.5:
                self.emit(f"ADD r{rng.choice(DATA_REGISTERS)}, r{register}, r{register}")

    def block_mask(self):
        rng = self.rng
        index = rng.randrange(8)
        if rng.random() < 0.7:
            value = self.random_mask()
            self.emit(f"QMASK m{index}, 0x{value:04x}")
            self.masks[index] = value
        else:
            self.emit(f"QMASKR m{index}, r{rng.choice(DATA_REGISTERS)}")
            self.masks[index] = None

    def block_bundle(self):
        self.bundle(self.random_ops(self.rng.randint(1, 4)))

    def block_layer(self):
        """One single-qubit layer over all 16 qubits, split into up to four masks."""
        rng = self.rng
        kind = rng.random()
        if kind < 0.2:
            self.bundle([(rng.choice(FLUX_OPS), 0xFFFF)], conditional=False)
            return
        if kind < 0.3 and self.windows + 2 * self.repeat <= MAX_WINDOWS:
            self.bundle([(rng.choice(MEAS_OPS), 0xFFFF)], gap=rng.randint(8, 40), conditional=False)
            return
        cuts = sorted(rng.sample(range(1, 16), rng.randint(0, 3)))
        bounds = [0] + cuts + [16]
        qubits = list(range(16))
        rng.shuffle(qubits)
        ops = []
        for low, high in zip(bounds, bounds[1:]):
            mask = sum(1 << qubit for qubit in qubits[low:high])
            ops.append((rng.choice(XY_OPS + (PHASE_OP, COMBINED_OP)), mask))
        self.bundle(ops)

    def block_loop(self):
        rng = self.rng
        counter = rng.randrange(4)
        count = rng.randint(1, 3)
        top = self.label()
        self.emit(f"LSET lc{counter}, {count}")
        self.repeat = count
        self.in_loop = True
        self.since_window = min(self.since_window, 0)
        start = self.lead
        self.lines.append(f"{top}:")
        for _ in range(rng.randint(1, 2)):
            if rng.random() < 0.3:
                self.block_alu()
            self.bundle(self.random_ops(rng.randint(1, 2)))
        self.emit(f"LOOP lc{counter}, {top}", 3)
        self.lead = start + (self.lead - start) * count
        self.repeat = 1
        self.in_loop = False

    def measure(self, qubit):
        opcode = self.rng.choice(MEAS_OPS + (ACQ_OP,))
        entry = self.table[opcode]
        self.bundle([(opcode, 1 << qubit)], conditional=False)
        return entry

    def block_feedback(self):
        """Measure, fetch, and branch on the bit into an optional correction."""
        rng = self.rng
        if self.windows + self.repeat > MAX_WINDOWS:
            return
        qubit = rng.randrange(16)
        entry = self.measure(qubit)
        self.emit(f"FMR r{FETCHED}, q{qubit}", 0)
        self.lead = -((entry.acq_delay + entry.acq_len + 4) // 4 + RESULT_LATENCY + FMR_LATENCY)
        if self.rebase:
            self.emit("QSHOT")
            self.lead = 48 - FMR_LATENCY
        elif rng.random() < 0.2:
            self.bundle([(rng.choice(XY_OPS), 1 << rng.randrange(16))], gap=rng.randint(0, 8), conditional=False)
        self.reach(LEAD_MIN + 8)
        skip = self.label()
        # a three-state case branches on state 1, on state 2 or on either
        bits = 1 if self.states is None else self.states.choice((1, 8, 9))
        self.emit(f"ANDI r{SCRATCH}, r{FETCHED}, {bits}")
        self.emit(f"{rng.choice(('BEQ', 'BNE'))} r{SCRATCH}, r0, {skip}", 3)
        spacing = self.since_window
        self.bundle([(rng.choice(XY_OPS), 1 << qubit)], gap=rng.randint(0, 12), conditional=False)
        self.since_window = spacing
        self.lines.append(f"{skip}:")
        self.emit(f"SW r{FETCHED}, {4 * rng.randrange(1024)}(r0)", 2)

    def block_conditional(self):
        """A measurement followed by events conditioned on its qubit, resolved or not."""
        rng = self.rng
        if self.windows + self.repeat > MAX_WINDOWS:
            return
        qubit = rng.randrange(16)
        entry = self.measure(qubit)
        end = entry.acq_delay + entry.acq_len + 1
        gap = max(0, end + 4 * 20 + rng.randint(-48, 48))
        word = "if" if rng.random() < 0.5 else "ifnot"
        target = "own" if rng.random() < 0.5 else f"q{qubit}"
        opcode = rng.choice(XY_OPS + FLUX_OPS)
        mask = 1 << qubit if target == "own" else self.random_mask()
        wait = max(gap, 4 * int(math.ceil(LEAD_MIN + 3 - self.lead)))
        self.emit(f"QBUNDLE 1, wait {wait}", 0)
        self.emit(f"  0x{opcode:02x} 0x{mask:04x} {word} {target}", 0)
        self.lead += wait / 4 - 4
        self.since_window += wait

    def block_carried(self):
        """An operation through a mask register that the previous run left, or that a core reset cleared."""
        rng = self.rng
        written = [index for index, value in enumerate(self.carried) if value]
        index = rng.choice(written) if written else rng.randrange(8)
        self.carried[index] = 0
        opcode = rng.choice(XY_OPS + FLUX_OPS + (PHASE_OP,))
        self.bundle([(opcode, self.masks[index] or 0)], operands=[f"m{index}"])

    def block_shot(self):
        self.reach(SHOT_LEAD + self.rng.randint(0, 8))
        self.emit("QSHOT")

    def block_branch(self):
        """A data-dependent branch over one bundle."""
        rng = self.rng
        skip = self.label()
        name = rng.choice(("BEQ", "BNE", "BLT", "BGE", "BLTU", "BGEU"))
        self.emit(f"{name} r{rng.choice(DATA_REGISTERS)}, r{rng.choice(DATA_REGISTERS)}, {skip}", 3)
        before = self.lead
        spacing = self.since_window
        self.bundle(self.random_ops(rng.randint(1, 2)), gap=rng.randint(0, 16))
        self.lines.append(f"{skip}:")
        self.lead = min(before - 3, self.lead)
        self.since_window = min(spacing, self.since_window)

    def block_hold(self, cycles):
        """Fetch a measurement placed ``cycles`` past the cursor, which keeps the core running."""
        qubit = self.rng.randrange(16)
        self.advance(4 * cycles)
        self.bundle([(ACQ_OP, 1 << qubit)], conditional=False)
        self.emit(f"FMR r{FETCHED}, q{qubit}", 0)
        self.lead = -FMR_LATENCY

    def finish(self):
        rng = self.rng
        self.reach(LEAD_MIN)
        end = rng.random()
        if end < 0.08:
            self.emit(f".WORD 0x{ILLEGAL_WORD:08x}")
        elif end < 0.16:
            self.emit(f"SW r1, {rng.choice((2, 4094, 4096, -4))}(r0)")
        else:
            self.emit("HALT")


BLOCKS = (
    ("alu", 4),
    ("memory", 3),
    ("mask", 2),
    ("bundle", 8),
    ("layer", 3),
    ("loop", 2),
    ("feedback", 2),
    ("conditional", 2),
    ("shot", 2),
    ("branch", 2),
)


def random_program(rng, builder, blocks, weights=BLOCKS, hold=0):
    if any(builder.carried):
        builder.blocks.append("carried")
        builder.block_carried()
    for register in DATA_REGISTERS[:8]:
        builder.emit(f"LUI r{register}, 0x{rng.randrange(1 << 16):x}")
        builder.emit(f"ORI r{register}, r{register}, 0x{rng.randrange(1 << 16):x}")
    names = [name for name, _ in weights]
    chances = [weight for _, weight in weights]
    for _ in range(blocks):
        name = rng.choices(names, chances)[0]
        builder.blocks.append(name)
        getattr(builder, f"block_{name}")()
    if hold:
        builder.block_hold(hold)
    builder.finish()


def generate(seed, memories, scratchpad, blocks=None, weights=BLOCKS, rebase=False, hold=0, previous=None,
             three_state=False):
    """One random case over ``memories``, starting from ``scratchpad`` (1,024 words).

    With ``hold`` the program ends by fetching a measurement that lies at
    least ``hold`` cycles after RUN, so the core is still running until then.
    With ``previous`` (a case, the mask registers the block holds at RUN and
    those it held before any core reset) the case runs after that case without
    rst_n, with its opcode table and calibration, and starts with an operation
    through a mask register the earlier program wrote. With ``three_state``
    the case also draws, each from a generator of its own, three-state tones
    with their readout points on the feedlines and COND_SET of every opcode;
    a following case keeps those of the case before it.
    """
    rng = random.Random(seed)
    states = random.Random(f"{seed}-states") if three_state else None
    if previous is None:
        builder = ProgramBuilder(rng, _opcode_table(rng), rebase=rebase, states=states)
        calibration = _calibration(rng)
        # a stream of its own, so the filters leave the rest of the case as it was
        _filters(calibration, random.Random(f"{seed}-filters"))
        if three_state:
            points = _three_state(calibration, memories, states)
            _state_sets(builder.table, states)
    else:
        before, held, carried = previous
        builder = ProgramBuilder(rng, before.setup.opcode_table, rebase=rebase, states=states)
        builder.masks = list(held)
        builder.carried = list(carried)
        calibration = before.setup.calibration
    random_program(rng, builder, blocks or rng.randint(14, 22), weights, hold)
    source = "\n".join(builder.lines) + "\n"
    setup = Setup(
        program=asm.assemble(source),
        opcode_table=builder.table,
        calibration=calibration,
        tone_envelopes=memories.tone_envelopes,
        flux_envelopes=memories.flux_envelopes,
        weights=memories.weights,
        scratchpad=dict(enumerate(scratchpad)),
        version=setup_version(calibration),
    )
    epoch = rng.randrange(1 << 40) & ~3
    adc = PatternAdc(seed)
    if three_state:
        # a following case runs on the SYNC of the first case of its chain
        if previous is None:
            sync_time = epoch
        else:
            points, sync_time = previous[0].adc.points, previous[0].adc.sync_time
        freq = {qubit: calibration.tone_freq[16 + qubit] for qubit in points}
        adc = StatePatternAdc(seed, freq, points, sync_time)
    return Case(seed, setup, source, adc, epoch, builder.windows, builder.blocks, rebase)


def settled(case, tight_margin, offsets=(64, 101, 157), state=None):
    """True when the model places every event of the case exactly, from a few RUN cycles.

    The real RUN cycle is not known in advance and moves the results, so the
    case is tried from several. Rebase uncertainty is left to the caller.
    ``state`` is a model whose registers, masks and counts the run starts from.
    """
    for offset in offsets:
        model = TopModel(case.setup, adc=case.adc.samples, sync_cycle=case.epoch >> 2, tight_margin=tight_margin)
        if state is not None:
            model.take_state(state)
        try:
            expected = model.run(case.epoch + 4 * offset, max_cycles=100_000)
        except RuntimeError:
            return False
        if expected.tight or [item for item in expected.uncertain if item[0] != "rebase"]:
            return False
        if not case.rebase and expected.uncertain:
            return False
    return True


def settled_case(seed, memories, scratchpad, tight_margin, attempts=50, state=None, **options):
    """The first of a seed's candidate programs that the model places exactly."""
    for attempt in range(attempts):
        case = generate(seed * 1000 + attempt, memories, scratchpad, **options)
        if settled(case, tight_margin, state=state):
            case.seed = seed
            return case, attempt
    raise RuntimeError(f"no settled program for seed {seed} in {attempts} attempts")
