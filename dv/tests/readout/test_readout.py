"""Readout feedlines against the fixed-point model, and assignment error against the erfc prediction."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from rqc_model import device, dsp, reference

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 1500

CLOCK_PS = 2780
LINES = 2
TONES = 8
QUBITS = LINES * TONES
RESET_CYCLES = 4
LMEM_READ_DELAY = 2
WEIGHT_SEL = 80
WINDOW_GAP = 16
MARKER_LIMIT = 24
MAX_REPORTED = 12
SHOTS = 2000
CONFIDENCE = 0.999

WINDOW_FIELDS = (
    ("win_pos", 2, "pos"),
    ("win_len", 12, "len_m1"),
    ("win_wstart", 10, "wstart"),
    ("win_late", 1, "late"),
    ("win_gap", 1, "gap"),
    ("win_first", 1, "first"),
    ("win_mask", 8, "mask"),
    ("win_credit", 1, "credit"),
    ("win_shot", 1, "shot"),
    ("win_time", 48, "time"),
    ("win_delay", 11, "delay"),
)


def pack(values, width):
    word = 0
    for n, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * n)
    return word


def field(word, width, index, signed=False):
    value = (word >> (width * index)) & ((1 << width) - 1)
    return dsp.signed(value, width) if signed else value


class ReadoutBench:
    """Drives both feedlines and checks every result against two Feedline models."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.failures = []
        self.cycle = 0
        self.freq = [0] * QUBITS
        self.acc0 = [0] * QUBITS
        self.timebase0 = 0
        self.lines = []
        self.written = {}
        self.lmem_expect = {}
        self.markers = []
        self.seen_markers = []
        self.busy_needed = [set() for _ in range(LINES)]
        self.results = []
        self.windows_presented = 0
        self.adc_pool = []
        self.last_written = {}
        # Every tone in two-state mode unless a test sets the three-state ports
        dut.disc_mode.value = 0
        dut.disc2_cos.value = 0
        dut.disc2_sin.value = 0
        dut.disc2_thr.value = 0

    def fail(self, text):
        self.failures.append(text)

    async def start(self, weights, rot_cos, rot_sin, threshold, freq, acc0, weight_words=256):
        dut = self.dut
        self.freq = list(freq)
        self.acc0 = list(acc0)
        self.timebase0 = int(self.rng.integers(0, 1 << 46)) & ~3
        self.lines = [dsp.Feedline(TONES, weights[TONES * line:TONES * (line + 1)],
                                   rot_cos[TONES * line:TONES * (line + 1)],
                                   rot_sin[TONES * line:TONES * (line + 1)],
                                   threshold[TONES * line:TONES * (line + 1)])
                      for line in range(LINES)]
        self.write("core_rst_n", 0)
        dut.gate_en.value = (1 << LINES) - 1
        dut.ro_freq_load.value = 0
        dut.disc_cos.value = pack(rot_cos, 16)
        dut.disc_sin.value = pack(rot_sin, 16)
        dut.disc_thr.value = pack(threshold, 32)
        dut.marker_valid.value = 0
        dut.lmem_req.value = 0
        dut.lmem_we.value = 0
        dut.lmem_sel.value = 0
        dut.lmem_addr.value = 0
        dut.lmem_wdata.value = 0
        self.drive_windows({})
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        # rst_n opens the frequency gate, whose twin judges every edge, and
        # the frequency may change only in reset or with its load strobe, so
        # both change in a low phase of the running clock. The previous test
        # stopped the clock with rst_n high.
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.ro_freq.value = 0
        for _ in range(RESET_CYCLES):
            await FallingEdge(dut.clk)
        # The frequencies arrive as the bank hands them over in a commit copy,
        # with the load strobe, a cycle before they are active
        dut.rst_n.value = 1
        dut.ro_freq.value = pack(freq, 32)
        dut.ro_freq_load.value = 1
        await FallingEdge(dut.clk)
        dut.ro_freq_load.value = 0
        await self.load_weights(weights, weight_words)

    async def load_weights(self, weights, words):
        ops = []
        for q in range(QUBITS):
            for address, value in enumerate(dsp.weight_words(weights[q])[:words]):
                ops.append((True, WEIGHT_SEL + q, address, value))
                self.written[(WEIGHT_SEL + q, address)] = value
        for n in self.rng.choice(len(ops), size=24, replace=False):
            _, sel, address, _ = ops[n]
            ops.append((False, sel, address, 0))
        ops.append((False, 3, 9, 0))
        for op in ops:
            await self.step(lmem=op)
        for _ in range(LMEM_READ_DELAY + 1):
            await self.step()

    # One cycle

    def acc(self, cycle):
        return [(a + 4 * f * cycle) & dsp.MASK32 for a, f in zip(self.acc0, self.freq)]

    async def step(self, windows=None, markers=(), adc=None, lmem=None, core_reset=False):
        """Present the inputs of the current cycle and check its outputs.

        windows maps a readout tone to a WindowEvent, adc holds the four
        (I, Q) samples of each feedline (random when not given).
        """
        dut = self.dut
        await FallingEdge(dut.clk)
        snapshot = self.snapshot()
        self.write("core_rst_n", int(not core_reset))
        if core_reset:
            for needed in self.busy_needed:
                needed.clear()
        windows = windows or {}
        if adc is None:
            adc = self.random_adc()
        timebase = self.timebase0 + 4 * self.cycle
        acc = self.acc(self.cycle)
        dut.timebase.value = timebase
        dut.ro_acc.value = pack(acc, 32)
        dut.adc_data.value = sum(device.pack_adc_word(adc[line]) << (96 * line) for line in range(LINES))
        self.write("marker_valid", sum(1 << line for line in markers))
        for event in windows.values():
            if event.time is None:
                event.time = timebase + 4 * (dsp.LANE_LEAD - event.delay) + event.pos
        self.drive_windows(windows)
        self.drive_lmem(lmem)
        for q, event in ({} if core_reset else windows).items():
            line = q // TONES
            last = self.cycle + dsp.LANE_LEAD + ((event.pos + event.length - 1) >> 2)
            self.busy_needed[line].update(range(self.cycle + 1, last + dsp.RESULT_DELAY))
            self.windows_presented += 1

        expected = {}
        for line in range(LINES):
            line_windows = {q - TONES * line: e for q, e in windows.items() if q // TONES == line}
            results = self.lines[line].step(adc[line], acc[TONES * line:TONES * (line + 1)],
                                            self.freq[TONES * line:TONES * (line + 1)], timebase,
                                            line_windows, line in markers, core_reset)
            for result in results:
                expected[TONES * line + result.tone] = result
        self.check_cycle(snapshot, expected)
        self.cycle += 1

    def random_adc(self):
        if not self.adc_pool:
            block = self.rng.integers(-2048, 2048, size=(1024, LINES, 4, 2)).tolist()
            self.adc_pool = [[[tuple(sample) for sample in line] for line in cycle] for cycle in block]
        return self.adc_pool.pop()

    def write(self, name, value):
        """Write a signal only when its value changes."""
        if self.last_written.get(name) != value:
            getattr(self.dut, name).value = value
            self.last_written[name] = value

    def drive_windows(self, windows):
        dut = self.dut
        if not windows:
            self.write("win_valid", 0)
            return
        valid = 0
        for name, width, attribute in WINDOW_FIELDS:
            values = self.rng.integers(0, 1 << width, QUBITS)
            for q, event in windows.items():
                values[q] = int(getattr(event, attribute))
            getattr(dut, name).value = pack(values, width)
        for q in windows:
            valid |= 1 << q
        self.write("win_valid", valid)

    def drive_lmem(self, op):
        dut = self.dut
        if op is None:
            self.write("lmem_req", 0)
            return
        write, sel, address, value = op
        self.write("lmem_req", 1)
        dut.lmem_we.value = int(write)
        dut.lmem_sel.value = sel
        dut.lmem_addr.value = address
        dut.lmem_wdata.value = value if write else int(self.rng.integers(0, 1 << 62))
        if not write:
            self.lmem_expect[self.cycle + LMEM_READ_DELAY] = self.written.get((sel, address), 0)

    # Checks

    def snapshot(self):
        """Outputs of the current cycle, read before its inputs change (every output is registered)."""
        dut = self.dut
        values = {name: int(getattr(dut, name).value) for name in ("lmem_rdata", "res_marker", "busy",
                                                                 "res_valid", "res_marker_shot")}
        if values["res_valid"]:
            for name in ("res_bit", "res_late", "res_gap", "res_i", "res_q", "res_time", "res_record",
                         "res_record_gap", "res_mask", "res_credit", "res_shot"):
                values[name] = int(getattr(dut, name).value)
        return values

    def check_cycle(self, seen_values, expected):
        rdata = seen_values["lmem_rdata"]
        if rdata != self.lmem_expect.get(self.cycle, 0):
            self.fail(f"cycle {self.cycle} lmem_rdata expected {self.lmem_expect.get(self.cycle, 0):#x} "
                      f"seen {rdata:#x}")
        for line in range(LINES):
            if seen_values["res_marker"] >> line & 1:
                self.seen_markers.append((line, self.cycle, seen_values["res_marker_shot"] >> line & 1))
        for line in range(LINES):
            if self.cycle in self.busy_needed[line] and not seen_values["busy"] >> line & 1:
                self.fail(f"cycle {self.cycle} busy[{line}] low while a window of the line is in flight")
                self.busy_needed[line].clear()

        valid = seen_values["res_valid"]
        expected_valid = sum(1 << q for q in expected)
        if valid != expected_valid:
            self.fail(f"cycle {self.cycle} res_valid expected {expected_valid:#06x} seen {valid:#06x}")
        if not expected or not valid:
            return
        buses = seen_values
        for q, result in expected.items():
            seen = (field(buses["res_bit"], 1, q), field(buses["res_late"], 1, q),
                    field(buses["res_gap"], 1, q), field(buses["res_i"], 32, q, True),
                    field(buses["res_q"], 32, q, True), field(buses["res_time"], 48, q),
                    field(buses["res_record"], 1, q), field(buses["res_record_gap"], 1, q),
                    field(buses["res_mask"], 8, q), field(buses["res_credit"], 1, q),
                    field(buses["res_shot"], 1, q))
            want = (result.bit, int(result.late), int(result.gap), result.acc_i, result.acc_q,
                    result.time & ((1 << 48) - 1), int(result.record), int(result.record_gap), result.mask,
                    int(result.credit), int(result.shot))
            self.results.append((self.cycle, q, result, seen))
            if seen != want:
                self.fail(f"cycle {self.cycle} tone {q} result (bit, late, gap, I, Q, time, record, "
                          f"record gap, mask, credit, shot) expected {want} seen {seen}")

    def check_markers(self):
        self.markers = [(line, m) for line in range(LINES) for m in self.lines[line].markers]
        seen = list(self.seen_markers)
        for line, marker in self.markers:
            match = [s for s in seen if s[0] == line and marker.not_before <= s[1] <= marker.not_before
                     + MARKER_LIMIT]
            if match:
                seen.remove(match[0])
                if match[0][2] != marker.shot:
                    self.fail(f"line {line} marker in cycle {match[0][1]} closes shot parity "
                              f"{match[0][2]}, the model says {marker.shot}")
            else:
                self.fail(f"line {line} marker presented in cycle {marker.presented} not seen from cycle "
                          f"{marker.not_before} to {marker.not_before + MARKER_LIMIT}")
        for line, cycle, _ in seen:
            self.fail(f"line {line} res_marker in cycle {cycle} without a marker in order")
        for line, model in enumerate(self.lines):
            for cycle, tone in model.order_faults:
                self.fail(f"line {line} tone {tone}: the window presented in cycle {cycle} would report "
                          f"before an earlier one, which the stimulus must not do")

    def finish(self, what):
        self.check_markers()
        if self.failures:
            shown = "\n  ".join(self.failures[:MAX_REPORTED])
            more = len(self.failures) - MAX_REPORTED
            tail = f"\n  ... and {more} more" if more > 0 else ""
            raise AssertionError(f"{what}: {len(self.failures)} mismatches\n  {shown}{tail}")

    # Stimulus

    async def run(self, schedule, cycles):
        """schedule maps a cycle offset to (windows, markers)."""
        for offset in range(cycles):
            windows, markers = schedule.get(offset, ({}, ()))
            await self.step(windows, markers)

    def random_window(self, pos, length=None, late=False, gap=False):
        rng = self.rng
        if length is None:
            roll = rng.random()
            if roll < 0.3:
                length = 32
            elif roll < 0.35:
                length = 4096
            else:
                length = int(rng.integers(33, 600))
        wstart = int(rng.integers(1000, 1024)) if rng.random() < 0.3 else int(rng.integers(1024))
        return dsp.WindowEvent(pos, length - 1, wstart, late, gap, bool(rng.integers(2)),
                               int(rng.integers(256)), bool(rng.integers(2)))


def random_setup(rng):
    weights = [[(int(i), int(q)) for i, q in rng.integers(-32768, 32768, size=(1024, 2))]
               for _ in range(QUBITS)]
    rot_cos = [int(x) for x in rng.integers(-32768, 32768, QUBITS)]
    rot_sin = [int(x) for x in rng.integers(-32768, 32768, QUBITS)]
    threshold = [int(x) for x in rng.integers(-(1 << 24), 1 << 24, QUBITS)]
    freq = [int(x) for x in rng.integers(0, 1 << 32, QUBITS)]
    acc0 = [int(x) for x in rng.integers(0, 1 << 32, QUBITS)]
    return weights, rot_cos, rot_sin, threshold, freq, acc0


async def random_bench(dut, seed):
    bench = ReadoutBench(dut, seed)
    await bench.start(*random_setup(bench.rng))
    return bench


def window_schedule(bench, cycles, rate, late_rate=0.0, gap_rate=0.0, marker_rate=0.0):
    """Random windows that keep the window gap on every tone, plus markers."""
    rng = bench.rng
    free_from = [0] * QUBITS
    schedule = {}
    for offset in range(cycles):
        windows = {}
        for q in range(QUBITS):
            if rng.random() >= rate:
                continue
            pos = int(rng.integers(4))
            start = 4 * (offset + dsp.LANE_LEAD) + pos
            if start < free_from[q]:
                continue
            event = bench.random_window(pos, late=rng.random() < late_rate, gap=rng.random() < gap_rate)
            windows[q] = event
            free_from[q] = start + event.length + WINDOW_GAP
        markers = tuple(line for line in range(LINES) if rng.random() < marker_rate)
        if windows or markers:
            schedule[offset] = (windows, markers)
    return schedule


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_windows(dut):
    """Random windows at every alignment and length, every result bit-exact at W + 9."""
    bench = await random_bench(dut, 21)
    schedule = window_schedule(bench, 3000, rate=0.02, marker_rate=0.005)
    await bench.run(schedule, 3000 + 1100)
    dut._log.info("%d windows, %d results checked", bench.windows_presented, len(bench.results))
    if len(bench.results) != bench.windows_presented:
        bench.fail(f"{bench.windows_presented} windows presented but {len(bench.results)} results expected")
    bench.finish("random windows")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def length_limits(dut):
    """32-sample windows at all four positions on every tone and 4,096-sample windows."""
    bench = await random_bench(dut, 22)
    schedule = {}
    for q in range(QUBITS):
        for pos in range(4):
            offset = 12 * pos + q % 3
            windows = schedule.setdefault(offset, ({}, ()))[0]
            windows[q] = bench.random_window(pos, length=32)
    for q, pos in ((0, 3), (9, 1), (14, 0), (5, 2)):
        schedule.setdefault(60, ({}, ()))[0][q] = bench.random_window(pos, length=4096)
    await bench.run(schedule, 60 + 1024 + 30)
    bench.finish("length limits")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def full_scale_accumulation(dut):
    """4,096-sample windows of a full-scale square tone matched to full-scale complex weights."""
    bench = ReadoutBench(dut, 23)
    rng = bench.rng
    weights = [[(32767, 32767)] * 1024 for _ in range(QUBITS)]
    freq = [int(x) for x in rng.integers(0, 1 << 32, QUBITS)]
    acc0 = [int(x) for x in rng.integers(0, 1 << 32, QUBITS)]
    rotation = [32767] * QUBITS
    await bench.start(weights, rotation, [0] * QUBITS, [0] * QUBITS, freq, acc0)
    start = bench.cycle + 10
    windows = {q: dsp.WindowEvent(q % 4, 4095, 0, first=True, mask=1 << (q % 8)) for q in range(QUBITS)}
    for _ in range(1024 + 20):
        cycle = bench.cycle
        adc = []
        for line in range(LINES):
            q = TONES * line + line
            samples = []
            for k in range(4):
                phase = (bench.acc(cycle)[q] + k * freq[q]) & dsp.MASK32
                angle = 2 * np.pi * phase / 2.0**32 + np.pi / 4
                samples.append((2047 if np.cos(angle) >= 0 else -2048, 2047 if np.sin(angle) >= 0 else -2048))
            adc.append(samples)
        await bench.step(windows if cycle == start - dsp.LANE_LEAD else None, (), adc)
    biggest = max((max(abs(r.acc_i), abs(r.acc_q)) for _, _, r, _ in bench.results), default=0)
    dut._log.info("largest accumulator %d (%.3f of the 32-bit range)", biggest, biggest / 2**31)
    if biggest < 2**29:
        bench.fail(f"the largest accumulator reached only {biggest}")
    bench.finish("full-scale accumulation")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def muted_windows(dut):
    """Late and gap windows complete at their end with zero accumulators and their flag."""
    bench = await random_bench(dut, 24)
    schedule = {}
    for q in range(QUBITS):
        pos = q % 4
        offset = 3 * q
        schedule.setdefault(offset, ({}, ()))[0][q] = bench.random_window(pos, length=64 + q, late=True)
        running = offset + 40
        schedule.setdefault(running, ({}, ()))[0][q] = bench.random_window(pos, length=200)
        overlap = running + 10 + q % 3
        schedule.setdefault(overlap, ({}, ()))[0][q] = bench.random_window((pos + 1) % 4, length=48,
                                                                            gap=True)
    await bench.run(schedule, 3 * QUBITS + 40 + 80 + 40)
    muted = [r for _, _, r, _ in bench.results if r.late or r.gap]
    if len(muted) != 2 * QUBITS:
        bench.fail(f"{len(muted)} muted results expected by the model, the stimulus has {2 * QUBITS}")
    bench.finish("muted windows")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def markers_after_results(dut):
    """A shot marker leaves after the results of every window that entered before it."""
    bench = await random_bench(dut, 25)
    schedule = {}
    for shot in range(6):
        base = 80 * shot
        for q in range(QUBITS):
            if bench.rng.random() < 0.7:
                schedule.setdefault(base + q % 5, ({}, ()))[0][q] = bench.random_window(
                    int(bench.rng.integers(4)), length=int(bench.rng.integers(32, 200)))
        schedule.setdefault(base + 6, ({}, ()))
        schedule[base + 6] = (schedule[base + 6][0], (0, 1))
    schedule.setdefault(500, ({}, ()))
    schedule[500] = ({}, (0,))
    await bench.run(schedule, 560)
    modelled = sum(len(line.markers) for line in bench.lines)
    if modelled != 13:
        bench.fail(f"{modelled} markers reached the model, the stimulus has 13")
    bench.finish("markers")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_mid_window(dut):
    """A core reset drops every window in flight, and a window right after it runs normally."""
    bench = await random_bench(dut, 26)
    schedule = window_schedule(bench, 300, rate=0.05)
    await bench.run(schedule, 300)
    in_flight = sum(len(active) for line in bench.lines for active in line.active)
    if in_flight == 0:
        bench.fail("no window was in flight at the core reset")
    for _ in range(4):
        await bench.step({3: bench.random_window(1, length=40)}, core_reset=True)
    clear = dsp.LANE_LEAD + 4 + WINDOW_GAP // 4
    after = {offset + clear: entry for offset, entry in window_schedule(bench, 200, rate=0.03).items()}
    after[0] = ({q: bench.random_window(q % 4, length=32) for q in range(QUBITS)}, ())
    await bench.run(after, 200 + 1100)
    dut._log.info("%d windows in flight at the core reset", in_flight)
    bench.finish("core reset")


def window_at(bench, cycle, event):
    """Fill in the queued time of a window that reaches the lane in ``cycle``, delay cycles late."""
    event.time = bench.timebase0 + 4 * (cycle + dsp.LANE_LEAD - event.delay) + event.pos
    return event


class ToneOrder:
    """Windows per tone as the timeline would present them: in line order, with the gap limit kept."""

    def __init__(self, bench):
        self.bench = bench
        self.schedule = {}
        self.presented = [[] for _ in range(QUBITS)]
        self.limit = [0] * QUBITS

    def add(self, offset, q, event):
        """Present ``event`` on tone q in cycle offset; its time must already be set."""
        self.schedule.setdefault(offset, ({}, ()))[0][q] = event
        self.presented[q].append(event)
        self.limit[q] = max(self.limit[q], event.time + event.length + WINDOW_GAP)

    def first_clear(self, q, delay, pos, not_before):
        """First offset, from not_before, at which a window with this delay and position clears the gap."""
        base = self.bench.timebase0 + 4 * (self.bench.cycle + dsp.LANE_LEAD - delay) + pos
        return max(not_before, -((base - self.limit[q]) // 4))

    def check(self):
        reported = [[] for _ in range(QUBITS)]
        for _, q, result, _ in self.bench.results:
            reported[q].append(result.time)
        for q in range(QUBITS):
            want = [event.time for event in self.presented[q]]
            if reported[q] != want:
                self.bench.fail(f"tone {q} results in order {reported[q]}, windows in order {want}")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def late_windows_in_order(dut):
    """Late windows of several lengths, then on-time ones, on every tone: results keep window order.

    Each tone runs a long window. Behind it come a window late by order, a
    window long past its time and a late window that can still keep its own
    end, all three gap-muted, then an on-time window right at the gap limit,
    a late window clear of the gap that is still muted, and an on-time window.
    """
    bench = await random_bench(dut, 27)
    order = ToneOrder(bench)
    start = bench.cycle
    for q in range(QUBITS):
        pos = q % 4
        offset = 2 * q
        order.add(offset, q, window_at(bench, start + offset,
                                       bench.random_window(pos, length=(64, 400, 1024)[q % 3])))
        for when, delay, length in ((offset + 1, 3, 32 + 8 * q), (offset + 2, 0, 128),
                                    (offset + 3, 2047, 100 + q)):
            event = bench.random_window((pos + when) % 4, length=length, late=True, gap=True)
            event.delay = delay
            window_at(bench, start + when, event)
            if delay == 2047:
                event.time -= 4 * 5000
            order.add(when, q, event)
        on_time = bench.random_window(0, length=48)
        after = order.first_clear(q, 0, 3, offset + 4)
        on_time.pos = order.limit[q] - (bench.timebase0 + 4 * (start + after + dsp.LANE_LEAD))
        if on_time.pos < 0 or on_time.pos > 3:
            on_time.pos = 0
        order.add(after, q, window_at(bench, start + after, on_time))
        late = bench.random_window(1, length=32 + 4 * q, late=True)
        late.delay = 6
        tail = order.first_clear(q, 6, 1, after + 1)
        order.add(tail, q, window_at(bench, start + tail, late))
        last = order.first_clear(q, 0, 2, tail + 1)
        order.add(last, q, window_at(bench, start + last, bench.random_window(2, length=64)))
    await bench.run(order.schedule, max(order.schedule) + 1100)
    order.check()
    windows = sum(len(events) for events in order.presented)
    if len(bench.results) != windows:
        bench.fail(f"{len(bench.results)} results for {windows} windows")
    bench.finish("late windows in order")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def marker_shot_sweep(dut):
    """A marker swept across window reports: every report and marker carries its shot parity.

    A 200-sample window on tone 0 holds each marker back. A short window on
    tone 1, queued before or after the marker, reports before it, in the same
    cycle or after it as the sweep goes on. Each window carries the parity of
    its place in line, and each marker that of the shot it closes.
    """
    bench = await random_bench(dut, 28)
    schedule = {}
    parity = [0] * LINES
    offsets = range(-10, 26)
    for step, offset in enumerate(offsets):
        base = 100 * step
        marker_at = base + 20
        for line in range(LINES):
            q0 = TONES * line
            holder = bench.random_window(line, length=200)
            holder.shot = parity[line]
            schedule.setdefault(base, ({}, ()))[0][q0] = holder
            entry = schedule.setdefault(marker_at, ({}, ()))
            schedule[marker_at] = (entry[0], tuple(sorted(set(entry[1]) | {line})))
            short = bench.random_window(step % 4, length=32)
            short.shot = parity[line] ^ int(offset >= 0)
            schedule.setdefault(marker_at + offset, ({}, ()))[0][q0 + 1] = short
            parity[line] ^= 1
    await bench.run(schedule, 100 * len(offsets) + 80)
    if len(bench.results) != 2 * LINES * len(offsets):
        bench.fail(f"{len(bench.results)} results for {2 * LINES * len(offsets)} windows")
    crossed = 0
    reported = {(q, result.time): cycle for cycle, q, result, _ in bench.results}
    for line, cycle, _ in bench.seen_markers:
        crossed += any(q % TONES == 1 and q // TONES == line and cycle - 5 <= when <= cycle
                       for (q, _), when in reported.items())
    dut._log.info("%d markers met a short window's report within five cycles", crossed)
    if crossed == 0:
        bench.fail("no short window reported near its marker, the sweep missed the crossing")
    bench.finish("marker shot sweep")


class SplitWindows:
    """Multi-tone windows, one tone of which waits behind a long earlier window of its own.

    Each case puts a 1,024-sample window on the waiting tone and then a
    window on several tones of the line that is muted on that tone, by the
    gap or late. The muted tone reports after the long window, well after
    the window's other tones.
    """

    HOLDER_LENGTH = 1024

    def __init__(self, bench):
        self.bench = bench
        self.schedule = {}
        self.windows = []

    def add(self, offset, events):
        entry = self.schedule.setdefault(offset, ({}, ()))
        entry[0].update(events)

    def holder(self, q, offset=0, length=HOLDER_LENGTH):
        self.add(offset, {q: self.bench.random_window(0, length=length)})

    def window(self, line, tones, offset, length=64, pos=1, gap=(), late=False, delay=0):
        """A window on ``tones`` of ``line``, muted by the gap on the tones in ``gap`` or late on all."""
        mask = sum(1 << t for t in tones)
        wstart = int(self.bench.rng.integers(1024))
        events = {}
        for t in tones:
            event = dsp.WindowEvent(pos, length - 1, wstart, late, t in gap, t == min(tones), mask, True,
                                    delay=delay)
            if late:
                window_at(self.bench, self.bench.cycle + offset, event)
            events[TONES * line + t] = event
        self.add(offset, events)
        self.windows.append(events)

    async def run(self):
        await self.bench.run(self.schedule, max(self.schedule) + self.HOLDER_LENGTH // 4 + 40)
        self.check()

    def check(self):
        """Each window has one record tone, and the record built from its report holds every tone.

        The record is assembled from the outputs the way results builds it:
        the reports of the record tone's cycle on its mask's tones with the
        same mask give the bits when the record tone ran, late is the record
        tone's and gap its record gap. It must hold the model's bit of every
        tone of the window, and the late and gap flags of any of them.
        """
        bench = self.bench
        by_cycle = {}
        for cycle, q, _, seen in bench.results:
            by_cycle.setdefault(cycle, {})[q] = seen
        for events in self.windows:
            tones = sorted(events)
            line = tones[0] // TONES
            head = events[tones[0]]
            own = {q: r for _, q, r, _ in bench.results if q in events and r.time == head.time}
            if len(own) != len(tones):
                bench.fail(f"window at {head.time} on {tones}: {len(own)} of its tones reported")
                continue
            want = (head.mask, sum(own[q].bit << (q % TONES) for q in tones),
                    int(any(r.late for r in own.values())), int(any(r.gap for r in own.values())))
            builders = [(cycle, q, seen) for cycle, q, _, seen in bench.results
                        if q in events and seen[5] == head.time & ((1 << 48) - 1) and seen[6]]
            if len(builders) != 1:
                bench.fail(f"window at {head.time} on {tones}: {len(builders)} record tones")
                continue
            cycle, q, seen = builders[0]
            bits = 0
            if not (seen[1] or seen[2]):
                for t in range(TONES):
                    other = by_cycle[cycle].get(TONES * line + t)
                    if head.mask >> t & 1 and other is not None and other[8] == seen[8]:
                        bits |= other[0] << t
            got = (seen[8], bits, seen[1], seen[7])
            if got != want:
                bench.fail(f"window at {head.time} on {tones}: record (mask, bits, late, gap) {got}, "
                           f"expected {want}")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def split_two_tone_windows(dut):
    """Two-tone windows whose muted tone waits behind a long window: the record holds both tones.

    Feedline 0 has gap-muted windows whose waiting tone is the higher one,
    one of them ending in the cycle the waiting tone's long window ends, and
    a late window waiting on its higher tone. Feedline 1 has the same with
    the waiting tone the lower one, which then does not build the record of
    the gap-muted window.
    """
    bench = await random_bench(dut, 41)
    split = SplitWindows(bench)
    split.holder(1)
    split.window(0, (0, 1), 10, gap=(1,))
    split.holder(3, length=128)
    split.window(0, (2, 3), 16, length=64, pos=0, gap=(3,))
    split.holder(5)
    split.window(0, (4, 5), 50, late=True, delay=30, gap=(5,))
    split.holder(TONES + 0)
    split.window(1, (0, 1), 12, gap=(0,))
    split.holder(TONES + 2)
    split.window(1, (2, 3), 40, late=True, delay=20, gap=(2,))
    await split.run()
    bench.finish("split two-tone windows")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def split_three_tone_windows(dut):
    """Three-tone windows whose muted tone waits behind a long window: the record holds all three.

    Gap-muted on feedline 0, with the waiting tone the highest and then the
    lowest of the window, and late on feedline 1, with the waiting tone the
    middle and then the lowest one.
    """
    bench = await random_bench(dut, 42)
    split = SplitWindows(bench)
    split.holder(2)
    split.window(0, (0, 1, 2), 9, gap=(2,))
    split.holder(3)
    split.window(0, (3, 4, 6), 20, length=96, pos=2, gap=(3,))
    split.holder(TONES + 1)
    split.window(1, (0, 1, 2), 45, late=True, delay=25, gap=(1,))
    split.holder(TONES + 3)
    split.window(1, (3, 5, 7), 60, late=True, delay=50, gap=(3,))
    await split.run()
    bench.finish("split three-tone windows")


def device_responses(rng):
    """State responses per readout tone, with separations that give error rates of 0.4% to 17%."""
    responses = []
    for q in range(QUBITS):
        separation = 25 + 3 * q
        axis = rng.uniform(0, 2 * np.pi)
        centre = 40 * np.exp(1j * rng.uniform(0, 2 * np.pi))
        half = separation / 2 * np.exp(1j * axis)
        responses.append((centre - half, centre + half))
    return responses


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def assignment_error(dut):
    """2,000 shots of 32-cycle windows on the device's noisy tones match the erfc prediction."""
    rng = np.random.default_rng(31)
    dev = device.Device(seed=32, response=device_responses(rng), noise_sigma=150.0)
    experiment = device.ReadoutExperiment(dev)
    bench = ReadoutBench(dut, 33)
    window_words = experiment.window_samples // 4
    weights = [[(experiment.weight, 0)] * 1024 for _ in range(QUBITS)]
    await bench.start(weights, experiment.rot_cos, experiment.rot_sin, experiment.threshold,
                      experiment.freq, experiment.acc0, weight_words=window_words)

    first = bench.cycle + dsp.LANE_LEAD + 2
    shots = []
    adc_stream = {}
    for shot in range(SHOTS):
        start = first + shot * experiment.spacing_cycles
        states = [int(s) for s in rng.integers(0, 2, QUBITS)]
        shots.append((start, states))
        for line in range(LINES):
            samples = experiment.shot_adc(line, start, states[TONES * line:TONES * (line + 1)])
            for c in range(experiment.spacing_cycles):
                adc_stream.setdefault(start + c, [None] * LINES)[line] = [
                    (int(samples[4 * c + k][0]), int(samples[4 * c + k][1])) for k in range(4)]
    presents = {start - dsp.LANE_LEAD: shot for shot, (start, _) in enumerate(shots)}
    quiet = [[(0, 0)] * 4 for _ in range(LINES)]
    last = shots[-1][0] + experiment.spacing_cycles + dsp.RESULT_DELAY + 4
    while bench.cycle < last:
        cycle = bench.cycle
        windows = {}
        if cycle in presents:
            windows = {q: dsp.WindowEvent(0, experiment.window_samples - 1, 0, first=q % TONES == 0,
                                          mask=0xFF, credit=True) for q in range(QUBITS)}
        await bench.step(windows, (), adc_stream.get(cycle, quiet))

    by_start = {start: states for start, states in shots}
    errors = np.zeros(QUBITS)
    predicted = np.zeros(QUBITS)
    counted = np.zeros(QUBITS)
    windows = [[] for _ in range(QUBITS)]
    for cycle, q, result, seen in bench.results:
        start = cycle - dsp.RESULT_DELAY - experiment.window_cycles + 1
        excited = by_start[start][q]
        errors[q] += seen[0] != excited
        windows[q].append((start, excited))
        counted[q] += 1
    for q in range(QUBITS):
        if windows[q]:
            starts, excited = zip(*windows[q])
            predicted[q] = experiment.error_probabilities(q, starts, excited).sum()
    for q in range(QUBITS):
        if counted[q] != SHOTS:
            bench.fail(f"tone {q}: {int(counted[q])} results for {SHOTS} shots")
            continue
        probability = predicted[q] / SHOTS
        low, high = reference.binomial_bounds(SHOTS, probability, CONFIDENCE)
        dut._log.info("tone %2d: %4d errors, erfc predicts %.1f, bounds %d to %d", q, errors[q],
                      predicted[q], low, high)
        if not low <= errors[q] <= high:
            bench.fail(f"tone {q}: {int(errors[q])} assignment errors in {SHOTS} shots, erfc predicts "
                       f"{predicted[q]:.1f} with {CONFIDENCE:.1%} bounds {low} to {high}")
    bench.finish("assignment error")
