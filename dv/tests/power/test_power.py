"""Power manager unit tests: gate enables, gated clocks and activity counters.

Expected enables and counts follow the power manager's rules in the
microarchitecture notes, written out here independently of the RTL.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 100

LANES = 24
FLUX_LANES = range(6, 22)
ACTIVITY = 0x200
CLOCK_NS = 4
ALL = (1 << LANES) - 1


def select_lane(sel):
    """Lane opened by a lane memory select, or None."""
    if sel < 64:
        tone = sel >> 1
        return tone // 4 if tone < 16 else 4 + (tone - 16) // 8
    if sel < 80:
        return 6 + sel - 64
    if sel < 96:
        return 22 + (sel - 80) // 8
    return None


class PowerEnv:
    """Drives rqc_power one cycle at a time and predicts every gate."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.inputs = {}
        self.requests = [None, None]
        self.enabled = [0] * LANES
        self.starts = [0] * LANES
        self.wake = 0
        self.expected_previous = None
        self.errors = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        self.set(rst_n=0, core_rst_n=0)
        for _ in range(3):
            await RisingEdge(dut.clk)
        self.set(rst_n=1, core_rst_n=1)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        self.expected_previous = None
        self.requests = [None, None]
        self.wake = 0

    def set(self, **values):
        defaults = dict(rst_n=1, core_rst_n=1, test_mode=0, gate_force=0, copy_busy=0, lane_wake_next=0,
                        lane_busy=0, lane_start=0, lmem_req=0, lmem_sel=0, rb_pwr_req=0, rb_addr=0)
        defaults.update(values)
        self.inputs = defaults
        for name, value in defaults.items():
            getattr(self.dut, name).value = value

    def expected_enable(self):
        """Gate enables of this cycle, without test_mode."""
        value = self.inputs
        enable = self.wake | value["lane_busy"]
        if not value["rst_n"] or not value["core_rst_n"] or value["gate_force"]:
            enable = ALL
        if value["copy_busy"]:
            for lane in FLUX_LANES:
                enable |= 1 << lane
        request = select_lane(value["lmem_sel"]) if value["lmem_req"] else None
        for lane in [request] + self.requests:
            if lane is not None:
                enable |= 1 << lane
        return enable

    async def cycle(self, **values):
        """One cycle with these inputs; checks the edge that ended the cycle before."""
        dut = self.dut
        clocks = int(dut.lane_clk.value.to_unsigned())
        if self.expected_previous is not None and clocks != self.expected_previous:
            self.errors.append((self.expected_previous, clocks))
            dut._log.error("lane clocks %06x, expected %06x", clocks, self.expected_previous)
        self.set(**values)
        enable = self.expected_enable()
        await Timer(1, unit="ns")
        lane_en = int(dut.lane_en.value.to_unsigned())
        if lane_en != enable:
            self.errors.append(("lane_en", enable, lane_en))
            dut._log.error("lane_en %06x, expected %06x", lane_en, enable)
        gate = enable | (ALL if self.inputs["test_mode"] else 0)
        if self.inputs["rst_n"]:
            for lane in range(LANES):
                self.enabled[lane] += gate >> lane & 1
                self.starts[lane] += self.inputs["lane_start"] >> lane & 1
        else:
            self.enabled = [0] * LANES
            self.starts = [0] * LANES
        self.expected_previous = gate
        request = select_lane(self.inputs["lmem_sel"]) if self.inputs["lmem_req"] and self.inputs["rst_n"] else None
        self.requests = [request, self.requests[0]] if self.inputs["rst_n"] else [None, None]
        # The timeline asks for a wake one cycle ahead, and either reset drops it
        self.wake = self.inputs["lane_wake_next"] if self.inputs["rst_n"] and self.inputs["core_rst_n"] else 0
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")

    async def read_activity(self, lane):
        """ACTIVITY[lane] and the counts expected from the cycles before the request."""
        want = (self.starts[lane] << 32) | self.enabled[lane]
        await self.cycle(rb_pwr_req=1, rb_addr=ACTIVITY + 8 * lane)
        assert int(self.dut.rb_pwr_ack.value) == 1, "ACTIVITY read not acknowledged"
        data = int(self.dut.rb_pwr_rdata.value.to_unsigned())
        return data, want

    def check(self):
        assert not self.errors, f"{len(self.errors)} gate mismatches, first {self.errors[0]}"


async def new_env(dut, seed=1):
    env = PowerEnv(dut, seed)
    await env.start()
    return env


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_idle_gates_closed(dut):
    """With nothing to do every lane clock stays still."""
    env = await new_env(dut)
    for _ in range(20):
        await env.cycle()
    assert int(dut.lane_clk.value.to_unsigned()) == 0
    env.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_wake_lead(dut):
    """An event presented in cycle E clocks its lane at the edge ending E, then busy holds it."""
    env = await new_env(dut)
    for lane in (0, 5, 6, 21, 23):
        await env.cycle(lane_wake_next=1 << lane)
        await env.cycle()
        assert int(dut.lane_clk.value.to_unsigned()) == 1 << lane
        for _ in range(4):
            await env.cycle(lane_busy=1 << lane)
        await env.cycle()
        assert int(dut.lane_clk.value.to_unsigned()) == 0
    env.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_event_closer_than_wake_lead(dut):
    """An event with no warning at all still gets the edge that captures it."""
    env = await new_env(dut)
    await env.cycle(lane_wake_next=1 << 9)
    await env.cycle(lane_wake_next=1 << 9, lane_start=1 << 9)
    assert int(dut.lane_clk.value.to_unsigned()) >> 9 & 1
    await env.cycle(lane_busy=1 << 9)
    await env.cycle()
    env.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_holds_gates_open(dut):
    """Either reset opens every gate; test_mode opens them without lane_en."""
    env = await new_env(dut)
    await env.cycle(rst_n=0)
    await env.cycle(rst_n=0, core_rst_n=0)
    await env.cycle(core_rst_n=0)
    await env.cycle(core_rst_n=0)
    assert int(dut.lane_clk.value.to_unsigned()) == ALL
    await env.cycle(gate_force=1)
    await env.cycle(copy_busy=1)
    await env.cycle(test_mode=1)
    assert int(dut.lane_clk.value.to_unsigned()) == ALL
    await env.cycle()
    env.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_host_access_opens_gate(dut):
    """Every lane memory select opens its own lane for three cycles and no other."""
    env = await new_env(dut)
    for sel in range(128):
        await env.cycle(lmem_req=1, lmem_sel=sel)
        for _ in range(3):
            await env.cycle(lmem_sel=env.rng.randrange(128))
    # Back-to-back requests on different lanes
    for sel in (0, 40, 70, 90, 2):
        await env.cycle(lmem_req=1, lmem_sel=sel)
    for _ in range(4):
        await env.cycle()
    env.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_activity_counts(dut):
    """Enabled cycles and starts per lane over random traffic, kept through a core reset."""
    env = await new_env(dut, seed=3)
    rng = env.rng

    async def traffic(cycles):
        for _ in range(cycles):
            wake = rng.getrandbits(LANES) & rng.getrandbits(LANES) & rng.getrandbits(LANES)
            await env.cycle(lane_wake_next=wake, lane_start=env.wake & rng.getrandbits(LANES),
                            lane_busy=rng.getrandbits(LANES) & rng.getrandbits(LANES) & rng.getrandbits(LANES),
                            lmem_req=int(rng.random() < 0.1), lmem_sel=rng.randrange(128),
                            copy_busy=int(rng.random() < 0.05), core_rst_n=int(rng.random() > 0.02),
                            gate_force=int(rng.random() < 0.02), test_mode=int(rng.random() < 0.02))

    await traffic(400)
    for lane in range(LANES):
        data, want = await env.read_activity(lane)
        assert data == want, f"ACTIVITY[{lane}] {data:x}, expected {want:x}"
    await traffic(200)
    for lane in (3, 17):
        data, want = await env.read_activity(lane)
        assert data == want, f"ACTIVITY[{lane}] {data:x}, expected {want:x}"

    # rst_n clears them
    await env.cycle(rst_n=0)
    await env.cycle(lane_wake_next=1)
    await env.cycle()
    data, want = await env.read_activity(0)
    assert want == 1 and data == want, f"ACTIVITY[0] after rst_n {data:x}"
    env.check()
