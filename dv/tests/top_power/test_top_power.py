"""Top-level power targets: idle activity, lane overhead and phase after wake."""

import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from flux_filters import FILTER_SETTLING, line_stages, set_line, setup_version
from power_bench import (
    LANES,
    STEP_LENGTH,
    XY_LANES,
    PowerBlock,
    activity,
    count_gate_cycles,
    power_setup,
    read_flop_table,
    unit_of_domain,
)
from rqc_model.filter import FluxFilter
from rqc_model.timeline import WAKE_LEAD

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WATCHDOG_US = 600

# Targets from the requirements
IDLE_SHARE_LIMIT = 0.03
IDLE_CYCLES = 7200  # 20 us at 360 MHz
OVERHEAD_LIMIT = 8
SETTLE_CYCLES = 64
# Release 1.0 measured 0.61%, so anything that rounds higher is worse
RELEASE_SHARE = 0.00615
# A settled lane gates within the lane depth
GATE_SLACK = 8
TAIL = 32


@dataclass
class Stretch:
    first: int
    last: int
    span: int
    enabled: list
    share: dict
    total: dict
    by_domain: dict

WARM_UP = """
        QBUNDLE 1, wait 32
          X90   0xffff
        QBUNDLE 1, wait 64
          FLUX  0xffff
        QBUNDLE 1, wait 64
          MEASRO 0xffff
        HALT
"""

WAKE = """
        QBUNDLE 1, wait 32
          H     0x000f
        QBUNDLE 1, wait 8000
          Z90   0x0005
        QBUNDLE 1, wait 6001
          X90   0x000f
        QBUNDLE 1, wait 7003
          H     0x00f0
        QBUNDLE 1, wait 5002
          Z90   0xffff
        QBUNDLE 1, wait 3
          X90F  0xffff
        QBUNDLE 1, wait 9001
          MEASRO 0x0101
        QBUNDLE 1, wait 4002
          H     0xffff
        QBUNDLE 1, wait 2
          Z90   0x8421
        QBUNDLE 1, wait 6000
          Y90   0xffff
        HALT
"""

STEPS = """
        QBUNDLE 1, wait 32
          STEP  0xffff
        HALT
"""

GATES = ("X90", "Y90", "H", "X90F")
GATE_SAMPLES = {"X90": 24, "Y90": 24, "H": 24, "X90F": 64}


def layer_program(rng, layers):
    """Random single-qubit layers: every qubit gets one of the gates in each layer."""
    lines = []
    for _ in range(layers):
        masks = {gate: 0 for gate in GATES}
        for qubit in range(16):
            masks[rng.choice(GATES)] |= 1 << qubit
        used = [(gate, mask) for gate, mask in masks.items() if mask]
        wait = rng.randint(72, 800)
        lines.append(f"        QBUNDLE {len(used)}, wait {wait}")
        lines += [f"          {gate:5s} 0x{mask:04x}" for gate, mask in used]
    lines.append("        HALT")
    return "\n".join(lines) + "\n"


def setting_of(setup, channel):
    return setup.calibration.filter_setting(channel)


def flux_inner_gates(domains, parents, lane):
    """(domain, datapath bits) of the gates that narrow a flux lane's clock inside its channel.

    They are the gates on that lane's clock, and gates of the flux unit on
    clk that carry the channel's index.
    """
    channel = lane - 6
    inner = []
    for name, (owner, datapath, _) in domains.items():
        if owner is not None or name == "free" or not datapath:
            continue
        parent = parents.get(name, "")
        if f"g_gate[{lane}]" in parent or (name.startswith("u_flux.") and not parent and f"[{channel}]" in name):
            inner.append((name, datapath))
    return inner


def pulse_cycles(pulses):
    """Cycles in which at least one of ``pulses`` plays a sample."""
    cycles = set()
    for pulse in pulses:
        samples = pulse.length + pulse.flat
        if samples:
            cycles.update(range(pulse.time >> 2, ((pulse.time + samples - 1) >> 2) + 1))
    return cycles


async def idle_stretch(block, table):
    """Clock every flop of the flop table over IDLE_CYCLES from now; return the stretch's figures.

    Lane domains take their cycles from ACTIVITY, read before and after, so
    the span is the bench cycles between those reads. Gates inside units are
    watched cycle by cycle, a nested one together with the gates above it.
    """
    domains, free_rows, parents = table
    dut = block.dut
    unit_gates = [name for name, (lane, _, _) in domains.items() if lane is None and name != "free"]
    first_cycle = block.bench.cycle
    enabled_before, _ = await activity(block.host)
    gate_counter = cocotb.start_soon(count_gate_cycles(dut, unit_gates, IDLE_CYCLES, parents))
    await ClockCycles(dut.clk, IDLE_CYCLES)
    last_cycle = block.bench.cycle
    enabled_after, _ = await activity(block.host)
    gate_cycles = await gate_counter
    span = last_cycle - first_cycle
    enabled = [after - before for before, after in zip(enabled_before, enabled_after)]
    for lane in range(LANES):
        if not 0 <= enabled[lane] <= span + 8:
            block.faults.add(f"ACTIVITY[{lane}] counted {enabled[lane]} enabled cycles in a stretch of {span}")

    clocked = {"datapath": 0, "all": 0}
    total = {"datapath": 0, "all": 0}
    by_unit = {}
    by_domain = {}
    for name, (lane, datapath, every) in sorted(domains.items()):
        if name == "free":
            cycles = span
        elif lane is None:
            # counted over IDLE_CYCLES, scaled to the span of the counter reads
            cycles = gate_cycles[name] * span / IDLE_CYCLES
        else:
            cycles = min(enabled[lane], span)
        by_domain[name] = cycles
        for kind, flops in (("datapath", datapath), ("all", every)):
            clocked[kind] += flops * cycles
            total[kind] += flops
        if name != "free":
            unit = by_unit.setdefault(unit_of_domain(name, lane), [0, 0, 0.0])
            unit[1] += every
            unit[2] += every * cycles / span
    for unit_name, _, every in free_rows:
        unit = by_unit.setdefault(unit_name, [0, 0, 0.0])
        unit[0] += every
        unit[2] += every
    share = {kind: clocked[kind] / (total[kind] * span) for kind in clocked}
    dut._log.info(
        f"idle stretch of {span} cycles: enabled cycles per lane {enabled}; "
        f"datapath flops clocked per cycle {100 * share['datapath']:.2f}% of {total['datapath']}, "
        f"all flops {100 * share['all']:.2f}% of {total['all']}; "
        f"unit clock gates open in {sum(gate_cycles.values())} gate-cycles of {len(unit_gates)} gates"
    )

    # Where the idle edges go
    lines = [f"{'unit':24s} {'free bits':>10s} {'gated bits':>11s} {'clocked per cycle':>18s}"]
    for unit_name, (free, gated, per_cycle) in sorted(by_unit.items(), key=lambda item: -item[1][2]):
        lines.append(f"{unit_name:24s} {free:10d} {gated:11d} {per_cycle:18.1f}")
    largest = sorted(free_rows, key=lambda row: -row[2])[:20]
    lines.append("largest groups on the free-running clock:")
    lines += [f"  {every:6d} {unit_name}.{group}" for unit_name, group, every in largest]
    dut._log.info("flops clocked per idle cycle by unit\n" + "\n".join(lines))
    open_gates = [f"{name} {cycles}" for name, cycles in sorted(gate_cycles.items()) if cycles]
    dut._log.info(f"unit gates open in the idle stretch (cycles of {IDLE_CYCLES}): {open_gates}")
    return Stretch(first_cycle, last_cycle, span, enabled, share, total, by_domain)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_activity(dut):
    """Share of datapath flops clocked per cycle over 20 us with empty queues, after a program, every filter disabled."""
    table = read_flop_table()
    block = PowerBlock(dut)
    setup = power_setup(WARM_UP)
    await block.bring_up(setup)
    await block.run()
    await block.finish()
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    block.faults.check("FILTER_SETTLING with every filter disabled", await block.host.read64(FILTER_SETTLING), 0)

    stretch = await idle_stretch(block, table)
    datapath = stretch.share["datapath"]
    if datapath > IDLE_SHARE_LIMIT:
        block.faults.add(f"idle datapath activity {100 * datapath:.2f}% is above the 3% target")
    if datapath >= RELEASE_SHARE:
        block.faults.add(f"idle datapath activity {100 * datapath:.3f}% is worse than the 0.61% of release 1.0")
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_activity_filters_settling(dut):
    """The idle stretch right after a flux step on every channel with every filter enabled.

    The 3% target is measured and reported, not asserted, because how long
    sixteen tails keep their lanes running depends on the lines. What the
    specification promises is asserted: the bus against the model, every
    lane clocked while its filter settles and gated right after, ACTIVITY
    counting exactly those cycles, FILTER_SETTLING, and a flux lane that
    clocks fewer flops while it settles than while it plays.
    """
    table = read_flop_table()
    domains, _, parents = table
    rng = random.Random(f"{SEED}-lines")
    block = PowerBlock(dut)
    setup = power_setup(STEPS)
    for channel in range(16):
        # channel 0 takes the slowest tail of the range, 5% at 2 us
        stages = [(0.05, 2000.0), (0.05, 20.0)] if channel == 0 else line_stages(rng)
        set_line(setup.calibration, channel, stages)
        setup.calibration.flux_scale[channel] = rng.randint(0x3000, 0x7FFF)
    setup.version = setup_version(setup.calibration)
    await block.bring_up(setup)

    total_before, _ = await activity(block.host)
    cursor = await block.run()
    await block.host.wait_drained()
    block.faults.check("FILTER_SETTLING right after the steps", await block.host.read64(FILTER_SETTLING), 0xFFFF)
    stretch = await idle_stretch(block, table)

    # Every filter settles within the specification's bound
    bounds = [FluxFilter(*setting_of(setup, channel)[1:]).settle_bound() for channel in range(16)]
    limit = block.bench.cycle + max(bounds) + 64
    while await block.host.read64(FILTER_SETTLING):
        if block.bench.cycle > limit:
            block.faults.add("FILTER_SETTLING never cleared within the settle bound")
            break
        await ClockCycles(dut.clk, 64)
    await ClockCycles(dut.clk, TAIL)
    total_after, _ = await activity(block.host)
    last = block.bench.cycle
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, block.run_cycle(cursor), last)

    # Settling cycles from the model, per channel, in timebase cycles
    first = block.bench.timebase_cycle(block.run_cycle(cursor))
    steps = {pulse.lane - 6: pulse.time >> 2 for pulse in expected.pulses if pulse.lane >= 6}
    if any(pulse.time & 3 for pulse in expected.pulses):
        block.faults.add("a step does not start on the first sample of its cycle")
    settle = []
    for channel in range(16):
        unsettled = [cycle for cycle in range(first, block.bench.timebase_cycle(last) + 1)
                     if expected.settling(cycle) >> channel & 1]
        if not unsettled or channel not in steps:
            block.faults.add(f"channel {channel}: the model shows no step or no settling")
            settle.append(None)
            continue
        settle.append(unsettled[-1])
        moved = steps[channel] + (STEP_LENGTH - 1) // 4
        if unsettled[-1] - moved > bounds[channel]:
            block.faults.add(f"channel {channel}: the model settles {unsettled[-1] - moved} cycles after its input "
                             f"last moved, past the bound of {bounds[channel]}")
        if unsettled != list(range(unsettled[0], unsettled[-1] + 1)):
            block.faults.add(f"channel {channel}: the model settles and unsettles again without a pulse")

    # The lane runs from its wake to the settled cycle, then gates
    totals = [after - before for before, after in zip(total_before, total_after)]
    extra = []
    for channel in range(16):
        if settle[channel] is None:
            continue
        lane = 6 + channel
        needed = settle[channel] - (steps[channel] - WAKE_LEAD) + 1
        extra.append(totals[lane] - needed)
        if not 0 <= totals[lane] - needed <= GATE_SLACK:
            block.faults.add(f"lane {lane}: ACTIVITY counted {totals[lane]} cycles, the lane is needed for {needed} "
                             f"(wake to settled), at most {GATE_SLACK} more allowed")
    if len(set(extra)) > 1:
        block.faults.add(f"flux lanes run {sorted(set(extra))} cycles past their settled cycle, not one fixed number, "
                         "so ACTIVITY does not count the settling cycles exactly")

    # In the stretch, cycles the model needs against those counted
    stretch_first = block.bench.timebase_cycle(stretch.first)
    stretch_last = block.bench.timebase_cycle(stretch.last)
    report = []
    for channel in range(16):
        lane = 6 + channel
        needed = sum(1 for cycle in range(stretch_first, stretch_last + 1) if expected.settling(cycle) >> channel & 1)
        report.append(f"channel {channel}: settled {settle[channel] - stretch_first if settle[channel] else None} "
                      f"cycles into the stretch, {stretch.enabled[lane]} lane cycles counted, {needed} unsettled")
    dut._log.info("settling per channel\n" + "\n".join(report))

    # Inside a settling flux lane only part of its flops may run
    flux_bits = {lane: domains[f"lane{lane}"][1] for lane in range(6, 22)}
    settling_bits = []
    for lane in range(6, 22):
        cycles = stretch.enabled[lane]
        if not cycles:
            continue
        inner = flux_inner_gates(domains, parents, lane)
        inner_clocked = sum(bits * stretch.by_domain[name] for name, bits in inner)
        inner_total = sum(bits for _, bits in inner)
        per_cycle = flux_bits[lane] + inner_clocked / cycles
        settling_bits.append(per_cycle)
        if not inner or inner_clocked >= inner_total * cycles:
            block.faults.add(f"lane {lane}: no flop behind a gate of its own stays still while the filter settles "
                             f"({inner_total} bits behind inner gates)")
    mean_bits = sum(settling_bits) / len(settling_bits) if settling_bits else 0
    lane_cycles = sum(stretch.enabled[6:22])
    dut._log.info(
        f"filters settling: datapath {100 * stretch.share['datapath']:.2f}% (target 3%), all flops "
        f"{100 * stretch.share['all']:.2f}%, {lane_cycles} flux lane cycles in {stretch.span} cycles "
        f"({lane_cycles / stretch.span:.2f} lanes on per cycle), {mean_bits:.0f} datapath bits clocked per settling "
        f"lane cycle, lanes run {sorted(set(extra))} cycles past settled"
    )
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lane_overhead(dut):
    """Random single-qubit layers on all 16 qubits: at most eight enabled cycles per pulse beyond the pulses."""
    rng = random.Random(f"{SEED}-layers")
    block = PowerBlock(dut)
    setup = power_setup(layer_program(rng, 40))
    await block.bring_up(setup)

    enabled_before, started_before = await activity(block.host)
    cursor = await block.run()
    last = await block.finish()
    enabled_after, started_after = await activity(block.host)
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, block.run_cycle(cursor), last)

    for lane in XY_LANES:
        pulses = [pulse for pulse in expected.pulses if pulse.lane == lane]
        starts = len({pulse.time >> 2 for pulse in pulses})
        enabled = enabled_after[lane] - enabled_before[lane]
        block.faults.check(f"ACTIVITY[{lane}] pulses started", started_after[lane] - started_before[lane], starts)
        if not pulses:
            block.faults.add(f"lane {lane} played no pulse, so its overhead is not measured")
            continue
        busy = len(pulse_cycles(pulses))
        overhead = (enabled - busy) / starts
        dut._log.info(
            f"lane {lane}: {enabled} enabled cycles, {busy} cycles with samples, {len(pulses)} tone pulses "
            f"started in {starts} cycles, {overhead:.2f} enabled cycles per pulse start beyond the pulses"
        )
        if overhead > OVERHEAD_LIMIT:
            block.faults.add(f"lane {lane} runs {overhead:.2f} cycles per pulse beyond the pulses, above 8")
    block.faults.finish()


@cocotb.test(timeout_time=2 * WATCHDOG_US, timeout_unit="us")
async def phase_after_wake(dut):
    """One program gated and with GATE_FORCE: bit-identical DAC words, both equal to the model."""
    setup = power_setup(WAKE)
    block = PowerBlock(dut)
    runs = []
    for force in (False, True):
        block.force = force
        await block.bring_up(setup, restart=force)
        cursor = await block.run()
        last = await block.finish()
        expected = block.expect(setup, cursor, last)
        first = block.bench.sync_cycle
        block.compare_dac(expected, first, last)
        block.faults.check(f"ERR (GATE_FORCE {int(force)})", sorted(await block.errors()), sorted(expected.errors))
        capture = {cycle: block.bench.capture[cycle] for cycle in range(first, last + 1)}
        runs.append((cursor, first, capture))

    gated, forced = runs
    block.faults.check("CURSOR_START with GATE_FORCE against gated", forced[0], gated[0])
    block.faults.check("SYNC cycle with GATE_FORCE against gated", forced[1], gated[1])
    differing = [cycle for cycle in gated[2] if forced[2].get(cycle) != gated[2][cycle]]
    if differing:
        block.faults.add(f"{len(differing)} cycles of DAC words differ between the gated and the forced run, "
                         f"first in bench cycle {differing[0]}")
    dut._log.info(f"{len(gated[2])} cycles compared between the runs, {len(differing)} differ")
    block.faults.finish()
