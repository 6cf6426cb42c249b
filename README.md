# Roanoke-QCP

Roanoke-QCP is the digital half of a 4 K cryo-CMOS controller for 16
superconducting qubits. It synthesizes 32 phase-coherent tones on four XY and
two readout-drive lines, drives 16 flux channels, reads the 16 qubits on two
feedlines and feeds results back within the same shot. The block is
hand-written Verilog-2005 for one 360 MHz clock on ASAP7, a quarter of the
1.44 GS/s converter rate, so every converter bus carries four samples a cycle.
A host reaches it through one AXI4 slave port with 64-bit data and an
interrupt.

```
                 AXI4 slave, irq
                      |
   +------------------+-------------------+
   |  host port: CSRs, program, scratchpad|----- register bus ----+
   +---+-------------+-------------+------+                       |
       | fetch       | scratchpad  | lane memory bus              |
   +---+-------------+--+      +---+----------------+   +---------+--------+
   | classical pipeline |----->| quantum issue      |<--| calibration bank |
   | IF ID EX MEM WB    | FIFO | cursor, masks,     |   | shadow / active, |
   +---------+----------+      | opcode expansion   |   | opcode table     |
             ^ FMR             +---------+----------+   +------------------+
             |                           | 24 queues
   +---------+----------+      +---------+----------------------------+
   | results: result    |<-----| timeline: timebase, SYNC, queues,     |
   | registers, records |      | arm stages, conditions, late rule     |
   +---------+----------+      +--+---------+---------+----------------+
             ^                    |         |         |   lane_wake
             |           +--------+--+ +----+----+ +--+--------+  +-------+
             +-----------| readout   | | flux x16| | tone synth|  | power |
                results  | 2 x 8 tone| |         | | 4 XY, 2 RO|  | gates |
                         +-----+-----+ +----+----+ +-----+-----+  +-------+
                               ^ ADC        v DAC        v DAC
```

## Release 1.1 and the work since

The last release of the block is release 1.1. It adds one feature to release 1.0: a
predistortion filter at the end of every flux channel, which undoes the
exponential tails and short ringing of the flux wiring so that a pulse
reaches the qubit as programmed. Each filter has eight FIR taps and four
exponential sections, runs four samples a cycle inside the flux lane's
eight stages, and leaves every lead and latency figure of release 1.0 as it
was. Its coefficients are calibration registers with shadow and active
copies, and a commit that changes a filter waits for that channel's tail to
settle, so no tail runs on two coefficient sets. A disabled filter leaves
the flux bus exactly as in release 1.0.

The release ships:

- the RTL in `rtl/`: the top `rqc_top`, its ten units and their wrappers for
  RAMs and clock gates, with a file list per unit;
- the specification (`doc/interface.rst`), the unit interfaces and
  microarchitecture notes (`doc/microarchitecture.rst`) and the register
  header `sw/rqc_regs.h`;
- the verification: the Python reference model (`dv/model/`), the cocotb
  tests of every unit and of the top (`dv/tests/`), the bound assertion
  checkers (`dv/checkers/`), the proofs (`formal/`), the mutant table
  (`dv/mutants/`), the test plan and the design review;
- the synthesis constraints and layout settings (`syn/`) and the notes on the
  tools and the steps each one runs (`tools/`).

The RTL is feature complete against the requirements and the filter's
specification. Its known limits are listed under Known issues, and none of
them is a data fault or a hang that a program keeping the specification's
rules can meet.

Since release 1.1 the main line holds three more pieces of work, which are
not a release yet:

- The paths between units that missed the clock in the full-size synthesis
  of release 1.1 now start at a register in their receiver. The timeline
  hands the power manager the wake a cycle early, issue keeps a registered
  copy of every queue ready, the host port registers the lane memory read
  data (an envelope or weight read now returns one cycle later), and the
  tone frequencies, the SYNC accumulator clear and the readout's record
  flags are shown a cycle ahead and registered where they are used. No pin
  cycle moved. The full-size estimate still misses 360 MHz, now by 33 ps,
  on other paths between units that are listed under Known issues.
- Three-state discrimination for leakage, planned as release 1.2. Each
  readout tone has a mode and a second discriminator line, and in
  three-state mode it classifies a window into state 0, 1 or 2. The state
  reaches the result registers and FMR (a leaked bit beside the result
  bit), the records (a leaked bit per tone), conditions (a state set per
  opcode), per-qubit leaked counts and a ternary histogram. A tone in
  two-state mode, the reset mode, behaves exactly as in release 1.1. The
  feature is specified, built into every unit it touches and tested at unit
  and top level. Its closure on a frozen RTL (full-size synthesis, the
  gate-level runs and the full long runs) has not been done.
- Mends of faults found in review. Every order between two times is now
  taken modulo 2^48, so events and windows across the timebase wrap play as
  queued. A window held in the arm stage past its entry cycle no longer runs
  late on its other tones but is late as a whole, and a RECORD_CFG reserve
  above 32 acts as 32 instead of holding every shot boundary. The bound
  checkers count AXI handshakes with the values the rising edge samples and
  no longer compare across a reset one edge long. The specification settles
  twelve points it left false or open. A queue's last released time and a
  readout tone's window limit are forgotten once the timebase has left them
  more than 2^32 samples behind, and the cursor (with the start of a RUN
  held behind old entries) is pulled up to within 2^34 samples behind the
  timebase, so an idle of any length, past 2^47 samples and across the wrap
  included, leaves events and windows to play as queued.

## Features

- AXI4 slave with INCR, FIXED and WRAP bursts up to 256 beats, narrow
  transfers, byte strobes, IDs, concurrent reads and writes, SLVERR and DECERR.
- Control and status registers, sticky error bits and interrupt, a 16K-word
  program memory, a 4 KB scratchpad, and loading of tone, flux and weight
  envelope memories.
- Five-stage classical pipeline with forwarding, four hardware loop counters,
  scratchpad loads and stores, and a measurement-result fetch that stalls until
  the result is valid.
- Quantum issue of bundles of up to four operations with a wait field, eight
  16-bit mask registers, a 256-entry opcode table, own-qubit conditional
  splitting, record credits and a REBASE register that reports the cursor
  each shot boundary sets.
- 48-bit sample-accurate timebase with SYNC to a programmed epoch, 24 queues of
  32 events, arm stages that decide conditions at a fixed deadline against
  the qubit's state and the opcode's state set ({1}, {2} or {1, 2}), and a
  late rule that mutes rather than delays.
- Tone synthesis with never-stopping 32-bit phase accumulators, exact
  virtual-Z updates, two-bank envelope playback with flat tops, and one
  rounding after the tone sum.
- Sixteen flux channels with scale, offset and hold.
- A predistortion filter in every flux channel: eight FIR taps and four
  exponential sections with time constants up to 2^15 samples (22.8 us),
  bit-exact to the model and within 2 LSB of a double-precision filter,
  settling in a bounded time that the specification gives per pole. The
  calibration bank derives the block coefficients from each pole and gain
  with one shared multiplier, marks the channels whose filters were written,
  and holds a commit until those channels alone have settled. The model
  holds the routine that turns a measured line's amplitudes and time
  constants into taps, poles and gains.
- Readout of two feedlines of eight tones with weighted kernels, windows of 32
  to 4,096 samples and rotate-and-threshold discrimination into two states,
  or with a second line into three (0, 1 and the leaked state 2), decided in
  full width with ties to the lower state, in the same cycle as two. A late window
  never runs late: it reports muted, in window order, with its queued time.
- Result registers, a shot-record FIFO with timestamps and calibration
  versions, credits that keep records from being lost and a count of the
  records dropped without one. Every window counts in the shot that line
  order gives it, carried with the window as a shot parity, and the record of
  a window on several tones holds every tone's bit and flags.
- Shot accumulation: per-qubit excited and leaked counts, a 1,024-bin
  histogram over up to ten chosen qubits (or, in ternary mode, 729 bins over
  up to six) and per-tone IQ sums, read as snapshots that cover
  whole shots while the program runs. Every statistic covers exactly the
  counted shots: a feedline that runs ahead keeps its shots' IQ banks in a
  lead queue until the other feedline closes them, so a core reset leaves no
  trace of a dropped shot.
- Calibration bank with shadow and active copies and a versioned commit at
  drained shot boundaries.
- Clock gating through one clock-gate wrapper: every lane, woken ahead of its
  next event, and every register group of more than about 64 bits that holds
  still while the block idles (queue storage, arm slots, merge stages, the
  calibration bank's copies, the host port's buffers and RAMs, the pipeline's
  register file and stage data, issue's FIFO, masks and stages, the flux
  read word, and the results' counts, sums, records and snapshots), each
  with its own enable and proof.
  The event queues measure against a copy of the time that holds still while
  they are empty. Activity counters per lane.
- Size parameters on every unit and on the top, so that layout can run each
  unit whole at a reduced size and a reduced top can be simulated as a
  netlist.

The specification is in [doc/interface.rst](doc/interface.rst) and the unit
interfaces in [doc/microarchitecture.rst](doc/microarchitecture.rst). Software
uses [sw/rqc_regs.h](sw/rqc_regs.h). The test plan is
[doc/test_plan.rst](doc/test_plan.rst), the design review
[doc/design_review.rst](doc/design_review.rst), and synthesis and layout are
described in [syn/README.rst](syn/README.rst).

The full design is past 40,000 cells, so `make synth` synthesizes and times
it whole, and `make pnr` lays it out unit by unit. Each of the ten units is
laid out alone from one configuration and SDC, whole where it is small and at
the reduced size that `syn/README.rst` gives where it is past 40,000 cells,
and one event queue is laid out at its full depth. The top's own logic (the
`test_mode` register, the error-info select and the status gates) has no
layout of its own and is timed by `make synth` alone.

## Building and testing

The flow needs the simulator, synthesis and lint tools listed in
[tools/README.rst](tools/README.rst), plus Python 3 and make. `make venv`
installs the pinned Python packages from `dv/requirements.txt` into
`build/venv`, and every test target does this itself when needed. All output
goes to `build/`.

The test command is

    make ci

which runs `make lint test elab coverage formal mutants` in one pool of job
slots, longest jobs first, and is what CI runs (`.ci/run`). `make lint` runs Verilator `-Wall` and
slang on every file list in `rtl/`, with and without macro mapping, and
`rtl/lint_waivers.vlt` gives the reason for each waiver. It also reads the
bound checkers with the top and fails on a checker port tied to a name that
the bound module lacks. `make test` runs every
cocotb test declared in `dv/tests/*/test.mk` with assertions on, from a
random initial state or, for the six tests that set `START := x`, from unknown
values, together with the reference model's own tests, and closes with
`N passed, N failed`. `make test-NAME` runs one
test, and `make test-verilator-NAME` or `make test SIM=verilator` runs the
same testbench under Verilator. `make elab` elaborates each top in `ELAB_TOPS`
with chip rules and fails on any latch outside the clock gate, combinational
loop, or undriven or multiply driven net. `make coverage` runs the 55 tests
that start from a random state again under Verilator and fails below 90% of lines or branches or when a cover
point of the test plan is not hit. Tests with the same top, sources and
parameters share one Verilator model. `make formal` runs the proofs in
`formal/`, each task as a job of its own, and fails on any proof that is not
decided. `make mutants` applies each one-line fault of
`dv/mutants/mutants.tsv` to a copy of the tree and runs the one test case
named in its row; it fails if a fault survives without a written reason.

On 42e3d06, whose RTL and tests are the current ones, `bash .ci/run` on a
clean clone with an empty HOME passed (594 test cases passed and 0 failed,
coverage 99.6% of lines and 99.8% of branches with 93 of 93 cover points,
all 45 formal tasks proved, 46 of 49 mutants killed with M17 waived and M28
and M33 proved equivalent) in 30.1 minutes on all eight cores, with nothing
else running. It has not been timed on two cores since release 1.1, where
126 CPU-minutes took 64.1 minutes. CI must take under 30 minutes on eight
cores and under 90 on two, and its time varies between machines (see Known
issues).

Longer runs stay outside CI:

| Target | What it runs | Last run |
| --- | --- | --- |
| `make test-random-long SEEDS=200 [SHARDS=n] [RANDOM_STATES=1]` | 200 random programs, in up to `n` runs at once, with three-state tones, state sets and leakage in every program when `RANDOM_STATES=1` | 200 of 200 passed, every compared value equal to the model, on the release 1.0 RTL (244d6b9), in 10 minutes on three runs at once (22 CPU-minutes, 0.75 GB per run); with the flux filters of release 1.1 on up to four random channels, 200 of 200 passed on 90a8bc1, and again on d770f74, whose RTL is the final release 1.1 RTL, in 5.7 minutes on three runs at once (17 CPU-minutes, 0.80 GB per run). With `RANDOM_STATES=1`, 200 of 200 passed on 2bb6d08, whose RTL is that of 15a6bf3, every program with three-state tones, every compared value equal to the model, in 7.5 minutes on three runs at once (0.87 GB per run) |
| `make test-commit-full [SHARDS=n] [STATES=1]` | all 2,000 random commits, in pieces of 50, up to `n` at once, or with `STATES=1` the commits that switch readout tones between two and three states | 40 of 40 pieces passed on the release 1.0 RTL (244d6b9): 2,048 commit copies (868 at a shot boundary of a running program, 342 asked for again during a copy, 173 after STOP, 283 after HALT), 496 runs, 95,470 records and 286,450 pulses, every DAC word and record equal to the model, no mixed version; 79 minutes on three runs at once (216 CPU-minutes, 0.76 GB per run); with flux pulses and filter writes, 40 of 40 pieces passed on the final release 1.1 RTL (5978bc8): 2,090 commit copies (903 at a shot boundary of a running program, 319 asked for again during a copy, 188 after STOP, 281 after HALT), 1,509 versions that wrote filter registers, 807 of them asked for while a written channel was still settling, no copy taking a channel whose tail still ran, 509 runs, 98,698 records and 493,546 pulses, every DAC word and record equal to the model, no mixed version; 52.6 minutes on five runs at once (247 CPU-minutes, 0.86 GB per run). The same run now also commits to a stopped or halted block while a written channel still settles (in CI too); a part of 100 commits with it passed on the release 1.1 RTL, and the whole run has not been repeated since. With `STATES=1` only one piece of eight commits has run, on a copy holding the three-state readout just before its commit |
| `make flop-domains` | regenerates the flop table of the idle-activity tests from the RTL, with a digest of its sources that the tests check | 2.2 minutes and 2.2 GB on the final release 1.1 RTL (5978bc8); made again on the current RTL (99d0ffa), whose flop table counts 488,247 flop bits |
| `make synth` | full-size synthesis and timing of `rqc_top` | passed (the target reports, and fails only on a broken flow or a missing report) on a clean clone of 516558c, the current RTL: 4,966,659 cells, the layout estimate misses 360 MHz by 30 ps; 42.7 minutes on one thread, 17.3 GB at the peak. 4,974,653 cells on 1b87683, missed by 30 ps in 25.4 minutes and 17.6 GB. 4,971,194 cells on db51d27, missed by 33 ps in 38.1 minutes. 4,898,926 cells on a5f624b (the release 1.1 RTL with its boundary paths moved), missed by 43.0 ps in 33.5 minutes and 17.2 GB. The final release 1.1 RTL (f796089) missed by 48.5 ps in 58.6 minutes and 17.7 GB on a shared machine, and 90a8bc1 by 60 ps. Release 1.0: 3,147,830 cells, met with 7 ps to spare, 27 minutes and 10.9 GB |
| `make pnr [UNIT=name]` | synthesis, layout and equivalence of each unit | passed, every one of the eleven runs, on a clean clone of 516558c, the current RTL, right after `make synth` there: 37.0 minutes on eight cores, 12.4 GB at the peak in the tone synthesis equivalence check. On 2a33d19 the same call (36.7 minutes, 12.4 GB) failed with tone synthesis 31.5 ps short of setup at the slow corner; see `syn/README.rst` |
| `make gate-sim-reduced` | synthesizes the top reduced to one qubit and runs the reset check and the pulse test on its netlist from unknown values | both passed on the current RTL (4efd11a, 656,767 cells) in about 7 minutes, on 1195c60 (654,600 cells) in 6.7 minutes and 11.5 GB at the peak, on db51d27 (653,118 cells) in 16.5 minutes, and on the final release 1.1 RTL (d770f74, 629,017 cells), the flux pulse through every tap and section of channel 0's filter (99 flux words changed by the filter, 164 cycles compared); 12.1 minutes in all and 11.0 GB at the peak, on a shared machine. They passed on 90a8bc1 before |
| `make gate-sim-bell` | synthesizes the top reduced to qubits 0 and 1 and runs a copy of the Bell-state test that loads only the words its program reads, on its netlist from unknown values | passed on the current RTL (4efd11a, 905,147 cells) in about 9 minutes, on 8374db4 (908,092 cells) in 4.6 minutes, 15.6 GB at the peak, and on db51d27 (909,660 cells, 212 cycles of converter words compared with the model) in 9.8 minutes, 15.7 GB; on the final release 1.1 RTL (d770f74, 879,801 cells) in 13.4 minutes, 15.3 GB; release 1.0: 739,792 cells, 11.5 minutes, 12.1 GB |
| `make gate-sim` | the reset check and the Bell-state test on the `make synth` netlist | both passed on the release 1.0 netlist of 3,147,830 cells, in one simulation from unknown values (208 and about 11,800 cycles, every converter word, result and record of the Bell-state test against the model), in 7.3 minutes and 21.3 GB at the peak |
| `make mutants-prove` | proves the mutants marked equivalent with eqy | M28 and M33 proved on the release 1.0 RTL in 8 minutes, again on the frozen release 1.1 RTL (90a8bc1) in 15 minutes on a shared machine, and by the same script on 29391de, whose tone player is the current one |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Tone SFDR, single tone, 8,192-point FFT | at least 84 dBc | 120.0 dBc on a bin, 122.2 to 123.2 dBc between bins | `make test-tone_synth`, `make test-tone_synth8` |
| Error against the double-precision tone sum | at most 2 LSB | 0.60 LSB (four tones), 0.62 LSB (eight tones) | `make test-tone_synth`, `make test-tone_synth8` |
| Flux filter against a double-precision filter with the same registers | bit-exact to the model, within 2 LSB | every word bit-exact to the model over random settings up to the pole limit, random pulse streams at all four positions, steps, flat tops and back-to-back pulses; 0.60 LSB at worst from SciPy | `make test-flux_filter` |
| Flux filter settle at the pole limit (time constant 2^15 samples) | within the specification's bound of 102,220 cycles | settled 95,549 cycles after the last changed word | `make test-flux_filter` |
| Corrected step at the line's output, two modelled distortions per line (up to 5%, 20 ns to 2 us), coefficients from the model's routine | every sample within 0.1% of the step height | 0.0045% at worst (10.25% without the filter) | `make test-top_filter` |
| Assignment error, 2,000 shots of 32-cycle windows | within binomial bounds of erfc | inside the 99.9% bounds on all 16 tones | `make test-readout` |
| Three-state assignment matrix, 2,000 shots of 32-cycle windows per prepared state | every entry within binomial bounds of the bivariate normal prediction | every entry of all 16 tones' 3 x 3 matrices inside the central 99.99% binomial interval of the prediction for the registered lines and the noise (8,445 of 96,000 windows misassigned), every window's state, I and Q bit-exact to the model, on 15a6bf3 | `make test-readout_assignment` |
| Idle activity, 20 us with empty queues after a program, every flux filter disabled | at most 3% of datapath flops clocked per cycle | 0.50% of 221,527 datapath flop bits (release 1.0: 0.61% of 176,999); 0.85% of all 478,887 flop bits, every other bit behind a closed gate, on the final release 1.1 RTL with the flop table made from it. On the current RTL with three-state discrimination (15a6bf3): 0.49% of 226,285 datapath flop bits, 0.85% of all 488,193, and 0.49% with every readout tone in three-state mode | `make test-top_power` (`idle_activity`), `make test-top_power_states`, `make flop-domains` |
| Idle activity, 20 us from the cycle the queues are empty, right after a flux step on every channel with every filter enabled (two distortions per line, up to 5% and 2 us) | at most 3% of datapath flops clocked per cycle | 1.86% of 221,527 datapath flop bits, reported but not asserted, because how long the tails keep their lanes running depends on the lines; 1.59% of all 478,887 flop bits; 8.44 flux lanes clocked per cycle while their filters settle, 365 datapath bits per settling lane cycle, each lane gated one cycle after its filter settles, on the final release 1.1 RTL; 1.82% of 226,285 and 1.57% of 488,193 on 15a6bf3 | `make test-top_power` (`idle_activity_filters_settling`) |
| Lane cycles per pulse beyond the pulse, random single-qubit layers on all 16 qubits | at most 8 | 7.80 at worst, counted per cycle that starts pulses, on the release 1.1 RTL and again on 15a6bf3 | `make test-top_power` |
| Phase after wake, gated against GATE_FORCE | bit-identical | 11,379 cycles of DAC words identical, both equal to the model | `make test-top_power` |
| Conditional pulse, last window sample to first DAC sample | 20 cycles | 20 cycles, both outcomes, both feedlines (19 is unresolved); the same on eight filtered flux channels | `make test-top_latency` |
| Branch feedback, same measure | at most 48 cycles | on time at 48 for both outcomes; smallest lead on time 35 cycles (branch not taken), 37 (taken); on time at 48 for both outcomes to a flux pulse on a filtered channel | `make test-top_latency` |
| Conditional pulse on a three-state tone, last window sample to first DAC sample | 20 cycles | 20 cycles for every state set (COND_SET 0 to 3), both polarities and states 0, 1 and 2 on both feedlines (19 is unresolved), on 7a5ed8d | `make test-top_latency_states` |
| Branch feedback on the leaked bit | at most 48 cycles | on time at 48 for all three states; smallest lead on time 35 cycles (branch not taken), 37 (taken), as in release 1.1, on 7a5ed8d | `make test-top_latency_states` |
| Leakage-aware active reset, all 16 qubits in random states 0, 1 and 2 | every qubit in state 0 after the reset | every qubit reads state 0, with a conditional pi pulse on state 1 and a pair on state 2 at W + 20, by named and by own-qubit conditions, every DAC word, record and count equal to the model, on 7a5ed8d | `make test-top_states` |
| Layer rate, fetch to queue write | one layer per 6 cycles | 6.00 cycles | `make test-cp_issue` |
| Random programs against the model | every compared value equal | 20 programs in CI, with ERR_INFO, LATE_INFO, the lane counts and the activity start counts compared and the mask registers carried from program to program, and flux filters with random settings on up to four channels; 200 of 200 in the long run, on the release 1.0 RTL, and with filters on 90a8bc1 and on the final RTL (d770f74); 8 more programs in CI with three-state tones, every state set and leakage (`make test-top_random_states`) | `make test-top_random`, `make test-top_random_states`, `make test-random-long SEEDS=200` |
| Random commits with no mixed version | none mixed | 8 commits in CI, and all 2,000 in the long run on the release 1.0 RTL and again with flux pulses and filter writes on the final release 1.1 RTL, every DAC word and record compared bit-exact with the model, commits after STOP and HALT included; since release 1.1 with flux pulses and filter writes, and copies that wait for settling channels; in CI also commits to a stopped or halted block while a written channel settles, and commits that switch readout tones between two and three states and move the second line, mid-window and at shot boundaries, every record checked against its version (`make test-top_commit_states`) | `make test-top_commit`, `make test-top_commit_states`, `make test-commit-full` |
| Line and branch coverage, and the test plan's cover points | 90%, every cover point | 99.6% of lines (550 of 552), 99.8% of branches (1,677 of 1,681) and 93 of 93 cover points, the three-state points and the forget and pull points among them, with all 56 runs merged, in a CI run on 42e3d06. Release 1.1: 99.6% of lines, 99.7% of branches, 76 of 76 cover points; release 1.0: 100.0%, 99.4%, 68 of 68 | `make coverage` |
| Queue order and no loss, gating safety of every clock gate, commit atomicity | proved | all 45 proof and cover tasks of `formal/` proved in a CI run on 42e3d06, the queue rule with the timebase wrap reachable and with the last released time forgotten, every clock gate among them, the new gates of the tone lines' frequency copy, the readout, results and calibration bank included, and the three-state classifier's decision; release 1.1: all 40 | `make formal` |
| Mutants killed | all, at most two waived | 46 of 49 rows killed in a CI run on 42e3d06, each on the one test case its row names, which passes unmutated; the eight rows drawn over the lines changed since release 1.1 (M47 to M54) all killed, and M18 left the table when the state sets rewrote its line; M17 waived with its reason, M28 and M33 proved equivalent by the script of `make mutants-prove` on 29391de, whose tone player is the current one | `make mutants`, `make mutants-prove` |
| Full-size synthesis at 360 MHz, estimate of the layout | no negative slack | missed by 30 ps on 516558c, the current RTL, 4,966,659 cells (42.7 minutes, 17.3 GB, one thread); by 30 ps on 1b87683 and 33 ps on db51d27; missed by 43.0 ps on a5f624b, the release 1.1 RTL with the boundary paths moved; the final release 1.1 RTL missed by 48.5 ps and, before that, by 60 ps; met with 7 ps to spare on release 1.0 (see Known issues) | `make synth` |
| Unit layouts at both corners | every net routed, no DRC violation, no negative slack, proved equal | all eleven runs pass on 516558c, the current RTL, in one `make pnr`: every net routed, no router DRC violation, worst setup slack 103.0 ps (tone synthesis at the slow corner), worst hold slack 10.8 ps (tone synthesis at the fast corner), each routed netlist proved equal (readout, tone synthesis and flux without the glitch rule, see Known issues); figures per unit in `syn/README.rst` (release 1.1: all eleven passed) | `make pnr` |
| A top-level test on a synthesized netlist | one test passes | on the current RTL (4efd11a), on 1195c60 and 8374db4, on db51d27 and on the final release 1.1 RTL, the reset check and a pulse test (one XY pulse, one flux pulse through every tap and section of its filter, one readout window with its record) pass on the one-qubit netlist (656,767 cells now, 629,017 at release 1.1), from unknown values and against the model; the Bell-state test passes on the netlist of the top reduced to qubits 0 and 1 (905,147 now and 879,801 at release 1.1); on the release 1.0 RTL it also passed, with the reset check, on the full-size netlist | `make gate-sim-reduced`, `make gate-sim-bell`, `make gate-sim` |

## Known issues

Each line is a limit, a missed target or a run not completed, with its
reason.

- The time of CI is not settled, and the last run missed the 30 minutes
  allowed on eight cores by 3 seconds. On 42e3d06 it took 30.1 minutes, on
  be060e8 37.5 minutes, and 38.1 on 878b65b just before, each on a fresh
  machine with nothing else running. On be060e8, 30 seconds went to the
  tools and packages, and the
  run that landed the tree before it took 15.2 minutes with four fewer test
  cases. Earlier trees took 15.4, 32.9 and 34.5 minutes. Where the
  difference comes from was not found, and the time has not been measured
  per test or on two cores.
- The reference model does not follow a RUN held behind old entries: it
  starts every run on a drained block. The pulled start of a held RUN is
  checked only by the issue bench, from the specification's rule, and by
  the bound issue checker. The model also decides a cursor pull in the
  earliest cycle in which issue can take the entry, which differs from the
  block only if bits 47:32 of the timebase step in between; no test does
  that.
- The top-level bench maps bench cycles to times from the last SYNC alone,
  its device bridges keep the SYNC time they were built with, and a few of
  its helpers compare CURSOR_START and record times as plain numbers. A
  test that checked a run after a later SYNC, kept a device bridge across a
  second SYNC, or ran near the top of the 48-bit range through those
  helpers would fail falsely or check less. No test does so now. The tests
  with several SYNCs check each run before the next SYNC, and the wrap tests
  count from the last SYNC.
- The long-idle tests cannot run for hours, so they move the timebase by
  writing its register, in steps of at most 2^46 samples with a few cycles
  after each, and the timebase checks are told of each step. A fault that
  only shows while the timebase passes through every value is not looked
  for.
- The gate-level runs check function only: the cell models run without
  their timing checks, and the reduced netlists of `make gate-sim-reduced`
  and `make gate-sim-bell` leave out most tones, 15 flux channels and 28
  entries of every queue. The full-size netlist runs only the reset check
  and the Bell-state test (`make gate-sim`).
- `make gate-sim` has not been run on the release 1.1 RTL. The full-size
  netlist has grown from 3.1 to 4.9 million cells, its simulation held
  21.3 GB at release 1.0, and the reduced Bell-state netlist alone now
  holds 15.7 GB, so we do not expect it to fit on a 24 GB machine, and
  it was not tried. The reduced runs
  (`make gate-sim-reduced`, `make gate-sim-bell`) pass on the current RTL.
- The full-size synthesis misses 360 MHz in the synthesis tool's estimate
  of the layout (`make synth`). The release 1.1 RTL missed by 60 ps and then
  48.5 ps, the RTL with its boundary paths moved (a5f624b) by 43.0 ps, the
  RTL of db51d27 by 33 ps, the RTL of 1b87683 by 30 ps, and the current RTL
  (516558c) misses by 30 ps (4,966,659 cells). The timeline's own path into
  the window delay and the paths moved after the a5f624b run no longer fail, and the forget and the
  cursor pull add no failing path. Nearly every failing path runs from a
  register to a unit output that the receiver uses in the same cycle,
  because the estimate leaves such an output about 110 to 130 ps of the
  period: the timeline's `late_info` (-30.2 ps), results' register read
  data (-28.2 ps) and result registers (-21.5 ps), the tone lines' CUT flags
  (-20.1 ps), the calibration bank's and the power manager's read data
  (-14.2 and -3.0 ps), the host port's register bus address, data and
  request (-9.5 to -2.0 ps), issue's `cursor_start` (-5.1 ps), `rst_n` into
  the core reset (-2.1 ps), the host port's `gate_force` (-1.3 ps), the
  classical pipeline's `halt_pc` (-0.7 ps) and the top's `test_mode`
  register (-0.8 ps). Two are inside units whose RTL did not change since
  the db51d27 run, which did not show them: the calibration bank's
  coefficient derivation (-8.7 ps) and a readout kernel sum (-0.1 ps),
  which need their logic split or better placed. A third appeared with the
  new head of the tone player: inside tone synthesis, a player's
  `scaled_valid` register into the mixer's partial sum (-4.4 ps), in the
  mixer, whose RTL did not change. Each path between units
  needs its value a cycle earlier at the source or a register at the
  receiver that keeps the specified cycle, and the
  result registers feed the 20-cycle conditional figure. That was not
  done. The full design is not laid out. The units are laid out alone
  against port budgets, the largest at reduced size, so paths between units
  are timed by the estimate alone.
- The routed netlists of readout, tone synthesis and flux are proved equal
  to their RTL with the equivalence check's rule on clock and reset glitches
  off, because each has lane clock ports beside `clk` and the check takes
  several clocks only with that rule off. So a glitch on the clock gate that
  each drives from `clk` (in readout, the gate of the active frequency copy),
  on its enable or on the reset in front of it is not looked for. A check of
  the readout layout with its lane clock tied to `clk` and the rule on did
  not finish in 46 minutes, and a structural check of the path from `clk` to
  those registers was not written.
- The unit layouts balance the clock tree to the clock gates' pins, which
  puts every register of a unit a few hundred picoseconds behind its ports,
  and hold repair then pads the paths from the ports (about 17,400 buffers in
  the reduced results layout, 15,900 in tone synthesis and 5,300 in the host
  port, on 516558c). In the chip such a path starts at a neighbour's
  register on a tree of similar latency, so these counts overstate the buffers a full layout
  would need. Their power has not been estimated.
- The model captures LATE_INFO in the order in which it finds late events,
  a held window in the cycle it leaves the arm stage, where the block takes
  the first event to reach ERR (a release in the next cycle, a held window
  in the third). The two orders differ only when a held window and an event
  released late on another lane reach ERR within two cycles of each other,
  and no test has them meet.
- Programming rules that the specification states, with the outcome left
  undefined or the event dropped where they are broken:
  - pulses on one tone that start in consecutive cycles: the second is
    dropped and reported as CUT, because a tone reads two envelope words a
    cycle, which covers back-to-back pulses of eight samples or more but not
    two starts in a row;
  - flux pulses less than four cycles apart on one channel: dropped the same
    way, because a flux channel reads one envelope word a cycle;
  - an event due in the two cycles after a cycle whose events fill all eight
    arm slots of its line is late, because a group frees its slots only for
    releases from the next cycle on; events must be three cycles (12
    samples) after a full group;
  - a window must report after the marker two shots before its own has
    passed, because a window carries its shot as a parity of one bit;
  - at most four muted windows of one tone may wait to report, because each
    tone has four muted slots;
  - after a RUN, the new program waits behind what issue still holds of the
    previous one, a boundary held for record credits included, so its events
    can go late if the credits return late. The host must wait for DRAINED
    before RUN.
- Records of a shot that a core reset drops and that had already reached
  the record FIFO stay there, because the FIFO belongs to the host and keeps
  its contents through a core reset. Their shot index is at least the
  SHOT_COUNT read after the reset, so the host can discard them, as the
  specification says.
- STOP with issue waiting on a full queue is checked against bounds on how
  many bundles play, because the specification leaves the exact boundary to
  pipeline timing.
- Two top-level tests of writes that meet an event (`stop_meets_halt`,
  `record_read_meets_arrival`) take their reference cycle from an internal
  signal, because the specification gives no cycle at the pins for the
  commit of a halting instruction or for a record's arrival in the FIFO.
- The gate-level Bell-state copy compares the scratchpad's words 0 and 1
  only, because the rest are never written and stay unknown at gate level.
  Synthesis of a reduced top turns registers that no tone drives into
  constants (13,654 bits at the Bell-state size), so such a netlist is more
  known after reset than the RTL.
- The gate-level runs hold `test_mode` low. The pin is driven high only in
  the RTL test `make test-top_test_mode`.
- The flux filter's section state is sized to the specification's bound
  of 2^32 units for every supported pole and input, so it needs no
  saturation. No test can therefore drive a saturated state. The bound
  checker in every test sees only the 33-bit state register, which can hold
  one value outside the bound, so a state that wrapped would be caught by
  the comparison with the model rather than by the checker. The output clamp and its SAT bit are tested.
- The top-level tests compare the flux SAT bits from the registers only.
  The unit tests compare SAT in every cycle, core resets and the cycles
  after a load included.
- The calibration bank is 204,991 cells in the full-size synthesis (about
  26,000 in release 1.0), of which 169,353 are the filter registers with
  the derived coefficients of all 16 channels in both copies and the shared
  derivation (`make synth-module MODULE=rqc_calib_filter
  MODULE_LIST=rtl/rqc_calib_bank.f`). We keep the derived coefficients in
  both copies, because that lets a commit copy every filter in the one cycle
  in which the other registers are copied, where deriving the active set
  again would hold each commit for the multiplier's 11 cycles per changed
  section. The copies sit behind clock gates, so they add no idle switching.
  Their area and leakage have not been weighed beyond that.
- The flux benches never let a pulse's cut cross a reset: the last event
  comes at least 32 cycles before each reset in `resets_in_mid_tail` and
  `host_access_and_resets`. No top-level test makes an envelope access while
  a filter settles (the flux unit test does, at its ports).
- The gate proofs of the flux filter run at reduced size. Every task takes
  one filter with one section, one-bit taps and three-bit coefficients, and
  the FIR part of the input gate and the output gate run at two taps,
  because at eight taps (six for the FIR part) their induction did not
  finish in several minutes. The bank's filter register gates are proved on
  two channels. The concurrent twins of every filter gate run at full size
  in the unit and top-level tests.
- A flux channel may read one envelope word that it does not use when a new
  pulse cuts the playing one, because the read for the cut pulse's next
  cycle is issued before the cut is known. The word is discarded and the
  flux output does not change, so it costs only the power of one read. Removing it would need the pulse
  a cycle earlier from the timeline.
- The flop table of the idle-activity tests carries a digest of every
  source file it was made from, so any change to those files, a comment
  included, fails the idle cases until `make flop-domains` is run again. A
  mutant row named against an idle case would therefore be killed by the
  digest rather than by its fault; no row names one.
- Three-state discrimination, what its tests leave open:
  - The release 1.1 top-level benches compare RESULT masked to the bit,
    flags and sequence number, so in two-state runs a stray leaked bit
    would show only in the records they compare. The three-state top-level
    tests compare the whole word.
  - The discriminator proof covers the decision from `E1` and `E2` only.
    A proof through the multipliers did not decide within ten minutes, so
    the line values rest on the comparison with the model.
  - The calibration bank has no core reset input, so that DISC_MODE and
    DISC2 keep their values through a core reset is tested at the top only
    (`make test-top_reset_states`).
  - The random three-state programs decide about 80 conditions against
    state 2 over eight programs in CI.
  - The long commit run can draw three-state commits (`make
    test-commit-full STATES=1`), but only one piece of eight such commits
    has run, not the 2,000. The 200 three-state random programs of `make
    test-random-long RANDOM_STATES=1` passed.
  - The reduced pulse test of `make gate-sim-reduced` and the Bell-state
    test of `make gate-sim-bell` have no three-state window, so the
    gate-level runs check the three-state netlist only with tones in
    two-state mode.
- The three-state top-level benches each carry their own helpers for the
  three-level device on the pins and for loading DISC_MODE and DISC2
  (`dv/tests/top_states`, `dv/tests/top_stats/three_state_top.py` and
  `dv/tests/top_reset/test_top_reset_states.py`), and the shared top-level
  bridge and host helpers still know only two states. They have not been
  merged.
- A snapshot read while the program runs can starve record pops. The
  results and histogram windows return one beat every four cycles, so a
  4 KiB snapshot read holds the read channel for about 2,000 cycles, and a
  write to the results window (TAKE) waits while reads hold the register
  bus, with no bound in the specification. The statistics tests with
  leakage pause their record pops during a TAKE and read in 64-byte pieces
  to keep credits free.
