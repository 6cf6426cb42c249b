"""Timeline test of conditions on three-state results: the state set and polarity, decided at the deadline."""

from itertools import product

import cocotb

from rqc_model.issue import LANE_FLUX0, LANE_RO0, NUM_QUBITS, lane_kind
from test_timeline import WATCHDOG_US, RandomStreams, new_env
from timeline_env import phase, pulse

# Whether each COND_SET value takes each state, from the opcode table entry's
# field description: {1}, {2}, {1, 2}, and the reserved value 3 as {1}
TAKES = {
    (0, 0): False, (0, 1): True, (0, 2): False,
    (1, 0): False, (1, 1): False, (1, 2): True,
    (2, 0): False, (2, 1): True, (2, 2): True,
    (3, 0): False, (3, 1): True, (3, 2): False,
}


def register(seq, state):
    """A result register in state 0, 1 or 2: bit 0 is state 1 and bit 3 state 2."""
    return (seq & 0xFF) << 8 | int(state == 1) | int(state == 2) << 3


def tone_key(lane, tone=0):
    """Where an event of a tone appears in the lane inputs: global tone or flux channel."""
    kind = lane_kind(lane)
    if kind == "xy":
        return 4 * lane + tone
    if kind == "ro":
        return 16 + 8 * (lane - LANE_RO0) + tone
    return lane - LANE_FLUX0


def shown(env, cycle, lane, kind, tone=0):
    """True when the model presents the event of this lane and tone in ``cycle`` (C - 8)."""
    inputs = env.presented.get(cycle)
    if inputs is None:
        return False
    key = tone_key(lane, tone)
    if lane_kind(lane) == "flux":
        return key in inputs.flux_pulse
    return key in (inputs.tone_phase if kind == "phase" else inputs.tone_pulse)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_state_sets_and_polarities(dut):
    """Every COND_SET with both polarities against results in states 0, 1 and 2, named and own qubit."""
    env = await new_env(dut, seed=41)
    # qubits 4 to 7, the own qubits of XY line 1, hold states 2, 0, 1 and 2
    states = {4: 2, 5: 0, 6: 1, 7: 2}
    for qubit, state in states.items():
        env.results[qubit] = register(1, state)
    await env.run(4)
    now = env.cycle
    lanes = (0, 2, 4, 5, LANE_FLUX0 + 3, LANE_FLUX0 + 12)
    named = []
    for index, (state_set, polarity, qubit) in enumerate(product(range(4), (0, 1), (5, 6, 7))):
        lane = lanes[index % len(lanes)]
        kind = "phase" if lane_kind(lane) != "flux" and index % 3 == 1 else "pulse"
        cycle = now + 60 + 2 * index
        fields = dict(cond_en=1, cond_qubit=qubit, cond_pol=polarity, cond_seq=1, cond_set=state_set)
        time = 4 * cycle + index % 4
        env.queue(phase(lane, time, 1, **fields) if kind == "phase" else pulse(lane, time, 1, **fields))
        named.append((cycle, lane, kind, TAKES[(state_set, states[qubit])] == bool(polarity)))
    own = []
    for index, (state_set, polarity) in enumerate(product(range(4), (0, 1))):
        cycle = now + 130 + 2 * index
        fields = dict(cond_en=1, cond_own=1, cond_pol=polarity, cond_seq=1, cond_set=state_set)
        kind = "phase" if index % 2 else "pulse"
        event = phase(1, 4 * cycle, 0b1111, **fields) if kind == "phase" else pulse(1, 4 * cycle, 0b1111, **fields)
        env.queue(event)
        playing = [tone for tone in range(4) if TAKES[(state_set, states[4 + tone])] == bool(polarity)]
        own.append((cycle, kind, playing))
    await env.drain()
    env.check_clean()

    for cycle, lane, kind, plays in named:
        assert shown(env, cycle - 8, lane, kind) == plays, (cycle, lane, kind, plays)
    for cycle, kind, playing in own:
        assert [tone for tone in range(4) if shown(env, cycle - 8, 1, kind, tone)] == playing, (cycle, kind, playing)
    assert sum(plays for _, _, _, plays in named) == 12
    assert sum(env.model.unresolved_count) == 0
    await env.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_state_at_the_deadline(dut):
    """A new state seen at C - 10 decides the condition, one seen at C - 9 leaves it unresolved."""
    env = await new_env(dut, seed=42)
    await env.run(4)
    change = env.cycle + 50
    before = {9: 1, 4: 1, 5: 1, 6: 0, 7: 2}
    after = {9: 2, 4: 2, 5: 0, 6: 1, 7: 2}

    def results(env, cycle):
        for qubit in before:
            env.results[qubit] = register(2, after[qubit]) if cycle >= change else register(1, before[qubit])

    env.results_hook = results
    on_time = change + 10
    too_late = change + 9
    named = dict(cond_en=1, cond_qubit=9)
    env.queue(pulse(0, 4 * on_time, 1, cond_pol=1, cond_seq=2, cond_set=1, **named))
    env.queue(pulse(2, 4 * too_late, 1, cond_pol=1, cond_seq=2, cond_set=1, **named))
    # the sequence number has moved past the one expected
    env.queue(phase(4, 4 * on_time, 1, cond_pol=1, cond_seq=1, cond_set=0, **named))
    env.queue(pulse(5, 4 * on_time, 1, cond_pol=0, cond_seq=2, cond_set=2, **named))
    env.queue(pulse(LANE_FLUX0, 4 * on_time + 3, 1, cond_pol=0, cond_seq=2, cond_set=3, **named))
    # queued in time order, so neither is late by the event before it
    own = dict(cond_en=1, cond_own=1, cond_seq=2)
    env.queue(phase(1, 4 * too_late + 2, 0b1111, cond_pol=0, cond_set=2, **own))
    env.queue(pulse(1, 4 * on_time + 1, 0b1111, cond_pol=1, cond_set=1, **own))
    await env.drain()
    env.check_clean()

    assert shown(env, on_time - 8, 0, "pulse")
    assert not shown(env, too_late - 8, 2, "pulse")
    assert not shown(env, on_time - 8, 4, "phase")
    assert not shown(env, on_time - 8, 5, "pulse")
    assert shown(env, on_time - 8, LANE_FLUX0, "pulse")
    assert [tone for tone in range(4) if shown(env, on_time - 8, 1, "pulse", tone)] == [0, 3]
    assert not any(shown(env, too_late - 8, 1, "phase", tone) for tone in range(4))
    counts = env.model.unresolved_count
    assert (counts[1], counts[2], counts[4]) == (1, 1, 1) and sum(counts) == 3
    await env.check_counts()


class StateStreams(RandomStreams):
    """The random streams with every COND_SET and results that take state 2 as often as state 1."""

    def __call__(self, env, cycle):
        before = list(env.results)
        super().__call__(env, cycle)
        for qubit in range(NUM_QUBITS):
            if env.results[qubit] != before[qubit] and self.rng.random() < 0.4:
                env.results[qubit] = register(env.results[qubit] >> 8, 2)

    def line_event(self, cycle, lane):
        event = super().line_event(cycle, lane)
        event.cond_set = self.rng.randrange(4)
        return event


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random_streams_with_states(dut):
    """Random traffic on every queue with conditions on three-state results matches the model cycle for cycle."""
    env = await new_env(dut, seed=43)
    streams = StateStreams(env, rate=0.15)
    env.results_hook = streams
    env.write_chance = 0.9
    sets = {}
    queue = env.queue

    def counted_queue(event, not_before=0):
        if event.cond_en:
            sets[event.cond_set] = sets.get(event.cond_set, 0) + 1
        queue(event, not_before)

    env.queue = counted_queue
    await env.run(2500)
    streams.active = False
    await env.drain()
    env.check_clean()
    assert all(sets.get(state_set, 0) > 40 for state_set in range(4)), sets
    assert sum(env.model.unresolved_count) > 5
    await env.check_counts()
