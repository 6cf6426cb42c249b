Design review
=============

The plan was reviewed against the requirements before design work, and again
later from a second reading. Each row gives a case that broke the plan, how
bad it was, what changed, and the test or run that covers it. A test marked
planned is not written yet.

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
     - Timeline unit test, same-time events (planned)
   * - Back-to-back pulses of 29 samples need eight envelope words in 7.25
       cycles, and one cycle can need the end of one pulse and the start of
       the next, which one 128-bit read cannot give.
     - High
     - Two interleaved envelope banks per tone and a prefetched first word.
       Flux keeps one bank (eight samples a word). Readout weights keep one
       bank and a 16-sample minimum gap between windows on a tone.
     - Tone-synthesis unit test, pulse trains at all offsets (planned)
   * - Random layers of arbitrary per-qubit Cliffords need about 12 distinct
       operations per 20 ns layer against one operation a cycle.
     - High
     - The workload is stated as one bundle of up to four masked operations
       per layer, about six words, with Cliffords compiled into frame turns
       and one pulse opcode.
     - Quantum-issue unit test, layer rate (planned)
   * - An active reset after uneven numbers of measurements on the tones of
       one line needs a different expected sequence number per tone, but an
       event holds one.
     - High
     - Issue splits an own-qubit conditional into one event per distinct
       expected sequence number.
     - Quantum-issue unit test, own-qubit split (planned)
   * - A conditional phase update decided at the tone-sum stage turns the
       frame even when muted, so later pulses are off by its angle.
     - High
     - Conditions are decided in the arm stage before the lane, and a muted
       phase update never reaches the frame.
     - Timeline unit test, conditional phase (planned)
   * - A slow host with a reserve counted on written records lets queued
       shots owe more records than the FIFO holds; after a stall the cursor
       is in the past.
     - High
     - A record credit per window, a per-shot reserve checked at the shot
       boundary, and a cursor rebase at every shot boundary.
     - Results unit test, credits (planned)
   * - A commit at the end of the last window of a shot lets the
       rotate-and-threshold tail use the new rotation under the old version,
       and a halted core with queued events commits mid-pulse.
     - High
     - A commit waits for a full drain in every core state.
     - Calibration-bank unit test and top-level commit test (planned)
   * - A synchronous reset never reaches a gated lane, so a held flux value
       and a frame survive it, and a flux offset committed while the lane is
       gated never reaches the DAC.
     - High
     - Every lane clock is held open during either reset and while a commit
       copy runs (flux lanes).
     - Power unit test, reset with gates closed (planned)
   * - During a result-fetch stall every queue drains and a still-armed SYNC
       moves the timebase mid-program.
     - High
     - SYNC is honoured only when the core is not running and the block is
       drained.
     - Timeline unit test, SYNC when not drained (planned)
   * - Rounding the scaled envelope and the sine and cosine to 16 bits gives
       3.1 LSB on an eight-tone line.
     - Medium
     - Guard bits through amplitude, sine, cosine and products, one rounding
       after the tone sum.
     - Tone-synthesis unit test, 2-LSB check on eight tones (planned)
   * - With same-time events released one a cycle into a seven-stage gated
       pipeline, an isolated pulse costs about 11 clocked cycles.
     - Medium
     - Decision and merging sit outside the gate; the gated depth from the
       envelope address to the DAC register is eight stages.
     - Lane activity measurement (planned)
   * - A 4,096-sample window needs a readout pulse longer than an envelope.
     - Medium
     - Pulses can hold a flat top.
     - Top-level window test with a flat-top readout pulse (planned)
   * - The branch-feedback sum left out the target bundle's own fetch, decode
       and FIFO time.
     - Medium
     - Recomputed at about 42 of 48 cycles with a minimum lead of 12.
     - Branch-feedback latency measurement (planned)
   * - The core is started during a commit requested while stopped, and
       issue reads an opcode entry not yet copied, so a pulse mixes versions.
       A core reset during the copy fails the same way.
     - High
     - Issue does not expand while the copy runs, in every core state and
       through a core reset.
     - Calibration-bank unit test and quantum-issue unit test (planned)
   * - Two conditional phase updates on one tone and sample, on different
       qubits, are merged before their conditions are known; two conditional
       pulses on one tone and sample replace each other before the decision.
     - High
     - Every event keeps its own condition until the decision in the arm
       stage; only passing events are merged, and replacement applies only
       among passing pulses.
     - Timeline unit test, mixed conditions at one sample (planned)
   * - A shot marker written after a long result fetch has a time in the
       past, is muted as late, and the shot never closes.
     - High
     - Shot markers are never late.
     - Timeline unit test, late marker (planned)
   * - Envelope and weight writes are accepted after a halt while queued
       pulses still play, so they play new data or lose a read.
     - High
     - Envelope and weight accesses are refused unless the block is drained,
       shown in STATUS.DRAINED.
     - Host-port unit test, access while not drained (planned)
   * - A core reset with unread records and windows in flight leaves the
       credit count either too high (overflow) or too low (stall forever).
     - High
     - At the end of a core reset the free credits are set to the FIFO's
       free entries, and cancelled windows never write records.
     - Results unit test, credits across a core reset (planned)
