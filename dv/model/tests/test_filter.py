"""Self-checks of the flux predistortion filter model."""

import math

import numpy as np
import pytest

from rqc_model import filter as flt
from rqc_model.dsp import signed

PMAX = (1 << 24) - (1 << 9)
LONGEST = 0xFFFE00


def pole_for(tau_samples):
    return min(int(round(2**24 * math.exp(-1.0 / tau_samples))), PMAX)


def clamp16(value):
    return max(-32768, min(32767, value))


# Second reading of the block arithmetic, over a flat sample stream

def transcribe(taps, a_sets, b_sets, on, stream, before):
    """Per-sample transcription of the block arithmetic, with no state object."""
    def x(n):
        return before if n < 0 else stream[n]

    def d(n):
        return x(n) - x(n - 1)

    cycles = len(stream) // 4
    states = []
    for k in range(len(a_sets)):
        chain = {-2: 0, -1: 0}
        if on[k]:
            A = [None] + list(a_sets[k])
            for c in range(cycles):
                total = A[8] * chain[c - 2]
                if chain[c - 2] < 0:
                    total += 2**32 - 1
                total += 2**16 * sum(A[8 - i] * d(4 * (c - 1) + i) + A[4 - i] * d(4 * c + i)
                                     for i in range(4))
                value = total // 2**32
                eight = [d(4 * (c - 1) + i) for i in range(4)] + [d(4 * c + i) for i in range(4)]
                if all(v == 0 for v in eight) and -2**14 < value < 2**14:
                    value = 0
                chain[c] = value
        else:
            chain.update({c: 0 for c in range(cycles)})
        states.append(chain)

    out = []
    for n in range(len(stream)):
        c, p = divmod(n, 4)
        total = sum(signed(taps[j], 16) * x(n - j) for j in range(8))
        for k in range(len(a_sets)):
            if not on[k]:
                continue
            B = [None] + list(b_sets[k])
            state = states[k][c - 1] // 2**10
            direct = sum(B[p + 1 - i] * d(4 * c + i) for i in range(p + 1))
            total += (B[p + 1] * state + 2**6 * direct + 2**15) // 2**16
        out.append(clamp16((total + 2**13) // 2**14))
    return out


def random_sections(rng, count=4, longest=False):
    sections = []
    for _ in range(count):
        kind = rng.integers(0, 4)
        if kind == 0:
            pole = int(rng.integers(0, 1 << 24))
        elif kind == 1:
            pole = int(rng.integers(PMAX - 4096, 1 << 24))
        else:
            pole = pole_for(float(np.exp(rng.uniform(0, math.log(2**15)))))
        if longest:
            pole = LONGEST
        gain = int(rng.integers(-32768, 32768))
        if rng.random() < 0.15:
            gain = 0
        sections.append((pole, gain & 0xFFFF))
    return sections


def random_taps(rng, wide=False):
    if wide:
        return [int(v) & 0xFFFF for v in rng.integers(-32768, 32768, 8)]
    taps = [int(v) for v in rng.integers(-1500, 1500, 8)]
    taps[0] = 16384 - sum(taps[1:]) + int(rng.integers(-500, 500))
    return [v & 0xFFFF for v in taps]


def pulse_stream(rng, cycles, amplitude=32767, base=0):
    """Flat levels with steps at any sample and runs of any length."""
    out = []
    level = base
    while len(out) < 4 * cycles:
        out += [level] * int(rng.integers(1, 60))
        if rng.random() < 0.5:
            level = base
        else:
            level = int(rng.integers(-amplitude, amplitude + 1))
    return out[:4 * cycles]


# Derived coefficients

def test_derive_matches_float():
    rng = np.random.default_rng(11)
    poles = [0, 1, 0x800000, PMAX, LONGEST, 0xFFFFFF, 0xF7ADFF] + [int(p) for p in rng.integers(0, 1 << 24, 400)]
    gains = [0, 1, -1, 32767, -32768] + [int(g) for g in rng.integers(-32768, 32768, 400)]
    for index, pole in enumerate(poles):
        gain = gains[index % len(gains)]
        a, b = flt.derive(pole, gain & 0xFFFF)
        r = min(pole, PMAX) / 2**24
        g = gain / 2**15
        assert a[0] == min(pole, PMAX) << 8
        for m in range(1, 9):
            assert 0 <= a[m - 1] < 2**32
            assert abs(a[m - 1] - 2**32 * r**m) <= 0.5 * m
        for m in range(1, 5):
            assert -2**24 <= b[m - 1] < 2**24
            assert abs(b[m - 1] - 2**24 * g * r**m) <= 0.5 + abs(g) * 0.5 * m / 2**8


def test_pole_limit_and_settle_figures():
    a, _ = flt.derive(0xFFFFFF, 1)
    assert a == flt.derive(LONGEST, 1)[0]
    assert flt.settle_cycles(a[7]) == 51104
    two_us = flt.FluxFilter([0x4000] + [0] * 7, [(pole_for(2880), 1000)] + [(0, 0)] * 3)
    assert two_us.settle_bound() == 8996
    longest = flt.FluxFilter([0x4000] + [0] * 7, [(LONGEST, 1)] + [(0, 0)] * 3)
    assert longest.settle_bound() == 102220
    off = flt.FluxFilter([0x4000] + [0] * 7, [(LONGEST, 0)] * 4)
    assert off.settle_bound() == 12


# Block arithmetic against the transcription

@pytest.mark.parametrize("seed", range(6))
def test_block_arithmetic_matches_transcription(seed):
    rng = np.random.default_rng(100 + seed)
    taps = random_taps(rng, wide=seed % 3 == 2)
    if seed == 5:
        a_sets = [[int(v) for v in rng.integers(0, 2**32, 8)] for _ in range(4)]
        b_sets = [[int(v) for v in rng.integers(-2**24, 2**24, 4)] for _ in range(4)]
        on = [True, True, False, True]
        model = flt.FluxFilter.from_coefficients(taps, a_sets, b_sets, on)
        stream = pulse_stream(rng, 400, amplitude=2000)
    else:
        sections = random_sections(rng)
        model = flt.FluxFilter(taps, sections)
        derived = [flt.derive(p, g) for p, g in sections]
        a_sets = [a for a, _ in derived]
        b_sets = [b for _, b in derived]
        on = [signed(g, 16) != 0 for _, g in sections]
        stream = pulse_stream(rng, 600)
    before = stream[0]
    model.load(before)
    got, _ = model.run(stream)
    assert got == transcribe(taps, a_sets, b_sets, on, stream, before)


def test_off_section_holds_no_state():
    model = flt.FluxFilter([0x4000] + [0] * 7, [(0xF00000, 0), (0xF00000, 100), (0, 0), (0, 0)])
    model.load(0)
    model.step([0, 100, 200, 300])
    assert model.state[0] == [0, 0] and model.state[1] != [0, 0]


# Against SciPy

def compare(taps, sections, stream, before):
    model = flt.FluxFilter(taps, sections)
    model.load(before)
    got, _ = model.run(stream)
    want = flt.reference(taps, sections, stream, before)
    got = np.array(got)
    usable = (np.abs(got) < 32767) & (np.abs(want) < 32767)
    assert usable.mean() > 0.5
    return float(np.max(np.abs(got[usable] - want[usable])))


TIME_CONSTANTS = [1, 2, 4, 10, 28.8, 100, 288, 1000, 2880, 10000, 28800, 2**15]


@pytest.mark.parametrize("tau", TIME_CONSTANTS)
def test_step_within_2_lsb_of_scipy(tau):
    rng = np.random.default_rng(int(tau * 10))
    length = int(min(4 * tau, 40000)) + 64
    length += -length % 4
    worst = 0.0
    for position in range(4):
        pole = LONGEST if tau == 2**15 else pole_for(tau)
        gain = int(rng.integers(-32768, 32768))
        sections = [(pole, gain & 0xFFFF), (pole_for(40), 3000), (0, 0), (0, 0)]
        taps = random_taps(rng)
        low, high = -12000, 14000
        stream = [low] * (4 + position) + [high] * (length - 4 - position)
        worst = max(worst, compare(taps, sections, stream, low))
    assert worst <= 2.0


@pytest.mark.parametrize("seed", range(4))
def test_random_streams_within_2_lsb_of_scipy(seed):
    rng = np.random.default_rng(300 + seed)
    taps = random_taps(rng)
    sections = random_sections(rng, longest=seed == 0)
    sections[1] = (LONGEST, sections[1][1])
    stream = pulse_stream(rng, 6000 if seed == 0 else 2500, amplitude=9000)
    worst = compare(taps, sections, stream, stream[0])
    assert worst <= 2.0


def test_longest_tail_within_2_lsb_of_scipy():
    sections = [(LONGEST, 0x8000), (LONGEST, 0x7FFF), (0xFFFFFF, 0x1234), (0xFFF000, 0xF000)]
    stream = [-30000] * 8 + [30000] * (4 * 42000)
    worst = compare([0x4000] + [0] * 7, sections, stream, -30000)
    assert worst <= 2.0


# Settling and state bound

@pytest.mark.parametrize("pole", [LONGEST, pole_for(2880), pole_for(28.8)])
def test_settles_within_bound(pole):
    for position in range(4):
        model = flt.FluxFilter([0x4000] + [0] * 7, [(pole, 0x8000), (0, 0), (0, 0), (0, 0)])
        model.load(-32768)
        model.step([-32768] * 4)
        word = [-32768] * position + [32767] * (4 - position)
        model.step(word)
        last_change = 1
        cycle = 1
        bound = model.settle_bound()
        settled_at = None
        while cycle < last_change + bound + 10:
            cycle += 1
            model.step([32767] * 4)
            if model.settled:
                settled_at = cycle
                break
        assert settled_at is not None and settled_at - last_change <= bound
        assert model.step([32767] * 4)[0] == [model.settled_value(32767)] * 4
        if pole == LONGEST:
            assert settled_at - last_change > 0.98 * bound


def test_state_stays_bounded():
    rng = np.random.default_rng(7)
    model = flt.FluxFilter([0x4000] + [0] * 7, [(LONGEST, 1), (0xFFFFFF, 1), (pole_for(1000), 1), (0x400000, 1)])
    model.load(-32768)
    worst = 0
    for level in [32767, -32768, 32767, -32768]:
        for _ in range(int(rng.integers(2000, 30000))):
            model.step([level] * 4)
            worst = max(worst, max(abs(v) for chain in model.state for v in chain))
    for _ in range(20000):
        model.step([int(v) for v in rng.choice([-32768, 32767], 4)])
        worst = max(worst, max(abs(v) for chain in model.state for v in chain))
    assert 2**31 < worst < 2**32


def test_load_gives_settled_value():
    rng = np.random.default_rng(8)
    for _ in range(50):
        taps = random_taps(rng, wide=True)
        model = flt.FluxFilter(taps, random_sections(rng))
        model.run(pulse_stream(rng, 30))
        x = int(rng.integers(-32768, 32768))
        model.load(x)
        assert model.settled
        y, clamped = model.step([x] * 4)
        raw = (sum(signed(h, 16) for h in taps) * x + 2**13) // 2**14
        assert y == [clamp16(raw)] * 4 and model.settled_value(x) == clamp16(raw)
        assert clamped == (raw != clamp16(raw))


def test_disabled_passes_input():
    model = flt.FluxFilter([0x1234] * 8, [(LONGEST, 0x4000)] * 4, enable=False)
    assert model.step([1, -2, 3, -4]) == ([1, -2, 3, -4], False)
    assert model.settled


# Coefficient routine

def test_routine_example():
    taps, sections = flt.coefficients_from_line([(0.05, 20)])
    assert taps == [0x4000] + [0] * 7
    assert sections[0] == (0xF7ADFF, (-1613) & 0xFFFF)
    assert sections[1:] == [(0, 0)] * 3


@pytest.mark.parametrize("seed", range(8))
def test_routine_corrects_two_stage_line(seed):
    rng = np.random.default_rng(500 + seed)
    taus = sorted(float(t) for t in np.exp(rng.uniform(math.log(20), math.log(2000), 2)))
    amplitudes = [float(a) for a in rng.uniform(-0.05, 0.05, 2)]
    if seed == 0:
        taus, amplitudes = [20.0, 2000.0], [0.05, 0.05]
    elif seed == 1:
        taus, amplitudes = [20.0, 2000.0], [-0.05, 0.05]
    stages = list(zip(amplitudes, taus))
    taps, sections = flt.coefficients_from_line(stages)

    height = 20000
    start = 4 * 5 + seed % 4
    length = int(6 * max(taus) * 1.44) + 400
    length += -length % 4
    u = [0] * start + [height] * (length - start)
    model = flt.FluxFilter(taps, sections)
    model.load(0)
    y, clamped = model.run(u)
    assert not any(clamped)
    line = flt.line_response(y, stages)
    error = np.abs(line - np.array(u, dtype=float))
    assert error.max() <= 0.001 * height

    # the uncorrected line misses by far more
    plain = flt.line_response(u, stages)
    assert np.abs(plain - np.array(u, dtype=float)).max() > 0.005 * height


def test_routine_fir_taps_sum_to_one():
    taps, _ = flt.coefficients_from_line([(0.02, 50)], fir=[1.0, 0.1, -0.05])
    values = [signed(h, 16) for h in taps]
    assert abs(sum(values) - 2**14) <= 4
    response = np.convolve(np.array([1.0, 0.1, -0.05]) / 1.05, np.array(values) / 2**14)
    assert abs(response[0] - 1) < 1e-3 and np.abs(response[1:8]).max() < 1e-3


def test_line_response_step():
    stages = [(0.05, 100.0)]
    v = flt.line_response([0.0] * 4 + [1.0] * 400, stages)
    n = np.arange(400)
    assert np.allclose(v[4:], 1 + 0.05 * np.exp(-n / 144.0))
