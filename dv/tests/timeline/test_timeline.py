"""Timeline unit tests: queues, release, late rule, arm stages, merge, SYNC and status."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from rqc_model.issue import LANE_ACQ0, LANE_FLUX0, LANE_RO0, NUM_LANES, TIME_MASK, lane_kind
from rqc_model.timeline import Timeline
from timeline_env import (
    WRITE_LATENCY,
    ERR_LATE,
    ERR_REPLACED,
    ERR_SYNC_DONE,
    ERR_SYNC_IGNORED,
    ERR_UNRESOLVED,
    ERR_WINDOW_GAP,
    TimelineEnv,
    marker,
    phase,
    pulse,
    tones_of,
    window,
)

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 200

MAX_WINDOW_SAMPLES = 64


def result(seq, bit):
    return (seq & 0xFF) << 8 | bit


class RandomStreams:
    """Random events on all 24 queues, generated cycle by cycle.

    Tone and flux queues get pulses and phase updates with conditions, same-time
    groups, out-of-order times and events written too close to their time.
    Feedlines get windows at distinct cycles and markers no earlier than the
    window before them, never two markers in a row, so the model's one
    marker per feedline and cycle holds.
    """

    def __init__(self, env, rate=0.12, window_rate=0.03):
        self.env = env
        self.rng = env.rng
        self.rate = rate
        self.window_rate = window_rate
        self.last_time = [0] * NUM_LANES
        self.last_window_end = [0] * NUM_LANES
        self.marked = [True] * NUM_LANES
        self.active = True

    def __call__(self, env, cycle):
        rng = self.rng
        if rng.random() < 0.06:
            qubit = rng.randrange(16)
            seq = (env.results[qubit] >> 8) + 1
            env.results[qubit] = result(seq, rng.randrange(2))
        if not self.active:
            return
        for lane in range(NUM_LANES):
            kind = lane_kind(lane)
            if kind == "acq":
                self.feedline(cycle, lane)
            elif rng.random() < self.rate:
                env.queue(self.line_event(cycle, lane), cycle)

    def line_event(self, cycle, lane):
        rng = self.rng
        choice = rng.random()
        last = self.last_time[lane]
        if choice < 0.3 and last >= 4 * (cycle + 14):
            time = last
        elif choice < 0.35 and last > 64:
            time = last - rng.randrange(1, 48)
        else:
            lead = rng.randrange(22, 60) if rng.random() < 0.9 else rng.randrange(0, 16)
            time = max(last + rng.randrange(1, 40), 4 * (cycle + lead) + rng.randrange(4))
        self.last_time[lane] = max(time, last)
        tones = rng.randrange(1, 1 << tones_of(lane))
        fields = {}
        if rng.random() < 0.25:
            own = rng.randrange(2)
            qubit = rng.randrange(16)
            if own:
                qubit = {"xy": 4 * lane, "ro": 8 * (lane - LANE_RO0), "flux": lane - LANE_FLUX0}[lane_kind(lane)]
            seq = ((self.env.results[qubit] >> 8) + rng.randrange(2)) & 0xFF
            fields = dict(cond_en=1, cond_own=own, cond_qubit=qubit, cond_pol=rng.randrange(2), cond_seq=seq)
        if lane_kind(lane) != "flux" and rng.random() < 0.4:
            return phase(lane, time, tones, rng.randrange(1 << 16), **fields)
        return pulse(lane, time, tones, start=rng.randrange(2048), length=rng.randrange(4096),
                     amp=rng.randrange(1 << 16), flat=rng.randrange(4096), **fields)

    def feedline(self, cycle, lane):
        rng = self.rng
        line = lane - LANE_ACQ0
        if rng.random() < self.window_rate:
            length = rng.randrange(MAX_WINDOW_SAMPLES)
            start = max(self.last_window_end[lane] + rng.randrange(-12, 40), 4 * (cycle + 40) + rng.randrange(4))
            if start >> 2 <= self.last_time[lane] >> 2:
                start = (self.last_time[lane] & ~3) + 4 + rng.randrange(4)
            self.last_time[lane] = start
            self.last_window_end[lane] = start + max(length, 31) + 1
            self.marked[lane] = False
            self.env.queue(window(line, start, rng.randrange(1, 256), length, win_wstart=rng.randrange(1024),
                                  win_credit=rng.randrange(2)), cycle)
        elif rng.random() < 0.01 and not self.marked[lane]:
            self.env.queue(marker(line, self.last_time[lane]), cycle)
            self.marked[lane] = True


async def new_env(dut, seed=1):
    env = TimelineEnv(dut, seed)
    await env.start()
    return env


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random_streams(dut):
    """Random traffic on every queue matches the model cycle for cycle."""
    env = await new_env(dut, seed=11)
    streams = RandomStreams(env)
    env.results_hook = streams
    env.write_chance = 0.9
    await env.run(2500)
    streams.active = False
    await env.drain()
    env.check_clean()

    # Everything presented, counters and LATE_INFO as the model says
    released = len(env.model.released)
    assert released == env.model.writes, f"{env.model.writes} written, {released} released"
    assert sum(env.model.late_count) > 20, "stream produced too few late events"
    assert sum(env.model.unresolved_count) > 5, "stream produced too few unresolved events"
    assert any(report.name == "REPLACED" for report in env.model.reports)
    assert any(report.name == "WINDOW_GAP" for report in env.model.reports)
    assert int(dut.timeline_empty.value) == 1
    await env.check_counts()
    time, lane = env.model.late_info
    assert int(dut.late_info.value.to_unsigned()) == (lane << 48 | time)

    # Error pulses three cycles after the decision, late one after release
    for name, bit, delay in (("UNRESOLVED", ERR_UNRESOLVED, 3), ("REPLACED", ERR_REPLACED, 3),
                             ("WINDOW_GAP", ERR_WINDOW_GAP, 3), ("LATE", ERR_LATE, 1)):
        want = sorted({report.cycle + delay for report in env.model.reports if report.name == name})
        assert env.err_cycles.get(bit, []) == want, f"ERR {name} cycles differ"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_same_time_groups(dut):
    """Four operations on one XY line at one sample all play, with no late event."""
    env = await new_env(dut)
    cycle = 200
    time = 4 * cycle + 1
    # Line 2 drives qubits 8 to 11
    env.results[8] = result(3, 1)
    env.results[9] = result(3, 1)
    env.results[10] = result(3, 0)
    for tone in range(4):
        env.queue(phase(1, time, 1 << tone, 0x1000 * (tone + 1)))
        env.queue(pulse(1, time, 1 << tone, start=tone))
    # An own-qubit conditional split by sequence number, and a second phase
    # and pulse pair on another line
    env.queue(pulse(2, time, 0b0011, cond_en=1, cond_own=1, cond_pol=1, cond_seq=3, start=7))
    env.queue(pulse(2, time, 0b0100, cond_en=1, cond_own=1, cond_pol=0, cond_seq=3, start=8))
    env.queue(phase(2, time + 2, 0b0111, 0x0100))
    await env.drain()
    env.check_clean()
    presented = env.presented[cycle - 8]
    assert sorted(presented.tone_pulse) == [4, 5, 6, 7, 8, 9, 10]
    assert sorted(presented.tone_phase) == [4, 5, 6, 7, 8, 9, 10]
    assert presented.tone_phase[5] == [0, 0x2000, 0, 0]
    assert presented.tone_phase[8] == [0, 0, 0, 0x0100]
    assert [presented.tone_pulse[tone].start for tone in (8, 9, 10)] == [7, 7, 8]
    assert env.model.late_count == [0] * NUM_LANES
    assert env.model.unresolved_count == [0] * NUM_LANES
    await env.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_late_and_out_of_order(dut):
    """Late by time and by order are muted and counted; the boundary is C - 12."""
    env = await new_env(dut)
    await env.run(20)
    now = env.cycle
    # Writes land in cycle now + 1 and release three cycles later: C = now + 16
    # releases at C - 12 (on time), C = now + 15 at C - 11 (late)
    env.queue(pulse(0, 4 * (now + 16), 1))
    env.queue(pulse(3, 4 * (now + 15), 1))
    env.queue(phase(4, 4 * (now + 40), 1))
    env.queue(phase(4, 4 * (now + 40) - 1, 2))
    env.queue(pulse(4, 4 * (now + 41), 4))
    env.queue(pulse(7, 4 * (now - 5), 1))
    await env.drain()
    env.check_clean()
    assert env.model.late_count[0] == 0
    assert env.model.late_count[3] == 1
    assert env.model.late_count[4] == 1
    assert env.model.late_count[7] == 1
    assert 0 in env.presented[now + 16 - 8].tone_pulse
    assert all(12 not in inputs.tone_pulse for inputs in env.presented.values())
    assert sorted(env.presented[now + 40 - 8].tone_phase) == [16]
    await env.check_counts()
    late_info = int(dut.late_info.value.to_unsigned())
    assert late_info == (3 << 48 | 4 * (now + 15)), f"LATE_INFO {late_info:x}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_full_queue_backpressure(dut):
    """A queue holds 32 entries, stalls the writer and loses nothing."""
    env = await new_env(dut)
    env.write_chance = 1.0
    await env.run(4)
    now = env.cycle
    for index in range(48):
        env.queue(pulse(4, 4 * (now + 150) + 8 * index, 1 << (index % 8), start=index))
    ready_low = None
    for _ in range(60):
        if ready_low is None and not int(dut.s_q_ready.value.to_unsigned()) >> 4 & 1:
            ready_low = env.cycle
            held = len(env.model.queues[4])
        await env.step()
    assert ready_low is not None, "queue never became full"
    assert held == 32, f"ready dropped with {held} entries held"
    await env.drain()
    env.check_clean()
    starts = [item.start for _, inputs in sorted(env.presented.items())
              for _, item in sorted(inputs.tone_pulse.items())]
    assert starts == list(range(48)), f"entries lost or reordered: {starts}"
    assert env.model.late_count == [0] * NUM_LANES


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_condition_deadline(dut):
    """A result seen at C - 10 is used; one seen at C - 9 leaves the event unresolved."""
    env = await new_env(dut)
    await env.run(4)
    now = env.cycle
    on_time = now + 60
    too_late = now + 100

    def results(env, cycle):
        env.results[5] = result(1, 1) if cycle >= on_time - 10 else 0
        if cycle >= too_late - 9:
            env.results[5] = result(2, 1)
        env.results[6] = result(1, 1) if cycle >= on_time - 10 else 0

    env.results_hook = results
    env.queue(pulse(0, 4 * on_time, 1, cond_en=1, cond_qubit=5, cond_pol=1, cond_seq=1))
    env.queue(pulse(1, 4 * on_time, 0b0110, cond_en=1, cond_own=1, cond_pol=1, cond_seq=1))
    env.queue(pulse(0, 4 * too_late, 1, cond_en=1, cond_qubit=5, cond_pol=1, cond_seq=2))
    env.queue(phase(1, 4 * too_late, 0b0010, cond_en=1, cond_own=1, cond_pol=1, cond_seq=2))
    await env.drain()
    env.check_clean()
    assert 0 in env.presented[on_time - 8].tone_pulse
    assert sorted(env.presented[on_time - 8].tone_pulse) == [0, 5, 6]
    assert too_late - 8 not in env.presented
    assert env.model.unresolved_count[0] == 1 and env.model.unresolved_count[1] == 1
    await env.check_counts()


def restart(env):
    """Follow the timebase after cycles run outside the model."""
    env.model = Timeline(write_latency=WRITE_LATENCY)
    env.cycle = None


async def sync_edge(env, epoch, armed=1, drained=1):
    dut = env.dut
    dut.epoch.value = epoch
    dut.sync_arm.value = armed
    dut.drained.value = drained
    dut.sync_in.value = 1
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.sync_in.value = 0
    timebases = []
    pulses = []
    for _ in range(4):
        timebases.append(int(dut.timebase.value.to_unsigned()))
        pulses.append((int(dut.sync_clear_next.value), int(dut.sync_done_pulse.value), int(dut.err_set.value.to_unsigned())))
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
    return timebases, pulses


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sync(dut):
    """SYNC loads the epoch when idle, is ignored when not drained or not armed."""
    env = await new_env(dut)
    env.check = False
    await env.run(10)
    before = int(dut.timebase.value.to_unsigned())

    # Idle and armed: epoch in the second cycle after the pin went high
    timebases, pulses = await sync_edge(env, 0x123456789A8 | 3)
    assert timebases[0] == before + 4, "sync_in sampled in the wrong cycle"
    assert timebases[1] == 0x123456789A8, f"timebase {timebases[1]:x}"
    assert timebases[2] == 0x123456789AC
    # The accumulator clear is shown a cycle ahead, for the tone lines to register
    assert [pulse[0] for pulse in pulses] == [1, 0, 0, 0]
    assert [pulse[1] for pulse in pulses] == [0, 1, 0, 0]
    assert not any(pulse[2] >> ERR_SYNC_DONE & 1 for pulse in pulses), "SYNC_DONE set in err_set"

    # Not drained: ignored and reported, timebase runs on
    timebases, pulses = await sync_edge(env, 0x40, drained=0)
    assert timebases[1] == timebases[0] + 4
    assert not any(pulse[0] for pulse in pulses)
    assert pulses[1][2] >> ERR_SYNC_IGNORED & 1

    # Not armed: nothing at all
    timebases, pulses = await sync_edge(env, 0x40, armed=0)
    assert timebases[1] == timebases[0] + 4
    assert not any(pulse[0] or pulse[2] for pulse in pulses)

    # Back to a lower epoch: the next event is not judged against the last
    # time released before the SYNC
    restart(env)
    now = int(dut.timebase.value.to_unsigned()) >> 2
    env.queue(pulse(0, 4 * (now + 40), 1))
    await env.run(60)
    timebases, pulses = await sync_edge(env, 0x400)
    assert timebases[1] == 0x400
    restart(env)
    now = int(dut.timebase.value.to_unsigned()) >> 2
    env.queue(pulse(0, 4 * (now + 40), 1))
    seen = await watch(env, 60)
    assert sorted(seen) == [now + 32] and 0 in seen[now + 32].tone_pulse
    counts = await env.lane_counts()
    assert counts[0] == (0, 0), f"LANE_CNT[0] {counts[0]}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_order_and_gap_across_wrap(dut):
    """Events and windows whose times cross 2^48 follow the order and gap rules modulo 2^48.

    Legal spacing across the wrap gives no late event and no gap bit. A pulse
    queued behind a later one and a window inside the one before it are still
    caught when the two lie on either side of the wrap.
    """
    env = await new_env(dut)
    env.check = False
    await env.run(10)
    wrap = 1 << 48
    await sync_edge(env, wrap - 4 * 300)
    restart(env)
    env.check = True
    await env.run(2)
    now = env.cycle
    assert 4 * now < wrap - 1000, f"timebase {4 * now:x} after the SYNC"

    # Legal: a pulse train, two pulses next to the wrap, a window train and a
    # window that spans the wrap
    for index in range(8):
        env.queue(pulse(0, 4 * (now + 40 + 50 * index), 1))
    env.queue(pulse(1, wrap - 4, 1))
    env.queue(pulse(1, wrap + 4, 1))
    train = [(4 * (now + 40) + 400 * index, 0b0001) for index in range(6)]
    for time, tones in sorted(train + [(wrap - 16, 0b0010), (wrap + 100, 0b0010)]):
        env.queue(window(0, time, tones))

    # Violations: the second pulse is earlier than the first, and the second
    # window starts inside the first, which ends at wrap + 32
    env.queue(pulse(2, wrap + 4, 1))
    env.queue(pulse(2, wrap - 4, 1))
    env.queue(window(1, wrap - 32, 0b0001, 63))
    env.queue(window(1, wrap + 8, 0b0001))
    env.queue(window(1, wrap + 400, 0b0001))
    await env.drain()
    env.check_clean()

    assert env.model.late_count[:3] == [0, 0, 1], f"late counts {env.model.late_count[:3]}"
    assert env.model.late_count[LANE_ACQ0:] == [0, 0]
    assert len(env.err_cycles.get(ERR_LATE, [])) == 1, f"LATE in cycles {env.err_cycles.get(ERR_LATE)}"
    windows = [(inputs.windows[tone].time & (wrap - 1), tone, inputs.windows[tone].late, inputs.windows[tone].gap)
               for inputs in env.presented.values() for tone in inputs.windows]
    flagged = [item for item in windows if item[2] or item[3]]
    assert len(windows) == 11, f"{len(windows)} windows presented"
    assert flagged == [(8, 8, 0, 1)], f"flagged windows {flagged}"
    assert len(env.err_cycles.get(ERR_WINDOW_GAP, [])) == 1
    await env.check_counts()
    late_info = int(dut.late_info.value.to_unsigned())
    assert late_info == (2 << 48 | (wrap - 4)), f"LATE_INFO {late_info:x}"


# Long idles
# The timebase is moved by deposits, and every move stops once where the
# remembered times are left far behind, as the real timebase would pass there.
HALF_RANGE = 1 << 47
FAR_LSB = 32


def far_behind(now, time):
    """The specification's rule: bits 47:32 of the timebase run 2 to 2^15 - 1 ahead of the time's."""
    age = ((now >> FAR_LSB) - (time >> FAR_LSB)) & 0xFFFF
    return 2 <= age < 1 << 15


async def watch_to(env, cycle):
    """Run without the model up to ``cycle`` and collect what the lanes are shown."""
    now = int(env.dut.timebase.value.to_unsigned()) >> 2
    return await watch(env, cycle - now)


def window_rows(seen, qubit):
    """(cycle, time, length - 1, late, gap, delay) of the windows shown to one readout tone."""
    return [(cycle, item.time, item.len_m1, item.late, item.gap, item.delay)
            for cycle, inputs in sorted(seen.items()) for tone, item in inputs.windows.items() if tone == qubit]


def pulse_rows(seen, tone):
    """(cycle, position, length, amplitude) of the pulses shown to one tone."""
    return [(cycle, item.pos, item.length, item.amp)
            for cycle, inputs in sorted(seen.items()) for number, item in inputs.tone_pulse.items() if number == tone]


def on_time_window(time, length_m1=99):
    """A window that runs: shown at C - 8, neither late nor muted, with no delay."""
    return ((time & TIME_MASK) >> 2) - 8, time & TIME_MASK, length_m1, 0, 0, 0


def on_time_pulse(time):
    return ((time & TIME_MASK) >> 2) - 8, time & 3, 16, 0x1000


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_window_gap_after_long_idle(dut):
    """Windows of a readout tone idle for more than 2^47 samples run, with no gap bit.

    Windows of 100 samples at 1,000 and 6,000 leave the tone's limit at 6,116.
    The next windows come 2^47 + 4,096 samples after the second one and every
    1,000 samples after that, each clear of every earlier window in absolute
    time.
    """
    env = await new_env(dut)
    env.use_model = False
    first = [1000, 6000]
    for time in first:
        env.queue(window(0, time, 0b1, 99))
    seen = await watch_to(env, (first[-1] >> 2) + 20)
    assert window_rows(seen, 0) == [on_time_window(time) for time in first], f"windows {window_rows(seen, 0)}"

    limit = first[-1] + 100 + 16
    later = [first[-1] + HALF_RANGE + 4096 + 1000 * index for index in range(5)]
    stop = limit + (1 << 33)
    assert far_behind(stop, limit) and later[0] == 0x8000_0000_2770
    await env.move_timebase(stop)
    await env.move_timebase(later[0] - 4 * 60)
    for time in later:
        env.queue(window(0, time, 0b1, 99))
    seen = await watch_to(env, (later[-1] >> 2) + 20)

    rows = window_rows(seen, 0)
    assert rows == [on_time_window(time) for time in later], f"windows after the idle {rows}"
    assert ERR_WINDOW_GAP not in env.err_cycles, f"WINDOW_GAP in cycles {env.err_cycles[ERR_WINDOW_GAP]}"
    assert ERR_LATE not in env.err_cycles, f"LATE in cycles {env.err_cycles[ERR_LATE]}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_order_after_long_idle(dut):
    """A queue idle for more than 2^47 samples plays its next pulse, not late by order.

    Pulses at 4,000 and 8,000 play on time. The next one, at
    4,000 + 2^47 + 8,192, is later than both in absolute time, and so is the
    one after it.
    """
    env = await new_env(dut)
    env.use_model = False
    first = [4000, 8000]
    for time in first:
        env.queue(pulse(0, time, 1))
    seen = await watch_to(env, (first[-1] >> 2) + 20)
    assert pulse_rows(seen, 0) == [on_time_pulse(time) for time in first], f"pulses {pulse_rows(seen, 0)}"

    later = [first[0] + HALF_RANGE + 8192, first[0] + HALF_RANGE + 9192]
    stop = first[-1] + (1 << 33)
    assert far_behind(stop, first[-1])
    await env.move_timebase(stop)
    await env.move_timebase(later[0] - 4 * 60)
    for time in later:
        env.queue(pulse(0, time, 1))
    seen = await watch_to(env, (later[-1] >> 2) + 20)

    rows = pulse_rows(seen, 0)
    assert rows == [on_time_pulse(time) for time in later], f"pulses after the idle {rows}"
    assert ERR_LATE not in env.err_cycles, f"LATE in cycles {env.err_cycles[ERR_LATE]}"
    counts = await env.lane_counts()
    assert counts == [(0, 0)] * NUM_LANES, f"LANE_CNT {counts}"
    assert int(dut.late_info.value.to_unsigned()) == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_long_idle_across_wrap(dut):
    """Windows and pulses after an idle of more than 2^47 samples that spans the wrap play as queued.

    The earlier windows and pulses lie a quarter of the range below 2^48, and
    the later ones a quarter above it, 2^47 + 4,096 and 2^47 + 8,192 samples
    after them.
    """
    env = await new_env(dut)
    env.use_model = False
    wrap = 1 << 48
    base = wrap - (1 << 46)
    await env.move_timebase(base)
    first_windows = [base + 1000, base + 6000]
    first_pulses = [base + 4000, base + 8000]
    for time in first_windows:
        env.queue(window(0, time, 0b1, 99))
    for time in first_pulses:
        env.queue(pulse(0, time, 1))
    seen = await watch_to(env, (first_pulses[-1] >> 2) + 20)
    assert window_rows(seen, 0) == [on_time_window(time) for time in first_windows]
    assert pulse_rows(seen, 0) == [on_time_pulse(time) for time in first_pulses]

    limit = first_windows[-1] + 100 + 16
    later_windows = [(first_windows[-1] + HALF_RANGE + 4096 + 1000 * index) % wrap for index in range(4)]
    later_pulses = [(first_pulses[0] + HALF_RANGE + 8192 + 1000 * index) % wrap for index in range(2)]
    # Left far behind below the wrap, still far behind above it
    stops = [limit + (1 << 33), 1 << 32]
    assert all(far_behind(stop, time) for stop in stops for time in (limit, first_pulses[-1]))
    for stop in stops:
        await env.move_timebase(stop)
    await env.move_timebase(later_windows[0] - 4 * 60)
    for time in later_windows:
        env.queue(window(0, time, 0b1, 99))
    for time in later_pulses:
        env.queue(pulse(0, time, 1))
    seen = await watch_to(env, (later_windows[-1] >> 2) + 20)

    assert window_rows(seen, 0) == [on_time_window(time) for time in later_windows], \
        f"windows after the idle {window_rows(seen, 0)}"
    assert pulse_rows(seen, 0) == [on_time_pulse(time) for time in later_pulses], \
        f"pulses after the idle {pulse_rows(seen, 0)}"
    assert ERR_WINDOW_GAP not in env.err_cycles, f"WINDOW_GAP in cycles {env.err_cycles[ERR_WINDOW_GAP]}"
    assert ERR_LATE not in env.err_cycles, f"LATE in cycles {env.err_cycles[ERR_LATE]}"
    counts = await env.lane_counts()
    assert counts == [(0, 0)] * NUM_LANES, f"LANE_CNT {counts}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_limit_kept_until_far_behind(dut):
    """A tone keeps its window limit until the first cycle in which it is left far behind, and forgets it after.

    Only windows that are themselves over 2^32 samples late can show this,
    since the gap goes by queued times whether a window is late or not. With
    the timebase's bits 47:32 one ahead of the limit's, a window inside the
    earlier one is still muted. Three such windows are then released in the
    last cycle with those bits one ahead, the first with them two ahead and
    the cycle after: the first two are muted and the third is not. A pulse
    earlier than the queue's last released time, written while that time is
    still remembered, is muted and counted once. It would be late by time
    alone too, so it cannot tell whether the queue still remembers.
    """
    env = await new_env(dut)
    env.use_model = False
    env.queue(window(0, 1000, 0b1, 99))
    env.queue(pulse(0, 4000, 1))
    seen = await watch_to(env, (4000 >> 2) + 20)
    assert window_rows(seen, 0) == [on_time_window(1000)]
    assert pulse_rows(seen, 0) == [on_time_pulse(4000)]
    limit = 1000 + 100 + 16
    lane = LANE_ACQ0

    # Passed by a little under 2^32 samples
    near = 1 << 32
    assert near - limit < 1 << 32 and not far_behind(near, limit) and not far_behind(near, 4000)
    await env.move_timebase(near)
    env.queue(window(0, 1040, 0b1))
    env.queue(pulse(0, 3000, 1))
    seen = await watch(env, 40)
    assert [row[1:] for row in window_rows(seen, 0)] == [(1040, 31, 1, 1, 2047)], \
        f"window inside the limit {window_rows(seen, 0)}"
    assert not pulse_rows(seen, 0), f"pulse earlier than the last one played: {pulse_rows(seen, 0)}"
    gaps_before = len(env.err_cycles.get(ERR_WINDOW_GAP, []))
    lates_before = len(env.err_cycles.get(ERR_LATE, []))
    assert gaps_before == 1, f"{gaps_before} WINDOW_GAP pulses, expected 1"

    # The crossing, each window released three cycles after its write
    edge = (2 << 32) >> 2
    assert not far_behind(4 * (edge - 1), limit) and far_behind(4 * edge, limit)
    await env.move_timebase(4 * (edge - 12))
    releases = [edge - 1, edge, edge + 1]
    times = [1050, 1060, 1070]
    for release, time in zip(releases, times):
        env.queue(window(0, time, 0b1), release - WRITE_LATENCY)
    seen = await watch(env, 40)
    rows = window_rows(seen, 0)
    assert [row[1:5] for row in rows] == [(1050, 31, 1, 1), (1060, 31, 1, 1), (1070, 31, 1, 0)], \
        f"windows around the crossing {rows}"
    # Every window is late at release, which ERR.LATE shows a cycle later
    late_cycles = env.err_cycles.get(ERR_LATE, [])[lates_before:]
    assert late_cycles == [release + 1 for release in releases], f"LATE in cycles {late_cycles}"
    gap_count = len(env.err_cycles.get(ERR_WINDOW_GAP, [])) - gaps_before
    assert gap_count == 2, f"{gap_count} WINDOW_GAP pulses around the crossing, expected 2"
    counts = await env.lane_counts()
    want = [(0, 0)] * NUM_LANES
    want[0] = (1, 0)
    want[lane] = (4, 0)
    assert counts == want, f"LANE_CNT {counts}, expected {want}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sync_with_events_pending(dut):
    """With events queued the block is not drained: SYNC is ignored and every event still plays."""
    env = await new_env(dut)
    env.drained_from_empty = True
    await env.run(4)
    now = env.cycle
    for lane in (0, 6, 22):
        event = window(0, 4 * (now + 60)) if lane == 22 else pulse(lane, 4 * (now + 60), 1)
        env.queue(event)
    await env.run(10)
    dut.sync_arm.value = 1
    dut.epoch.value = 0x1000000
    dut.sync_in.value = 1
    await env.step()
    dut.sync_in.value = 0
    await env.drain()
    env.check_clean()
    assert env.err_cycles.get(ERR_SYNC_IGNORED), "SYNC with events pending was not reported"
    assert ERR_SYNC_DONE not in env.err_cycles
    inputs = env.presented[now + 52]
    assert 0 in inputs.tone_pulse and 0 in inputs.flux_pulse and 0 in inputs.windows
    dut.sync_arm.value = 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_windows_and_markers(dut):
    """Window gap boundary, minimum length and marker order on a feedline."""
    env = await new_env(dut)
    await env.run(4)
    base = 4 * (env.cycle + 80)
    # 32 samples from base end at base + 32: a window at base + 48 is clear,
    # one at base + 47 on another tone follows a window ending at base + 32
    # on that tone too
    env.queue(window(0, base, 0b0011, 3))
    env.queue(window(0, base + 47, 0b0010))
    env.queue(window(0, base + 48 + 4, 0b0001, win_wstart=9))
    env.queue(window(1, base + 2, 0b1000_0001, 100))
    env.queue(marker(1, base + 200))
    await env.drain()
    env.check_clean()
    first = env.presented[(base >> 2) - 8].windows
    assert {tone: (item.len_m1, item.first, item.mask, item.gap) for tone, item in first.items()} == {
        0: (31, 1, 3, 0), 1: (31, 0, 3, 0), 8: (100, 1, 0x81, 0), 15: (100, 0, 0x81, 0)}
    assert env.presented[((base + 47) >> 2) - 8].windows[1].gap == 1
    assert env.presented[((base + 52) >> 2) - 8].windows[0].gap == 0
    assert env.presented[((base + 200) >> 2) - 8].markers == {1}


async def watch(env, cycles):
    """Run without the model and collect what the lanes are shown, by cycle."""
    seen = {}
    for _ in range(cycles):
        await env.step()
        cycle = int(env.dut.timebase.value.to_unsigned()) >> 2
        inputs = env.read_lanes(cycle)
        if not inputs.empty():
            seen[cycle] = inputs
    return seen


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_marker_waits_for_earlier_windows(dut):
    """A marker timed before an earlier window still reaches the lane with that window.

    A shot closes only after the windows written before its marker, so the
    marker leaves with the last of them. Expected cycles come from that rule.
    """
    env = await new_env(dut)
    env.check = False
    await env.run(4)
    now = env.cycle
    env.queue(window(0, 4 * (now + 60) + 1, 0b1))
    env.queue(marker(0, 4 * (now + 50)))
    env.queue(window(0, 4 * (now + 60) + 2, 0b10))
    seen = await watch(env, 80)
    assert sorted(seen) == [now + 52]
    assert seen[now + 52].markers == {0}
    assert sorted(seen[now + 52].windows) == [0, 1]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_markers_in_a_row(dut):
    """Two shot markers of one time reach the lane in consecutive cycles, one each."""
    env = await new_env(dut)
    env.check = False
    await env.run(4)
    now = env.cycle
    env.queue(window(1, 4 * (now + 60), 0b1))
    env.queue(marker(1, 4 * (now + 60)))
    env.queue(marker(1, 4 * (now + 60)))
    seen = await watch(env, 80)
    assert sorted(seen) == [now + 52, now + 53]
    assert seen[now + 52].markers == {1} and sorted(seen[now + 52].windows) == [8]
    assert seen[now + 53].markers == {1} and not seen[now + 53].windows


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_two_windows_on_one_tone(dut):
    """The second of two windows on one tone in one cycle follows a cycle later, gap-muted."""
    env = await new_env(dut)
    env.check = False
    await env.run(4)
    now = env.cycle
    env.queue(window(1, 4 * (now + 60), 0b11))
    env.queue(window(1, 4 * (now + 60) + 3, 0b10, 40))
    seen = await watch(env, 80)
    assert sorted(seen) == [now + 52, now + 53]
    assert sorted(seen[now + 52].windows) == [8, 9]
    second = seen[now + 53].windows
    assert sorted(second) == [9] and second[9].gap == 1 and second[9].len_m1 == 40


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_core_reset_in_traffic(dut):
    """A core reset in traffic clears queues and arm stages and keeps the timebase and counters."""
    env = await new_env(dut, seed=5)
    streams = RandomStreams(env)
    env.results_hook = streams
    await env.run(300)

    # Core reset for three cycles; the model runs the first of them, whose
    # outputs still come from before the reset
    reset_cycle = env.cycle + 1
    dut.core_rst_n.value = 0
    await env.step()
    env.check_clean()
    dut.s_q_valid.value = 0
    timebase = int(dut.timebase.value.to_unsigned())
    for _ in range(2):
        assert int(dut.s_q_ready.value.to_unsigned()) == 0, "queue ready during a core reset"
        assert int(dut.lane_wake.value.to_unsigned()) == 0, "lane inputs during a core reset"
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
    assert int(dut.timebase.value.to_unsigned()) == timebase + 8, "timebase disturbed by the core reset"
    dut.core_rst_n.value = 1
    assert int(dut.s_q_ready.value.to_unsigned()) == 0, "queues ready in the first cycle after a core reset"
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    assert int(dut.s_q_ready.value.to_unsigned()) == (1 << NUM_LANES) - 1
    assert int(dut.timeline_empty.value) == 1

    # Late events count at release; unresolved ones reach the counter two
    # cycles after their decision, so those decided in the last two cycles
    # before the reset are cancelled with it
    late = [0] * NUM_LANES
    unresolved = [0] * NUM_LANES
    for report in env.model.reports:
        if report.name == "LATE" and report.cycle <= reset_cycle:
            late[report.lane] += 1
        if report.name == "UNRESOLVED" and report.cycle <= reset_cycle - 2:
            unresolved[report.lane] += 1
    assert sum(late) > 0 and sum(unresolved) > 0

    # Nothing from before the reset plays; new events do, and the counters
    # carry on from their old values
    fresh = TimelineEnv(dut, seed=6)
    fresh.model.late_count = late
    fresh.model.unresolved_count = unresolved
    now = int(dut.timebase.value.to_unsigned()) >> 2
    fresh.queue(pulse(0, 4 * (now + 40), 1))
    fresh.queue(pulse(8, 4 * now, 1))
    await fresh.drain()
    fresh.check_clean()
    assert 0 in fresh.presented[now + 32].tone_pulse
    await fresh.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rst_n_in_traffic(dut):
    """rst_n in traffic clears everything, and the register bus answers in the first cycle after it."""
    env = await new_env(dut, seed=7)
    env.results_hook = RandomStreams(env)
    await env.run(250)
    assert sum(env.model.late_count) > 0
    assert int(dut.late_info.value.to_unsigned()) != 0

    dut.rst_n.value = 0
    dut.s_q_valid.value = 0
    for _ in range(2):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert int(dut.s_q_ready.value.to_unsigned()) == 0, "queue ready during rst_n"
        assert int(dut.lane_wake.value.to_unsigned()) == 0, "lane inputs during rst_n"
    dut.rst_n.value = 1

    # First cycle after rst_n: timebase zero, a LANE_CNT read goes out now
    assert int(dut.timebase.value.to_unsigned()) == 0
    assert int(dut.late_info.value.to_unsigned()) == 0
    assert int(dut.timeline_empty.value) == 1
    dut.rb_addr.value = 0x100 + 8 * 3
    dut.rb_tl_req.value = 1
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rb_tl_req.value = 0
    assert int(dut.rb_tl_ack.value) == 1 and int(dut.rb_tl_rdata.value.to_unsigned()) == 0
    assert int(dut.timebase.value.to_unsigned()) == 4

    fresh = TimelineEnv(dut, seed=8)
    fresh.queue(pulse(3, 4 * 60, 0b1000))
    fresh.queue(pulse(3, 4 * 7, 0b0001))
    await fresh.drain()
    fresh.check_clean()
    assert 15 in fresh.presented[52].tone_pulse
    await fresh.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_late_info_clear(dut):
    """LATE_INFO keeps the first late event until late_clear re-arms it."""
    env = await new_env(dut)
    env.check = False
    await env.run(4)
    now = env.cycle
    env.queue(pulse(2, 4 * (now + 5) + 1, 1))
    env.queue(pulse(9, 4 * (now + 6) + 2, 1))
    await env.run(40)
    assert int(dut.late_info.value.to_unsigned()) == (2 << 48 | 4 * (now + 5) + 1)
    dut.late_clear.value = 1
    await env.step()
    dut.late_clear.value = 0
    now = env.cycle
    env.queue(pulse(20, 4 * now, 1))
    await env.run(20)
    assert int(dut.late_info.value.to_unsigned()) == (20 << 48 | 4 * now)


async def run_to_late_pulse(env, clear_delay=None, limit=60):
    """Run to the next ERR.LATE pulse and raise late_clear in its cycle (0) or the next (1)."""
    dut = env.dut
    for _ in range(limit):
        if int(dut.err_set.value.to_unsigned()) >> ERR_LATE & 1:
            break
        await env.step()
    else:
        raise AssertionError("no ERR.LATE pulse")
    if clear_delay == 1:
        await env.step()
    if clear_delay is not None:
        dut.late_clear.value = 1
    await env.step()
    dut.late_clear.value = 0
    await env.run(4)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_late_info_clear_meets_event(dut):
    """A clear in the cycle of an ERR.LATE pulse re-arms LATE_INFO for that event, one a cycle later does not."""
    env = await new_env(dut)
    env.check = False
    await env.run(4)
    lanes = []
    for lane, clear_delay in ((2, None), (20, 0), (9, None), (5, 1), (7, None)):
        now = env.cycle
        env.queue(pulse(lane, 4 * now + 1, 1))
        await run_to_late_pulse(env, clear_delay)
        lanes.append(int(dut.late_info.value.to_unsigned()) >> 48)
    # The first event, the one that met the clear, held through a later one
    # and through a clear after its own pulse, then the next one after that
    assert lanes == [2, 20, 20, 20, 7], f"LATE_INFO lanes {lanes}"


def gate_enables(dut):
    """Queue storage and arm slot gate enables of every lane, as two bit masks."""
    storage = 0
    slots = 0
    for lane in range(NUM_LANES):
        block = dut.g_lane[lane]
        storage |= int(block.u_queue.storage_en.value) << lane
        slots |= int(block.u_arm.slots_en.value) << lane
    return storage, slots


async def watch_gates(dut, seen):
    """Record the gate enables of each cycle in the middle of the cycle."""
    while True:
        await FallingEdge(dut.clk)
        seen[int(dut.timebase.value.to_unsigned()) >> 2] = gate_enables(dut)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_gates_follow_entries(dut):
    """Queue and slot gates open only while their lane holds or takes an entry.

    One pulse on XY line 2 with cycle C is written in cycle W well ahead, so
    it is released in C - 20 and leaves the arm stage in C - 10. Its queue
    gate is open from W to C - 20 and its slot gate from C - 20 to C - 9,
    because the decided group is held one cycle more. Every other gate stays
    shut, and all of them are shut while the timeline is idle.
    """
    env = await new_env(dut)
    seen = {}
    cocotb.start_soon(watch_gates(dut, seen))
    await env.run(20)
    write = env.cycle + 1
    target = write + 60
    env.queue(pulse(2, 4 * target + 1, 1), write)
    await env.run(90)
    env.check_clean()

    cycles = sorted(seen)
    idle = [cycle for cycle in cycles if cycle < write and seen[cycle] != (0, 0)]
    assert len(cycles) > 100 and not idle, f"gate open in an idle timeline in cycles {idle}"
    others = [cycle for cycle in cycles if (seen[cycle][0] | seen[cycle][1]) & ~(1 << 2)]
    assert not others, f"gate of another lane open in cycles {others}"
    open_storage = [cycle for cycle in cycles if seen[cycle][0]]
    open_slots = [cycle for cycle in cycles if seen[cycle][1]]
    assert open_storage == list(range(write, target - 20 + 1)), f"queue gate open in {open_storage}"
    assert open_slots == list(range(target - 20, target - 9 + 1)), f"slot gate open in {open_slots}"


def presented_windows(env, qubit):
    """Windows shown to one readout tone, in the order of their cycles."""
    return [(cycle, inputs.windows[qubit]) for cycle, inputs in sorted(env.presented.items())
            if qubit in inputs.windows]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_late_windows_keep_order(dut):
    """Late windows of several lengths never overtake, gap-mute or delay the on-time ones.

    The gap rule goes by queued times and lengths alone, a window never leaves
    the arm stage ahead of an older one of its tone, and every window carries
    its queued time and how many cycles after C - 8 it reaches the lane.
    """
    env = await new_env(dut, seed=7)
    await env.run(20)
    now = env.cycle
    long_time = 4 * (now + 40)
    on_time = long_time + 1024 + 16
    # Tone 0: a long window, then one late by order and one late by time
    # inside it, then an on-time window right at its gap limit
    env.queue(window(0, long_time, 0b1, 1023))
    env.queue(window(0, 4 * (now + 10), 0b1, 63))
    env.queue(window(0, 4 * (now + 33) + 1, 0b1, 199))
    env.queue(window(0, on_time, 0b1, 31))
    # Tone 1: a window long past its time, then an on-time one after it
    env.queue(window(0, 4 * (now + 25), 0b10, 400))
    env.queue(window(0, 4 * (now + 302), 0b10, 63))
    # Tone 2: a late 2,000-sample window whose end is still ahead, then an
    # on-time window after its gap limit
    late_long = 4 * (now + 290) + 2
    env.queue(window(0, late_long, 0b100, 1999))
    env.queue(window(0, late_long + 2000 + 16, 0b100, 31))
    await env.drain()
    env.check_clean()

    tone0 = presented_windows(env, 0)
    assert [item.time for _, item in tone0] == [long_time, 4 * (now + 10), 4 * (now + 33) + 1, on_time]
    assert [(item.late, item.gap) for _, item in tone0] == [(0, 0), (1, 1), (1, 1), (0, 0)]
    assert tone0[0][1].delay == 0 and tone0[3][1].delay == 0
    assert tone0[1][0] > tone0[0][0] and tone0[2][0] > tone0[1][0]
    tone1 = presented_windows(env, 1)
    assert [(item.late, item.gap) for _, item in tone1] == [(1, 0), (0, 0)]
    assert tone1[0][1].delay == tone1[0][0] + 8 - (now + 25)
    tone2 = presented_windows(env, 2)
    assert [(item.late, item.gap) for _, item in tone2] == [(1, 0), (0, 0)]
    assert [item.time for _, item in tone2] == [late_long, late_long + 2016]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_marker_shot_sweep(dut):
    """A marker swept across the windows around it: each window gets the shot of its place in line.

    Windows queued before the marker carry its shot parity, windows queued
    after it the next one, whichever of them reaches the lane first.
    """
    env = await new_env(dut, seed=8)
    await env.run(20)
    now = env.cycle
    expected = []
    parity = 0
    for step, offset in enumerate(range(-6, 7)):
        base = 4 * (now + 60 + 24 * step)
        env.queue(window(1, base + 1, 0b1, 63))
        env.queue(marker(1, base + 4 * offset))
        env.queue(window(1, base + 2 + 4 * max(offset, 0), 0b10, 31))
        expected.append((base + 1, parity))
        parity ^= 1
        expected.append((base + 2 + 4 * max(offset, 0), parity))
    await env.drain()
    env.check_clean()
    seen = sorted((item.time, item.shot) for qubit in (8, 9) for _, item in presented_windows(env, qubit))
    assert seen == sorted(expected), f"window shots {seen}, expected {sorted(expected)}"


def held_window_reference(windows, entry_lead=10, gap_samples=16):
    """Leave cycle, gap tones and lateness of windows of one feedline, by the timeline rules.

    ``windows`` are (time, tones, length) in queue order, every one released
    on time. A window leaves in C - 10 or in the cycle after the last older
    window that shares a tone with it. It is gap-muted on a tone where its
    time is below T' + N' + 16 of an earlier window of that tone, and it is
    late when it leaves after C - 10 and the gap does not mute every tone.
    """
    leaves = []
    limits = {}
    for index, (time, tones, length) in enumerate(windows):
        leave = (time >> 2) - entry_lead
        for older in range(index):
            if windows[older][1] & tones:
                leave = max(leave, leaves[older][0] + 1)
        gap = 0
        for tone in range(8):
            if tones >> tone & 1:
                if tone in limits and time < limits[tone]:
                    gap |= 1 << tone
                limits[tone] = max(limits.get(tone, 0), time + length + 1 + gap_samples)
        late = leave > (time >> 2) - entry_lead and gap != tones
        leaves.append((leave, gap, late))
    return leaves


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_held_windows_are_late(dut):
    """Windows held one and two cycles past C - 10 by an older window of a shared tone.

    A held window with a tone that the gap does not mute is late on every
    tone, keeps its queued time and is counted once. Held windows that the
    gap mutes on every tone are not late. Expected values come from the
    timeline rules in held_window_reference.
    """
    env = await new_env(dut)
    env.use_model = False
    await env.run(4)
    now = env.cycle
    line = 0
    lane = LANE_ACQ0 + line
    groups = []
    # Held one cycle: B shares tone 3 with A and is late on tone 0
    base = 4 * (now + 60)
    groups.append([(base, 0b1110, 99), (base + 2, 0b1001, 63)])
    # Held one and two cycles: each window shares a tone with the one before
    base = 4 * (now + 160)
    groups.append([(base, 0b0010, 31), (base + 1, 0b0110, 31), (base + 3, 0b0101, 31)])
    # Held one and two cycles with every tone shared: gap-muted, not late
    base = 4 * (now + 260)
    groups.append([(base, 0b0011, 99), (base + 1, 0b0010, 31), (base + 2, 0b0011, 31)])
    for group in groups:
        for time, tones, length in group:
            env.queue(window(line, time, tones, length))
    seen = await watch(env, 300)

    late_cycles = []
    late_times = []
    for group in groups:
        for (time, tones, length), (leave, gap, late) in zip(group, held_window_reference(group)):
            delay = leave - ((time >> 2) - 10)
            shown = seen.get(leave + 2)
            for tone in range(8):
                if not tones >> tone & 1:
                    continue
                got = shown.windows.get(8 * line + tone) if shown else None
                assert got is not None, f"window at {time:#x} not shown on tone {tone} in cycle {leave + 2}"
                want = (time, int(late), gap >> tone & 1, delay, tones)
                have = (got.time, got.late, got.gap, got.delay, got.mask)
                assert have == want, f"window at {time:#x} tone {tone}: (time, late, gap, delay, mask) " \
                                     f"{have}, expected {want}"
            if late:
                late_cycles.append(leave + 3)
                late_times.append(time)
    assert len(late_cycles) == 3 and len(set(late_cycles)) == 3

    # One ERR.LATE pulse per late window, with the other lane events of its
    # decision, and LATE_INFO holding the first of them
    assert env.err_cycles.get(ERR_LATE, []) == sorted(late_cycles), \
        f"ERR.LATE in cycles {env.err_cycles.get(ERR_LATE, [])}, expected {sorted(late_cycles)}"
    late_info = int(dut.late_info.value.to_unsigned())
    assert late_info == (lane << 48 | late_times[0]), f"LATE_INFO {late_info:x}"
    counts = await env.lane_counts()
    want = [(0, 0)] * NUM_LANES
    want[lane] = (len(late_cycles), 0)
    assert counts == want, f"LANE_CNT {counts}, expected {want}"
