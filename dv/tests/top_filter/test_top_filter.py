"""Directed top-level tests of flux predistortion against the model."""

import copy

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import filter_bench as fb
import host as hostlib
from filter_bench import FilterBlock, filter_setup, flat_word, samples, settled_value, with_program
from rqc_model import dsp, flux_bus
from rqc_model.filter import FluxFilter, line_response
from rqc_model.top import TopModel

WATCHDOG_US = 400

# Filters of the pulse tests, tails of 20 to 200 ns. Channels 3, 7 and 11 keep
# their registers with the enable clear, and channel 14 has none.
FILTERS = {
    0: [(0.05, 20.0)],
    1: [(-0.04, 30.0)],
    2: [(0.03, 20.0), (0.02, 50.0)],
    3: [(0.05, 40.0)],
    4: ([(0.05, 40.0), (-0.02, 25.0)], [1.0, 0.06, -0.02]),
    5: [(0.02, 60.0)],
    6: [(0.05, 50.0), (0.03, 20.0)],
    7: [(0.04, 30.0)],
    8: [(0.04, 100.0)],
    9: [(-0.05, 80.0), (0.03, 30.0)],
    10: ([(0.05, 150.0)], [1.0, -0.05, 0.02]),
    11: [(0.03, 60.0)],
    12: [(0.05, 200.0), (-0.03, 40.0)],
    13: [(0.02, 120.0), (0.04, 20.0)],
    15: [(0.05, 100.0), (0.05, 30.0)],
}
DISABLED = (3, 7, 11)

# Pulses at all four sample positions: CZ on every channel, CZ and a bump
# once the tails are flat, a train of bumps, and a step
PULSES = """
        QBUNDLE 1, wait 0
          CZ      0xFFFF
        QBUNDLE 1, wait 602
          CZ      0x00FF
        QBUNDLE 1, wait 601
          BUMP    0xFF00
        QBUNDLE 1, wait 18
          BUMP    0x0F0F
        QBUNDLE 1, wait 17
          BUMP    0x0F0F
        QBUNDLE 1, wait 19
          BUMP    0x0F0F
        QBUNDLE 1, wait 150
          STEP    0xFFFF
        HALT
"""

# The line of the correction test: two exponentials per channel
LINES = {
    1: [(0.05, 20.0), (0.05, 2000.0)],
    2: [(-0.05, 200.0), (0.03, 1000.0)],
}
LINE_TOLERANCE = 0.001


async def run_and_compare(block, setup, extra_cycles):
    """RUN, wait for the drained block and the tails, read FILTER_SETTLING; return (cursor, expectation, last)."""
    cursor = await block.run()
    await block.host.wait_drained()
    await ClockCycles(block.dut.clk, extra_cycles)
    read = await block.filter_settling()
    await ClockCycles(block.dut.clk, 8)
    last = block.bench.cycle
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, block.bench.sync_cycle, last)
    block.check_settling("FILTER_SETTLING after the run", expected, read)
    return cursor, expected, last


async def check_errors(block, expected):
    block.faults.check("ERR", sorted(await block.errors()), sorted(expected.errors))
    block.faults.check("SAT", await block.host.csr(hostlib.SAT), expected.sat_lines)
    late, unresolved = await block.host.lane_counts()
    block.faults.check("LANE_CNT late", late, expected.late_count)
    block.faults.check("LANE_CNT unresolved", unresolved, expected.unresolved_count)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def filtered_pulses(dut):
    """Flat-top CZ pulses, bumps and trains at every sample position through twelve filters and four plain channels."""
    block = FilterBlock(dut)
    setup = filter_setup(PULSES, FILTERS, DISABLED)
    await block.bring_up(setup)
    cursor, expected, last = await run_and_compare(block, setup, 500)

    # The filters must act: each enabled channel differs from its plain word in some cycles
    plain = copy.deepcopy(setup)
    plain.calibration.filter_enable = [0] * fb.CHANNELS
    unfiltered = block.expect(plain, cursor, last)
    for channel in range(fb.CHANNELS):
        differing = sum(expected.dac_word("flux", channel, cycle) != unfiltered.dac_word("flux", channel, cycle)
                        for cycle in range(cursor >> 2, block.bench.timebase_cycle(last)))
        if (channel in FILTERS and channel not in DISABLED) != (differing > 0):
            block.faults.add(f"flux channel {channel}: {differing} words differ from the unfiltered run")

    checked = block.check_first_samples(expected, cursor, least=40)
    block.log.info(f"{checked} pulses start from a flat bus at their exact sample")
    positions = {pulse.time & 3 for pulse in expected.pulses}
    block.faults.check("sample positions of the pulses", positions, {0, 1, 2, 3})
    await check_errors(block, expected)
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def line_correction(dut):
    """A step through the bus and the modelled line stays within 0.1% of its height."""
    block = FilterBlock(dut)
    setup = filter_setup("QBUNDLE 1, wait 0\n LINESTEP 0x0006\n HALT", LINES)
    await block.bring_up(setup)
    cursor = await block.run()
    await block.host.wait_drained()
    await ClockCycles(dut.clk, 1200)
    last = block.bench.cycle
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, block.bench.sync_cycle, last)

    plain = copy.deepcopy(setup)
    plain.calibration.filter_enable = [0] * fb.CHANNELS
    unfiltered = block.expect(plain, cursor, last)
    first = block.run_cycle(cursor)
    for channel, stages in LINES.items():
        bus = block.flux_samples(channel, first, last)
        wanted = []
        for cycle in range(first, last + 1):
            wanted += samples(unfiltered.dac_word("flux", channel, block.bench.timebase_cycle(cycle)))
        height = max(wanted) - min(wanted)
        corrected = line_response(bus, stages)
        error = max(abs(value - want) for value, want in zip(corrected, wanted)) / height
        raw = max(abs(value - want) for value, want in zip(line_response(wanted, stages), wanted)) / height
        block.log.info(f"flux channel {channel}: step {height}, error {100 * error:.4f}% corrected, "
                       f"{100 * raw:.2f}% without the filter")
        if height < 15000:
            block.faults.add(f"flux channel {channel}: step of only {height}")
        if raw < 10 * LINE_TOLERANCE:
            block.faults.add(f"flux channel {channel}: the line moves the step by only {100 * raw:.3f}%")
        if error > LINE_TOLERANCE:
            block.faults.add(f"flux channel {channel}: corrected step off by {100 * error:.4f}% of its height")
    await check_errors(block, expected)
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def run_setup_then_filtered_pulse(dut):
    """RUN, twenty setup instructions, then a flux pulse at the rebase cursor on a filtered channel."""
    setup_lines = "\n".join(f"ADDI r{1 + n % 8}, r{n % 8}, {n + 3}" for n in range(16))
    program = f"""
        QMASK   m1, 0x0009
        QMASK   m2, 0x0010
        ORI     r9, r0, 0x55
        XORI    r10, r9, 0x0F
        {setup_lines}
        QBUNDLE 1, wait 0
          CZ      m1
        HALT
    """
    block = FilterBlock(dut)
    setup = filter_setup(program, FILTERS, DISABLED)
    await block.bring_up(setup)
    cursor, expected, last = await run_and_compare(block, setup, 200)
    block.faults.check("pulses played", [(pulse.lane, pulse.time - cursor) for pulse in expected.pulses],
                       [(6, 0), (9, 0)])
    block.check_first_samples(expected, cursor, least=2)
    late, _ = await block.host.lane_counts()
    block.faults.check("LANE_CNT late", late, [0] * 24)
    await check_errors(block, expected)
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def late_event_on_filtered_lane(dut):
    """A flux event behind a result fetch is late and muted, and the tail of the pulse before it runs on."""
    program = """
        QBUNDLE 1, wait 0
          CZ      0x0001
        QBUNDLE 1, wait 0
          MEAS    0x0001
        FMR     r1, q0
        QBUNDLE 1, wait 0
          BUMP    0x0001
        HALT
    """
    block = FilterBlock(dut)
    setup = filter_setup(program, {0: [(0.05, 200.0)]}, weight_qubits=(0,))
    await block.bring_up(setup)
    cursor, expected, last = await run_and_compare(block, setup, 600)
    late, _ = await block.host.lane_counts()
    block.faults.check("LANE_CNT late of flux lane 6", late[6], 1)
    block.faults.check("LATE_INFO", await block.host.csr(hostlib.LATE_INFO), cursor | 6 << 48)
    block.faults.check("flux pulses played", [(pulse.lane, pulse.time - cursor) for pulse in expected.pulses
                                              if pulse.lane == 6], [(6, 0)])
    block.faults.check("model's late count of lane 6", expected.late_count[6], 1)
    await check_errors(block, expected)
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def saturation_through_filter(dut):
    """A filter whose output clamps sets SAT of its channel alone."""
    block = FilterBlock(dut)
    setup = filter_setup("QBUNDLE 1, wait 0\n HOT 0x0060\n HALT", {5: [(-0.05, 50.0)], 6: [(-0.05, 50.0)]},
                         disabled=(6,))
    setup.calibration.filter_taps[5] = [0x7FFF] + [0] * 7
    setup.calibration.flux_offset[5] = setup.calibration.flux_offset[6] = 2000
    await block.bring_up(setup)
    cursor, expected, last = await run_and_compare(block, setup, 200)
    block.faults.check("model SAT", expected.sat_lines, 1 << (6 + 5))
    clamped = [value for value in block.flux_samples(5, block.run_cycle(cursor), last) if value == 32767]
    if not clamped:
        block.faults.add("flux channel 5 never shows the clamped value")
    await check_errors(block, expected)
    block.faults.finish()


# Commits

LONG_FILTERS = {5: [(0.05, 1000.0)], 9: [(0.05, 2000.0)]}
STATUS_WAITING = hostlib.STATUS_COMMIT_PENDING | hostlib.STATUS_COPY_BUSY
# A commit that waits for nothing: the write, the table copy of 256 entries and the polling
XY_COMMIT_CYCLES = 400


def last_change(unfiltered, channel, first, last):
    """Last timebase cycle in first to last whose word x differs from the one before."""
    change = None
    for cycle in range(first + 1, last + 1):
        if unfiltered.dac_word("flux", channel, cycle) != unfiltered.dac_word("flux", channel, cycle - 1):
            change = cycle
    return change


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commit_waits_for_dirty_tail(dut):
    """New taps on a channel in its 1 us tail wait for that tail alone, and an XY commit waits for none."""
    block = FilterBlock(dut)
    bench = block.bench
    host = block.host
    setup = filter_setup("QBUNDLE 1, wait 0\n LONGSTEP 0x0220\n HALT", LONG_FILTERS)
    await block.bring_up(setup)
    cursor = await block.run()
    await host.wait_drained()
    await ClockCycles(dut.clk, 20)

    # New taps for channel 5 only, whose settled value lies outside the old tail's range
    new = copy.deepcopy(setup.calibration)
    new.filter_taps[5] = [0x4800] + list(new.filter_taps[5][1:])
    await block.write_register(new, 5, flux_bus.TAPS_LO)
    block.faults.check("FILTER_DIRTY after the write", await block.filter_dirty(), 1 << 5)
    reads = [("before the commit", await block.filter_settling())]
    commit_cycle = await block.write_cycle(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await ClockCycles(dut.clk, 200)
    status = await host.csr(hostlib.STATUS)
    block.faults.check("COMMIT_PENDING and COPY_BUSY while channel 5 settles", status & STATUS_WAITING,
                       hostlib.STATUS_COMMIT_PENDING)
    reads.append(("while the commit waits", await block.filter_settling()))
    await block.wait_commit()
    block.faults.check("VERSION after the filter commit", await host.csr(hostlib.VERSION), 3)
    block.faults.check("FILTER_DIRTY after the commit", await block.filter_dirty(), 0)
    await check_active_filter(block, new, 5)
    reads.append(("after the filter commit", await block.filter_settling()))

    # A commit of an XY amplitude alone, with channel 9 still in its tail
    xy = copy.deepcopy(new)
    xy.tone_amp[0] = 0x9000
    await host.write64(hostlib.CAL_SHADOW, xy.register_words()[0])
    asked = bench.cycle
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await block.wait_commit()
    done = bench.cycle
    block.faults.check("VERSION after the XY commit", await host.csr(hostlib.VERSION), 4)
    if done - asked > XY_COMMIT_CYCLES:
        block.faults.add(f"the XY commit took {done - asked} cycles, as if it waited for a tail")
    reads.append(("after the XY commit", await block.filter_settling()))
    await ClockCycles(dut.clk, 100)
    last = bench.cycle

    # The copy start from the bus: the new settled value shows from S + 3
    held = settled_value(new, 5, dsp_offset(setup, 5))
    shown = block.held_from(5, commit_cycle, last, flat_word(held))
    if shown is None:
        block.faults.add("channel 5 never shows the settled value of the new taps")
        block.faults.finish()
    start = shown - 3
    tb = bench.timebase_cycle
    predicted = TopModel(setup, sync_cycle=bench.epoch >> 2)
    predicted.commit_written(tb(commit_cycle), new, setup.opcode_table, 3, dirty=1 << 5)
    predicted.run(cursor, end_cycle=tb(last))
    block.log.info(f"pulse in bench cycle {bench.bench_cycle(cursor >> 2)}, COMMIT write cycle {commit_cycle}, "
                   f"copy start {start}, the model's {predicted.copy_starts}")
    block.faults.check("copy start of the filter commit, against the first cycle channel 5 is settled", [start],
                       [bench.bench_cycle(cycle) for _, cycle in predicted.copy_starts[:1]])
    model = TopModel(setup, sync_cycle=bench.epoch >> 2)
    model.commit(tb(start) + 2, new, setup.opcode_table, 3, dirty=1 << 5)
    model.commit(tb(done), xy, setup.opcode_table, 4, dirty=0)
    expected = model.run(cursor, end_cycle=tb(last))
    block.compare_dac(expected, bench.sync_cycle, last)
    block.faults.check("dirty channels still in their tail at the copy", expected.commit_faults, [])
    for label, read in reads:
        block.check_settling(label, expected, read)

    # Within the bound of the old settings, and not waiting for channel 9
    plain = copy.deepcopy(setup)
    plain.calibration.filter_enable = [0] * fb.CHANNELS
    unfiltered = block.expect(plain, cursor, last)
    change = last_change(unfiltered, 5, cursor >> 2, tb(last))
    old = setup.calibration.filter_setting(5)
    bound = change + FluxFilter(list(old[1]), list(old[2])).settle_bound()
    settled_at = next(cycle for cycle in range(change, tb(last)) if not expected.settling(cycle) >> 5 & 1)
    block.log.info(f"channel 5 settled in cycle {settled_at - change} after its last step, the copy started in "
                   f"{tb(start) - change}, bound {bound - change}")
    if tb(start) > bound + flux_bus.SETTLING_LAG:
        block.faults.add(f"the copy started {tb(start) - bound} cycles past the settle bound")
    for label, cycle in (("the filter commit", start), ("the XY commit", done)):
        if not expected.settling(tb(cycle)) >> 9 & 1:
            block.faults.add(f"channel 9 had settled before {label}, so the test cannot show that it was not waited for")
    block.faults.finish()


def compare_flux(block, model, first, last):
    """Flux buses against a model stepped without a RUN."""
    for cycle in range(first, last + 1):
        index = block.bench.timebase_cycle(cycle) - model.sync_cycle
        for channel in range(fb.CHANNELS):
            block.faults.check(f"flux channel {channel} in bench cycle {cycle}", block.bench.flux_word(cycle, channel),
                               model.dac["flux"][channel][index])


async def check_active_filter(block, calibration, channel):
    """The active window shows the channel's registers as written, and no dirty or settling word."""
    base = flux_bus.filter_offset(channel)
    data = await block.host.read(hostlib.CAL_ACTIVE + base, 0x38)
    words = calibration.filter_words(channel)
    seen = [int.from_bytes(data[offset : offset + 8], "little") for offset in range(0, 0x38, 8)]
    block.faults.check(f"active filter registers of channel {channel}", seen,
                       [words[base + offset] for offset in range(0, 0x38, 8)])
    for name, offset in (("FILTER_DIRTY", flux_bus.FILTER_DIRTY), ("FILTER_SETTLING", flux_bus.FILTER_SETTLING)):
        block.faults.check(f"{name} in the active window", await block.host.read64(hostlib.CAL_ACTIVE + offset), 0)


def dsp_offset(setup, channel):
    return dsp.signed(setup.calibration.flux_offset[channel], 16)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def enable_and_disable_commits(dut):
    """A commit that enables a filter shows its settled value from S + 3, and one that disables it shows x from S + 3."""
    block = FilterBlock(dut)
    bench = block.bench
    host = block.host
    setup = filter_setup("QBUNDLE 1, wait 0\n CZ 0x0048\n HALT", {6: [(0.05, 50.0)], 3: [(0.04, 40.0)]},
                         disabled=(6,))
    setup.calibration.filter_taps[6] = [0x3000, 0x0800] + [0] * 6
    await block.bring_up(setup)
    tb = bench.timebase_cycle
    offset = dsp_offset(setup, 6)

    enabled = copy.deepcopy(setup.calibration)
    enabled.filter_enable[6] = 1
    await block.write_register(enabled, 6, 0)
    first_write = await block.write_cycle(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await block.wait_commit()
    cursor = await block.run()
    await host.wait_drained()
    await ClockCycles(dut.clk, 150)

    disabled = copy.deepcopy(enabled)
    disabled.filter_enable[6] = 0
    await block.write_register(disabled, 6, 0)
    second_write = await block.write_cycle(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await block.wait_commit()
    await ClockCycles(dut.clk, 40)
    last = bench.cycle

    # With the block drained and stopped the copy starts in the cycle after the COMMIT's write cycle, or
    # once the dirty channel has settled. The second commit comes close to the end of the pulse's tail.
    model = TopModel(setup, sync_cycle=bench.epoch >> 2)
    model.commit_written(tb(first_write), enabled, setup.opcode_table, 3)
    model.commit_written(tb(second_write), disabled, setup.opcode_table, 4)
    expected = model.run(cursor, end_cycle=tb(last))
    starts = [bench.bench_cycle(cycle) for _, cycle in model.copy_starts]
    block.log.info(f"COMMIT write cycles {first_write} and {second_write}, the model's copy starts {starts}")
    block.faults.check("copy start of the enabling commit in the model", starts[:1], [first_write + 1])
    held = settled_value(enabled, 6, offset)
    shown = block.first_cycle_of(6, first_write - 2, last, flat_word(held))
    block.faults.check("bench cycle of the first settled value after the enabling commit", shown, first_write + 4)
    block.compare_dac(expected, bench.sync_cycle, last)
    block.faults.check("dirty channels still in their tail at a copy", expected.commit_faults, [])
    x = expected.dac_word("flux", 6, tb(last))
    block.faults.check("bench cycle of the first x after the disabling commit",
                       block.held_from(6, second_write - 2, last, x), starts[1] + 3 if len(starts) > 1 else None)
    if x == flat_word(settled_value(enabled, 6, samples(x)[0])):
        block.faults.add("the held x and its settled value are equal, so the disabling commit is not seen")
    block.check_first_samples(expected, cursor, least=2)
    block.faults.check("VERSION", await host.csr(hostlib.VERSION), 4)
    await check_active_filter(block, disabled, 6)
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def offset_then_enable(dut):
    """An offset commit on a disabled channel, a commit that enables its filter with no step on the bus, then
    an offset commit on the enabled channel, whose step the filter corrects from S + 7."""
    block = FilterBlock(dut)
    bench = block.bench
    host = block.host
    setup = filter_setup("HALT", {9: [(0.05, 100.0), (0.03, 30.0)]}, disabled=(9,))
    await block.bring_up(setup)
    tb = bench.timebase_cycle

    moved = copy.deepcopy(setup.calibration)
    moved.flux_offset[9] = 8000
    await host.write64(hostlib.CAL_SHADOW + 0x100 + 8 * 9, moved.register_words()[0x100 + 8 * 9])
    offset_write = await block.write_cycle(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await block.wait_commit()
    await ClockCycles(dut.clk, 20)

    enabled = copy.deepcopy(moved)
    enabled.filter_enable[9] = 1
    await block.write_register(enabled, 9, 0)
    enable_write = await block.write_cycle(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await block.wait_commit()
    read = await block.filter_settling()
    await ClockCycles(dut.clk, 300)

    lowered = copy.deepcopy(enabled)
    lowered.flux_offset[9] = -6000 & 0xFFFF
    await host.write64(hostlib.CAL_SHADOW + 0x100 + 8 * 9, lowered.register_words()[0x100 + 8 * 9])
    lower_write = await block.write_cycle(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await block.wait_commit()
    await ClockCycles(dut.clk, 350)
    last = bench.cycle

    # Offset active from S + 2 reaches the bus of a disabled channel in S + 3, and x of an enabled one in S + 7
    block.faults.check("bench cycle of the new offset", block.first_cycle_of(9, offset_write - 2, last, flat_word(8000)),
                       offset_write + 4)
    steady = [cycle for cycle in range(offset_write + 4, lower_write + 8) if bench.flux_word(cycle, 9) != flat_word(8000)]
    block.faults.check("cycles off the offset after the enabling commit", steady[:4], [])
    block.faults.check("first bench cycle off 8000 after the offset commit on the enabled channel",
                       next((cycle for cycle in range(lower_write, last + 1) if bench.flux_word(cycle, 9) != flat_word(8000)),
                            None), lower_write + 8)
    model = TopModel(setup, sync_cycle=bench.epoch >> 2)
    model.commit_written(tb(offset_write), moved, setup.opcode_table, 3)
    model.commit_written(tb(enable_write), enabled, setup.opcode_table, 4)
    model.commit_written(tb(lower_write), lowered, setup.opcode_table, 5)
    model.step_to(tb(last) + 1)
    compare_flux(block, model, bench.sync_cycle, last)
    block.faults.check("FILTER_SETTLING after the enabling commit", read[0], 0)
    block.faults.check("model's copy starts", [bench.bench_cycle(cycle) for _, cycle in model.copy_starts],
                       [offset_write + 1, enable_write + 1, lower_write + 1])
    block.faults.check("flux word of channel 9 at the end", bench.flux_word(last, 9), flat_word(-6000))
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def section_write_holds_the_copy(dut):
    """A COMMIT right behind a SECTION write starts its copy only after the section's derivation."""
    block = FilterBlock(dut)
    bench = block.bench
    host = block.host
    setup = filter_setup("QBUNDLE 1, wait 0\n CZ 0x0400\n HALT", {10: [(0.05, 50.0)]})
    await block.bring_up(setup)
    tb = bench.timebase_cycle

    # New taps first, so the copy start shows on the bus, then the section and the COMMIT back to back
    new = copy.deepcopy(setup.calibration)
    new.filter_taps[10] = [0x3800] + [0] * 7
    new.filter_sections[10] = [(0xFC0000, -2500 & 0xFFFF)] + list(new.filter_sections[10][1:])
    words = new.filter_words(10)
    base = flux_bus.filter_offset(10)
    await host.write64(hostlib.CAL_SHADOW + base + flux_bus.TAPS_LO, words[base + flux_bus.TAPS_LO])
    mark = block.ports.mark()
    section = cocotb.start_soon(host.write64(hostlib.CAL_SHADOW + base + flux_bus.SECTION,
                                             words[base + flux_bus.SECTION]))
    commit = cocotb.start_soon(host.write64(hostlib.CSR + hostlib.CTRL, hostlib.CTRL_COMMIT))
    await section
    await commit
    aw = block.ports.transfers("aw", mark)
    w = block.ports.transfers("w", mark)
    if len(aw) != 2 or len(w) != 2:
        block.faults.add(f"{len(aw)} AW and {len(w)} W beats for the SECTION write and the COMMIT")
        block.faults.finish()
    await block.wait_commit()
    cursor = await block.run()
    await host.wait_drained()
    await ClockCycles(dut.clk, 150)
    last = bench.cycle
    section_write = max(aw[0].cycle + 2, w[0].cycle + 1)
    commit_write = max(aw[1].cycle + 2, w[1].cycle + 1, section_write + 1)
    held = settled_value(new, 10, dsp_offset(setup, 10))
    shown = block.first_cycle_of(10, section_write, last, flat_word(held))
    if shown is None:
        block.faults.add("channel 10 never shows the settled value of the new taps")
        block.faults.finish()
    start = shown - 3
    arrival = section_write + 1
    block.log.info(f"SECTION write cycle {section_write}, COMMIT write cycle {commit_write}, copy start {start}")

    # The copy waits for the derivation, and the new section plays in the pulse after it
    model = TopModel(setup, sync_cycle=bench.epoch >> 2)
    model.section_written(tb(arrival))
    model.commit_written(tb(commit_write), new, setup.opcode_table, 3)
    expected = model.run(cursor, end_cycle=tb(last))
    block.faults.check("copy start", [(3, start)],
                       [(version, bench.bench_cycle(cycle)) for version, cycle in model.copy_starts])
    block.compare_dac(expected, bench.sync_cycle, last)
    stale = TopModel(setup, sync_cycle=bench.epoch >> 2)
    old_section = copy.deepcopy(new)
    old_section.filter_sections[10] = list(setup.calibration.filter_sections[10])
    stale.commit(tb(start) + 2, old_section, setup.opcode_table, 3)
    block.check_sensitive("new section against the old", expected, stale.run(cursor, end_cycle=tb(last)),
                          block.run_cycle(cursor), last, (("flux", 10),))
    block.faults.finish()


# Resets

RESET_FILTERS = {0: [(0.05, 200.0)], 3: [(0.04, 100.0)], 4: [(-0.05, 150.0), (0.02, 40.0)]}
RESET_PULSE = "QBUNDLE 1, wait 0\n STEP 0x0019\n HALT"


def reset_words(setup):
    return [flat_word(settled_value(setup.calibration, channel, dsp_offset(setup, channel)))
            for channel in range(fb.CHANNELS)]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_mid_tail(dut):
    """CORE_RESET while tails ring: the settled offset from the reset cycles on, an access in its first cycle after."""
    block = FilterBlock(dut)
    bench = block.bench
    host = block.host
    setup = filter_setup(RESET_PULSE, RESET_FILTERS, disabled=(3,))
    await block.bring_up(setup)
    cursor = await block.run()
    await host.wait_drained()
    await ClockCycles(dut.clk, 20)
    tails = await block.filter_settling()

    set_write = await block.write_cycle(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
    await ClockCycles(dut.clk, 30)
    in_reset = await block.filter_settling()

    # Clear CORE_RESET and read FILTER_SETTLING in the first cycle after the reset ends
    host.axi.read_if.ar_channel.pause = True
    release_mark = block.ports.mark()
    release = cocotb.start_soon(host.set_csr(hostlib.CTRL, 0))
    first_read = cocotb.start_soon(host.axi.read(hostlib.CAL_SHADOW + flux_bus.FILTER_SETTLING, 8))
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            break
    host.axi.read_if.ar_channel.pause = False
    await RisingEdge(dut.clk)
    await release
    response = await first_read
    clear_cycle = block.ports.transfers("w", release_mark)[0].cycle
    ar = block.ports.first_valid("ar", release_mark)
    block.faults.check("bench cycle of the AR after the core reset ends", ar and ar.cycle, clear_cycle + 1)
    block.faults.check("FILTER_SETTLING in the first cycle after the core reset",
                       int.from_bytes(bytes(response.data), "little") & 0xFFFF, 0)

    # A second run of the same pulse from the settled filters
    await ClockCycles(dut.clk, 20)
    await host.clear_errors()
    second = await block.run()
    await host.wait_drained()
    await ClockCycles(dut.clk, 400)
    last = bench.cycle

    early = block.expect(setup, cursor, set_write + 2)
    later = block.expect(setup, second, last)
    block.faults.check("FILTER_SETTLING in the core reset", in_reset[0], 0)
    block.check_settling("tails before the core reset", early, tails)
    if not tails[0] & 0x11:
        block.faults.add(f"FILTER_SETTLING 0x{tails[0]:04x} before the reset: no tail to cut")
    settled_words = reset_words(setup)
    second_first = block.run_cycle(second)
    for cycle in range(block.run_cycle(cursor), second_first):
        seen = [bench.flux_word(cycle, channel) for channel in range(fb.CHANNELS)]
        program = [early.dac_word("flux", channel, bench.timebase_cycle(cycle)) if cycle <= set_write + 1 else None
                   for channel in range(fb.CHANNELS)]
        if cycle < set_write - 1:
            allowed = [program]
        elif cycle <= set_write + 1:
            allowed = [program, settled_words]
        else:
            allowed = [settled_words]
        if seen not in allowed:
            block.faults.add(f"flux buses in bench cycle {cycle} (CORE_RESET written in {set_write}): "
                             f"{[hex(word) for word in seen]}")
    block.compare_dac(later, second_first, last)
    block.faults.check("ERR after the second run", sorted(await block.errors()), sorted(later.errors))
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def block_reset_mid_tail(dut):
    """rst_n while tails ring: zero buses, cleared filter registers read in the first cycle after, then a new run."""
    block = FilterBlock(dut)
    bench = block.bench
    host = block.host
    setup = filter_setup(RESET_PULSE, RESET_FILTERS, disabled=(3,))
    await block.bring_up(setup)
    cursor = await block.run()
    await host.wait_drained()
    await ClockCycles(dut.clk, 20)

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    last_before = bench.cycle
    reset_mark = block.ports.mark()
    expected = block.expect(setup, cursor, last_before)
    block.compare_dac(expected, block.run_cycle(cursor), last_before)
    if not any(expected.settling(bench.timebase_cycle(last_before)) >> channel & 1 for channel in (0, 4)):
        block.faults.add("no tail rings at the reset")
    for _ in range(8):
        await FallingEdge(dut.clk)
    bench.capture.clear()
    bench.adc_words.clear()
    bench.sync_cycle = None

    # FILTER_DIRTY in the first cycle after rst_n, then the filter registers of a channel
    dut.rst_n.value = 1
    first_mark = block.ports.mark()
    first_read = await host.axi.read(hostlib.CAL_SHADOW + flux_bus.FILTER_DIRTY, 8)
    sample = block.ports.first_valid("ar", first_mark)
    block.faults.check("bench cycle of the first AR valid after rst_n", sample and sample.cycle, 1)
    block.faults.check("FILTER_DIRTY in the first cycle after rst_n", int.from_bytes(bytes(first_read.data), "little"), 0)
    registers = await host.read(hostlib.CAL_SHADOW + flux_bus.filter_offset(0), 56)
    block.faults.check("filter registers of channel 0 after rst_n", registers, bytes(56))
    block.faults.check("FILTER_SETTLING after rst_n", (await block.filter_settling())[0], 0)

    # Every flux bus is zero from the cycle after the edge that samples rst_n low until a commit
    reset_samples = block.ports.since(reset_mark)
    for sample in reset_samples[1:]:
        if sample.dac[2] != 0:
            block.faults.add(f"flux buses before edge {sample.index} (bench cycle {sample.cycle}) not zero in and "
                             "after rst_n")
            break
    await block.load(setup)
    before_commit = bench.cycle
    await block.commit_loaded(setup)
    await bench.sync(fb.EPOCH)
    await host.clear_errors()
    for cycle in range(1, before_commit + 1):
        if bench.capture[cycle][2]:
            block.faults.add(f"flux buses not zero in bench cycle {cycle} after rst_n, before the commit")
            break

    second = await block.run()
    await host.wait_drained()
    await ClockCycles(dut.clk, 400)
    last = bench.cycle
    later = block.expect(setup, second, last)
    block.compare_dac(later, bench.sync_cycle, last)
    block.faults.check("flux words after the commit and before the run", [bench.flux_word(bench.sync_cycle, channel)
                       for channel in range(fb.CHANNELS)], reset_words(setup))
    block.faults.finish()


# SYNC, STOP and HALT

SETTLE_FILTERS = {0: [(0.05, 500.0)], 1: [(-0.04, 400.0), (0.03, 60.0)], 2: [(0.05, 40.0)]}


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stop_sync_and_halt_while_settling(dut):
    """STOP, an honoured SYNC, and a second program's HALT while two tails ring: the tails run on unchanged."""
    block = FilterBlock(dut)
    bench = block.bench
    host = block.host
    first_program = "QBUNDLE 1, wait 0\n LONGSTEP 0x0003\n spin: BEQ r0, r0, spin"
    setup = filter_setup(first_program, SETTLE_FILTERS)
    await block.bring_up(setup)
    cursor = await block.run()
    await block.wait_timebase((cursor >> 2) + 130)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
    await block.wait_state(hostlib.STOPPED)
    await host.wait_drained()
    stopped = await block.filter_settling()

    # SYNC to a new epoch while the tails ring
    old_mapping = (bench.sync_cycle, bench.epoch)
    new_epoch = 0x0000_0200_0000
    await host.arm_sync(new_epoch)
    await fb.review.pulse_sync_pin(bench, new_epoch)
    block.faults.check("SYNC_DONE while filters settle", "SYNC_DONE" in hostlib.err_names(await host.csr(hostlib.ERR)),
                       True)
    block.faults.check("SYNC_ARMED after the SYNC", await host.csr(hostlib.STATUS) >> 4 & 1, 0)
    synced = await block.filter_settling()

    # A second program that pulses channel 2 and halts
    second_setup = with_program(setup, "QBUNDLE 1, wait 0\n BUMP 0x0004\n HALT")
    await host.load_program(second_setup.program)
    second = await block.run()
    await block.wait_state(hostlib.HALTED)
    await host.wait_drained()
    halted = await block.filter_settling()
    await ClockCycles(dut.clk, 100)
    last = bench.cycle

    def old_cycle(cycle):
        return (old_mapping[1] >> 2) + cycle - old_mapping[0]

    first_model = TopModel(with_program(setup, "QBUNDLE 1, wait 0\n LONGSTEP 0x0003\n HALT"),
                           sync_cycle=old_mapping[1] >> 2)
    first_expected = first_model.run(cursor, end_cycle=old_cycle(last))
    second_model = TopModel(second_setup, sync_cycle=new_epoch >> 2)
    second_expected = second_model.run(second, end_cycle=bench.timebase_cycle(last))
    for cycle in range(old_mapping[0], last + 1):
        for channel in range(fb.CHANNELS):
            if channel in (0, 1) or cycle < bench.sync_cycle:
                want = first_expected.dac_word("flux", channel, old_cycle(cycle))
            else:
                want = second_expected.dac_word("flux", channel, bench.timebase_cycle(cycle))
            block.faults.check(f"flux channel {channel} in bench cycle {cycle}", bench.flux_word(cycle, channel), want)
    for label, read in (("after STOP", stopped), ("after SYNC", synced), ("after HALT", halted)):
        if read[0] & 3 != 3:
            block.faults.add(f"FILTER_SETTLING 0x{read[0]:04x} {label}: the tails of channels 0 and 1 should ring")
    if not first_expected.settling(old_cycle(last)) & 3:
        block.faults.add("the tails were over before the end, so the test shows too little")
    block.faults.finish()
