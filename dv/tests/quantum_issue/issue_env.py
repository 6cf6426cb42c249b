"""Testbench environment of quantum issue.

The testbench feeds issue-FIFO entries with random gaps, plays the opcode
table (read data only in the cycle after a read, other cycles carry noise),
the 24 queues with random backpressure, the timebase, record credits and the
commit handshake. Inputs change on the falling edge and outputs are read just
before the rising edge.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from rqc_model.asm import OpEntry
from rqc_model.timeline import REBASE_LEAD
from rqc_model.isa import FifoEntry
from rqc_model.issue import NUM_LANES, TIME_MASK, Issue, QueueEvent, later_time, next_hop

CLOCK_PS = 2780
REBASE_SAMPLES = 4 * REBASE_LEAD
ACQ_LANES = (22, 23)
QUEUE_DEPTH = 32


class IssueEnv:
    def __init__(self, dut, table, seed=1, valid_prob=0.8, ready_prob=0.9, credits=32, reserve=0,
                 timebase=0x1000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.table = [entry.encode() if isinstance(entry, OpEntry) else int(entry) for entry in table]
        self.valid_prob = valid_prob
        self.ready_prob = ready_prob
        self.drain_prob = None
        self.stall_lanes = {}
        self.occupancy = [0] * NUM_LANES
        self.queue_ready = (1 << NUM_LANES) - 1
        self.max_occupancy = 0
        self.credits = credits
        self.initial_credits = credits
        self.reserve = reserve
        self.timebase = timebase
        # Timebase driven in each cycle, from cycle 0 on
        self.timebase_log = [timebase]
        self.cycle = 0
        self.to_send = []
        self.sent = 0
        self._valid = 0
        self._op_data = 0
        self._op_fresh = False
        self._run = 0
        self._run_seen = False
        self._jump = None
        self.run_cycle = None
        self.idle_seen = False
        self.copy_busy = 0
        self.commit_pending = 0
        self.writes = []
        self.reads = 0
        self.credit_takes = 0
        self.dup_reports = []
        self.record_drops = 0
        self.dropped_windows = 0
        self.rebase_times = []
        self.rebase_seen = []
        self.shot_returns = []
        self.at_shot = 0
        self.shot_policy = None
        self.cursor_start = None
        self.run_timebase = None
        self.busy_violations = []
        self.cycle_hook = None

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        dut.test_mode.value = 0
        dut.s_qi_valid.value = 0
        dut.s_qi_kind.value = 0
        dut.s_qi_data.value = 0
        dut.op_rd_data.value = 0
        # A queue is not ready in reset and in the first cycle after it, and
        # an empty one has entries to spare
        dut.m_q_ready.value = 0
        dut.m_q_spare.value = (1 << NUM_LANES) - 1
        dut.m_q_release.value = 0
        dut.run_pulse.value = 0
        dut.timebase.value = self.timebase
        dut.copy_busy.value = 0
        dut.commit_pending.value = 0
        dut.credits_free.value = self.credits
        dut.record_reserve.value = self.reserve
        # The last test stopped its clock on a falling edge. A clock that
        # started high would give a rising edge at once, in the same step as
        # rst_n falls, before the state gate's latch has seen the reset enable.
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1
        cocotb.start_soon(self._cycle_loop())
        await FallingEdge(dut.clk)

    def run(self):
        """RUN in the next cycle; CURSOR_START takes that cycle's timebase plus 192."""
        self._run = 1
        self.run_timebase = None
        self.cursor_start = None
        self._run_seen = False

    def jump_timebase(self, value):
        """Load the timebase with ``value`` in the next cycle, as an honoured SYNC does.

        A RUN asked for in the same step lands in the same cycle.
        """
        self._jump = value & TIME_MASK

    def drained(self):
        """True when a SYNC judged in the cycle just sampled would be honoured.

        Every entry is taken, issue is idle, the queues are empty and no RUN
        took effect in this cycle or the one before.
        """
        return (self.sent == len(self.to_send) and not self._valid and self.idle_seen
                and not any(self.occupancy)
                and (self.run_cycle is None or self.cycle - self.run_cycle >= 2))

    async def move_timebase(self, value, settle=3):
        """Move the timebase forward to ``value``, as if issue had idled until then.

        The real timebase steps one epoch of 2^32 samples in 2^30 cycles, so
        issue sees a cursor fall behind it one epoch at a time. We jump at most
        2^46 samples and then run ``settle`` cycles, which is enough for issue
        to see every cursor that it must pull up in the range where it does.
        The last jump lands on ``value``.
        """
        assert settle >= 2
        target = value & TIME_MASK
        while True:
            stop = next_hop((self.timebase + 4) & TIME_MASK, target)
            self.timebase = (stop - 4) & TIME_MASK
            await self.cycles(settle)
            if stop == target:
                return

    def send(self, entries):
        for entry in entries:
            if isinstance(entry, FifoEntry):
                self.to_send.append((entry.kind, entry.data))
            else:
                self.to_send.append(tuple(entry))

    async def _cycle_loop(self):
        dut = self.dut
        rng = self.rng
        drained = False
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self._jump is None:
                self.timebase = (self.timebase + 4) & TIME_MASK
            else:
                # A SYNC judged in the cycle before loads the timebase now
                if not drained:
                    raise AssertionError(f"cycle {self.cycle}: timebase jump while the block is not drained")
                self.timebase = self._jump
                self._jump = None
            dut.timebase.value = self.timebase
            self.timebase_log.append(self.timebase)
            dut.run_pulse.value = self._run
            if self._run:
                self.run_timebase = self.timebase
                self.run_cycle = self.cycle
            self._run = 0

            # Producer: hold an offered entry until it is taken
            if not self._valid and self.sent < len(self.to_send) and rng.random() < self.valid_prob:
                self._valid = 1
            if self._valid:
                kind, data = self.to_send[self.sent]
                dut.s_qi_kind.value = kind
                dut.s_qi_data.value = data
            dut.s_qi_valid.value = self._valid

            # Opcode table: data only in the cycle after a read
            dut.op_rd_data.value = self._op_data if self._op_fresh else rng.getrandbits(256)

            # Queues of 32 entries that the lanes drain at random; a stalled
            # lane drains nothing for a while, so its queue fills up. As in the
            # timeline, ready is registered and counts the writes and releases
            # of the cycle before, spare says two entries or more are free and
            # the release is that of this cycle.
            ready = self.queue_ready
            spare = 0
            release = 0
            for lane in range(NUM_LANES):
                probability = self.ready_prob if self.drain_prob is None else self.drain_prob[lane]
                if self.stall_lanes.get(lane, 0) > 0:
                    self.stall_lanes[lane] -= 1
                    probability = 0.0
                if self.occupancy[lane] and rng.random() < probability:
                    release |= 1 << lane
                if self.occupancy[lane] < QUEUE_DEPTH - 1:
                    spare |= 1 << lane
            dut.m_q_ready.value = ready
            dut.m_q_spare.value = spare
            dut.m_q_release.value = release
            dut.credits_free.value = self.credits
            dut.record_reserve.value = self.reserve
            dut.copy_busy.value = self.copy_busy
            dut.commit_pending.value = self.commit_pending
            if self.cycle_hook is not None:
                self.cycle_hook(self)

            await ReadOnly()
            self._sample(ready)
            self._queues(release)
            drained = self.drained()

    def _queues(self, release):
        """Take this cycle's releases off the queues and register their ready."""
        dut = self.dut
        for lane in range(NUM_LANES):
            self.occupancy[lane] -= release >> lane & 1
        self.max_occupancy = max(self.max_occupancy, max(self.occupancy))
        if not int(dut.rst_n.value) or not int(dut.core_rst_n.value):
            self.occupancy = [0] * NUM_LANES
            self.queue_ready = 0
        else:
            self.queue_ready = sum(1 << lane for lane in range(NUM_LANES) if self.occupancy[lane] < QUEUE_DEPTH)

    def _sample(self, ready):
        dut = self.dut
        if self._valid and int(dut.s_qi_ready.value):
            self.sent += 1
            self._valid = 0
        self.idle_seen = bool(int(dut.issue_idle.value))
        self._op_fresh = bool(int(dut.op_rd_en.value))
        if self._op_fresh:
            self._op_data = self.table[int(dut.op_rd_addr.value)]
            self.reads += 1
        valid = int(dut.m_q_valid.value)
        if valid:
            if valid & ~ready:
                raise AssertionError(f"cycle {self.cycle}: write to a queue that is not ready")
            entries = int(dut.m_q_entry.value)
            step = {}
            for lane in range(NUM_LANES):
                if valid >> lane & 1:
                    step[lane] = (entries >> (128 * lane)) & ((1 << 128) - 1)
            self.writes.append((self.cycle, step))
            for lane in step:
                self.occupancy[lane] += 1
                if lane in ACQ_LANES and (step[lane] >> 78) & 3 == 2 and not (step[lane] >> 22) & 1:
                    self.dropped_windows += 1
            if self.copy_busy:
                self.busy_violations.append(self.cycle)
        if self.copy_busy and int(dut.op_rd_en.value):
            self.busy_violations.append(self.cycle)
        take = int(dut.credit_take.value)
        taken = (take & 1) + (take >> 1)
        self.credit_takes += taken
        self.credits -= taken
        if self.credits < 0:
            raise AssertionError(f"cycle {self.cycle}: more credits taken than were free")
        errors = int(dut.err_set.value)
        if errors >> 5 & 1:
            self.dup_reports.append(int(dut.err_info.value) & 0xF)
        if errors >> 8 & 1:
            self.record_drops += 1
        at_shot = int(dut.issue_at_shot.value)
        if self.at_shot and not at_shot:
            # The cycle before this one released the boundary
            self.rebase_times.append(self.last_timebase)
        rebase = int(dut.rebase.value)
        if not self.rebase_seen or rebase != self.rebase_seen[-1][1]:
            self.rebase_seen.append((self.cycle, rebase))
        self.at_shot = at_shot
        self.last_timebase = self.timebase
        if at_shot and self.shot_policy is not None:
            self.shot_policy(self)
        if self.cursor_start is None and self.run_timebase is not None and self._run_seen:
            self.cursor_start = int(dut.cursor_start.value)
        self._run_seen = self.run_timebase is not None

    def restart(self, credits=32):
        """Forget what was sent and written, for a second run after a core reset."""
        self.to_send = []
        self.sent = 0
        self._valid = 0
        self.writes = []
        self.dup_reports = []
        self.record_drops = 0
        self.dropped_windows = 0
        self.credit_takes = 0
        self.rebase_times = []
        self.rebase_seen = []
        self.shot_returns = []
        self.credits = credits
        self.initial_credits = credits
        self.occupancy = [0] * NUM_LANES
        self.run_timebase = None
        self.cursor_start = None
        self._run_seen = False

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def drain(self, limit=20000):
        """Wait until every entry is taken and issue is idle."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if self.sent == len(self.to_send) and not self._valid and int(self.dut.issue_idle.value):
                await self.cycles(2)
                if int(self.dut.issue_idle.value):
                    return
        raise AssertionError(f"issue not idle after {limit} cycles ({self.sent}/{len(self.to_send)} sent)")

    async def wait_drained(self, limit=2000):
        """Wait until a SYNC would be honoured."""
        for _ in range(limit):
            if self.drained():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"block not drained after {limit} cycles")

    def issued_counts(self):
        value = int(self.dut.issued_count.value)
        return [(value >> (8 * qubit)) & 0xFF for qubit in range(16)]


def model_issue(env, entries, cursor, first_shot=0):
    """Expand the sent entries with the model, re-basing at shots as the testbench saw.

    ``first_shot`` is the number of boundaries the testbench saw before these entries.
    """
    returns = list(env.shot_returns[first_shot:])
    rebases = list(env.rebase_times[first_shot:])

    cursors = []

    def hook(issue, boundary):
        index = len(issue.shots) - 1
        if index < len(returns):
            issue.return_credit(returns[index])
        before = issue.cursor
        if index < len(rebases):
            issue.cursor = later_time(issue.cursor, (rebases[index] + REBASE_SAMPLES) & TIME_MASK)
        cursors.append((before, issue.cursor))

    model = Issue(env.table, cursor=cursor, credits=env.initial_credits, shot_hook=hook)
    model.expand([FifoEntry(kind, data, 0, 0) for kind, data in entries])
    model.boundary_cursors = cursors
    return model


def compare_rebase(env, model, cursor_start, label=""):
    """REBASE values seen since the RUN against the RUN cursor and the model's cursor after each boundary."""
    expected = [(0, cursor_start)] + [(index + 1, after) for index, (_, after) in enumerate(model.boundary_cursors)]
    seen = [(value >> 48, value & ((1 << 48) - 1)) for _, value in env.rebase_seen]
    # Values from before the RUN end at the last one with count zero and the RUN cursor
    starts = [index for index, entry in enumerate(seen) if entry == expected[0]]
    if not starts:
        return [f"{label} REBASE never showed the RUN cursor {cursor_start:#x} with count 0"]
    seen = seen[starts[-1]:]
    if seen != expected:
        for index, (got, want) in enumerate(zip(seen + [None] * len(expected), expected)):
            if got != want:
                return [f"{label} REBASE value {index} is {got}, expected (count, cursor) {want}"]
        return [f"{label} REBASE has {len(seen)} values, expected {len(expected)}"]
    return []


def compare_steps(env, model, label="", credit=True):
    """Written steps against the model's steps; returns a list of faults."""
    faults = []
    expected = [step for step in model.steps if step.events]
    got = env.writes
    for index, (step, (cycle, written)) in enumerate(zip(expected, got)):
        lanes = sorted(event.lane for event in step.events)
        if sorted(written) != lanes:
            faults.append(f"{label} step {index} (cycle {cycle}): lanes {sorted(written)}, expected {lanes}")
            break
        for event in step.events:
            value = written[event.lane]
            want = event
            if not credit and event.type == 2:
                want = QueueEvent(**{**event.__dict__, "win_credit": (value >> 22) & 1})
            if not want.matches(value):
                faults.append(
                    f"{label} step {index} (cycle {cycle}) lane {event.lane}: "
                    f"got {QueueEvent.decode(event.lane, value)}, expected {event}"
                )
        if len(faults) > 10:
            break
    if len(got) != len(expected):
        faults.append(f"{label} {len(got)} steps written, expected {len(expected)}")
    return faults
