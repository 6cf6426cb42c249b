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
     - ``cp_issue``: layer_rate_from_fetch (6.00 cycles a layer);
       ``top_power``: lane_overhead (random layers on all 16 qubits)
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
     - ``results``: credits; ``quantum_issue``: shots_and_credits;
       ``top_random_host``: backpressure_programs (random programs with shots,
       stalls on every AXI channel)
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
     - ``top_power``: lane_overhead
   * - A 4,096-sample window needs a readout pulse longer than an envelope.
     - Medium
     - Pulses can hold a flat top.
     - ``tone_synth``: random_pulses (flat tops of 1,000 to 4,095 samples
       among the random pulses)
   * - The branch-feedback sum left out the target bundle's own fetch, decode
       and FIFO time.
     - Medium
     - Recomputed at about 42 of 48 cycles with a minimum lead of 12.
     - ``top_latency``: branch_feedback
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
     - While a core reset is applied, the free credits are the FIFO's free
       entries, and cancelled windows never write records.
     - ``results``: core_reset; ``top_review``:
       core_reset_with_records_pending

Timing and power changes
------------------------

These rows review the changes made for timing and power: the clock gates of
the queue storage, arm slots and lane counters, the tone and flux stages that
moved out of the event cycle, the pipelined classical pipeline, host port and
quantum issue, and the specification's REBASE register, drained-block
snapshot, line order of windows and markers and late-window start. We
recomputed the budgets from the stated stages. A conditional pulse plays at
``W + 20`` (result seen at ``W + 10``, decision at ``C - 10``), so it meets
20 cycles exactly. Branch feedback reaches the DAC port at ``W + 37``: FMR
leaves EX in ``W + 10``, the branch redirects in ``W + 11``, the target is
fetched in ``W + 12``, its first queue write follows 10 cycles later, release
3 cycles after that and the minimum lead of 12, so 11 of the 48 cycles are
spare as long as no shot boundary lies between the FMR and the target. The
retimed tone and flux stages still load the DAC register at ``E + 7``, so the
lane depth stays at 8. The cases marked as shown were run on the timeline
unit testbench as one-off cases, which are not in the suite.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - QSHOT at time T is followed by a window on another tone of the same
       feedline at T (a bundle with wait 0 and no acquisition delay). The
       older window, the marker and the younger window leave the arm stage
       together and are presented in one cycle, and the lane inputs do not
       say which window was queued after the marker. The readout holds the
       marker until every window presented with it has reported, so the
       younger window's record and shot bits go to the closing shot, while
       line order puts it in the next one. Nothing is flagged.
     - High
     - Fixed in the timeline and readout. Each feedline keeps a shot parity
       bit where its queue releases entries, flipped by every marker, and
       every window carries the parity of its place in line to its report
       (``res_shot``), next to the parity of the shot each marker closes
       (``res_marker_shot``). Results files each report by it. One bit tells
       only the open shot from the next, so a window must not report before
       the marker two shots back has passed, which the specification states
       as a programming rule (Shot bits).
     - ``timeline``: test_marker_shot_sweep; ``readout``: marker_shot_sweep.
       The filing in results is that unit's own test
   * - A 1,024-sample window due 5 cycles after its write is late, is
       released after ``C - 10`` and starts 10 cycles after its own time.
       The next window on that tone, 16 samples after the late window's own
       end, is on time but gap-muted, because the gap counts from the late
       window's real end. If the late window starts more than ``N + 16``
       samples late (``N`` the next window's length), the next window also
       reports first, since a muted result reports at its own end. The
       sequence numbers then belong to the wrong windows and records leave
       window order. A normal window placed after that one runs and reports
       before the late window too, so an FMR for it returns the late
       window's bit 0 and late flag instead of its own result.
     - Medium
     - Fixed. A late window never runs. The gap rule is judged at release on
       queued times and lengths of every earlier window of the tone, late or
       not. A muted window completes at the latest of its own end, five
       cycles after it leaves the arm stage, and the cycle after the previous
       window of its tone, and results and records carry the queued time.
     - ``timeline``: test_late_windows_keep_order; ``readout``:
       late_windows_in_order
   * - A 4,096-sample window runs on a tone and a 32-sample window 100
       samples later is gap-muted. The muted result reports at its own end,
       about 1,000 cycles before the long window's, so the sequence numbers
       and records of that tone leave window order.
     - Medium
     - Fixed. Muted windows wait in a queue per tone behind every older
       window of the tone, including running ones, and only the oldest
       reports. An assertion checks that a running window never reports while
       an older muted one waits.
     - ``readout``: muted_windows, late_windows_in_order
   * - In the same case, the gap-muted window also restarted the tone's gap
       count, so a third window 60 samples after it ran while the long window
       still read its weights, and the tone's single weight bank and pipeline
       would lose the long window's result.
     - High
     - Fixed. The gap limit of a tone is the largest end of all its earlier
       windows, and it only grows. Found by reading the RTL; the old RTL was
       not run on this case.
     - ``timeline``: test_late_windows_keep_order
   * - A window far in the future waits in the arm stage, and the next window
       of its tone, with an earlier time, is late and released one cycle
       later. It leaves at once, is shown before the older window and
       reports before it.
     - Medium
     - Fixed. A window leaves the arm stage only after every older window of
       its tones has left.
     - ``timeline``: test_late_windows_keep_order
   * - Three muted windows of one tone wait for their ends at once. The third
       found both muted slots of its tone in use and was lost without a
       result, so an FMR on its qubit would wait for ever.
     - High
     - Limited. Each tone holds four muted windows, and the specification
       makes more a programming error (Readout). The assertion that every
       muted window finds room stays bound.
     - ``readout``: late_windows_in_order (three waiting at once)
   * - Four operations on q0 to q3 at time T, each with a frame turn and a
       pulse, fill the eight arm slots of XY lane 0. A phase update on q0 at
       ``T + 4``, written 50 cycles ahead, finds no room until the group
       leaves at ``C - 10`` (``C`` the group's cycle), is released at
       ``C - 9`` and is muted as late,
       so every later pulse on q0 has the wrong frame. Any event on that
       line due in the two cycles after such a group fails the same way,
       because the arm stage is sized for one sample while all entries of a
       cycle leave together.
     - Medium
     - The limit is now a programming rule in the specification (Timeline):
       events due in the two cycles after a full group are late, so a
       program places them at least three cycles later. The reference model
       keeps eight slots per lane and predicts the late event. A larger arm
       stage is not built.
     - Shown: ``LANE_CNT[0]`` counts one late event. Not in the suite
   * - SYNC is armed and the host writes RUN, which takes effect in cycle
       ``R`` and sets the cursor from that cycle's timebase. If ``sync_in``
       rises in ``R``, the registered edge is judged in ``R + 1`` against
       the registered ``drained``, which still shows the stopped core, so
       the timebase reads EPOCH in ``R + 2`` while the core runs. Every
       event of the run is then late (EPOCH above the old timebase) or
       waits for the difference (EPOCH below it).
     - Medium
     - Fixed. ``drained`` and STATUS.DRAINED fall in the cycle a RUN takes
       effect, so a SYNC judged in the next cycle is refused.
     - ``host_port``: drained_falls_with_run
   * - A program ends with QSHOT and HALT while issue waits at that boundary
       for record credits. The host starts the next program, and RUN sets
       REBASE to CURSOR_START with count 0. When the credits return, issue
       leaves the old boundary and the count becomes 1, so a host or test
       that takes count 1 for the new program's first QSHOT uses the wrong
       cursor.
     - Low
     - Fixed. Issue counts the entries it holds at the RUN as the previous
       program's. They play on the old cursor, an old boundary leaves REBASE
       alone, and the RUN cursor is loaded once they are gone.
     - ``quantum_issue``: rebase_across_run
   * - The same program has an operation, a wait and a second QSHOT behind
       the held boundary in the issue FIFO. After the RUN they were expanded
       on the new program's cursor, so the old wait shifted every event of
       the new program and the old QSHOT took count 1.
     - Medium
     - Fixed with the row above.
     - ``quantum_issue``: rebase_across_run
   * - A late event whose ERR.LATE pulse reaches the CSRs in the cycle of a
       write that clears ERR.LATE keeps the bit set. The timeline saw the
       clear a cycle later, after it had passed over the event, so LATE_INFO
       kept the event from before the clear and the next late event, not
       this one, replaced it.
     - Low
     - Fixed. The timeline registers the late event and decides the capture
       in the cycle of its ERR.LATE pulse, and ``late_clear`` is no longer
       registered, so the clear and the event meet in one cycle.
     - ``host_port``: events_meet_a_clear; ``timeline``:
       test_late_info_clear_meets_event
   * - Feedline 0 runs a 4,096-sample window on tone 0 in shot ``s``, then
       QSHOT, then a 32-sample window on tone 1. The short window reports
       about 1,000 cycles before marker ``s`` passes, and results, which
       placed a window by the cycle it reports in, counted it in shot ``s``:
       its record index, its bit in shot ``s`` (overwriting tone 1's bit of
       that shot), the excited counts, the histogram and the IQ sums of the
       snapshot that ends at ``s + 1``.
     - High
     - Fixed. Each report carries its shot parity (``res_shot``). Results
       keeps the open shot's parity per feedline, gives a report of the
       other parity the next shot's index, keeps the next shot's bits apart
       until the marker, and sums each window into an IQ bank of its
       parity, which moves to the closed sums only at its own marker. A
       window more than one shot ahead is outside a programming rule of the
       specification (Shot bits).
     - ``results_stats``: window_ahead_of_marker; ``results``:
       record_shot_ahead, random_traffic
   * - Feedline 0 has passed marker 7 with windows of shot 7 summed, and
       feedline 1 has not. A core reset drops shot 7, but its windows stayed
       in feedline 0's IQ sums and counted in the next snapshot, next to the
       rerun's shot 7. If a request's boundary was 8, feedline 0 had already
       moved its sums, dropped shot included, to the snapshot and did not
       capture again for the rerun.
     - High
     - Fixed for the last shot a feedline closed. The fold copy of its last
       marker is taken back out of the closed sums in the fourth cycle of
       the core reset, and a feedline that had captured for a boundary the
       reset puts back restarts its closed sums from the snapshot less that
       copy and captures again. The banks of open and next shots restart.
       Records of dropped shots already in the FIFO stay, as the
       specification states. A lead of two or more is the next row, whose
       lead queue replaced this take-back.
     - ``results_stats``: core_reset_drops_half_closed_shot,
       core_reset_keeps_statistics
   * - Feedline 1 holds marker ``s`` behind a 4,096-sample window while
       feedline 0 passes markers ``s`` to ``s + 2`` with windows in each. A
       core reset drops all three shots, but feedline 0 could take only
       shot ``s + 2`` back out of its closed sums, so the windows of ``s``
       and ``s + 1`` counted in the next snapshot. Such a lead can reach a
       few hundred shots, the kept ones up to the 16-shot hold and lost ones
       beyond it, whose windows also stayed in the IQ sums.
     - High
     - Fixed. The closed sums take a shot only once both feedlines have
       passed its marker. A feedline that is ahead puts each shot's banks
       into a lead queue shared by both feedlines (16 entries of 1,280 bits,
       each behind its own clock gate), and the other feedline's marker
       moves the entry to the fold copies. A core reset empties the queue
       with the banks, and both feedlines capture together when the shot
       before the boundary closes, so the take-back four cycles into the
       reset is gone. To bound the queue by the 16-shot hold, a lost shot
       now also leaves the IQ sums, which the specification states.
     - ``results_stats``: core_reset_drops_every_shot_ahead, lag_limit,
       core_resets_under_traffic; ``top_faults``: core_reset_two_shots_ahead,
       core_reset_three_shots_ahead; ``make formal``
       (``rqc_gate_results``, each lead queue entry)
   * - Every queue measured its fetch entry and head against the timebase in
       every cycle, so 48 subtractors of 46 bits switched with the timebase
       while the queues were empty.
     - Low
     - Fixed. Each queue measures against its own copy of the time, which
       sits behind the storage gate and follows the timebase only while the
       queue holds or takes an entry. No logic was added to the compare path.
     - ``formal/rqc_gate_timeline.sby`` (storage) and the queue proof; the
       bound queue gate checker in every timeline test
   * - The phase merge's present stage is gated. In a cycle whose decided
       group holds a passing phase update, ``rst_n`` falls alone. If
       ``phase_inc`` had no reset, it would take the sum at that edge and
       keep it behind the shut gate, and the phase accumulators would add it
       again after the reset.
     - High
     - No fault in the design as written. ``phase_inc`` and ``phase_valid``
       share one reset (``rst_n`` and the core reset together), and the gate
       opens during it.
     - ``make formal``: ``rqc_gate_merge`` (``a_present_held`` with the
       reset free after the start); bound checker ``a_present_held`` in every
       timeline test, among them ``timeline: test_rst_n_in_traffic``
   * - A RAM clock gate opens in a select cycle and the cycle after it, from
       a delayed select that resets to zero. A read in the first ``rst_n``
       cycle sets the wrapper's read flag at that edge while the delayed
       select resets, so the gate shuts with the flag set. The output still
       shows the read word, because the gated macro holds it, but the
       registers no longer match the ungated design.
     - Low
     - Fixed before the gates were written. ``rqc_ram_clock_gate`` opens
       during ``rst_n`` and its delayed select resets to one, so the edge
       after a read always passes.
     - ``make formal``: ``rqc_gate_calib``, ``rqc_gate_host`` (held
       assertions with ``rst_n`` free after the start); the gate checkers in
       ``calib_bank`` and ``host_port``
   * - The host port takes an AXI address in a reset cycle, because a FIFO's
       registered ready is one from the first reset edge on. The pointers
       are held in reset, so the address is lost and no response comes.
     - None
     - Not a fault. Every ready and valid pin of the port is ANDed with
       ``rst_n``, so no handshake completes in reset. A push inside the
       FIFO in reset only writes an entry that nothing reads.
     - The reset assertion of ``rqc_axi_chk`` in every host port and
       top-level test; ``host_port``: first_cycle_after_reset,
       reset_in_mid_burst
   * - A gate enable built from a request of the same cycle has less time
       than a data pin, because the gate's clock pin sits ahead of the
       flops it drives. The cases are the issue lookup request (active table
       RAM), an AXI valid pin (channel FIFOs) and the EX stall decision
       (classical stage data).
     - Timing risk
     - The loop counter gate uses a registered superset instead of the
       commit decision, and no enable uses the branch redirect. The three
       requests above stay, because a registered superset would keep those
       gates open for most of a busy stretch. Synthesis and the router time
       the gate enables as clock-gating checks.
     - ``make pnr`` on the release RTL: the calibration bank, host port and
       classical pipeline close setup and hold at both corners (Synthesis and
       layout, Measured results)
   * - The issue FIFO's RAM is gated. It holds one word, which is read in
       cycle ``c`` while one entry is stored, so the gate is shut in
       ``c + 1``. If the read register loaded a cycle after the read, it
       would keep the previous word and issue would expand that word twice.
     - High
     - No fault. The FIFO's RAM is built from flops, and its read register
       loads at the edge that ends the read cycle, in which the enable (an
       entry stored) is high.
     - ``formal/rqc_commit_issue.sby``: a_fifo_held; ``quantum_issue`` and
       ``cp_issue`` tests
   * - ``rst_n`` is low for one cycle while no marker passes. The gate of the
       results shot counts was planned to open for a marker, a core reset
       and the cycle after either, with SHOT_COUNT following the closed
       count a cycle later. If SHOT_COUNT had no reset of its own, the line
       counts would clear at that edge and SHOT_COUNT would keep its old
       value behind the shut gate until the next marker.
     - Data corruption under that condition
     - Not a fault as built, because SHOT_COUNT resets with ``rst_n`` at the
       same edge. The flag that holds the gate open for the cycle after a
       marker or a core reset now also takes ``rst_n`` and resets to one,
       and a helper assertion states that SHOT_COUNT equals the closed count
       whenever that flag is low.
     - ``make formal`` (``rqc_gate_results``, with both resets free);
       ``results``: the shots twin in every test
   * - The results gate plan claimed about 19,000 gated bits of about
       19,800, counted before the IQ sums gained their parity banks, fold
       copies and closed sums, so the block's idle budget could not be
       checked from it.
     - Proof gap
     - Recounted from the flop table of the release RTL: 46,001 flop bits,
       of which 45,695 are behind results' own gates and 306 stay on
       ``clk`` (listed under Gates in results in the microarchitecture
       notes). No results gate opens in the idle stretch.
     - ``make flop-domains``, then ``make test-top_power`` (3 passed)
   * - Results gate enables that are a request of the same cycle come from
       other units: ``res_valid`` and ``res_marker`` from the readout's
       report registers, ``rb_res_req`` from the host port's request
       register, and the window-with-credit and good-window terms built
       from them. Such an enable has less time than a data pin.
     - Timing risk
     - Every such enable is an OR or AND of those output registers with no
       arithmetic in front, and every enable inside results that could have
       come from a compare (histogram stage and banks, the snapshot
       boundary, the banks' pending steps) uses a registered superset
       instead. The histogram banks open for any valid pipeline stage, the
       sweep or a host read rather than for each bank's select.
     - ``make pnr`` on the release RTL: the reduced results unit closes
       setup and hold at both corners (Synthesis and layout, Measured
       results)
   * - After the review, issue's operation and output stages (about 980
       bits) and the flux unit's 128-bit read word were still on ``clk``
       although they hold still while the block idles.
     - Lost power saving
     - Fixed. Each got a gate of its own: the operation stage opens while it
       holds or is offered an operation, the output stage while the
       operation stage holds one, and the flux read word while a channel
       answers a read or the word is not yet cleared. These three gates came
       after the review and were checked by their proofs only.
     - ``make formal``: ``rqc_commit_issue`` (``a_operation_held``,
       ``a_output_held``), ``rqc_gate_flux``; ``rqc_issue_gate_twin`` in
       the ``quantum_issue``, ``cp_issue`` and top-level tests, and
       ``rqc_flux_gate_twin`` in the flux and top-level tests
   * - A program write sent right behind a RUN write reached the program RAM
       in the cycle the RUN pulse reached the core, because the port's
       running flag rose a cycle later. A full beat wrote its low word into
       the program that had just started and answered SLVERR, and a half
       beat was written with OKAY. A STOP right behind the RUN was dropped
       for the same reason.
     - High
     - Fixed. The running flag rises with the RUN pulse, and the port shows
       the core as RUNNING in that cycle, so the beat is refused whole and
       the STOP stops the run.
     - ``host_port``: program_write_behind_run, control_writes_meet_events;
       ``top_meet``: writes_behind_run, stop_meets_halt
   * - A window on tones 0 and 1, queued 100 samples into a 4,096-sample
       window of tone 1, runs on tone 0 and is muted by the gap on tone 1,
       where it waits about 1,000 cycles behind the long window. Its record
       was built when its lowest tone reported and took the bits and flags of
       the tones reporting in that cycle, so it lacked the gap flag. With the
       waiting tone the lowest, the record came with the muted tone and lost
       the running tones' bits. A late window waiting on one tone lost the
       gap flag the same way, and a tone that reported its own earlier window
       in the record's cycle put that window's bit in the record.
     - Data fault
     - The feedline picks a record tone as the window arrives: the lowest
       tone that runs, or the lowest tone when none runs. The record is built
       from that tone's report, which comes with every running tone of the
       window in ``W + 9``, with a window gap flag carried in the descriptor
       (one more bit per descriptor slot, 144 flop bits in all), and it takes
       bits only from same-cycle reports with the same mask. Records stay in
       report order and no record waits.
     - ``readout``: split_two_tone_windows, split_three_tone_windows;
       ``results``: split_window_records; the record tone assertion in
       ``rqc_feedline_chk``
   * - The muted slots of a feedline (1,984 payload bits, among them the
       new window gap flags) were clocked in every cycle of a busy lane,
       while a slot's payload changes only in the cycle it takes a window.
     - Lost power saving
     - Fixed. The payload went behind a gate of its own inside the lane
       clock, open in a cycle with a muted arrival on any tone. Its enable is
       an OR of the window inputs with no arithmetic in front, like the
       results gates.
     - ``make formal`` (``rqc_gate_readout``); ``rqc_readout_gate_twin`` in
       the readout and top-level tests

Flux predistortion
------------------

Release 1.1 ends every flux channel in a predistortion filter and shortens
the channel ahead of it, so that the filter fits inside the lane depth. The
plan of the feature was reviewed before design work, and the first five rows
below carry that review forward with the tests that now cover it. We then
reviewed the RTL as it landed, against the specification's Flux,
Predistortion filter, Reset domains, Write timing, Shots and commits and
Calibration registers. We read ``rqc_flux_filter``, ``rqc_flux_channel``,
``rqc_flux``, ``rqc_calib_filter``, ``rqc_calib_filter_channel`` and
``rqc_calib_derive`` in full, and of ``rqc_calib_bank`` and ``rqc_top`` only
the commit start, the register bus target, the filter wiring and the power
busy. We did not read the power manager, the checkers or the filter model's
line routine, and we read the tests only for the cases named below.

We recomputed the budgets from the RTL. An event presented to a channel in
cycle ``E`` reaches the DAC register at ``E + 8`` with the filter on or off.
The channel takes four stages (plan, pick, scale, hold) and the filter four
more (input, products and differences, sums and injection, state and terms)
ahead of the DAC register, so the lane depth stays at eight and a conditional
flux pulse still plays at ``W + 20``. Every product in the filter and in the
derivation is formed at full width before its rounding, and every sum fits
its register. Measured against the stage budget, the FIR pairs are one
multiply and one add, the section input stage sums four 32 x 17 products
into one tree with a 49-bit add, the state loop keeps the ``A_8`` product and
the 65-bit sum in separate cycles, and the output stage is a six-operand add,
a clamp and a select. Only the settled-value stage exceeded the budget (last
row).

We also worked through these cases and found them correct: a load in
``S + 2`` with a core reset in the same cycle, in the next cycle (shown) or
ending in ``S + 1`` (shown), a one-cycle core reset while a step sits in the FIR window,
whose stale stages the three hold cycles cover (shown), a block reset from
``S + 1`` to ``S + 3``, a SECTION write in the start cycle, behind another
SECTION write and ahead of an opcode-table write, FILTER_DIRTY for a write
with no strobes and for a write in ``S``, the lane gate in ``S + 2`` and in
both resets, and the channel's fetch queue with a pulse cut four cycles after
a start at every offset. Cases marked as shown were run on the filter unit
testbench as one-off cases, which are not in the suite.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the filter behind the flux lane and the filtered lane run eight
       cycles ahead, a conditional flux pulse at ``W + 20`` is decided eight
       cycles before its result exists and is muted as unresolved. Branch
       feedback to a filtered channel loses the same eight cycles.
     - High
     - The filter sits inside the eight-stage lane, with the channel ahead of
       it shortened to four stages (first word read in the event cycle, a
       two-entry fetch queue), so every lead and both latency figures hold.
     - ``flux_filtered``: first_filtered_sample_on_time (the first filtered
       sample at its own DAC cycle and position); ``top_latency``:
       conditional_flux_filtered, branch_feedback_flux_filtered
   * - Idle activity measured only from the cycle every filter has settled
       hides a 2 us tail after a large pulse, which runs for most of the
       20 us stretch on every channel.
     - High
     - The target is measured with every filter disabled and with every
       filter enabled right after a pulse on every channel. While a filter
       settles only its section states and output stage take edges.
     - ``top_power``: idle_activity (every filter disabled),
       idle_activity_filters_settling (every filter settling, with the share
       logged against the target but not asserted)
   * - Rounded to nearest with seven fraction bits, a state at a 20 us time
       constant sticks at about 14 output LSB, so the channel never settles
       and a commit that changes its filter waits for ever.
     - High
     - The state carries 16 fraction bits below the output LSB, its decay
       rounds toward zero, a quiet state under a quarter LSB snaps to zero,
       and the specification bounds the settle at ``2 N + 12`` cycles.
     - ``flux_filter``: longest_time_constant_settles (pole limit after a
       full-scale step), random_coefficients_and_pulses (2 LSB from SciPy);
       ``flux_filtered``: long_tail_settles_in_bound; ``top_filter``:
       commit_waits_for_dirty_tail (new taps in a 1 us tail)
   * - A filter loaded only at reset sees a stale zero history when a later
       commit enables it on a channel whose offset moved, and adds a tail to
       a steady line. The reset rule of release 1.0 no longer holds through
       the filter pipeline.
     - Medium
     - A disabled filter holds no state. A commit that leaves a dirty
       channel's filter enabled loads the history from the word in flight,
       a core reset loads it with the offset, and the bus shows the settled
       value, which replaces the offset in the reset rule. A block reset
       disables every filter.
     - ``flux_filtered``: commits_load_filters, resets_in_mid_tail;
       ``flux_filter``: load_mid_stream_and_at_rest, core_reset_in_tail,
       block_reset_in_tail; ``top_filter``: enable_and_disable_commits,
       offset_then_enable, core_reset_mid_tail and block_reset_mid_tail (a
       register read in the first cycle after each reset)
   * - With the filtered lane run ahead, a first flux event at the rebase
       cursor behind about twenty setup instructions is released too late
       and is muted once a filter is enabled.
     - Medium
     - Removed with the first row, because the filter adds no lead.
     - ``top_filter``: run_setup_then_filtered_pulse
   * - Channel 0 is dirty and its tail ends, so it is settled from DAC cycle
       ``F`` (the bus shows the settled value in ``F``). FILTER_SETTLING read
       in ``F`` still shows the channel and the copy starts in ``F + 1``,
       where the specification gives ``F``. The flag also rises a cycle after
       the first moving word. ``rqc_flux`` registers the filter's flag once
       more on ``clk``. The copy only starts later, so no tail runs on two
       coefficient sets.
     - Low
     - The specification states the lag: FILTER_SETTLING, the commit wait,
       the lane clock and ACTIVITY see the settled state of the cycle
       before, so the copy starts in ``F + 1``.
     - ``flux_filtered``: filtered_random_pulses (the flag one cycle late);
       ``calib_filter``: settling_holds_only_dirty_commits; ``top_filter``:
       commit_waits_for_dirty_tail (the copy start against the first cycle
       the channel is settled)
   * - Taps summing to about two and an offset of 20,000 give a settled
       value of 32,767, a clamp. A load of that value sets SAT, but during a
       core reset and its three hold cycles the same word leaves with SAT
       clear, and SAT returns only when the filter output takes over.
     - Low
     - A core reset sets SAT from the clamp of its settled value as a load
       does, and the specification says so.
     - Not covered by a directed test. The filter unit test does not
       compare SAT during a core reset or in the hold cycles after a load
   * - The settled-value stage sums the eight active taps, multiplies the sum
       by the loaded word (itself an 18-bit add and clamp of offset and
       ``w``), rounds, clamps and selects into the DAC register in one cycle.
       The taps become active at the end of ``S + 1`` and the load uses them
       at the end of ``S + 2``, so no multicycle exception applies.
     - Timing
     - The bank sums the shadow taps and copies the sum with them
       (``filter_tap_sum``), and the load word ``sat16(O + w)`` is a
       register of the filter's delay group, so the stage holds one
       multiply, its rounding and a clamp. A core reset takes the live
       offset instead.
     - ``make synth-module MODULE=rqc_flux_filter
       MODULE_LIST=rtl/rqc_flux.f``: no path from the taps runs through the
       settled value (Synthesis and layout, Modules synthesized alone)

Boundary timing
---------------

The full-size synthesis of release 1.1 missed the clock on six paths, each a
register driving a unit output that the receiver used in the same cycle. We
moved each one to start at a register in the receiver and read the changes
against the cases below.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The power manager registers a wake that the timeline works out a cycle
       early. An event released inside the wake lead (queued closer than
       eight cycles) would then wake its lane one cycle late.
     - High
     - Every event reaches a lane through the group that leaves the arm
       stage, and that group is known a cycle before the lane sees it, so
       the early wake covers late and close events. The timeline's own
       registered wake and the power manager's copy load the same value
       under the same resets.
     - ``power``: every case; ``top_review``: the event queued inside the
       wake lead; ``formal/rqc_power.sby`` (``a_wake``)
   * - Issue keeps its own registered ready per queue. A queue with 31
       entries that takes a write and releases its head in the same cycle
       still has room, but a copy formed from the count alone would stall
       issue for a cycle, and one formed from the old ready alone would
       overfill the queue.
     - High
     - The copy is ``release | spare | (ready & ~write)``, with ``spare``
       a queue register meaning at least two entries free, so it equals the
       queue's own next ready in every case and the depth stays 32.
     - ``formal/rqc_queue.sby`` (``a_spare``, ``a_ready_ahead``);
       ``cp_issue``, ``quantum_issue``
   * - The calibration bank shows each tone frequency a cycle ahead and the
       receivers register it. A receiver that loaded only on commits would
       keep a stale frequency after ``rst_n``.
     - Medium
     - The receivers' copies load on the bank's load strobe and whenever
       ``rst_n`` is low, and are reset by ``rst_n`` only, so they keep their
       value through a core reset as the bank does.
     - ``formal/rqc_gate_tone.sby``, ``formal/rqc_gate_readout.sby``;
       ``top_commit``, ``top_reset``
   * - The host port registers the merged lane memory read data. With five
       credits a burst of envelope reads would stall every sixth beat.
     - Low
     - A fourth read slot and a sixth credit, so bursts keep one beat a
       cycle. A single envelope or weight read returns one cycle later, and
       the specification says so.
     - ``host_port``: burst_throughput

Three-state discrimination
--------------------------

Release 1.2 lets each readout tone classify a window into state 0, 1 or 2
and carries the state through results, records, conditions and the
statistics. The plan was reviewed against the requirements and the release
1.1 specification, and these two cases broke it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - In ternary mode with COUNT = 10 (or 7), a shot with qubit 9 in state
       1 gives bin 3^9 = 19,683, which a 10-bit bin number folds onto a real
       outcome. A HIST_CFG write while shots are in the bin pipeline can also
       give one shot two settings.
     - Medium
     - In ternary mode a COUNT above 6 acts as 6, so no bin passes 728. The
       mode, SEL and COUNT are taken together once per shot where the bin
       pipeline starts.
     - ``results_ternary``: ternary_count_above_six,
       binary_to_ternary_while_shots_close
   * - E3 formed as a shift of the summed products is not E1 + E2. With
       ``cos1 = 1``, ``sin1 = 0``, ``cos2 = 0``, ``sin2 = -1``, both
       thresholds 0 and ``(I, Q) = (-1, 32,769)``, E1 = -1 and E2 = 1, so
       E3 = 0 is a tie that goes to state 0, but the shifted sum gives 1 and
       state 2.
     - Medium
     - E3 is the sum of the two lines after each line's own shift, in full
       width, formed with the decision in one more discriminator stage in the
       spare cycles W + 4 and W + 5, so the state is seen at W + 10 as the
       release 1.1 bit was.
     - ``readout_three_state``: tie_lines; ``top_latency_states``:
       state_sets_at_deadline (``W + 20`` plays and ``W + 19`` is unresolved
       on three-state tones)

Review of the built block
-------------------------

A later review worked cases through the built block and its checkers
against the specification, and found three faults of the RTL and two of
the bound checkers. A look at long idles found a fourth fault of the RTL,
the last row.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - SYNC to EPOCH ``2^48 - 672`` and twelve pulses 100 samples apart: the
       first pulse after the timebase wraps is muted as late, and after the
       wrap every window of a tone is muted by the gap, because times were
       compared as plain unsigned numbers.
     - High
     - Every order between two times is the sign of their 48-bit difference.
       The queue's last released time and each tone's window limit carry a
       valid flag that reset and SYNC clear.
     - ``top_time``: pulses_across_the_wrap, windows_across_the_wrap,
       rebase_across_the_wrap, gap_across_the_wrap, order_across_the_wrap;
       the queue proof with the wrap reachable
   * - Window A on tones 1 to 3 and window B two samples later on tones 0
       and 3: B waits in the arm stage behind A, leaves a cycle late and
       runs on tone 0 one cycle behind its queued samples, with a shifted
       time in its record.
     - High
     - A window that leaves the arm stage after ``C - 10`` is late on every
       tone unless the gap mutes it on all of them, and is counted and
       reported as a late event.
     - ``top_held``: held_window_is_late, held_window_gap_muted_everywhere,
       window_held_two_cycles; ``timeline``: test_held_windows_are_late
   * - RECORD_CFG = 40 with all 32 credits free: issue never leaves the shot
       boundary, and the block hangs until a core reset.
     - High
     - A reserve above 32 acts as 32.
     - ``top_time_reserve``: record_reserve_33, record_reserve_63
   * - A host that changes its outputs after the falling edge: the AXI
       checker pairs VALID with the next cycle's READY and stops legal runs.
     - Medium
     - The checker counts handshakes with the values the rising edge samples.
     - ``top_edges``: the five AXI cases
   * - ``rst_n`` low for one edge after a commit: checks that compare with
       the edge before fire at the next edge.
     - Medium
     - Every check that looks back across an edge also needs that edge to
       have been out of reset.
     - ``top_edges``: the two one-edge ``rst_n`` cases; ``top_edges_core``
   * - A program measures qubit 3 and halts, and the block idles 30 hours
       with no reset or SYNC: every later window of that tone is muted by
       the gap, the next pulse of an idle queue is late by the order rule,
       and a program that polls for 2^47 samples keeps its cursor, so its
       events wait about 27 hours. The signed 48-bit order of a remembered
       time turns round once it lies 2^47 samples behind.
     - High
     - A queue's last released time and a tone's window limit are
       forgotten once the timebase has left them far behind, and the cursor,
       and the start of a held RUN, are pulled up to stay within 2^34
       samples behind the timebase.
     - ``top_idle``: all six cases; ``timeline``: the four long-idle tests;
       ``quantum_issue``: the long-idle, pull and held RUN tests; the queue
       proof with forgetting
