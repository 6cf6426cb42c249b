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
  32 events, arm stages that decide conditions at a fixed deadline, and a late
  rule that mutes rather than delays.
- Tone synthesis with never-stopping 32-bit phase accumulators, exact
  virtual-Z updates, two-bank envelope playback with flat tops, and one
  rounding after the tone sum.
- Sixteen flux channels with scale, offset and hold.
- Readout of two feedlines of eight tones with weighted kernels, windows of 32
  to 4,096 samples and rotate-and-threshold discrimination. A late window
  never runs late: it reports muted, in window order, with its queued time.
- Result registers, a shot-record FIFO with timestamps and calibration
  versions, credits that keep records from being lost and a count of the
  records dropped without one. Every window counts in the shot that line
  order gives it, carried with the window as a shot parity.
- Shot accumulation: per-qubit excited counts, a 1,024-bin histogram over up
  to ten chosen qubits and per-tone IQ sums, read as snapshots that cover
  whole shots while the program runs.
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
cocotb test declared in `dv/tests/*/test.mk` from a random initial state with
assertions on, and closes with `N passed, N failed`. `make test-NAME` runs one
test, and `make test-verilator-NAME` or `make test SIM=verilator` runs the
same testbench under Verilator. `make elab` elaborates each top in `ELAB_TOPS`
with chip rules and fails on any latch outside the clock gate, combinational
loop, or undriven or multiply driven net. `make coverage` runs every test
again under Verilator and fails below 90% of lines or branches or when a cover
point of the test plan is not hit. Tests with the same top, sources and
parameters share one Verilator model. `make formal` runs the proofs in
`formal/`, each task as a job of its own, and fails on any proof that is not
decided. `make mutants` applies each one-line fault of
`dv/mutants/mutants.tsv` to a copy of the tree and runs the one test case
named in its row; it fails if a fault survives without a written reason.

Longer runs stay outside CI:

| Target | What it runs | Last run |
| --- | --- | --- |
| `make test-random-long SEEDS=200 [SHARDS=n]` | 200 random programs, in up to `n` runs at once | 199 of 200 passed in 9 minutes on three runs at once, on the RTL before the last two clock gates; seed 189 differed only in ERR_INFO, on two unresolved events of one lane and cycle, which the specification has since ordered (not rerun) |
| `make test-commit-full [SHARDS=n]` | all 2,000 random commits, in pieces of 50, up to `n` at once | not completed: stopped after 18 of 40 pieces (900 commits, 42,662 records and 128,018 pulses, all passed, no mixed version) in 34 minutes on four runs at once, on the RTL before the last two clock gates |
| `make flop-domains` | regenerates the flop table of the idle-activity test from the RTL | 2 minutes |
| `make synth` | full-size synthesis and timing of `rqc_top` | see Known issues |
| `make pnr [UNIT=name]` | synthesis, layout and equivalence of each unit | see `syn/README.rst` |
| `make gate-sim-reduced` | synthesizes the reduced top and runs the reset check and the pulse test on its netlist from unknown values | both passed, 8 minutes, 8.1 GB, on the RTL before the results, issue stage and flux gates |
| `make gate-sim` | the reset check and the Bell-state test on the `make synth` netlist | see Known issues |
| `make mutants-prove` | proves the mutants marked equivalent with eqy | M28 proved in 7 minutes |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Tone SFDR, single tone, 8,192-point FFT | at least 84 dBc | 120.0 dBc on a bin, 122.2 to 123.2 dBc between bins | `make test-tone_synth`, `make test-tone_synth8` |
| Error against the double-precision tone sum | at most 2 LSB | 0.60 LSB (four tones), 0.62 LSB (eight tones) | `make test-tone_synth`, `make test-tone_synth8` |
| Assignment error, 2,000 shots of 32-cycle windows | within binomial bounds of erfc | inside the 99.9% bounds on all 16 tones | `make test-readout` |
| Idle activity, 20 us with empty queues after a program | at most 3% of datapath flops clocked per cycle | 0.62% of 174,999 datapath flop bits; 1.10% of all 360,668 flop bits (12.4% before the unit gates of this release), every other bit behind a closed gate | `make test-top_power`, `make flop-domains` |
| Lane cycles per pulse beyond the pulse, random single-qubit layers on all 16 qubits | at most 8 | 7.80 at worst, counted per cycle that starts pulses | `make test-top_power` |
| Phase after wake, gated against GATE_FORCE | bit-identical | 11,379 cycles of DAC words identical, both equal to the model | `make test-top_power` |
| Conditional pulse, last window sample to first DAC sample | 20 cycles | 20 cycles, both outcomes, both feedlines (19 is unresolved) | `make test-top_latency` |
| Branch feedback, same measure | at most 48 cycles | on time at 48 for both outcomes; smallest lead on time 35 cycles (branch not taken), 37 (taken) | `make test-top_latency` |
| Layer rate, fetch to queue write | one layer per 6 cycles | 6.00 cycles | `make test-cp_issue` |
| Random programs against the model | every compared value equal | 20 programs in CI, with ERR_INFO, LATE_INFO, the lane counts and the activity start counts compared and the mask registers carried from program to program; 199 of 200 in the long run (see Building and testing) | `make test-top_random`, `make test-random-long SEEDS=200` |
| Random commits with no mixed version | none mixed | 8 commits in CI, every DAC word and record compared bit-exact with the model; 900 of 2,000 in a long run that was stopped, all passed | `make test-top_commit`, `make test-commit-full` |
| Line and branch coverage, and the test plan's cover points | 90%, every cover point | 100.0% of lines (463 of 463), 99.2% of branches (1,411 of 1,422), 68 of 68 cover points | `make coverage` |
| Queue order and no loss, gating safety of every clock gate, commit atomicity | proved | all 30 proof and cover tasks of `formal/` passed, every clock gate among them | `make formal` |
| Mutants killed | all, at most two waived | 28 of 31 rows killed, each on the one test case its row names; M17 waived with its reason, M28 and M33 proved equivalent by `make mutants-prove` | `make mutants`, `make mutants-prove` |
| Full-size synthesis at 360 MHz, estimate of the layout | no negative slack | misses by 7 ps on the timeline's window arrival delay, on the RTL before the last two gates (see Known issues) | `make synth` |
| Unit layouts at both corners | every net routed, no DRC violation, no negative slack, proved equal | on this release's RTL: power manager, classical pipeline, quantum issue and calibration bank pass; the host port and results fail hold (-214 and -97 ps); the other units were laid out on the previous release's RTL only (see Known issues). One event queue at its full depth of 32: routed, 917 / 1,161 ps setup and 54 / 35 ps hold slack, proved equal | `make pnr`, `make pnr UNIT=rqc_event_queue` |
| A top-level test on a synthesized netlist | one test passes | the reset check and a pulse test (one XY pulse, one flux pulse, one readout window with its record, against the model) pass on the reduced top's netlist of 486,725 cells from unknown values | `make gate-sim-reduced` |

## Known issues

Each line is a limit, a missed target or a feature not built yet, with its
reason.

- The full-size synthesis (`make synth`, 47 minutes and 11.4 GB on one
  thread) misses 360 MHz by 7 ps in the synthesis tool's estimate of the
  layout, on a path inside the timeline from an acquisition lane's decided
  entry class to the window's arrival delay (`rqc_window_merge.v`), which
  the late-window change of this release added. The previous release's
  worst path, the readout's kernel sum, is fixed. The run was made before
  the issue stage and flux read word gates went in, and it has not been
  repeated. With ideal clocks and wires by fan-out the timeline, tone
  synthesis, the classical pipeline, readout and flux miss at full size; the
  figures per unit are in `syn/README.rst`.
- The host port's and the results' layouts on this release's RTL fail hold
  at both corners (worst -214 ps and -97 ps at the slow corner,
  `make pnr UNIT=rqc_host_port`, `make pnr UNIT=rqc_results`), from input
  ports into registers behind the new clock gates, whose clock branches are
  later than the ports' 56 ps minimum input delay allows for. Their setup
  slack, routing and equivalence pass. The power manager, classical
  pipeline, quantum issue and calibration bank were laid out on this
  release's RTL and pass. Readout, tone synthesis, flux and the timeline
  were not laid out again, so their new gates, and `late_clear`, now a path
  from the host's write into the timeline, are timed only by the synthesis
  estimate and the port budgets.
- The routed tone-synthesis netlist has no equivalence verdict: its check was
  stopped after 2,539 s of its 3,600 s budget in the previous release, and a
  run needs about 16 GB, which this machine could not give it next to the
  other runs.
- `make gate-sim` has not completed on the full netlist: the reset check
  passed on it in the previous release, and the Bell-state test had not
  finished after 25 minutes at 19.7 GB. The reduced top passes the reset
  check and the pulse test (`make gate-sim-reduced`), but it has one XY and
  one readout tone, so the Bell-state test has not run on any netlist.
- A core reset takes only the last shot a feedline closed back out of the
  IQ sums. When one feedline had closed two or more shots that the other had
  not (a window longer than a shot on the lagging feedline), the windows of
  the earlier dropped shots stay in the IQ sums and count in the next
  snapshot. Records of a dropped shot that had already reached the record
  FIFO stay there, with a shot index of at least SHOT_COUNT. The
  specification states both.
- A window on several tones whose muted tone waits behind its own previous
  window reports that tone later than the others, and its record, built when
  the first tone reports, lacks the later tone's bit and flags. It happens
  only to a window that is gap-muted or late (ERR.WINDOW_GAP or ERR.LATE is
  set).
- Programming rules that the specification states, with the outcome left
  undefined where they are broken: a window must report after the marker two
  shots before its own has passed (the shot parity is one bit); at most four
  muted windows of one tone may wait to report; an event due in the two
  cycles after a cycle whose events fill all eight arm slots of its line is
  late; pulses on one tone that start in consecutive cycles, and flux pulses
  less than four cycles apart, are dropped and reported as CUT.
- After a RUN, the new program waits behind what issue still holds of the
  previous one, a boundary held for record credits included, so its events
  can go late if the credits return late. The specification tells the host
  to wait for DRAINED before RUN.
- In the commit test, a commit made after STOP or HALT keeps the tone
  frequencies, because the specification does not give the cycle in which
  such a commit's registers take effect. Commits at shot boundaries change
  them and are compared bit-exact.
- STOP with issue waiting on a full queue is checked against bounds on how
  many bundles play, because the specification leaves the exact boundary to
  pipeline timing. An error event in the same cycle as the clearing write is
  tested at the top for ERR.LATE with LATE_INFO and for a refused SYNC, but
  not for SAT or ERR_INFO.
- The bound checker of issue's clock gates runs in the top-level tests
  only. In the issue unit bench its edge check fires at the start of every
  test case, which looks like that bench's way of restarting the clock and
  reset rather than a fault, but it has not been run down.
- The tone player sometimes reads the same envelope word in two cycles in a
  row. Both reads are used, so the bank-select assertion holds, but one is
  redundant.
- On a heavily loaded machine the commit cover proof can reach its
  ten-minute limit, because the proof tool's limit is wall time.
- The final `bash .ci/run` took 16 minutes and 93 CPU-minutes on the
  eight-core machine with other work still running. A run pinned to two
  cores was measured on an earlier tree of this release (34 minutes, 65
  CPU-minutes) but not on the final one, which has more tests; from its CPU
  time it should take about 50 minutes there.
