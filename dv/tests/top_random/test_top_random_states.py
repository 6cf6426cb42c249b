"""Random programs with three-state tones, state sets and leakage on the feedlines, checked against the model."""

from collections import Counter

import cocotb

# random_bench puts the top-level bench on the path, so it comes first
from random_bench import WATCHDOG_US_PER_PROGRAM, RandomBlock, program_seeds
from test_top import Faults
import rqc_model.timeline as timeline_model

FIRST_SEED = 1101
PROGRAMS = 8
# More measurements followed by conditions and fetches than the release 1.1 mix
STATE_BLOCKS = (
    ("alu", 3),
    ("memory", 2),
    ("mask", 2),
    ("bundle", 6),
    ("layer", 2),
    ("loop", 2),
    ("feedback", 4),
    ("conditional", 8),
    ("shot", 2),
    ("branch", 2),
)


class Decisions:
    """Counts every condition the model decides by (state, COND_SET, passes), while it is installed."""

    def __init__(self):
        self.counts = Counter()
        self.original = timeline_model.in_state_set

    def __enter__(self):
        def counted(register, state_set):
            result = self.original(register, state_set)
            self.counts[(timeline_model.register_state(register), state_set & 3, bool(result))] += 1
            return result

        timeline_model.in_state_set = counted
        return self

    def __exit__(self, *exc):
        timeline_model.in_state_set = self.original


@cocotb.test(timeout_time=WATCHDOG_US_PER_PROGRAM * (PROGRAMS + 1), timeout_unit="us")
async def random_three_state_programs(dut):
    """Random programs whose tones are partly three-state, some following the one before without rst_n."""
    faults = Faults(dut._log)
    block = RandomBlock(dut, FIRST_SEED, faults, three_state=True)
    decisions = Counter()
    leaked_records = 0
    for seed in program_seeds(PROGRAMS, FIRST_SEED):
        case = block.case(seed, follow=block.follow_mode(seed), weights=STATE_BLOCKS)
        with Decisions() as seen:
            expected = await block.program(case)
        decisions += seen.counts
        for record in expected.records:
            leaked_records += bool(record.leaked)
        dut._log.info(f"seed {seed}: {sum(bool(record.leaked) for record in expected.records)} records with a leaked tone, "
                      f"conditions decided {dict(seen.counts)}")

    # The programs decided conditions of every set against a leaked qubit, and a leaked state reached the records
    leaked_sets = {state_set for (state, state_set, _), count in decisions.items() if state == 2 and count}
    outcomes = {passes for (state, _, passes), count in decisions.items() if state == 2 and count}
    dut._log.info(f"{PROGRAMS} programs: {leaked_records} records with a leaked tone, conditions against state 2 "
                  f"with sets {sorted(leaked_sets)} and outcomes {sorted(outcomes)}, all decisions {dict(decisions)}")
    if not leaked_records:
        faults.add("no record carries a leaked tone, so state 2 was not checked")
    if not {1, 2} <= leaked_sets or outcomes != {False, True}:
        faults.add(f"conditions against state 2 only with sets {sorted(leaked_sets)} and outcomes {sorted(outcomes)}; "
                   "sets 1 and 2 and both outcomes are needed")
    faults.finish()
