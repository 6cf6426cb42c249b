"""Three-state readout tones against the fixed-point model: states, ties, extreme lines and muted windows."""

from collections import Counter

import cocotb

from rqc_model import dsp
from test_readout import LINES, QUBITS, TONES, ReadoutBench, field, pack, window_schedule

WATCHDOG_US = 1500
UNIT = 1 << dsp.DISC_SHIFT


def random_line(rng, scale):
    """Random line registers, signed, with thresholds near the line values a window reaches."""
    rot_cos, rot_sin = (int(x) for x in rng.integers(-32768, 32768, 2))
    return rot_cos, rot_sin, int(rng.integers(-scale, scale + 1))


class ThreeStateBench(ReadoutBench):
    """The readout bench with each tone's mode and second line, and res_leaked checked against the model."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.three_state = [False] * QUBITS
        self.line2 = [(0, 0, 0)] * QUBITS
        self.states = Counter()

    async def start(self, weights, rot_cos, rot_sin, threshold, freq, acc0, weight_words=256,
                    three_state=None, line2=None):
        if three_state is not None:
            self.three_state = [bool(m) for m in three_state]
        if line2 is not None:
            self.line2 = [tuple(line) for line in line2]
        self.drive_second_lines()
        await super().start(weights, rot_cos, rot_sin, threshold, freq, acc0, weight_words)
        self.model_second_lines()

    def drive_second_lines(self):
        dut = self.dut
        dut.disc_mode.value = sum(int(m) << q for q, m in enumerate(self.three_state))
        dut.disc2_cos.value = pack([line[0] for line in self.line2], 16)
        dut.disc2_sin.value = pack([line[1] for line in self.line2], 16)
        dut.disc2_thr.value = pack([line[2] for line in self.line2], 32)

    def model_second_lines(self):
        for line, model in enumerate(self.lines):
            tones = range(TONES * line, TONES * (line + 1))
            model.three_state = [self.three_state[q] for q in tones]
            model.rot2_cos = [self.line2[q][0] for q in tones]
            model.rot2_sin = [self.line2[q][1] for q in tones]
            model.threshold2 = [self.line2[q][2] for q in tones]

    def set_lines(self, line1, line2, three_state):
        """New calibration for every tone, to be called only while no window is in flight."""
        dut = self.dut
        dut.disc_cos.value = pack([line[0] for line in line1], 16)
        dut.disc_sin.value = pack([line[1] for line in line1], 16)
        dut.disc_thr.value = pack([line[2] for line in line1], 32)
        for line, model in enumerate(self.lines):
            tones = range(TONES * line, TONES * (line + 1))
            model.rot_cos = [line1[q][0] for q in tones]
            model.rot_sin = [line1[q][1] for q in tones]
            model.threshold = [line1[q][2] for q in tones]
        self.three_state = [bool(m) for m in three_state]
        self.line2 = [tuple(line) for line in line2]
        self.drive_second_lines()
        self.model_second_lines()

    def snapshot(self):
        values = super().snapshot()
        if values["res_valid"]:
            values["res_leaked"] = int(self.dut.res_leaked.value)
        return values

    def check_cycle(self, seen_values, expected):
        super().check_cycle(seen_values, expected)
        valid = seen_values["res_valid"]
        if valid:
            both = valid & seen_values["res_leaked"] & seen_values["res_bit"]
            if both:
                self.fail(f"cycle {self.cycle} res_bit and res_leaked both set on tones {both:#06x}")
        if not expected or not valid:
            return
        for q, result in expected.items():
            leaked = field(seen_values["res_leaked"], 1, q)
            if leaked != result.leaked:
                self.fail(f"cycle {self.cycle} tone {q} (three-state {self.three_state[q]}) res_leaked "
                          f"{leaked}, the model says state {result.state}")
            self.states[(self.three_state[q], bool(result.late or result.gap), result.state)] += 1


def three_state_setup(rng, scale=1 << 19):
    """Random weights, lines and frequencies, with thresholds in reach of the line values."""
    weights = [[(int(i), int(q)) for i, q in rng.integers(-32768, 32768, size=(1024, 2))]
               for _ in range(QUBITS)]
    line1 = [random_line(rng, scale) for _ in range(QUBITS)]
    line2 = [random_line(rng, scale) for _ in range(QUBITS)]
    freq = [int(x) for x in rng.integers(0, 1 << 32, QUBITS)]
    acc0 = [int(x) for x in rng.integers(0, 1 << 32, QUBITS)]
    # Four tones of each mode on each feedline
    modes = []
    for _ in range(LINES):
        line_modes = [t % 2 == 0 for t in range(TONES)]
        rng.shuffle(line_modes)
        modes += line_modes
    return weights, line1, line2, freq, acc0, modes


async def start_bench(bench, weights, line1, line2, freq, acc0, modes, weight_words=256):
    await bench.start(weights, [line[0] for line in line1], [line[1] for line in line1],
                      [line[2] for line in line1], freq, acc0, weight_words, modes, line2)


def require_states(bench, what):
    """The stimulus must have reached every state on three-state tones and both on two-state ones."""
    running = Counter()
    for (mode, muted, state), count in bench.states.items():
        if not muted:
            running[(mode, state)] += count
    for want in ((True, 0), (True, 1), (True, 2), (False, 0), (False, 1)):
        if running[want] == 0:
            bench.fail(f"{what}: no running window of a {'three' if want[0] else 'two'}-state tone in state "
                       f"{want[1]}, the stimulus missed it")
    bench.dut._log.info("%s: running windows by (three-state, state): %s", what, dict(sorted(running.items())))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def three_state_random_windows(dut):
    """Random windows on tones of both modes, every state, I, Q and result cycle bit-exact to the model.

    Every feedline mixes two-state and three-state tones. The second lines
    of the two-state tones get new random values every 40 cycles while
    their windows run, which must change nothing, and late and gap windows
    report state 0.
    """
    bench = ThreeStateBench(dut, 51)
    weights, line1, line2, freq, acc0, modes = three_state_setup(bench.rng)
    await start_bench(bench, weights, line1, line2, freq, acc0, modes)
    schedule = window_schedule(bench, 3000, rate=0.03, late_rate=0.05, gap_rate=0.05, marker_rate=0.005)
    for offset in range(3000 + 1100):
        if offset % 40 == 0:
            line2 = [random_line(bench.rng, 1 << 19) if not modes[q] else line2[q] for q in range(QUBITS)]
            bench.line2 = line2
            bench.drive_second_lines()
            bench.model_second_lines()
        windows, markers = schedule.get(offset, ({}, ()))
        await bench.step(windows, markers)
    if len(bench.results) != bench.windows_presented:
        bench.fail(f"{bench.windows_presented} windows presented but {len(bench.results)} results expected")
    muted_leaked = sum(c for (mode, muted, state), c in bench.states.items() if muted and state)
    if muted_leaked:
        bench.fail(f"the model gave {muted_leaked} muted windows a state other than 0")
    if not any(muted and mode for (mode, muted, _) in bench.states):
        bench.fail("no muted window on a three-state tone")
    require_states(bench, "random windows")
    bench.finish("three-state random windows")


# Tie lines

# With weight 512 at zero frequency a window sums its ADC samples exactly
SUM_WEIGHTS = [(512, 0)] * 1024


def tie_cases():
    """(name, E1, E2, carry, high, three-state) targets of the tie test.

    carry asks for the two lines' dropped low bits to add up past one unit,
    where a shift of the summed products would differ from E1 + E2 by one.
    high names the line (1 or 2) whose dropped bits must be at least half a
    unit, where rounding instead of the floor would change its value.
    """
    cases = []
    for carry in (True, False):
        for e in (1, 2, 77, 1 << 20):
            cases.append(("E1 + E2 = 0, E2 > 0", -e, e, carry, None, True))
            cases.append(("E1 + E2 = 1, E2 > 0", 1 - e, e, carry, None, True))
            cases.append(("E1 + E2 = -1, E2 > 0", -1 - e, e, carry, None, True))
        for e in (1, 5, 1 << 18):
            cases.append(("E2 = 0, E1 > 0", e, 0, carry, 2, True))
            cases.append(("E2 = 1, E1 > 0", e, 1, carry, None, True))
            cases.append(("E1 = 0, E2 < 0", 0, -e, carry, 1, True))
            cases.append(("E1 = 1, E2 < 0", 1, -e, carry, None, True))
        cases.append(("E1 = 0, E2 = 0", 0, 0, carry, 2, True))
        cases.append(("E1 = 0, E2 = 0", 0, 0, carry, 1, True))
        cases.append(("E1 = 1, E2 = 0", 1, 0, carry, 2, True))
        cases.append(("E1 = 0, E2 = 1", 0, 1, carry, 1, True))
        cases.append(("E1 = -1, E2 = 1", -1, 1, carry, None, True))
        cases.append(("two-state E1 = 0, E2 > 0", 0, 9, carry, 1, False))
        cases.append(("two-state E1 = 1, E2 < 0", 1, -9, carry, None, False))
    return cases


def tie_line_pair(rng, acc_i, acc_q, case, attempts=20000):
    """Lines for a shared (I, Q) that give the case's E1 and E2 with the low bits it asks for."""
    name, e1, e2, carry, high, _ = case
    for _ in range(attempts):
        limit = int(rng.choice([2, 40, 1 << 12, 1 << 15]))
        weights = [int(x) for x in rng.integers(-limit, limit, 4)]
        if rng.random() < 0.2:
            weights = [int(rng.choice([-32768, 32767])) if rng.random() < 0.5 else w for w in weights]
        c1, s1, c2, s2 = weights
        p1 = acc_i * c1 - acc_q * s1
        p2 = acc_i * c2 - acc_q * s2
        low1 = p1 % UNIT
        low2 = p2 % UNIT
        if (low1 + low2 >= UNIT) != carry:
            continue
        if (high == 1 and low1 < UNIT // 2) or (high == 2 and low2 < UNIT // 2):
            continue
        t1 = (p1 >> dsp.DISC_SHIFT) - e1
        t2 = (p2 >> dsp.DISC_SHIFT) - e2
        if not (dsp.fits(t1, 32) and dsp.fits(t2, 32)):
            continue
        return (c1, s1, t1), (c2, s2, t2)
    raise AssertionError(f"no lines found for {name} at ({acc_i}, {acc_q})")


def window_adc(total_i, total_q, samples):
    """ADC samples whose sums are (total_i, total_q), spread evenly over the window."""
    out = []
    for total in (total_i, total_q):
        base, extra = divmod(total, samples)
        out.append([base + (1 if n < extra else 0) for n in range(samples)])
    return list(zip(*out))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tie_lines(dut):
    """Boundary and tie cases of the classifier with low bits that carry, the specification's example first.

    The tones run at zero frequency with weight (512, 0), so a window's
    accumulators are the sums of its ADC I and Q samples exactly. Each
    round gives each feedline one (I, Q), and each tone lines whose E1 and
    E2 hit one case exactly, with the low bits the case asks for. The lines
    change between rounds, while no window is in flight.
    """
    bench = ThreeStateBench(dut, 52)
    rng = bench.rng
    weights = [SUM_WEIGHTS] * QUBITS
    await start_bench(bench, weights, [(0, 0, 0)] * QUBITS, [(0, 0, 0)] * QUBITS, [0] * QUBITS, [0] * QUBITS,
                      [True] * QUBITS)
    cases = tie_cases()
    order = [int(n) for n in rng.permutation(len(cases))]
    window_cycles = 32
    samples = 4 * window_cycles
    rounds = -(-len(cases) // QUBITS)
    checked = Counter()
    for round_index in range(rounds):
        shared = []
        for line in range(LINES):
            if round_index == 0 and line == 0:
                acc_i, acc_q = -1, 32769
            else:
                acc_i = int(rng.integers(-samples * 2000, samples * 2000))
                acc_q = int(rng.integers(-samples * 2000, samples * 2000))
            shared.append((acc_i, acc_q))
        line1 = []
        line2 = []
        modes = []
        targets = []
        for q in range(QUBITS):
            case = cases[order[(round_index * QUBITS + q) % len(cases)]]
            if round_index == 0 and q == 0:
                # The specification's example: E1 = -1 and E2 = 1 tie at E3 = 0
                pair = ((1, 0, 0), (0, -1, 0))
                case = ("specification example", -1, 1, True, None, True)
            else:
                pair = tie_line_pair(rng, *shared[q // TONES], case)
            line1.append(pair[0])
            line2.append(pair[1])
            modes.append(case[5])
            targets.append(case)
        bench.set_lines(line1, line2, modes)
        adc_rows = [window_adc(*shared[line], samples) for line in range(LINES)]
        before = len(bench.results)
        windows = {q: dsp.WindowEvent(0, samples - 1, 0, first=q % TONES == 0, mask=0xFF) for q in range(QUBITS)}
        for offset in range(dsp.LANE_LEAD + window_cycles + dsp.RESULT_DELAY + 6):
            adc = [[(0, 0)] * 4 for _ in range(LINES)]
            n = offset - dsp.LANE_LEAD
            if 0 <= n < window_cycles:
                adc = [[adc_rows[line][4 * n + k] for k in range(4)] for line in range(LINES)]
            await bench.step(windows if offset == 0 else None, (), adc)
        # The stimulus must hit each case as it says
        for _, q, result, _ in bench.results[before:]:
            name, e1, e2, carry, _, _ = targets[q]
            if (result.acc_i, result.acc_q) != shared[q // TONES]:
                bench.fail(f"round {round_index} tone {q}: the model's accumulators {result.acc_i, result.acc_q} "
                           f"are not the designed {shared[q // TONES]}")
                continue
            _, m1, m2, m3 = dsp.classify(result.acc_i, result.acc_q, line1[q], line2[q], True)
            if (m1, m2) != (e1, e2):
                bench.fail(f"{name}: E1, E2 = {m1}, {m2}, designed {e1}, {e2}")
            products = [result.acc_i * c - result.acc_q * s for c, s, _ in (line1[q], line2[q])]
            summed = ((products[0] + products[1]) >> dsp.DISC_SHIFT) - line1[q][2] - line2[q][2]
            if (summed != m3) != carry:
                bench.fail(f"{name}: the low bits {'do not ' if carry else ''}carry as designed")
            checked[(name, carry, result.state)] += 1
    dut._log.info("tie cases checked (case, carry, state): %s", dict(sorted(checked.items())))
    if sum(checked.values()) != rounds * QUBITS:
        bench.fail(f"{sum(checked.values())} tie cases reported, {rounds * QUBITS} presented")
    bench.finish("tie lines")


def constant_accumulators(weight, adc, pos, samples):
    """Accumulators of a zero-frequency tone with a constant weight and a constant ADC sample.

    The window takes 4 - pos samples in its first cycle and pos in the cycle
    after its last full one, and each cycle's sum is shifted on its own.
    """
    sin, cos = dsp.sincos(0)
    k_i, k_q = dsp.kernel(weight[0], weight[1], sin, cos)
    x_i, x_q = adc
    counts = [4 - pos] + [4] * ((samples - (4 - pos)) // 4) + ([pos] if pos else [])
    assert sum(counts) == samples
    return (sum((n * (x_i * k_i - x_q * k_q)) >> 9 for n in counts),
            sum((n * (x_i * k_q + x_q * k_i)) >> 9 for n in counts))


def aligned_line(rng, acc_i, acc_q):
    """A full-scale line along (I, Q) with the threshold at the limit of the other sign, or its opposite."""
    rot_cos = 32767 if acc_i >= 0 else -32768
    rot_sin = -32768 if acc_q >= 0 else 32767
    if rng.random() < 0.5:
        return rot_cos, rot_sin, -(1 << 31)
    return -1 - rot_cos, -1 - rot_sin, (1 << 31) - 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def extreme_lines_long_windows(dut):
    """4,096-sample windows near full-scale accumulators, with full-scale weights and thresholds at their limits.

    The tones run at zero frequency, each with a full-scale weight of its
    own, so a constant full-scale ADC sample puts every tone's accumulators
    near 2^30 in a direction of its own. Each round takes other ADC signs.
    Most tones get lines along their accumulators with the threshold at the
    limit of the other sign, so E1 passes the 32-bit range and E3 the 33-bit
    range, and the rest get random extreme registers.
    """
    bench = ThreeStateBench(dut, 53)
    rng = bench.rng
    corners = [(32767, 32767), (-32768, 32767), (32767, 0), (0, -32768), (-32768, -32768), (23170, -23170),
               (32767, -32768), (-32768, 0)]
    weights = [[corners[q % len(corners)]] * 1024 for q in range(QUBITS)]
    extremes = [-32768, -32767, 32767, 0, 1, -1]
    limits = [-(1 << 31), (1 << 31) - 1, 0, -1, 1]
    modes = [q % 4 != 3 for q in range(QUBITS)]
    await start_bench(bench, weights, [(0, 0, 0)] * QUBITS, [(0, 0, 0)] * QUBITS, [0] * QUBITS, [0] * QUBITS, modes)
    largest = Counter()
    window_cycles = 1024
    for _ in range(4):
        adc_sample = [(int(rng.choice([2047, -2047])), int(rng.choice([2047, -2047]))) for _ in range(LINES)]
        line1 = []
        line2 = []
        for q in range(QUBITS):
            acc_i, acc_q = constant_accumulators(corners[q % len(corners)], adc_sample[q // TONES], q % 4, 4096)
            if rng.random() < 0.75:
                line1.append(aligned_line(rng, acc_i, acc_q))
                line2.append(aligned_line(rng, acc_i, acc_q))
            else:
                line1.append((int(rng.choice(extremes)), int(rng.choice(extremes)), int(rng.choice(limits))))
                line2.append((int(rng.choice(extremes)), int(rng.choice(extremes)), int(rng.choice(limits))))
        bench.set_lines(line1, line2, modes)
        before = len(bench.results)
        windows = {q: dsp.WindowEvent(q % 4, 4095, 0, first=True, mask=1 << (q % TONES)) for q in range(QUBITS)}
        for offset in range(dsp.LANE_LEAD + window_cycles + dsp.RESULT_DELAY + 6):
            adc = [[adc_sample[line]] * 4 for line in range(LINES)]
            await bench.step(windows if offset == 0 else None, (), adc)
        for _, q, result, _ in bench.results[before:]:
            want = constant_accumulators(corners[q % len(corners)], adc_sample[q // TONES], q % 4, 4096)
            if (result.acc_i, result.acc_q) != want:
                bench.fail(f"tone {q}: the model's accumulators {result.acc_i, result.acc_q}, the stimulus "
                           f"was designed for {want}")
            _, e1, e2, e3 = dsp.classify(result.acc_i, result.acc_q, line1[q], line2[q], True)
            largest["acc"] = max(largest["acc"], abs(result.acc_i), abs(result.acc_q))
            largest["E"] = max(largest["E"], abs(e1), abs(e2))
            largest["E3"] = max(largest["E3"], abs(e3))
    dut._log.info("largest accumulator %d, line value %d, E3 %d", largest["acc"], largest["E"], largest["E3"])
    # Past the 32-bit range for a line value and the 33-bit range for E3
    if largest["acc"] < 1_000_000_000 or largest["E"] < 3_000_000_000 or largest["E3"] < 6_000_000_000:
        bench.fail(f"the stimulus reached only {dict(largest)}")
    require_states(bench, "extreme lines")
    bench.finish("extreme lines and long windows")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def muted_three_state_windows(dut):
    """Late and gap windows on three-state tones report state 0, whatever their lines make of (0, 0).

    Half the tones have lines that put (0, 0) in state 2 and half in state 1.
    Each tone runs a late window, a running window and a window muted by the
    gap behind it.
    """
    bench = ThreeStateBench(dut, 54)
    weights, _, _, freq, acc0, _ = three_state_setup(bench.rng)
    line1 = [(int(bench.rng.integers(-32768, 32768)), int(bench.rng.integers(-32768, 32768)), -5)
             for _ in range(QUBITS)]
    line2 = [(int(bench.rng.integers(-32768, 32768)), int(bench.rng.integers(-32768, 32768)), -3 if q % 2 else 3)
             for q in range(QUBITS)]
    for q in range(QUBITS):
        want = 2 if q % 2 else 1
        if dsp.classify(0, 0, line1[q], line2[q], True)[0] != want:
            bench.fail(f"tone {q}: lines give (0, 0) state {dsp.classify(0, 0, line1[q], line2[q], True)[0]}")
    await start_bench(bench, weights, line1, line2, freq, acc0, [True] * QUBITS)
    schedule = {}
    for q in range(QUBITS):
        pos = q % 4
        offset = 3 * q
        schedule.setdefault(offset, ({}, ()))[0][q] = bench.random_window(pos, length=64 + q, late=True)
        running = offset + 40
        schedule.setdefault(running, ({}, ()))[0][q] = bench.random_window(pos, length=200)
        schedule.setdefault(running + 10 + q % 3, ({}, ()))[0][q] = bench.random_window((pos + 1) % 4, length=48,
                                                                                     gap=True)
    await bench.run(schedule, 3 * QUBITS + 40 + 80 + 40)
    muted = sum(c for (_, is_muted, _), c in bench.states.items() if is_muted)
    if muted != 2 * QUBITS:
        bench.fail(f"{muted} muted results checked, the stimulus has {2 * QUBITS}")
    bench.finish("muted three-state windows")
