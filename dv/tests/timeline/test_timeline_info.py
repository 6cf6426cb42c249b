"""Timeline unit tests of the error-info fields."""

import cocotb

from test_timeline import new_env
from timeline_env import pulse

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 200


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def replaced_reports_qubit_and_lane(dut):
    """Two passing pulses on one tone at one sample report REPLACED with that tone's qubit and lane."""
    env = await new_env(dut, seed=32)
    await env.step()
    seen = []
    for lane, tone, qubit in ((1, 2, 6), (5, 5, 13)):
        time = 4 * (env.cycle + 60) + 1
        env.queue(pulse(lane, time, 1 << tone, start=10))
        env.queue(pulse(lane, time, 1 << tone, start=20))
        for _ in range(80):
            await env.step()
            if int(dut.err_info_pulse.value):
                seen.append(int(dut.err_info.value.to_unsigned()))
        expected = lane << 8 | qubit
        assert expected in seen, f"err_info {[hex(v) for v in seen]} lacks lane {lane} qubit {qubit}"
        seen.clear()
    await env.drain()
    env.check_clean()
    assert len(env.err_cycles.get(7, [])) >= 2, "REPLACED was not reported twice"
