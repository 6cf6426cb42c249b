Roanoke-QCP test plan
=====================

Every unit is checked by cocotb tests written from the interface
specification, with expected values from the reference model in
``dv/model``. Handshake, FIFO and ordering rules sit in bound checkers
(``dv/checkers``) that every test of the unit compiles in. Each test is a
make target, ``make test-NAME``, and a test case is named below as
``NAME: case``. The tests run on the simulator in CI and again under
Verilator for coverage.

Coverage
--------

``make coverage`` runs every test under Verilator with line, branch and user
coverage and merges the runs in which every test case passed. A run with a
failing case is left out of the merge, so the numbers never count code that
a failing test reached. The goal is the requirements' figure, 90% of the RTL's
lines and 90% of its branches, both counted over ``rtl/*.v``.

We take the coverage tool's own points and count each once per source
location. A point is hit when any instance of its module, in any parameter
set and any run, reached it. Lines are the tool's statement-block points.
Branches are all its other points: both arms of every ``if`` (a missing
``else`` included), every arm of an ``else if`` chain, every ``case`` item and
both sides of every ``?:``. A continuous assignment without a condition has
no point, and code in a ``generate`` branch that no test elaborates has none
either, so neither counts.

An exclusion is a line range of one file in ``dv/coverage/exclusions.txt``
with its reason. Coverage is turned off on those lines when the tests are
built, and the report prints every exclusion with its reason. We exclude only
code that cannot or need not be reached by a test (a generated constant
table, for example), never code that a test has merely not reached yet.

The report (``build/coverage/report.txt``) lists the runs merged, the
exclusions, every point not hit by file and line, the count of every cover
point below and the totals. The annotated sources in
``build/coverage/annotated`` mark every line with its count. ``make
coverage-report`` gives the report again from the last runs.

Cover points
~~~~~~~~~~~~

A cover point is a labelled ``cover property`` with the label given in the
tables below. Each unit keeps its cover points in a checker of their own,
``dv/checkers/rqc_UNIT_cover.sv``, apart from the assertion checkers. It is
bound to the unit, or to the submodule that shows the case, and every test
of the unit compiles it in. ``cp_calib_commit_during_copy`` sits with the
host port, because the COMMIT write is only seen in its registers, and the
flux filter's points sit with its unit test (see Flux predistortion
filter). The report counts each label over the merged runs, and ``make
coverage`` fails while a cover point of this plan is never hit or not found.
``COVERAGE_POINTS=0`` turns that check into a report only, and
``COVERAGE_MIN=0`` does the same for the line and branch figure.

Current figures
~~~~~~~~~~~~~~~

These figures come from a full run of ``bash .ci/run`` on a fresh clone of
the final release 1.1 RTL (commit 5978bc8), whose ``make coverage`` merged
all 36 Verilator runs of the Makefile with every test case passing and the
three exclusions of the list applied.

.. list-table::
   :header-rows: 1

   * - Points
     - Release 1.1
     - Release 1.0 (commit 1aa75fe)
   * - Lines (statement blocks)
     - 513 of 515 (99.6%)
     - 472 of 472 (100.0%)
   * - Branches
     - 1,594 of 1,598 (99.7%)
     - 1,436 of 1,445 (99.4%)
   * - Cover points of this plan
     - 76 of 76
     - 68 of 68

The two lines and one branch missed in ``rqc_flux_filter.v`` are the body of
the width function, which runs only while the design is elaborated (lines 36
and 42), and the ``else`` of the test for a tap beyond ``TAPS`` in the FIR
loop (180), which no full-size filter reaches. The other three branches are
in the IQ sums (``rqc_iq_fold.v`` 49 and 50, ``rqc_iq_tone.v`` 212). In
release 1.0 most of the nine branches missed were the ``else`` of a gated
register group's load, which a shut gate makes unreachable in simulation.
Every cover point was hit, the eight flux filter points included. The
checkers bind cover points by signal name, and ``make lint`` refuses a
binding to a name that the unit does not have. The rarest cover point is hit
once (``cp_calib_write_at_copy_start``, by one directed case), so a change to
that test can lose it.

Host port
---------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - INCR, FIXED and WRAP bursts, narrow sizes, byte strobes, backpressure
       on every channel
     - ``host_port: random_bursts_with_backpressure``
   * - Wide words of envelope, weight and opcode memories from one holding
       register per window kind
     - ``host_port: wide_word_holding``
   * - SLVERR on program access while running and on lane memories while not
       drained, DECERR outside the windows, a burst across windows answered
       beat by beat
     - ``host_port: slverr_and_decerr``
   * - Register reset values, field masks, pulses, sticky bits and ``irq``
     - ``host_port: control_and_status_registers``
   * - An event in the cycle of the write that clears its bit, and in the
       cycle after, for every ERR and SAT bit, with ERR_INFO, ``late_clear``
       and ``irq``
     - ``host_port: events_meet_a_clear``
   * - Nothing accepted during ``rst_n``, an access in the first cycle after
       it, ``rst_n`` in mid-burst
     - ``host_port: first_cycle_after_reset``, ``reset_in_mid_burst``
   * - A read and a write of one word in one cycle
     - ``host_port: write_and_read_meet``
   * - Fetch and pipeline accesses before the host, no pipeline store lost to
       a merged host write
     - ``host_port: core_ports_share_the_rams``
   * - One beat a cycle on lane memories, two cycles per 64-bit RAM beat
     - ``host_port: burst_throughput``
   * - DRAINED low from the cycle a RUN takes effect while the core runs
     - ``host_port: drained_falls_with_run``
   * - A program beat right behind a RUN write, at full, half and narrow
       width: SLVERR, BUSY_WRITE and the word unchanged
     - ``host_port: program_write_behind_run``
   * - Control writes placed by the write cycle rule against the event they
       meet: RUN clearing CORE_RESET, START_PC and STOP behind RUN, SYNC_ARM
       around ``sync_done_pulse``, COMMIT in and after the cycle a copy starts
     - ``host_port: control_writes_meet_events``
   * - Register header agrees with the shared include
     - ``regs_header: header_matches_include``, ``check_finds_faults``

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_host_wrap_burst``
     - A WRAP burst that wraps at its boundary
   * - ``cp_host_narrow_strobe``
     - A narrow beat with a partial strobe
   * - ``cp_host_window_crossing``
     - A burst whose beats get different responses
   * - ``cp_host_busy_write``
     - A program write refused while the core runs
   * - ``cp_host_read_meets_write``
     - A read and a write of one word accepted in one cycle
   * - ``cp_host_spad_collision``
     - A host write with a partial strobe and a pipeline store to one
       scratchpad word while the host write merges
   * - ``cp_host_first_cycle``
     - An address accepted in the first cycle after ``rst_n``

Calibration bank
----------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Shadow writes never reach the active copy before a commit, exact copy
       of registers and table
     - ``calib_bank: shadow_stays_out_of_active_until_commit``
   * - Commit only at a safe point, copy of 257 cycles, version step
     - ``calib_bank: commit_waits_for_a_safe_point``
   * - Shadow writes and table reads during a copy wait, a write taken as the
       copy starts is part of it
     - ``calib_bank: writes_during_a_copy_land_after_it``
   * - One opcode read a cycle for issue
     - ``calib_bank: opcode_reads_every_cycle``
   * - A register bus write is acknowledged with zero read data
     - ``calib_bank: write_acknowledge_carries_no_data``
   * - Filter registers: reset values, field masks and strobes in the shadow
       window, the reserved word, read-only FILTER_DIRTY and FILTER_SETTLING,
       the active window after a commit, and rst_n clearing them
     - ``calib_filter: filter_registers_read_back``
   * - Derived coefficients ``A_1`` to ``A_8`` and ``B_1`` to ``B_4`` and
       ``filter_on`` bit-exact to an independent derivation, for random poles
       above and below the pole limit and gains at their extremes
     - ``calib_filter: derived_coefficients_match``
   * - FILTER_DIRTY set by a write to each filter register kind (unchanged
       data and zero strobes too), cleared in ``S``, and set again by a write
       held during the copy
     - ``calib_filter: dirty_bits_follow_writes_and_commits``
   * - FILTER_SETTLING reads the settling input. A dirty settling channel
       holds the copy until it settles (``S`` is the cycle it falls), a
       filter write in the start cycle counts as dirty, and settling channels
       that are not dirty never delay a commit
     - ``calib_filter: settling_holds_only_dirty_commits``
   * - ``filter_load`` marks exactly the dirty channels in ``S + 2``, with
       the new settings active from ``S + 2``, also at a shot boundary
     - ``calib_filter: load_pulses_in_s_plus_2``
   * - A SECTION, TONE or opcode-table write behind a SECTION write is
       performed 12 cycles after it, a read is served at once, and a commit
       behind it starts 12 cycles after it
     - ``calib_filter: derivation_holds_writes_and_commits``
   * - DISC_MODE and DISC2: reset values, field masks and byte strobes in the
       shadow window, writes to the active window ignored, and the active
       copy only after a commit, read back in both windows
     - ``calib_three_state: disc_registers_read_back``
   * - The active ``disc_mode`` and ``disc2_*`` buses change in ``S + 2`` and
       not before, a DISC_MODE write taken in ``S`` is part of the copy,
       writes during the copy wait and land after it, and active reads are
       served during it
     - ``calib_three_state: disc_commit_timing``
   * - ``rst_n`` clears DISC_MODE and DISC2 in both copies and on the buses,
       also in the middle of a copy, and a write in the first cycle after it
       is performed. The bank has no core reset input, so that they keep
       their values through a core reset is not tested at unit level
     - ``calib_three_state: disc_reset_clears``
   * - Commit at a shot boundary of a running program
     - ``quantum_issue: commit_at_shot``
   * - No pulse or window mixes versions over 2,000 random commits
     - ``top_commit: random_commits`` (8 commits in ``make test``, 2,000 in
       ``make test-commit-full``)

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_calib_commit_not_drained``
     - COMMIT pending while the timeline is not drained
   * - ``cp_calib_commit_at_shot``
     - A copy started at a shot boundary of a running core
   * - ``cp_calib_commit_during_copy``
     - COMMIT written while a copy runs
   * - ``cp_calib_write_held``
     - A shadow write held back by a running copy
   * - ``cp_calib_write_at_copy_start``
     - A shadow write accepted in the cycle the copy starts
   * - ``cp_calib_disc_partial_write``
     - A shadow write to DISC_MODE or DISC2 with a partial byte strobe
       (``calib_three_state: disc_registers_read_back``)
   * - ``cp_calib_disc_change``
     - The active DISC_MODE or DISC2 changing at a copy
       (``calib_three_state: disc_registers_read_back``)

Classical pipeline
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Every ALU function and immediate form
     - ``classical: alu_and_immediates``
   * - Forwarding from EX, MEM and WB, the load-use stall
     - ``classical: forwarding``, ``loads_and_branches_in_load_shadow``
   * - Branches, JAL and JALR
     - ``classical: branches_and_jumps``
   * - Loop counters, counts of zero and one
     - ``classical: loops``
   * - Quantum instructions to the issue FIFO in order, FIFO full
     - ``classical: quantum_stream``
   * - FMR waits for issue and for the result
     - ``classical: result_fetch``, ``cp_issue: measure_and_fetch``
   * - Illegal instruction and scratchpad faults halt with PC and cause
     - ``classical: halts_and_errors``
   * - Cycle counts of the pipeline timing rules
     - ``classical: timing``
   * - STOP and a later RUN
     - ``classical: stop_and_run_again``
   * - Core reset and ``rst_n`` mid-run, RUN in the first cycle after
     - ``classical: core_reset_under_traffic``, ``block_reset_under_traffic``
   * - Random programs with backpressure and result delays
     - ``classical: random_programs``

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_classical_load_use``
     - A load followed at once by a use of its result
   * - ``cp_classical_branch_taken``
     - A taken branch flushing two instructions
   * - ``cp_classical_fifo_full``
     - The pipeline stalled by a full issue FIFO
   * - ``cp_classical_fmr_issue_wait``
     - FMR waiting for issue to expand earlier operations
   * - ``cp_classical_fmr_result_wait``
     - FMR waiting for a measurement result
   * - ``cp_classical_loop_zero``
     - LOOP on a counter set to zero
   * - ``cp_classical_illegal``
     - A halt on an illegal instruction
   * - ``cp_classical_spad_fault``
     - A halt on a scratchpad address fault
   * - ``cp_classical_stop``
     - STOP while running

Quantum issue
-------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Bundles of one to four operations, immediate and register masks
     - ``quantum_issue: masks_and_bundles``
   * - Named and own-qubit conditions, split by sequence number
     - ``quantum_issue: conditions_and_own_qubit_splits``
   * - Operations sharing a qubit dropped and reported
     - ``quantum_issue: duplicate_qubits``
   * - Full queues stall issue with no step lost
     - ``quantum_issue: full_queues``
   * - Shot markers, credit reserve, one credit per window, RECORD_DROP
     - ``quantum_issue: shots_and_credits``
   * - Issue held while a copy runs
     - ``quantum_issue: copy_while_idle``, ``commit_at_shot``
   * - Window length floor of 32 samples
     - ``quantum_issue: window_length_floor``
   * - REBASE at RUN and at every boundary, and a RUN while a boundary of the
       previous program waits for credits with more of its entries behind it
     - ``quantum_issue: rebase_register``, ``rebase_across_run``
   * - One layer every six cycles, from fetch
     - ``quantum_issue: layer_rate``, ``cp_issue: layer_rate_from_fetch``
   * - A shot boundary after a program has issued no quantum instruction
       for 2^47 + 4,096 samples writes its markers at the pulled cursor and
       moves the cursor to the timebase + 192, also with a QWAIT before the
       QSHOT, across the wrap, and after an idle a few seconds short of a
       whole wrap
     - ``quantum_issue: shot_boundary_after_long_idle``,
       ``shot_boundary_after_long_idle_and_wait``,
       ``shot_boundary_after_long_idle_across_wrap``,
       ``shot_boundary_after_idle_of_almost_a_wrap``
   * - With no shot boundary, an operation after an idle of 2^47 + 4,096
       samples, also across the wrap, is placed at the pulled cursor, more
       than 2^32 and less than 2^34 samples behind the timebase, and a wait
       taken in the cycle of a pull adds on top of it
     - ``quantum_issue: cursor_pulled_after_long_idle``,
       ``cursor_pulled_across_wrap``, ``cursor_pull_meets_a_wait``
   * - A cursor a little under 2^32 samples behind the timebase, 2^32
       samples or more ahead of it, or with the timebase's bits 47:32 two
       ahead of its own is not pulled, while one with them three ahead or
       one just inside 2^47 behind is. A shot boundary moves or keeps each
       as the later of the cursor and the timebase + 192
     - ``quantum_issue: shot_boundary_near_the_distance``
   * - A RUN held behind an old boundary that waits for record credits,
       while the timebase moves on, loads CURSOR_START in its pulled form
       after a hold of 2^47 + 4,096 samples and with CURSOR_START 3 or
       2^15 - 1 epochs behind, and as it is with it one or two epochs behind.
       CURSOR_START keeps its value, the new program's X90 is late, and its
       QSHOT moves the cursor to the timebase + 192 with REBASE count 1
     - ``quantum_issue: run_loaded_after_long_hold``,
       ``run_loaded_after_hold_of_epochs``, ``run_loaded_after_short_hold``
   * - SYNCs that move the timebase back, from 0xD670_0000_0000 to
       0x9000_0000_0000 and then 0x1D70_0000_0000, with the cursor left by a
       program: no pull after the first, the pull in the first cycle of the
       second, and the next program at its CURSOR_START. Forty SYNCs to
       seeded 48-bit times and to times whose bits 47:32 run 2, 3,
       0x7FFF, 0x8000 and 0x8001 ahead of the cursor's, with the distance
       just under and just over 2^47, and RUNs in the first cycle of a new
       timebase and the cycle after: the cursor follows the pull in every
       idle cycle
     - ``quantum_issue: cursor_pulled_after_syncs_move_the_timebase_back``,
       ``random_syncs``
   * - Core reset and ``rst_n`` in traffic
     - ``quantum_issue: core_reset_under_traffic``,
       ``block_reset_under_traffic``
   * - COND_SET of the opcode entry, every value 0 to 3, in every pulse and
       phase update of its operation, conditional on a named qubit, on the
       own qubit or not at all, and zero in windows and markers
     - ``issue_states: state_set_in_every_event``
   * - Own-qubit splits on masks over several lines keep the set in every
       step, for every COND_SET
     - ``issue_states: state_set_in_own_qubit_splits``
   * - RUN loads CURSOR_START, pulled up if it has been left far behind, a
       boundary leaves the cursor at the later of itself and the timebase
       plus 192, and otherwise the cursor moves only by the pull and a wait
       (checkers ``a_cursor_moves`` and ``a_cursor_wait``, which take times
       modulo 2^48 as the specification does, so they hold across a SYNC
       that moves the timebase either way)
     - every test that builds issue

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_issue_four_ops``
     - A bundle of four operations
   * - ``cp_issue_dup_qubit``
     - An operation dropped for a shared qubit
   * - ``cp_issue_own_split``
     - An own-qubit conditional written as two or more events
   * - ``cp_issue_queue_full``
     - A step held by a full queue
   * - ``cp_issue_reserve_stall``
     - A shot boundary held by the credit reserve
   * - ``cp_issue_record_drop``
     - A window written with no credit
   * - ``cp_issue_copy_hold``
     - An entry waiting in the FIFO while a copy runs
   * - ``cp_issue_set_own_split``
     - An own-qubit conditional with a COND_SET other than 0 written as two
       or more events (``issue_states: state_set_in_own_qubit_splits``)
   * - ``cp_issue_set_reserved``
     - An event written with the reserved COND_SET 3
       (``issue_states: state_set_in_every_event``)
   * - ``cp_issue_cursor_pulled``
     - A cursor left far behind pulled up near the timebase
   * - ``cp_issue_held_start_pulled``
     - A held RUN that loads a CURSOR_START left 2^47 samples or more behind
       in its pulled form (``quantum_issue: run_loaded_after_long_hold``)

Timeline
--------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Release, arm stages and lane inputs cycle for cycle on random streams
     - ``timeline: test_random_streams``
   * - Four operations on one XY line at one sample, no late event
     - ``timeline: test_same_time_groups``
   * - Late by time at the C - 12 boundary and late by order
     - ``timeline: test_late_and_out_of_order``
   * - A full queue of 32 stalls the writer and loses nothing
     - ``timeline: test_full_queue_backpressure``
   * - A condition resolved exactly at its deadline (C - 10), one cycle late
       muted as unresolved, conditional phase updates
     - ``timeline: test_condition_deadline``
   * - SYNC when idle, not drained or not armed, with events pending
     - ``timeline: test_sync``, ``test_sync_with_events_pending``
   * - Window gap, minimum window length, marker order
     - ``timeline: test_windows_and_markers``,
       ``test_marker_waits_for_earlier_windows``, ``test_markers_in_a_row``,
       ``test_two_windows_on_one_tone``
   * - Late windows keep their tone's order, the gap goes by queued times,
       and each window carries its queued time, delay and shot parity
     - ``timeline: test_late_windows_keep_order``, ``test_marker_shot_sweep``
   * - Core reset and ``rst_n`` in traffic
     - ``timeline: test_core_reset_in_traffic``, ``test_rst_n_in_traffic``
   * - LATE_INFO holds the first late event
     - ``timeline: test_late_info_clear``
   * - After an idle of more than 2^47 samples, also one that spans the
       wrap, a tone's next windows run with no gap bit and a queue's next
       pulses play, not late
     - ``timeline: test_window_gap_after_long_idle``,
       ``test_order_after_long_idle``, ``test_long_idle_across_wrap``
   * - A tone keeps its window limit through the first cycle in which the
       timebase leaves it far behind and forgets it in the next, as windows
       over 2^32 samples late show
     - ``timeline: test_limit_kept_until_far_behind``
   * - A clear in the cycle of an ERR.LATE pulse re-arms LATE_INFO for that
       event, a clear one cycle later does not
     - ``timeline: test_late_info_clear_meets_event``
   * - Events of one tone and sample keep their own conditions, only passing
       events merge and replace
     - ``timeline_review: test_mixed_conditions_at_one_sample``
   * - A shot marker written after its time is never late
     - ``timeline_review: test_marker_in_the_past``
   * - REPLACED reports the qubit and lane in ERR_INFO
     - ``timeline_info: replaced_reports_qubit_and_lane``
   * - Queue and arm slot gates open only while their lane holds or takes an
       entry, and all are shut while the timeline is idle
     - ``timeline: test_gates_follow_entries``
   * - Every COND_SET, the reserved 3 included, with both polarities against
       result registers in states 0, 1 and 2, on a named qubit and per tone
       on the own qubits
     - ``timeline_states: test_state_sets_and_polarities``
   * - A new state seen in cycle C - 10 decides the set, one seen in C - 9
       leaves the event unresolved, and a sequence number that has moved on
       is unresolved in any state
     - ``timeline_states: test_state_at_the_deadline``
   * - Random streams with every COND_SET and results in state 2, cycle for
       cycle against the model
     - ``timeline_states: test_random_streams_with_states``
   * - A queue forgets its last released time, and a readout tone its gap
       limit, once the timebase has left it far behind, and the storage and
       limit gates open for that
     - the queue and window checkers in every test that builds the
       timeline, ``make formal`` (``rqc_queue``, ``rqc_gate_timeline``,
       ``rqc_gate_window``)

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_timeline_queue_full``
     - A write to a full queue held back
   * - ``cp_timeline_last_on_time``
     - An event released in cycle C - 12 exactly
   * - ``cp_timeline_late_order``
     - An event late because of the event before it
   * - ``cp_timeline_condition_at_deadline``
     - A condition whose result arrives in cycle C - 10 exactly
   * - ``cp_timeline_unresolved``
     - A conditional event muted as unresolved
   * - ``cp_timeline_four_same_time``
     - Four events of one lane leaving the arm stage together
   * - ``cp_timeline_replaced``
     - Two passing pulses on one tone in one cycle
   * - ``cp_timeline_sync_pending``
     - SYNC arriving armed with events pending
   * - ``cp_timeline_sync_done``
     - SYNC loading the timebase
   * - ``cp_timeline_window_gap``
     - A window muted by the window gap
   * - ``cp_timeline_marker_past``
     - A shot marker released after its time, not late
   * - ``cp_timeline_leaked_condition``
     - A condition decided against a result register in state 2
       (``timeline_states: test_state_sets_and_polarities``)
   * - ``cp_timeline_set_at_deadline``
     - A condition with COND_SET 1 or 2 whose result arrives in cycle
       C - 10 exactly (``timeline_states: test_state_at_the_deadline``)
   * - ``cp_timeline_queue_forget``
     - A queue forgets its last released time
   * - ``cp_timeline_tone_forget``
     - A readout tone forgets its gap limit

Tone synthesis
--------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Pulses, frame updates and flat tops, every sample bit-exact to the model
     - ``tone_synth: random_pulses`` (four tones), ``tone_synth8`` (eight)
   * - A phase update on the first sample of a pulse
     - ``tone_synth: frame_on_first_sample``
   * - Back-to-back trains at every start offset
     - ``tone_synth: back_to_back_trains``
   * - Cut pulses and pulses in consecutive cycles
     - ``tone_synth: cut_pulses``, ``pulses_in_consecutive_cycles``
   * - No bank reads the word it read in the cycle before, which its output
       still holds (checker ``a_no_repeat_read``, in every case)
     - ``tone_synth: back_to_back_trains``, ``tone_synth8``, ``top``
   * - Within 2 LSB of the double-precision sum
     - ``tone_synth: two_lsb_of_double``, ``tone_synth8: two_lsb_of_double``
   * - SFDR of at least 84 dBc over 8,192 points
     - ``tone_synth: sfdr_on_bin``, ``sfdr_between_bins``
   * - A gated lane matches a free-running one bit for bit
     - ``tone_synth: gated_clock``
   * - Core reset and ``rst_n`` mid-pulse, an event right after
     - ``tone_synth: resets_mid_traffic``, ``cut_cancelled_by_core_reset``

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_tone_phase_first_sample``
     - A phase update and a pulse start at one sample
   * - ``cp_tone_cut``
     - A pulse cutting a playing pulse
   * - ``cp_tone_consecutive_drop``
     - A pulse dropped for starting in the cycle after the previous start
   * - ``cp_tone_flat_top``
     - A pulse holding a flat top
   * - ``cp_tone_saturation``
     - A saturated output sample
   * - ``cp_tone_start_after_gate``
     - A pulse starting in the first enabled cycle after a gated stretch

Flux
----

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Pulses and flat tops on every channel, bit-exact to the model, gated
       and free-running
     - ``flux: random_pulses``
   * - Pulses at the minimum spacing cutting the one before
     - ``flux: dense_short_pulses``
   * - A pulse too close to the previous start dropped and reported
     - ``flux: close_pulses_are_dropped``
   * - An offset commit moves the held output
     - ``flux: offset_commit_moves_held_output``
   * - Envelope reads between pulses, core reset and ``rst_n`` mid-pulse
     - ``flux: host_access_and_resets``
   * - Random pulses and flat tops with about half the channels filtered,
       every word bit-exact to the release 1.0 flux model followed by the
       filter model, and ``filter_settling`` equal to the model's settled flag
       one cycle later
     - ``flux_filtered: filtered_random_pulses``
   * - Pulses at the four-cycle spacing through strong sections that clamp
       the output and set SAT
     - ``flux_filtered: filtered_back_to_back``
   * - The first filtered sample of a pulse at its own DAC cycle and
       position, at all four positions
     - ``flux_filtered: first_filtered_sample_on_time``
   * - Offset changes reach an enabled filter's input five cycles on and a
       disabled channel's word one cycle on
     - ``flux_filtered: offset_reaches_filter_five_cycles_on``
   * - Commits that enable, change and disable filters, with ``filter_load``
       in ``S + 2`` and the settled value from ``S + 3``, and new offsets in
       the same commit corrected from ``S + 7``
     - ``flux_filtered: commits_load_filters``
   * - Core reset in mid-tail shows the settled value of the offset and
       leaves the filter settled, a pulse right after it, and ``rst_n``
       clears the bus
     - ``flux_filtered: resets_in_mid_tail``
   * - A 2 us section after a full-scale step settles within ``2 N + 12``
       cycles of the last change
     - ``flux_filtered: long_tail_settles_in_bound``
   * - Host writes and reads of the envelope memory while a filter settles,
       every read checked against the written words, ``busy`` low
       throughout, and the written words then played through the filters
     - ``flux_filtered: envelope_access_while_settling``
   * - Settled values that clamp at both rails, at an enabling load, in
       steady state and in a core reset, bus and SAT checked
     - ``flux_filtered: settled_value_clamps``

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_flux_cut``
     - A pulse cutting a playing pulse
   * - ``cp_flux_close_drop``
     - A pulse dropped for starting within four cycles of the previous one
   * - ``cp_flux_offset_idle``
     - An offset change on an idle channel
   * - ``cp_flux_saturation``
     - A saturated output sample

Flux predistortion filter
-------------------------

The filter's model (``rqc_model.filter``) is checked on its own by ``make
test-model`` before the RTL is compared with it. Its block arithmetic is
compared with a second, sample-by-sample transcription of the specification
written without the model's state, its derived coefficients with a float
computation, and its output with a double-precision filter (SciPy) with the
same register values. The unit test drives ``rqc_flux_filter`` as a flux
channel does, with ``x`` and ``w`` five cycles ahead of the DAC cycle, and
compares every word, SAT and the settled flag with the model in every cycle,
and every unsaturated sample with SciPy. SAT is compared in every cycle, a
core reset and the four cycles after a load included, where it is the clamp
of the settled value or of a clamped input in flight. Random seeds are fixed.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Derived coefficients within their rounding of the float values, and
       the specification's figures for the pole limit and a 2 us tail
     - ``model: test_derive_matches_float``,
       ``model: test_pole_limit_and_settle_figures``
   * - Block arithmetic equal to the per-sample transcription, derived and
       raw coefficients
     - ``model: test_block_arithmetic_matches_transcription``
   * - Within 2 LSB of SciPy for steps at every supported time constant,
       the pole limit included, and for random streams
     - ``model: test_step_within_2_lsb_of_scipy``,
       ``model: test_random_streams_within_2_lsb_of_scipy``,
       ``model: test_longest_tail_within_2_lsb_of_scipy``
   * - Settling within ``2 N + 12`` cycles, and the state bound
     - ``model: test_settles_within_bound``,
       ``model: test_state_stays_bounded``
   * - The coefficient routine corrects a two-stage line (amplitudes up to
       5%, 20 ns to 2 us) within 0.1% of the step on every sample
     - ``model: test_routine_corrects_two_stage_line``,
       ``model: test_routine_example``
   * - Random taps, poles up to the limit and gains, random pulse streams
       with steps at all four positions, flat tops and back-to-back pulses
     - ``flux_filter: random_coefficients_and_pulses``
   * - A full-scale step at the pole limit, settled flag against the bound
     - ``flux_filter: longest_time_constant_settles``
   * - Each section off alone, by its gain and by ``section_on`` with raw B
     - ``flux_filter: each_section_off``
   * - Output saturation with SAT, and SAT from a clamped ``x``
     - ``flux_filter: output_saturation``
   * - Clamped inputs at both rails and all four sample positions, with
       outputs pushed past either rail or kept inside, and a load with a
       clamped ``x`` in flight
     - ``flux_filter: input_saturation_at_rails``
   * - Settled values that clamp high and low at an enabling load, in steady
       state and in a core reset, and values exactly on a rail
     - ``flux_filter: settled_value_clamps``
   * - A and B that no single pole gives
     - ``flux_filter: raw_coefficients``
   * - The disabled path with the live offset, and disabling in a tail
     - ``flux_filter: disabled_path``
   * - Loads inside a tail and at rest, with the offset moved before the
       load and in the load cycle
     - ``flux_filter: load_mid_stream_and_at_rest``
   * - Core reset and block reset in a tail, with the words of the first
       cycles after each
     - ``flux_filter: core_reset_in_tail``,
       ``flux_filter: block_reset_in_tail``
   * - ``test_mode`` high gives the words of the gated run
     - ``flux_filter: test_mode_open``

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_filter_load_enabled``
     - A load while the filter is not settled
   * - ``cp_filter_load_at_rest``
     - A load of a settled filter
   * - ``cp_filter_settle``
     - The settled flag rising on an enabled filter
   * - ``cp_filter_section_off``
     - Some but not all sections on in a tail
   * - ``cp_filter_output_saturation``
     - SAT from an enabled filter
   * - ``cp_filter_disable_in_tail``
     - The filter disabled before it settled
   * - ``cp_filter_core_reset_in_tail``
     - A core reset while the filter is not settled
   * - ``cp_filter_test_mode``
     - An unsettled filter with ``test_mode`` high

These points sit in ``dv/tests/flux_filter/rqc_flux_filter_cover.sv``, not
with the checkers, and only ``flux_filter`` compiles them in, so the flux
unit and top-level tests do not count toward them.

Readout
-------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Windows at every alignment and length, results bit-exact
     - ``readout: random_windows``
   * - 32-sample and 4,096-sample windows
     - ``readout: length_limits``
   * - Full-scale accumulation without overflow
     - ``readout: full_scale_accumulation``
   * - Late and gap windows complete muted with their flag
     - ``readout: muted_windows``
   * - Shot markers leave after earlier results
     - ``readout: markers_after_results``
   * - Late windows of several lengths, then on-time ones, keep window order
       on every tone
     - ``readout: late_windows_in_order``
   * - A marker swept across window reports, each report and marker with its
       shot parity
     - ``readout: marker_shot_sweep``
   * - Two-tone and three-tone windows, gap-muted or late, whose muted tone
       waits behind a long window: one record tone per window, and the record
       built from its report holds every tone's bit and flags
     - ``readout: split_two_tone_windows``, ``split_three_tone_windows``
   * - Core reset mid-window
     - ``readout: core_reset_mid_window``
   * - Assignment error over 2,000 shots against the erfc prediction
     - ``readout: assignment_error``
   * - Random windows on tones of both modes on every feedline, with random
       lines and ADC samples: state, I, Q and result cycle bit-exact to the
       model, while the second lines of the two-state tones change under
       their windows
     - ``readout_three_state: three_state_random_windows``
   * - Boundary and tie cases of ``E1``, ``E2`` and ``E3`` (``E1 + E2 = 0``
       with ``E2 > 0``, ``E2 = 0`` with ``E1 > 0`` and the rest), with
       dropped low bits that carry into the sum or that rounding would
       change, the specification's example among them
     - ``readout_three_state: tie_lines``
   * - 4,096-sample windows with accumulators near 2^30, full-scale weights
       and thresholds at their limits, so that line values pass 32 bits and
       ``E3`` passes 33 bits
     - ``readout_three_state: extreme_lines_long_windows``
   * - Late and gap windows on three-state tones report state 0, whatever
       their lines make of (0, 0)
     - ``readout_three_state: muted_three_state_windows``
   * - The three-by-three assignment matrix of every tone over 2,000
       32-cycle windows per prepared state, each entry within the central
       99.99% binomial interval of the bivariate normal prediction for the
       registered lines and the noise, with every window's state, I and Q
       bit-exact
     - ``readout_assignment: assignment_matrix``

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_readout_min_window``
     - A 32-sample window
   * - ``cp_readout_max_window``
     - A 4,096-sample window
   * - ``cp_readout_muted_window``
     - A late or gap window completing muted
   * - ``cp_readout_reset_in_window``
     - A core reset while a window runs
   * - ``cp_readout_eight_ends``
     - Eight windows of one feedline ending in one cycle
   * - ``cp_readout_leaked``
     - A tone reporting state 2
       (``readout_three_state: three_state_random_windows``)
   * - ``cp_readout_three_state_tie``
     - A three-state window decided with ``E3 = 0``
       (``readout_three_state: tie_lines``)
   * - ``cp_readout_muted_three_state``
     - A late or gap window completing muted on a three-state tone
       (``readout_three_state: muted_three_state_windows``)
   * - ``cp_readout_modes_together``
     - Running windows of a two-state and a three-state tone of one feedline
       reporting in the same cycle
       (``readout_three_state: extreme_lines_long_windows``)

The three-state model (``rqc_model.three_state``) is checked on its own by
``make test-model``. The classifier is compared with the largest of the
three scores in rational arithmetic, the line routine with the nearest
centroid, and the assignment prediction with Monte Carlo runs of the exact
classifier. The prediction takes the ``E1`` and ``E2`` boundaries exactly,
because each shift floors one line alone. The ``E3`` boundary depends on the
dropped fraction of ``E1``, and we place it at the mean of that fraction,
which is within half a unit of ``E`` of the true boundary. For the tones of
``readout_assignment`` this moves no entry by more than 0.01 counts in
2,000, and the test fails if it could move one by more than 0.05.

Results
-------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Result registers seen from the cycle after the report
     - ``results: result_register_timing``
   * - Records in report order, sixteen in one cycle
     - ``results: record_order``, ``many_records_one_cycle``
   * - Records of windows whose muted tone reports later, one with an earlier
       window of another mask reporting in the record's cycle
     - ``results: split_window_records``
   * - An empty FIFO reads zero and pops nothing
     - ``results: empty_read``
   * - Credits taken by issue and returned by pops
     - ``results: credits``
   * - A shot closes when both feedlines pass its marker
     - ``results: shots``
   * - Core reset keeps records and recomputes credits, ``rst_n`` in traffic
     - ``results: core_reset``, ``reset_in_traffic``
   * - Random traffic
     - ``results: random_traffic``
   * - Excited counts, histogram and IQ sums against the model
     - ``results_stats: counts_and_histogram``, ``snapshot_fields``
   * - Snapshots while shots close, none lost or repeated
     - ``results_stats: snapshot_while_running``, ``host_reads_under_traffic``
   * - One histogram bin hit back to back
     - ``results_stats: same_bin_back_to_back``
   * - CLEAR, the lag limit (lost shots left out of the counts, the histogram
       and the IQ sums), core reset and ``rst_n``
     - ``results_stats: clear``, ``lag_limit``, ``core_reset_keeps_statistics``,
       ``reset_clears``
   * - Reserved words read zero, and writes to read-only words change nothing
     - ``results_stats: unused_offsets``
   * - A window in its marker's cycle counts in the closing shot, also at a
       snapshot boundary
     - ``results_stats: window_in_marker_cycle``
   * - A stopped, drained block ends a waiting snapshot at its last marker
     - ``results_stats: drained_snapshot``
   * - A window of the next shot that reports before or with the closing
       marker counts in its own shot in the record, the shot bits, the
       counts, the histogram and the IQ sums, also across a snapshot boundary
       and in random shots with snapshots while they run
     - ``results: record_shot_ahead``, ``random_traffic``;
       ``results_stats: window_ahead_of_marker``
   * - A core reset that drops the shots only one feedline closed leaves none
       of them in the statistics, with no request waiting, with the leading
       feedline already past the boundary marker, with a drained block after
       the reset, and with leads of one, two, three and 18 shots (the last
       two of the 18 lost)
     - ``results_stats: core_reset_drops_half_closed_shot``,
       ``core_reset_drops_every_shot_ahead``
   * - Core resets at random points of shots whose windows often report
       ahead, with and without a request waiting, against the model
     - ``results_stats: core_resets_under_traffic``
   * - A state-2 report sets bit 3 of RESULT and ``result_reg`` alone, from
       the cycle after the report, and either reset clears it
     - ``results_states: leaked_result_register``, ``resets_clear_the_state``
   * - Records hold state 1 in the result bits and state 2 in the leaked
       bits of every running tone, both clear for a muted tone, also when
       the muted tone's earlier window reports leaked in the record's cycle
     - ``results_states: records_carry_leaked_bits``,
       ``muted_tones_have_no_leaked_bit``, ``random_state_traffic``
   * - Excited and leaked counts of shot states, and binary bins in which a
       leaked qubit is bit 0
     - ``results_ternary: leaked_counts_in_binary_mode``
   * - Ternary bins with COUNT = 7 and COUNT = 10 acting as six qubits, every
       selected qubit in state 2 counting in bin 728, and no bin past 728
     - ``results_ternary: ternary_count_above_six``
   * - A HIST_CFG write between binary and ternary while a shot closes every
       cycle: the bins equal the model's with the new setting from one shot
       on, within the bounds the write cycle and the 16-shot hold give
     - ``results_ternary: binary_to_ternary_while_shots_close``
   * - TERNARY reads back and ``rst_n`` clears it, LEAKED reads zero while
       READY is clear, and states of windows reporting ahead or dropped by a
       core reset
     - ``results_ternary: ternary_bit_and_clearing``,
       ``states_ahead_and_core_resets``

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_results_fifo_full``
     - A record FIFO holding 32 records
   * - ``cp_results_empty_pop``
     - A RECORD_HI read of an empty FIFO
   * - ``cp_results_sixteen_reports``
     - Sixteen reports in one cycle
   * - ``cp_results_no_credit``
     - Free credits at zero
   * - ``cp_results_shot_close``
     - A shot closing
   * - ``cp_results_snapshot_running``
     - A snapshot taken while shots close
   * - ``cp_results_same_bin``
     - One histogram bin updated in consecutive cycles
   * - ``cp_results_leaked_report``
     - A tone reporting state 2 to results
       (``results_states: records_carry_leaked_bits``)
   * - ``cp_results_ternary_top_bin``
     - Bin 728 counted in ternary mode with COUNT above 6
       (``results_ternary: ternary_count_above_six``)
   * - ``cp_results_cfg_write_in_pipeline``
     - A HIST_CFG write in a cycle in which a shot enters the bin pipeline
       (``results_ternary: binary_to_ternary_while_shots_close``)

Power manager
-------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Every lane clock still when idle
     - ``power: test_idle_gates_closed``
   * - Wake at the event's cycle and hold while busy
     - ``power: test_wake_lead``
   * - An event closer than the wake lead still clocked
     - ``power: test_event_closer_than_wake_lead``
   * - Either reset, GATE_FORCE, a copy and ``test_mode`` open every gate
     - ``power: test_reset_holds_gates_open``
   * - A lane memory access opens its own lane only
     - ``power: test_host_access_opens_gate``
   * - Activity counters, kept through a core reset
     - ``power: test_activity_counts``
   * - Clock gate wrapper without glitches, RAM wrappers
     - ``wrappers: clock_gate``, ``single_port_random``, ``single_port_hold``,
       ``one_read_one_write_random``, also with the macro models
       (``wrappers_macros``)
   * - At most 3% of datapath flops clocked over 20 µs with empty queues,
       weighted by the flop table of ``make flop-domains``, with every
       flux filter disabled and no worse than the 0.61% of release 1.0. A
       gate on another gate's clock counts the cycles in which it and every
       gate above it are open. A table not made from the sources of the
       test's own build fails the test
     - ``top_power: idle_activity``
   * - The same stretch right after a flux step on every channel with every
       filter enabled: every flux word against the model, each flux lane
       clocked from its wake to its filter's settled cycle and then gated
       within eight cycles, by one count for all channels, FILTER_SETTLING,
       and part of each settling lane behind a gate that stays shut. The
       shares are logged against the 3% target, which is not asserted here
     - ``top_power: idle_activity_filters_settling``
   * - Gates of the bank and its filter registers, host port, pipeline,
       lane counters, merge stages, window stages, issue, flux read word and
       envelope path, flux filter, results and the readout's muted slots
       open for every write, select, push, load and reset, and nothing
       behind a shut gate changes
     - ``make formal`` (``rqc_gate_calib``, ``rqc_gate_calib_filter``,
       ``rqc_gate_host``, ``rqc_gate_classical``, ``rqc_gate_timeline``,
       ``rqc_gate_merge``, ``rqc_gate_window``, ``rqc_gate_results``,
       ``rqc_gate_flux``, ``rqc_gate_filter``, ``rqc_gate_readout``,
       ``rqc_commit_issue``), and their bound checkers in ``calib_bank``,
       ``calib_filter``, ``host_port``, ``classical``, ``power``,
       ``timeline``, ``flux``, ``flux_filtered``, ``flux_filter``,
       ``results``, ``readout``, ``quantum_issue``, the pipeline and issue
       pair (``make test-cp_issue``) and every top-level test
   * - Where the idle clock edges go, by unit and register group, and the
       share of all flops clocked over the idle stretch
     - ``top_power: idle_activity`` (logged, no target)
   * - At most eight lane cycles per pulse beyond the pulse, on random
       single-qubit layers
     - ``top_power: lane_overhead``

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_power_event_inside_wake``
     - An event presented with less warning than the wake lead
   * - ``cp_power_reset_open``
     - Every gate open for a reset
   * - ``cp_power_host_open``
     - A lane opened for a lane memory access
   * - ``cp_power_force_open``
     - Every gate open for GATE_FORCE or ``test_mode``

Both idle-activity tests weight every clock domain by the flop table
(``dv/tests/cases/flop_domains.csv``), which ``make flop-domains`` makes from
the RTL with Yosys outside CI. The first line of the table says that it is
generated and by which script. The second gives the top, the parameters, the
file lists and a SHA-256 taken over the top, the parameters, the script itself
and the bytes of every file that Yosys reads for the table. These are the file
lists, the sources and macro models they name, and the headers that those
include. Before counting anything, each test works out the same line from the
top, the file lists and the parameters of its own build, which make passes to
it in its environment, and fails with a message that names ``make
flop-domains`` when the two differ. A missing or unreadable header, or a
build that does not pass its sources, fails the same way. The bound checkers
are not file lists and add no flops, so they are left out of the digest.
Because the digest is taken over whole files, a change to a comment also
needs a new table. The script refuses to write a table when a source changes
while Yosys reads it.

Top level
---------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - From unknown values, no handshake is raised in reset and every output
       is known after it
     - ``gate_x_start: outputs_known_after_reset``
   * - The Bell-state program through the device model
     - ``top: bell_state``
   * - The reset check and the Bell-state program on the full-size netlist
       of ``make synth``, from unknown values (``make gate-sim``, outside CI)
     - ``gate_top: outputs_known_after_reset``, ``gate_top: bell_state``
   * - Active reset with uneven measurement counts on one line
     - ``top: active_reset``
   * - One XY pulse, one flux pulse through every tap and section of the
       channel's predistortion filter, and one measurement, with only the
       words they use loaded, at full size and on the reduced top from
       unknown values
     - ``gate_pulses: pulse_flux_window``,
       ``gate_pulses_reduced: pulse_flux_window``
   * - The Bell-state program with only the words it reads loaded, on the
       top reduced to its two qubits from unknown values, on the RTL and on
       that size's netlist (``make gate-sim-bell``)
     - ``gate_bell_reduced: bell_state``, ``gate_bell_netlist: bell_state``
   * - RUN right after COMMIT, and a core reset and restart during the copy,
       play the new version
     - ``top_review: run_written_during_commit``, ``core_reset_during_commit``
   * - A commit requested mid-window, with the core running and halted
     - ``top_review: commit_mid_window``
   * - A conditional pulse plays at W + 20 after its window and is
       unresolved at W + 19
     - ``top_review: condition_at_deadline``
   * - Events of one tone and sample with different conditions
     - ``top_review: mixed_conditions_one_sample``
   * - Phase updates on the first sample of a pulse at every position
     - ``top_review: phase_on_first_sample``
   * - An event written closer than the wake lead is late and muted
     - ``top_review: event_inside_wake_lead``
   * - SYNC with events pending is ignored, a later edge when drained is
       honoured
     - ``top_review: sync_with_events_pending``
   * - A shot marker in the past after a result fetch closes its shot
     - ``top_review: marker_after_result_fetch``
   * - Lane memories refused until drained, the old data plays
     - ``top_review: lane_memory_refused_until_drained``
   * - Credits after a core reset with records and windows pending
     - ``top_review: core_reset_with_records_pending``
   * - Random programs (ALU work, loops, scratchpad, bundles of up to four
       masked operations, mask writes, measurements on both feedlines,
       conditions, fetch and branch, shots, halts on errors), 20 seeds, with
       the flux filter enabled on up to four random channels per program
     - ``top_random: random_programs``
   * - Random programs with random stalls on all five AXI channels and host
       traffic during the run (status, results, record pops, shadow writes,
       refused lane-memory and program writes)
     - ``top_random_host: backpressure_programs``
   * - Random single-qubit layers over all 16 qubits, every tone and flux
       channel
     - ``top_random: full_width_layers``
   * - Shot boundaries right after result fetches, placed exactly from
       REBASE
     - ``top_random_host: random_rebase``
   * - A window queued behind a later window is late, takes no samples, and
       its record carries its queued time
     - ``top_random_host: late_window_record``
   * - ``rst_n`` with a write and a read burst in flight and pulses playing:
       no transfer and zero outputs in reset, an address on both channels in
       the first cycle after it, reset values, kept memories, a second program
     - ``top_reset: reset_under_traffic``
   * - ``CORE_RESET`` with pulses playing, a window open and records pending:
       lane outputs in the reset, RUN refused, credits read in the first cycle
       after it, a second program from cleared frames, masks, counts and
       registers
     - ``top_reset: core_reset_under_traffic``
   * - Control and status registers kept through a core reset
     - ``top_reset: core_reset_keeps_registers``
   * - A master that changes its outputs just after the falling edge: a
       4-beat opcode table write with the W beats offered back to back, read
       back
     - ``top_edges: optable_write_back_to_back``
   * - The same master with eight single-beat register reads offered back to back,
       RREADY low at first: RID order and the written values
     - ``top_edges: register_reads_in_flight``
   * - The same master with 4-beat scratchpad reads and RREADY low in some
       cycles: RID, RLAST and data
     - ``top_edges: burst_reads_with_rready_low``
   * - The same master with single-beat register writes of different IDs and
       BREADY low in some cycles: B order and the values written
     - ``top_edges: register_writes_with_bready_low``
   * - The same master with a burst whose first W beat is taken before its AW
     - ``top_edges: write_data_before_address``
   * - ``rst_n`` for one edge after a commit that set VERSION to 1: reset
       values, zero calibration and VERSION, kept memories, an access in the
       first cycle and a second program
     - ``top_edges: reset_one_edge_after_commit``
   * - ``rst_n`` for one edge with a program running, the same checks and
       zero outputs after it
     - ``top_edges: reset_one_edge_mid_traffic``
   * - ``CORE_RESET`` for one cycle with a program running: calibration and
       VERSION kept, a second program against the model
     - ``top_edges_core: core_reset_one_edge_mid_traffic``
   * - STOP while a fetch waits, with a pulse queued and a window open: what
       was handed to issue plays, the rest is discarded, masks and registers
       are kept for the next RUN
     - ``top_reset: stop_mid_program``
   * - STOP while issue waits on a full queue: the bundles that play are
       exactly the first ones, at least 40 and at most 62 past those due at
       the STOP
     - ``top_reset: stop_with_backlog``
   * - DRAINED in a core reset, and an envelope refused before it is taken in
       it and plays next
     - ``top_reset: lane_memory_in_core_reset``
   * - RUN in the write that clears CORE_RESET: the run takes effect in the
       next cycle and pulses, results, records, credits and the scratchpad
       match the model
     - ``top_meet: run_clears_core_reset``
   * - RUN, a program write and a START_PC write back to back: the program
       write is refused and the run matches the model of the loaded program,
       and the START_PC write starts the next RUN
     - ``top_meet: writes_behind_run``
   * - STOP placed from one cycle after a RUN to past the cycle its program
       halts: HALTED with ERR.HALT and HALT_INFO, or STOPPED without them,
       as the halt's commit cycle gives
     - ``top_meet: stop_meets_halt``
   * - EPOCH and SYNC_ARM written one cycle before, in and after the cycle a
       SYNC edge is judged, and SYNC_ARM written around the cycle an honoured
       edge clears it: TIMEBASE, SYNC_DONE and SYNC_ARMED
     - ``top_meet: sync_meets_writes``
   * - A shadow write right behind a COMMIT lands after the copy, and a
       COMMIT right behind a COMMIT joins its copy while one a cycle later
       makes a second
     - ``top_meet: commit_meets_writes``
   * - A RECORD_CFG write frees a boundary from the cycle after it, and one
       in the cycle the boundary is left holds the next boundary
     - ``top_meet: record_reserve_meets_boundary``
   * - RECORD_HI reaching results from two cycles before to two cycles after
       the cycle a record enters the empty FIFO: zero with the record kept,
       or the record popped
     - ``top_meet: record_read_meets_arrival``
   * - The write cycle of a RUN behind a write whose B response waits in
       that cycle, sent 3 and 8 cycles behind it, and of a RUN whose AW beat
       is held 1 to 5 cycles behind its W beat or the other way round: the
       run takes effect in the cycle after the write cycle that the pins give
     - ``top_meet: write_cycle_with_b_held_or_aw_late``
   * - RESULT[0] reaching results from two cycles before to two cycles after
       ``W + 10`` of its window, and active TONE[0] reaching the bank from two
       cycles before to two cycles after ``S + 2`` of a COMMIT on a drained
       block: the old value before, the new one from that cycle on
     - ``top_meet: read_timing_of_results_and_calibration``
   * - Active reset on both feedlines: conditional pulses start exactly 20
       cycles after their windows for both outcomes, and leads of 17 to 19
       cycles are unresolved
     - ``top_latency: conditional_active_reset``
   * - Branch feedback at 48 cycles for both outcomes, and the smallest lead
       on time for each branch path
     - ``top_latency: branch_feedback``
   * - Conditional flux pulses on eight filtered channels start exactly 20
       cycles after their windows for both outcomes, a lead of 19 is
       unresolved on every channel, and every flux word matches the model
     - ``top_latency: conditional_flux_filtered``
   * - Branch feedback to a flux pulse on a filtered channel at 48 cycles,
       for both outcomes
     - ``top_latency: branch_feedback_flux_filtered``
   * - Phase after wake: gated and GATE_FORCE runs give the same DAC words
       as each other and the model, with long gaps, frame updates while
       gated and phase updates on a pulse's first sample
     - ``top_power: phase_after_wake``
   * - ``test_mode`` high through a program: ACTIVITY counts every cycle on
       every lane between two reads whose AR beats the pins give, and the DAC
       words, results, records and start counts equal those of the gated run
       and the model, while every lane of the gated run stops for some cycles
     - ``top_test_mode: test_mode_program``
   * - Excited counts, histograms over one to ten qubits, IQ sums and
       snapshots while running, over three runs with a CLEAR
     - ``top_stats: accumulation_over_runs``
   * - A window queued before its marker belongs to the marker's shot in
       records and statistics, with the marker's time before the windows or
       swept one sample a shot across their reports
     - ``top_stats: window_in_marker_cycle``, ``marker_gap_sweep``
   * - A snapshot of a halted, drained block, and one whose boundary was
       chosen past the last marker, complete at the shots closed
     - ``top_stats: snapshot_of_drained_block``,
       ``snapshot_waits_until_drained``
   * - A short window queued after a marker belongs to the next shot when it
       reports while a longer window queued before the marker still runs,
       with the marker's lead swept from long before to after the long
       window's report, in records, shot bits, excited counts, histogram and
       IQ sums, with snapshots taken while running
     - ``top_faults: short_window_after_marker``
   * - Windows queued before and after a marker at the marker's own time, the
       later one shorter, as long or longer, on both feedlines
     - ``top_faults: window_at_marker_time``
   * - A core reset that drops the shots only one feedline had closed, with
       that feedline one, two or three shots ahead, leaves nothing of them in
       SHOT_COUNT, COUNTED, LOST, the excited counts, the histogram or the IQ
       sums of the snapshots after the reset and after a second program that
       reuses the first dropped number
     - ``top_faults: core_reset_half_closed_shot``,
       ``core_reset_two_shots_ahead``, ``core_reset_three_shots_ahead``
   * - Windows on two and three tones whose gap-muted or late tone waits
       behind its own earlier window, held as the highest, lowest and middle
       tone: each record holds the bit of every running tone and the late and
       gap flags of the whole window, in the model's order
     - ``top_faults: muted_tone_held_in_a_window``
   * - Late windows of 32 to 2,048 samples on one tone, alone and in pairs,
       each followed by on-time windows: records, results and sequence
       numbers in window order with queued times, no on-time window muted
     - ``top_faults: late_windows_then_on_time``
   * - After RUN, REBASE shows only the new program's boundaries while the
       previous program's boundary, held for record credits over HALT, still
       leaves
     - ``top_faults: rebase_after_held_boundary``
   * - A window that waits in the arm stage behind an older window on one
       tone and leaves a cycle after its entry cycle takes no samples on any
       tone: it reports muted and late with its queued time in its results,
       record and the fetched result, counts once in the late count, and sets
       ERR.LATE and LATE_INFO, while the older window runs
     - ``top_held: held_window_is_late``
   * - The same window with every tone shared with the older window is
       gap-muted only, with no late count, ERR.LATE or LATE_INFO
     - ``top_held: held_window_gap_muted_everywhere``
   * - Three windows in one cycle, each sharing a tone with the one before,
       so the last leaves two cycles after its entry cycle: both held windows
       are late on all their tones with their queued times
     - ``top_held: window_held_two_cycles``
   * - Twelve 48-sample XY pulses 100 samples apart on qubit 0, with SYNC to
       EPOCH 2^48 - 672 and RUN right after it, so the timebase wraps among
       them: every DAC word, no late event, LATE_INFO zero, HALTED and
       DRAINED
     - ``top_time: pulses_across_the_wrap``
   * - Eight 201-sample windows 300 samples apart on readout tone 0 of
       feedline 0 across the wrap (EPOCH 2^48 - 1472): every record, result
       register and flag against the model, no flag set
     - ``top_time: windows_across_the_wrap``
   * - A shot boundary left after a result fetch with the cursor before the
       wrap and TIMEBASE + 192 after it: REBASE past the wrap and the pulse
       behind the boundary on time
     - ``top_time: rebase_across_the_wrap``
   * - A window timed before the wrap and queued behind one past it is late
       and muted by the gap, and a later window runs
     - ``top_time: gap_across_the_wrap``
   * - A window 16 samples before the window released ahead of it on its
       queue, on another tone and with the wrap between them, is late by
       the order rule alone
     - ``top_time: order_across_the_wrap``
   * - RECORD_CFG 33 and 63 with all 32 credits free: the boundary is left
       at once, REBASE counts it, the pulse plays at the model's sample and
       the block is HALTED and DRAINED within 2,000 cycles
     - ``top_time_reserve: record_reserve_33``, ``record_reserve_63``
   * - Qubit 3 measured twice, the block left halted while the timebase
       moves on by 30 hours of samples with no reset or SYNC, then measured
       four times: every later window runs with no gap or late flag, and the
       DAC words, results, records, lane counts and ERR match the model
     - ``top_idle: windows_after_thirty_hours``
   * - Two pulses on XY qubit 0, then one about 2^47 + 8,192 samples after
       the second on the same queue: it plays at its sample, with no late
       count, ERR.LATE or LATE_INFO
     - ``top_idle: pulse_after_half_the_range``
   * - A QSHOT, then a loop that polls the scratchpad while the timebase
       moves on to 2^47 + 4,096 samples past the cursor, then the host's
       write, a QSHOT and a pulse: REBASE shows count 2 and the timebase +
       192 of a cycle after the write, the pulse plays 40 samples later, the
       shot closes and the block drains
     - ``top_idle: shot_boundary_after_a_long_poll``
   * - The same with a window on qubit 3 after the second boundary, whose
       result the program fetches and stores, after a poll of 2^46 + 4,096
       and of 2^47 + 4,096 samples: the markers that the boundary writes at
       the pulled cursor pass, the window runs, and REBASE, the result, the
       record, the stored word and SHOT_COUNT match the model
     - ``top_idle: measurement_after_a_poll_of_a_quarter_range``,
       ``measurement_after_a_long_poll``
   * - Pulses and windows near 0xA000_0000_0000, then again past the wrap
       near 0x4000_0000_0000, more than 2^47 samples later: all of them play
       as queued
     - ``top_idle: idle_across_the_wrap``
   * - The same SYNCs back at the top, around two programs of pulses and
       windows, and nine SYNCs to seeded epochs that move the timebase back,
       put the halted cursor just under and just over 2^47 behind it, and
       put its bits 47:32 exactly 0x8000, 0x7FFF, 3 and 2 ahead of the
       cursor's, one pair with no run between: every program's DAC words,
       records, results, ERR and lane counts match the model, with the issue
       checker's cursor assertions on
     - ``top_idle: program_after_two_syncs_back``,
       ``programs_after_random_syncs``

The wrap tests SYNC to an epoch just below 2^48 and RUN right after it, so
where the wrap falls among the events depends on the cycle in which the RUN
takes effect. Each test checks from CURSOR_START that its events lie on both
sides of the wrap and fails otherwise. The order test needs the wrap within
16 samples, so it first runs a lone HALT to measure how far CURSOR_START
lies from the epoch, and then SYNCs again with the epoch moved by that
distance. The model orders every pair of times by their difference taken
as a signed 48-bit number, and its own tests of the wrap and of the record
reserve clamp run in ``make test-model``.

The idle tests stand in for hours of real time by moving the timebase. The
bench deposits a new value into the timebase register between two clock
edges, and the next edge counts on from it. In a real run the timebase
passes through every value, so an idle is split into jumps of at most 2^46
samples, and the bench stays 16 cycles after each. A jump then never passes
over the range in which a remembered time is left far behind, where the
queues and tones forget it and issue pulls its cursor up. Over the two edges
that see a deposit the bench sets ``time_moved`` in the timeline checker and
in every queue's twin, which otherwise assert that the timebase steps by
four. The model takes the same moves (``TopModel.move_timebase``). A program
that polls the scratchpad hands its later entries to issue no earlier than
the host's write, which the model takes as their earliest cycle. The model's
own tests of the far-behind rule and the cursor's pull, with the upper bits
one, two and three ahead, an idle past 2^47 samples and one across the wrap,
run in ``make test-model``.

Two of the meet tests take their reference cycle from inside the block,
because the specification gives no cycle at the pins for it.
``stop_meets_halt`` needs the cycle in which the halting instruction commits,
which the pipeline's timing decides and the specification leaves to the
microarchitecture notes. ``record_read_meets_arrival`` needs the cycle in which
a record enters the FIFO, which the specification gives only as the cycle in
which the window's record tone reports. The other meet tests place every case
from the AW, W and AR beats at the pins and the cycles that the specification
gives.

Latency is measured at the pins. A window's last sample is the last ADC
sample it takes (cycle ``W``), and the pulse starts at its first non-zero DAC
sample. The feedline samples come from the device model with the outcome
chosen per window, on readout tones placed on a grid of 1/64 cycle per sample
so that the tones of a feedline do not leak into each other's 64-sample
windows.
On a filtered flux channel the tails of earlier pulses still move the bus by
a few LSB a sample, so the pulse starts at the first sample that jumps by
more than 1,000 LSB from the one before. Both flux pulses begin with a
sample of several thousand LSB, which the filter passes through its first
tap. These channels correct a modelled line of two distortions, and every
flux word is compared with the model.
Branch feedback is searched from 44 down to 30 cycles for each outcome, since
the two outcomes take different branch paths. Below 48 cycles a pulse may be
late, which is legal, so the test only requires that it either plays exactly
as the model says or is muted and counted.

Every row of the error table has a top-level case. A case checks the ERR bit,
ERR_INFO, LATE_INFO or HALT_INFO where the row has one, the lane counters,
irq through the row's own IRQ_EN bit and its clearing, and what the block does
next against the model.

.. list-table::
   :header-rows: 1

   * - Row
     - Test cases
   * - HALT, ILLEGAL, SPAD
     - ``top_errors: halt_causes``
   * - LATE
     - ``top_review: event_inside_wake_lead``, ``top_latency: branch_feedback``,
       ``top_errors: interrupt_of_other_rows`` (irq)
   * - UNRESOLVED
     - ``top_review: condition_at_deadline``,
       ``top_latency: conditional_active_reset``,
       ``top_errors: two_unresolved_in_one_cycle`` (ERR_INFO of two in one
       cycle, the older in a higher arm slot),
       ``top_errors: interrupt_of_other_rows`` (irq)
   * - DUP_QUBIT, REPLACED
     - ``top_errors: dup_qubit_and_replaced``
   * - CUT, both the cut and the dropped pulse on a tone and a flux channel
     - ``top_errors: cut_and_spacing``
   * - RECORD_DROP
     - ``top_review: core_reset_with_records_pending``,
       ``top_errors: interrupt_of_other_rows`` (irq and RECORD_DROPS)
   * - SAT
     - ``top_errors: saturation``
   * - SYNC_IGNORED
     - ``top_review: sync_with_events_pending``,
       ``top_errors: interrupt_of_other_rows`` (irq)
   * - BUSY_WRITE
     - ``top_review: lane_memory_refused_until_drained`` (envelopes and
       weights), ``top_errors: busy_program_and_decerr`` (program)
   * - WINDOW_GAP
     - ``top_errors: window_gap``
   * - SYNC_DONE, COMMIT_DONE
     - ``top: bell_state``, ``top_errors: interrupt_of_other_rows`` (irq)
   * - DECERR
     - ``top_errors: busy_program_and_decerr``
   * - LATE, SYNC_IGNORED, SAT (in ERR and in SAT) and REPLACED with its
       ERR_INFO report in the cycle of the write that clears them
     - ``top_faults: late_meets_its_clear``, ``sync_ignored_meets_its_clear``,
       ``sat_meets_its_clear``, ``err_info_meets_its_clear``


.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cp_top_commit_mid_window``
     - COMMIT pending while a window runs
   * - ``cp_top_run_during_copy``
     - RUN written while a commit copy runs
   * - ``cp_top_core_reset_during_copy``
     - A core reset while a commit copy runs

The top-level tests compile every checker, so the unit cover points are
also counted there.

An error event cannot be aimed at the cycle in which a host write reaches
the registers from the pins, so the two clear tests sweep the write (or the
SYNC edge) one cycle at a time across the event and read irq, with the bit's
own IRQ_EN set, from the write on. Exactly one distance must keep the bit with
irq never low. At every larger distance irq drops for as many cycles as the
distance exceeds it, and at every smaller one the bit is cleared. LATE_INFO
must show the swept event where the bit was kept or set again, and the next
late event otherwise.

The random programs come from a generator in ``dv/tests/top_random``. It
builds a program block by block and keeps an estimate of how far the cursor
runs ahead of issue, so that every event is written well before its late
limit unless the block means it to be late (a bundle at the cursor right after
a fetch). The model then runs each candidate from several RUN cycles, and a
candidate that it cannot place exactly (an event within 24 cycles of its late
limit, a queue that could fill, a shot boundary that could move the cursor)
is replaced by the next one of its seed. Both feedlines see a seeded
pseudo-random ADC pattern, so results and branches differ from program to
program.

Most programs start after ``rst_n`` and a SYNC. About one in four follows the
program before it with only a new program load and RUN, and about one in
seven with a core reset first, as drawn from the seed. Such a program starts
with an operation through a mask register that the earlier program wrote, so
the held value plays after RUN and nothing plays after the core reset. The
model runs the whole chain as one block, with the registers, masks, loop
counters, issued counts, result registers, tone frames and flux holds carried
or cleared as the specification says, and the counters carried through both.
The host clears ERR and SAT before each follow-on RUN.

Every DAC word from SYNC to the drained block is compared, through the gaps
between programs, with the result registers, records, every scratchpad word,
ERR, SAT, HALT_INFO, LATE_INFO (zero while no late event has been seen since
``rst_n``), ERR_INFO, the lane late and unresolved counts, the starts each
program adds to ACTIVITY, SHOT_COUNT and the credits. During a core reset a flux bus may
show its old or its new held value for up to four cycles after the write.
The model places every lane report in the cycle in which the specification
says it reaches ERR_INFO, and picks the winner of a cycle by its order.
Issue's timing is not specified, so a DUP_QUBIT report can lie anywhere from
issue's lower bound to the late limit of its bundle, and where the last one
can fall on either side of the last lane report, both values are accepted.
Of two unresolved events of one lane in one cycle the model takes the first
in queue order, as the specification does.
The start count of ACTIVITY counts the cycles in which the timeline hands the
lane a pulse or window, dropped, late or muted ones included. The
enabled-cycle count depends on gating and is only checked to be no smaller
than the start count.

Each random program enables the flux filter on zero to four channels, drawn
from a stream of its own so that the rest of the case is the one the seed
gave before. Half the settings invert a modelled line of one or two
distortions (amplitudes of 1% to 5%, time constants of 20 ns to 2 µs), some
with a short response corrected by the taps. The other half draw poles up to
the limit and beyond it, gains of either sign and taps around the identity,
some with sections off or with taps anywhere in their range, so outputs can
saturate. A commit loads a filter with the word in flight, which still holds
the offset from before that commit, so filters committed together with the
first offsets would start on a step. The filters therefore go in a second
commit of their own, after which FILTER_DIRTY must read zero, and the model
starts them settled. FILTER_SETTLING is compared after each program with the
model's register within eight cycles of the read. In the cycles of a core
reset a filtered channel may show the tail it would have played or the
settled value of its offset, and the test computes the tail from a copy of
the model's channel.

``make test-random-long SEEDS=200`` runs the first test over more seeds
outside CI, split into ``SHARDS`` runs (the number of cores by default) of
consecutive seeds, each in ``build/long/random/shard-N``. The first program
of every shard starts after ``rst_n``, so a failing seed is rerun with its
whole shard (``RANDOM_FIRST_SEED`` and ``RANDOM_PROGRAMS`` as the shard's
line printed them). Its run on the release RTL took 10 minutes with three
runs at once, and all 200 programs matched the model.

The random commits (``top_commit: random_commits``) run a loop of short shots,
each a pulse on one random tone of every XY line and a measurement of qubits 0
and 8, while the host writes a new version to the shadow copy and commits it.
A commit is made in one of four ways: while the program runs, so it takes
effect at a shot boundary; twice in a row with the second COMMIT written
during the copy; after a STOP; or after the program has halted. After the
last two the program is started again with RUN. RECORD_CFG holds back every
shot until both of its windows have a credit, so no record is dropped.

The model places each commit from what the block reports. The records carry
the version and shot of every window, so a version that changes between two
shots of one run marks the boundary where a commit took effect, and the
window time of the shot after a boundary gives the cursor the boundary left.
REBASE, read once the block has drained after each run, gives the number of
boundaries of the run and the last cursor. Where a STOP cut the program, the
records show whether the last measurement was issued, and if it was not, the
DAC shows whether the pulse bundle before it was, since the specification
leaves that to pipeline timing. The cycle in which a commit makes the new
registers active shows in the phase accumulators when a frequency changes.
The specification makes the registers active two cycles after the copy
starts. For a commit written after STOP or HALT, once the block has drained,
it also gives the start, the cycle after the CTRL write's write cycle, which
the test works out from the AW and W beats at the pins. For a commit at a
shot boundary the test takes the start from the microarchitecture notes
(issue leaves the boundary 259 cycles after the copy starts). Every
commit changes the tone frequencies, and every DAC word from SYNC to the end
and every record is compared bit-exact with the model, as in the random
programs. Each record's version must also lie between the VERSION reads
around its time.

Every shot also plays a flux pulse on the channels of its XY qubits, which
either returns to zero or ends on a level the channel holds. Each version
writes the filter registers of up to three channels, mostly channels the
program pulses, with a line's correction, the identity or the filter
disabled. Time constants stay within 300 ns in most settings and reach 2 µs
in about one in seven, so a wait stays under about 9,000 cycles. Bring-up
commits version 1 without filters and then version 2, which enables the
filter of every channel the program pulses, for the reason given for the
random programs. FILTER_DIRTY must read exactly the channels a version wrote,
and zero after bring-up. The model loads
the written channels at the copy, and it reports a copy that takes a channel
whose tail still runs. The test also requires that at least one copy starts
within eight cycles of a written channel settling, so the wait is exercised.
A COMMIT to a stopped or halted block is written once the block has
drained, in one of two ways. In the first, the host waits until
FILTER_SETTLING clears for the written channels, so that the copy starts in
the cycle after the write, as the specification gives for a settled block.
In the second, the host writes the COMMIT at once, and the version also
rewrites at least one pulsed channel whose active filter has a section that
is on, so that channel's tail from the last shots still runs in most cases.
Of the commits planned for a stopped or halted block, the first is written
at once, the second waits, and later ones take either way with equal odds.
In both ways the model starts the copy in the
first cycle from the one after the write cycle whose FILTER_SETTLING shows no
written channel. Every later DAC word depends on that cycle through the tone
phases, and the flux words of a channel cut by an early load would differ,
so the comparison with the model shows whether the block started the copy
there.

While a commit written at once waits, the host reads VERSION, STATUS and
FILTER_SETTLING in turn until the copy is done. A read is served somewhere
between the cycle it is sent in and the cycle its data returns in. When a
FILTER_SETTLING read still shows a written channel, the VERSION and STATUS
reads before it were served before the copy could start, so they must show
the old version and COMMIT_PENDING without COPY_BUSY. This check needs no
model. Against the model's copy start ``S``, a VERSION or STATUS read served
by ``S`` must show the same, a STATUS read served from ``S + 1`` to ``S +
250`` must show COPY_BUSY, and FILTER_SETTLING must equal the model on the
channels whose bit stays the same over the cycles in which the read can
have been served. With at least eight commits the test fails unless one
commit written at once had its copy held by a settling written channel and
the registers showed it pending while FILTER_SETTLING showed that channel.

``make test-commit-full`` runs 2,000 commits as 40 runs of 50
(``COMMIT_PIECE``), at most ``SHARDS`` at once (the number of cores by
default), each in ``build/long/commit/shard-N`` with its first commit number
as its seed. A run keeps every DAC word it captured until the end, so longer
runs would need more memory: 40 commits peaked at 0.66 GB and took 4
minutes. Its run on the release RTL passed all 40 pieces in 79 minutes with
three at once, every DAC word and record equal to the model.

Flux predistortion at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level model runs each flux channel through the filter model. It
forms the word ``x`` of every DAC cycle with the offset active in ``C - 1``
for a disabled filter and in ``C - 5`` for an enabled one, loads a dirty
channel that stays enabled in ``S + 2``, and keeps the settled state of every
cycle, which FILTER_SETTLING shows one cycle later. A COMMIT written to a
drained block starts its copy in the first cycle from the one after its write
cycle whose FILTER_SETTLING shows no dirty channel and in which no section
derivation runs, and the model lists a copy whose dirty channel still had a
tail in ``S + 2``. With every filter disabled it gives the flux bus of
release 1.0, and the model's own checks of these rules are in
``dv/model/tests/test_flux_bus.py``.

``make test-top_filter`` compares every DAC word with the model from SYNC to
the end of each case. A copy start is taken from the flux bus, where a
changed setting shows from ``S + 3``, and from the AW and W beats of the
COMMIT at the pins. FILTER_SETTLING is compared over the cycles in which its
read can have been served, on the channels whose bit the model keeps over
that span.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Flat-top CZ pulses, bumps and a pulse train at all four sample
       positions on twelve filtered channels and four plain ones, every pulse
       that starts from a flat bus leaving it at its own first sample
     - ``top_filter: filtered_pulses``
   * - A 4,000-sample step on two channels whose line has two exponentials
       (5% at 20 ns and 5% at 2 us, -5% at 200 ns and 3% at 1 us), corrected
       with the model's coefficients: the bus through the line model stays
       within 0.1% of the step height
     - ``top_filter: line_correction``
   * - RUN, twenty setup instructions and a first pulse at the rebase cursor
       on a filtered channel, with no late event
     - ``top_filter: run_setup_then_filtered_pulse``
   * - A flux event behind a result fetch is late, muted and counted, and the
       tail of the pulse before it runs on
     - ``top_filter: late_event_on_filtered_lane``
   * - An output clamp sets the SAT bit of its channel alone
     - ``top_filter: saturation_through_filter``
   * - New taps on a channel in its 1 us tail: the copy starts in the cycle
       after the first one in which that channel is settled, within its
       settle bound, while a 2 us tail on another channel runs on, and a
       commit of an XY amplitude right after waits for no tail.
       FILTER_DIRTY and FILTER_SETTLING are read before, during and after
     - ``top_filter: commit_waits_for_dirty_tail``
   * - Commits that enable and disable a filter show its settled value and
       then ``x`` from ``S + 3``
     - ``top_filter: enable_and_disable_commits``
   * - An offset commit on a disabled channel shows from ``S + 3``, a
       commit that then enables its filter leaves the bus on the offset, and
       an offset commit on the enabled channel moves the bus from ``S + 7``
     - ``top_filter: offset_then_enable``
   * - A COMMIT right behind a SECTION write starts its copy twelve cycles
       after the write reaches the bank, and the new section plays
     - ``top_filter: section_write_holds_the_copy``
   * - CORE_RESET and ``rst_n`` while tails ring, with the flux bus checked
       cycle by cycle and FILTER_SETTLING or FILTER_DIRTY read in the first
       cycle after each reset, then a new run
     - ``top_filter: core_reset_mid_tail``, ``block_reset_mid_tail``
   * - STOP, an honoured SYNC and the HALT of a second program while two tails
       ring leave the tails unchanged
     - ``top_filter: stop_sync_and_halt_while_settling``

Three-state discrimination at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level benches of three-state discrimination drive the ADC buses from
the three-level device model, which swaps states 0 and 1 on a pi pulse at the
qubit's frequency and states 1 and 2 on a pi pulse whose envelope turns at the
anharmonicity, returns one of three readout points with Gaussian noise, and
can leak on a pi pulse from a fixed seed. Every readout tone gets its lines
from the model's centroid routine. Every DAC word, record (leaked bits
included), the whole RESULT word, FMR, LANE_CNT and every snapshot word are
compared with the model.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test cases
   * - Leakage-aware active reset on all 16 qubits: random states 0, 1 and 2,
       a conditional pi pulse on state 1 and a pair on state 2 at ``W + 20``,
       by a named qubit and by own-qubit conditionals with uneven
       measurement counts, and every qubit reads state 0 again
     - ``top_states: leakage_reset_named``, ``leakage_reset_own_uneven``
   * - Every COND_SET, both polarities and states 0, 1 and 2 on both
       feedlines: ``W + 20`` plays or is muted by the rule, ``W + 19`` is
       unresolved
     - ``top_latency_states: state_sets_at_deadline``
   * - FMR and a branch on the leaked bit, on time at 48 cycles for all three
       states
     - ``top_latency_states: branch_on_leaked_bit``
   * - Commits that switch tones between two and three states and move the
       second line, mid-window and at shot boundaries, every record checked
       against the registers of its version
     - ``top_commit_states: three_state_commits``
   * - Snapshots while a leaking program runs: excited and leaked counts and
       the ternary histogram, with HIST_CFG changed between binary and
       ternary
     - ``top_stats_states: leaked_shots_and_ternary_histogram``
   * - A core reset and ``rst_n`` in mid-window with three-state tones, an
       access in the first cycle after each, DISC_MODE and DISC2 kept through
       the core reset and cleared by ``rst_n``
     - ``top_reset_states: core_reset_keeps_three_state``,
       ``rst_n_clears_three_state``
   * - Random programs with three-state tones, every COND_SET and leakage
     - ``top_random_states: random_three_state_programs``
   * - Idle activity with every readout tone in three-state mode
     - ``top_power_states: idle_activity_three_state``
