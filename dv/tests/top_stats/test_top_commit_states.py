"""Random commits that switch readout tones between two-state and three-state mode and move their second lines."""

import cocotb

import test_top_commit as commits
from commit_check import READOUT_QUBITS, WINDOW_LENGTH
from three_state_top import classify, log_windows, state_counts

# The checks of how much the run exercised need at least this many commits
ENOUGH_COMMITS = 8
# Windows whose state a neighbouring version's registers would change
LEAST_SENSITIVE = 10


@cocotb.test(timeout_time=commits.WATCHDOG_US_PER_COMMIT * commits.COMMITS + 200, timeout_unit="us")
async def three_state_commits(dut):
    """Every version draws the mode and second line of qubits 0 and 8; each window's state comes from its record's version."""
    logs = []
    block = await commits.commit_run(dut, states=True, observe=lambda model: logs.append(log_windows(model)))
    if logs:
        check_states(block, logs[0])
    else:
        block.faults.add("the model never ran, so no window was checked")
    block.faults.finish()


def check_states(block, log):
    faults = block.faults
    bench = block.bench
    calibrations = {number: commits.base_calibration(version) for number, version in block.versions.items()}
    windows = {(entry["qubit"], entry["time"]): entry for entry in log if not entry["muted"]}

    # Each record's bits and leaked bits are the states its version's registers give its windows
    checked = 0
    wrong = {}
    for index, record in enumerate(block.records):
        for tone in range(8):
            if not record.tones >> tone & 1:
                continue
            qubit = 8 * record.line + tone
            entry = windows.get((qubit, record.time))
            if entry is None:
                if not record.late and not record.gap:
                    faults.add(f"record {index}: the model has no window of qubit {qubit} at t={record.time}")
                continue
            if record.version not in calibrations:
                faults.add(f"record {index} at t={record.time} carries version {record.version}, which the host "
                           "never wrote")
                break
            state = classify(calibrations[record.version], qubit, entry["acc_i"], entry["acc_q"])
            seen = (record.bits >> tone & 1, record.leaked >> tone & 1)
            if seen != (int(state == 1), int(state == 2)):
                kind = (seen, state)
                if kind not in wrong:
                    wrong[kind] = [0, f"record {index} at t={record.time}, version {record.version}, qubit {qubit}"]
                wrong[kind][0] += 1
            checked += 1
    for (seen, state), (count, first) in sorted(wrong.items()):
        faults.add(f"{count} record tones report bit and leaked {seen} where the accumulators give state {state} "
                   f"under the record's version, the first {first}")

    # A window read with a neighbouring version's registers would often show another state
    numbers = sorted(calibrations)
    sensitive = 0
    for entry in windows.values():
        if entry["qubit"] not in READOUT_QUBITS:
            continue
        position = numbers.index(entry["version"]) if entry["version"] in numbers else None
        if position is None:
            faults.add(f"window of qubit {entry['qubit']} at t={entry['time']} under version {entry['version']}, "
                       "which the host never wrote")
            continue
        others = [numbers[k] for k in (position - 1, position + 1) if 0 <= k < len(numbers)]
        if any(classify(calibrations[other], entry["qubit"], entry["acc_i"], entry["acc_q"]) != entry["state"]
               for other in others):
            sensitive += 1

    # The versions that ran windows switch modes both ways and move the second line of three-state tones
    ran = []
    for record in block.records:
        if not ran or ran[-1] != record.version:
            ran.append(record.version)
    switches = {"to three-state": 0, "to two-state": 0, "second line moved": 0}
    for before, after in zip(ran, ran[1:]):
        old, new = block.versions[before], block.versions[after]
        for qubit in READOUT_QUBITS:
            if old.disc_mode.get(qubit, 0) != new.disc_mode.get(qubit, 0):
                switches["to three-state" if new.disc_mode.get(qubit, 0) else "to two-state"] += 1
            elif new.disc_mode.get(qubit, 0) and old.disc2.get(qubit) != new.disc2.get(qubit):
                switches["second line moved"] += 1

    # Commits requested while a window ran
    starts = sorted({entry["time"] for entry in windows.values()})
    mid_window = 0
    aimed = 0
    for _, sent, done, aimed_here in block.running_requests:
        aimed += aimed_here
        first, last = bench.timebase_cycle(sent), bench.timebase_cycle(done)
        if any(time >> 2 <= first and (time + WINDOW_LENGTH - 1) >> 2 >= last for time in starts):
            mid_window += 1

    counts = state_counts([entry for entry in log if entry["qubit"] in READOUT_QUBITS])
    block.log.info(f"{checked} record tones checked under their versions, {sensitive} windows that a neighbouring "
                   f"version reads as another state, versions with windows {ran}, {switches}, windows in states "
                   f"0, 1 and 2: {counts}, {mid_window} of {len(block.running_requests)} commits to the running "
                   f"program requested while a window ran ({aimed} aimed at one)")
    if commits.COMMITS < ENOUGH_COMMITS:
        return
    if sensitive < LEAST_SENSITIVE:
        faults.add(f"only {sensitive} windows would change state under a neighbouring version, so a mixed version "
                   "could go unseen")
    missing = [name for name, count in switches.items() if not count]
    if missing:
        faults.add(f"no commit between versions that ran windows did this: {missing}")
    if not all(counts):
        faults.add(f"windows in states 0, 1 and 2: {counts}; every state must occur")
    if not mid_window:
        faults.add("no commit was requested while a window ran")
