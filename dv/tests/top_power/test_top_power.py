"""Top-level power targets: idle activity, lane overhead and phase after wake."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles

from power_bench import (
    LANES,
    XY_LANES,
    PowerBlock,
    activity,
    count_gate_cycles,
    power_setup,
    read_flop_table,
    unit_of_domain,
)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WATCHDOG_US = 600

# Targets from the requirements
IDLE_SHARE_LIMIT = 0.03
IDLE_CYCLES = 7200  # 20 us at 360 MHz
OVERHEAD_LIMIT = 8
SETTLE_CYCLES = 64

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


def pulse_cycles(pulses):
    """Cycles in which at least one of ``pulses`` plays a sample."""
    cycles = set()
    for pulse in pulses:
        samples = pulse.length + pulse.flat
        if samples:
            cycles.update(range(pulse.time >> 2, ((pulse.time + samples - 1) >> 2) + 1))
    return cycles


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_activity(dut):
    """Share of datapath flops clocked per cycle over 20 us with empty queues, after a program."""
    domains, free_rows = read_flop_table()
    block = PowerBlock(dut)
    setup = power_setup(WARM_UP)
    await block.bring_up(setup)
    await block.run()
    await block.finish()
    await ClockCycles(dut.clk, SETTLE_CYCLES)

    unit_gates = [name for name, (lane, _, _) in domains.items() if lane is None and name != "free"]
    first_cycle = block.bench.cycle
    enabled_before, _ = await activity(block.host)
    gate_counter = cocotb.start_soon(count_gate_cycles(dut, unit_gates, IDLE_CYCLES))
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
    for name, (lane, datapath, every) in sorted(domains.items()):
        if name == "free":
            cycles = span
        elif lane is None:
            # counted over IDLE_CYCLES, scaled to the span of the counter reads
            cycles = gate_cycles[name] * span / IDLE_CYCLES
        else:
            cycles = min(enabled[lane], span)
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
    if share["datapath"] > IDLE_SHARE_LIMIT:
        block.faults.add(f"idle datapath activity {100 * share['datapath']:.2f}% is above the 3% target")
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
