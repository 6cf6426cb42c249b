"""Timeline tests of the review cases: mixed conditions at one sample and shot markers in the past."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "timeline"))

import cocotb  # noqa: E402

from rqc_model.issue import LANE_ACQ0, NUM_LANES  # noqa: E402
from rqc_model.timeline import ENTRY_LEAD, LANE_LEAD  # noqa: E402
from timeline_env import (  # noqa: E402
    ERR_LATE,
    ERR_REPLACED,
    ERR_UNRESOLVED,
    WRITE_LATENCY,
    TimelineEnv,
    marker,
    phase,
    pulse,
    window,
)


def result(seq, bit):
    return (seq & 0xFF) << 8 | bit


def increments(position, value):
    values = [0, 0, 0, 0]
    values[position] = value
    return values


async def new_env(dut, seed=1):
    env = TimelineEnv(dut, seed)
    await env.start()
    return env


@cocotb.test()
async def test_mixed_conditions_at_one_sample(dut):
    """Every event of one tone and sample keeps its own condition until the decision.

    q1 = 1, q2 = 0, q12 = 1 and q13 = 0 at sequence 1, and q3 has no result
    with sequence 5. Only passing events are merged, and only passing pulses
    replace each other.
    """
    env = await new_env(dut)
    cycle = 200
    time = 4 * cycle + 2
    env.results[1] = result(1, 1)
    env.results[2] = result(1, 0)
    env.results[12] = result(1, 1)
    env.results[13] = result(1, 0)
    on_q1 = dict(cond_en=1, cond_qubit=1, cond_seq=1)

    # q0: 180 degrees if q1 and 180 degrees if q2 turn the frame once
    env.queue(phase(0, time, 0b0001, 0x8000, cond_pol=1, **on_q1))
    env.queue(phase(0, time, 0b0001, 0x8000, cond_en=1, cond_qubit=2, cond_pol=1, cond_seq=1))
    # q4: X90 if q1 then Y90 ifnot q1; q5: the passing pulse first
    env.queue(pulse(1, time, 0b0001, start=0, cond_pol=1, **on_q1))
    env.queue(pulse(1, time, 0b0001, start=32, cond_pol=0, **on_q1))
    env.queue(pulse(1, time, 0b0010, start=64, cond_pol=1, **on_q1))
    env.queue(pulse(1, time, 0b0010, start=96, cond_pol=0, **on_q1))
    # q8: two passing pulses, the later replaces; q9: an unresolved pulse does not replace
    env.queue(pulse(2, time, 0b0001, start=128, cond_pol=1, **on_q1))
    env.queue(pulse(2, time, 0b0001, start=160))
    env.queue(pulse(2, time, 0b0010, start=192, cond_en=1, cond_qubit=3, cond_pol=0, cond_seq=5))
    env.queue(pulse(2, time, 0b0010, start=224))
    # q12 and q13: an own-qubit conditional phase merged with a plain one
    env.queue(phase(3, time, 0b0011, 0x8000, cond_en=1, cond_own=1, cond_pol=1, cond_seq=1))
    env.queue(phase(3, time, 0b0011, 0x4000))
    # Readout drive of q0: both pulses fail; flux channel 0: a failing pulse then a passing one
    env.queue(pulse(4, time, 0b0001, start=256, cond_pol=0, **on_q1))
    env.queue(pulse(4, time, 0b0001, start=288, cond_en=1, cond_qubit=2, cond_pol=1, cond_seq=1))
    env.queue(pulse(6, time, 1, start=320, cond_pol=0, **on_q1))
    env.queue(pulse(6, time, 1, start=352, cond_pol=1, **on_q1))
    await env.drain()
    env.check_clean()

    presented = env.presented[cycle - 8]
    assert presented.tone_phase == {0: increments(2, 0x8000), 12: increments(2, 0xC000), 13: increments(2, 0x4000)}, (
        f"frame increments {presented.tone_phase}")
    starts = {tone: item.start for tone, item in presented.tone_pulse.items()}
    assert starts == {4: 0, 5: 64, 8: 160, 9: 224}, f"pulses {starts}"
    assert {channel: item.start for channel, item in presented.flux_pulse.items()} == {0: 352}
    assert len(env.err_cycles.get(ERR_REPLACED, [])) == 1, f"REPLACED in cycles {env.err_cycles.get(ERR_REPLACED)}"
    assert len(env.err_cycles.get(ERR_UNRESOLVED, [])) == 1
    assert env.model.unresolved_count == [0, 0, 1] + [0] * (NUM_LANES - 3)
    await env.check_counts()


@cocotb.test()
async def test_marker_in_the_past(dut):
    """A shot marker written after its time is released, never late, and the next events play."""
    env = await new_env(dut)
    await env.run(4)
    start = env.cycle
    env.queue(window(0, 4 * (start + 40) + 1, 0b1))
    await env.run(60)

    # Both markers' times have passed, and feedline 0's is earlier than its last window
    now = env.cycle
    env.queue(marker(0, 4 * (start + 40)))
    env.queue(marker(1, 4 * (start + 20)))
    env.queue(window(0, 4 * (now + 40), 0b10))
    env.queue(marker(0, 4 * (now + 40)))
    await env.drain()
    env.check_clean()

    marked = sorted((cycle, sorted(inputs.markers)) for cycle, inputs in env.presented.items() if inputs.markers)
    assert [lines for _, lines in marked] == [[0, 1], [0]], f"markers {marked}"
    # Written in now + 1, released as soon as the queue allows and leaving in the cycle after
    soonest = now + 1 + WRITE_LATENCY + 1 + ENTRY_LEAD - LANE_LEAD
    assert marked[0][0] == soonest, f"past markers presented in cycle {marked[0][0]}, expected {soonest}"
    assert 1 in env.presented[now + 32].windows and not env.presented[now + 32].windows[1].late
    assert env.model.late_count[LANE_ACQ0] == 0 and env.model.late_count[LANE_ACQ0 + 1] == 0
    assert ERR_LATE not in env.err_cycles, f"LATE in cycles {env.err_cycles.get(ERR_LATE)}"
    await env.check_counts()
