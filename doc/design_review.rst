Design review
=============

The plan was reviewed against the requirements before design work, and again
later from a second reading. Each row gives a case that broke the plan, how
bad it was, what changed, and the test or run that covers it. Tests are
named as ``test``: testcase, after the make target ``make test-NAME``.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Three operations on one XY line at the same time, released one a cycle
       at a fixed lead, make the second and third late. A phase update and a
       pulse at one sample fail the same way.
     - High
     - Arm stages outside the lane clock gate; a queue releases in order into
       a release window (20 cycles) wider than the minimum lead (12), and an
       event is late only if it is released after the minimum lead.
     - ``timeline``: test_same_time_groups
   * - Back-to-back pulses of 29 samples need eight envelope words in 7.25
       cycles, and one cycle can need the end of one pulse and the start of
       the next, which one 128-bit read cannot give.
     - High
     - Two interleaved envelope banks per tone and a prefetched first word.
       Flux keeps one bank (eight samples a word). Readout weights keep one
       bank and a 16-sample minimum gap between windows on a tone.
     - ``tone_synth``: back_to_back_trains, pulses_in_consecutive_cycles.
       Pulses shorter than eight samples that start in consecutive cycles are
       dropped by the pulse-spacing rule of the specification
   * - Random layers of arbitrary per-qubit Cliffords need about 12 distinct
       operations per 20 ns layer against one operation a cycle.
     - High
     - The workload is stated as one bundle of up to four masked operations
       per layer, about six words, with Cliffords compiled into frame turns
       and one pulse opcode.
     - ``cp_issue``: layer_rate_from_fetch (6.00 cycles a layer); the
       lane-overhead run on random layers is not written yet
   * - An active reset after uneven numbers of measurements on the tones of
       one line needs a different expected sequence number per tone, but an
       event holds one.
     - High
     - Issue splits an own-qubit conditional into one event per distinct
       expected sequence number.
     - ``quantum_issue``: conditions_and_own_qubit_splits; ``top``:
       active_reset
   * - A conditional phase update decided at the tone-sum stage turns the
       frame even when muted, so later pulses are off by its angle.
     - High
     - Conditions are decided in the arm stage before the lane, and a muted
       phase update never reaches the frame.
     - ``timeline_review``: test_mixed_conditions_at_one_sample; ``top_review``:
       mixed_conditions_one_sample
   * - A slow host with a reserve counted on written records lets queued
       shots owe more records than the FIFO holds; after a stall the cursor
       is in the past.
     - High
     - A record credit per window, a per-shot reserve checked at the shot
       boundary, and a cursor rebase at every shot boundary.
     - ``results``: credits; ``quantum_issue``: shots_and_credits. A shot loop
       under AXI read backpressure is not written yet
   * - A commit at the end of the last window of a shot lets the
       rotate-and-threshold tail use the new rotation under the old version,
       and a halted core with queued events commits mid-pulse.
     - High
     - A commit waits for a full drain in every core state.
     - ``calib_bank``: commit_waits_for_a_safe_point; ``top_review``:
       commit_mid_window; the top checker's a_copy_drained
   * - A synchronous reset never reaches a gated lane, so a held flux value
       and a frame survive it, and a flux offset committed while the lane is
       gated never reaches the DAC.
     - High
     - Every lane clock is held open during either reset and while a commit
       copy runs (flux lanes).
     - ``power``: test_reset_holds_gates_open; ``flux``:
       offset_commit_moves_held_output; the gating-safety proof
   * - During a result-fetch stall every queue drains and a still-armed SYNC
       moves the timebase mid-program.
     - High
     - SYNC is honoured only when the core is not running and the block is
       drained.
     - ``timeline``: test_sync, test_sync_with_events_pending; ``top_review``:
       sync_with_events_pending
   * - Rounding the scaled envelope and the sine and cosine to 16 bits gives
       3.1 LSB on an eight-tone line.
     - Medium
     - Guard bits through amplitude, sine, cosine and products, one rounding
       after the tone sum.
     - ``tone_synth8``: two_lsb_of_double (0.62 LSB worst)
   * - With same-time events released one a cycle into a seven-stage gated
       pipeline, an isolated pulse costs about 11 clocked cycles.
     - Medium
     - Decision and merging sit outside the gate; the gated depth from the
       envelope address to the DAC register is eight stages.
     - Not measured yet (lane activity target)
   * - A 4,096-sample window needs a readout pulse longer than an envelope.
     - Medium
     - Pulses can hold a flat top.
     - Not written yet
   * - The branch-feedback sum left out the target bundle's own fetch, decode
       and FIFO time.
     - Medium
     - Recomputed at about 42 of 48 cycles with a minimum lead of 12.
     - Not measured yet
   * - The core is started during a commit requested while stopped, and
       issue reads an opcode entry not yet copied, so a pulse mixes versions.
       A core reset during the copy fails the same way.
     - High
     - Issue does not expand while the copy runs, in every core state and
       through a core reset.
     - ``quantum_issue``: copy_while_idle; ``top_review``:
       run_written_during_commit, core_reset_during_commit; the commit proof
       with issue attached
   * - Two conditional phase updates on one tone and sample, on different
       qubits, are merged before their conditions are known; two conditional
       pulses on one tone and sample replace each other before the decision.
     - High
     - Every event keeps its own condition until the decision in the arm
       stage; only passing events are merged, and replacement applies only
       among passing pulses.
     - ``timeline_review``: test_mixed_conditions_at_one_sample; ``top_review``:
       mixed_conditions_one_sample
   * - A shot marker written after a long result fetch has a time in the
       past, is muted as late, and the shot never closes.
     - High
     - Shot markers are never late.
     - ``timeline_review``: test_marker_in_the_past; ``top_review``:
       marker_after_result_fetch
   * - Envelope and weight writes are accepted after a halt while queued
       pulses still play, so they play new data or lose a read.
     - High
     - Envelope and weight accesses are refused unless the block is drained,
       shown in STATUS.DRAINED.
     - ``host_port``: slverr_and_decerr; ``top_review``:
       lane_memory_refused_until_drained
   * - A core reset with unread records and windows in flight leaves the
       credit count either too high (overflow) or too low (stall forever).
     - High
     - At the end of a core reset the free credits are set to the FIFO's
       free entries, and cancelled windows never write records.
     - ``results``: core_reset; ``top_review``:
       core_reset_with_records_pending
