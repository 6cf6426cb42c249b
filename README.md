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
  to 4,096 samples and rotate-and-threshold discrimination.
- Result registers, a shot-record FIFO with timestamps and calibration
  versions, credits that keep records from being lost and a count of the
  records dropped without one.
- Shot accumulation: per-qubit excited counts, a 1,024-bin histogram over up
  to ten chosen qubits and per-tone IQ sums, read as snapshots that cover
  whole shots while the program runs.
- Calibration bank with shadow and active copies and a versioned commit at
  drained shot boundaries.
- Clock gating through one clock-gate wrapper: every lane, woken ahead of its
  next event, and the queue storage, arm slots and counters of the timeline.
  Activity counters per lane.
- Size parameters on every unit, so that layout can run each one whole at a
  reduced size.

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

    make lint test elab coverage formal mutants

which is what CI runs (`.ci/run`). `make lint` runs Verilator `-Wall` and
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
point of the test plan is not hit. `make formal` runs the proofs in `formal/`
and fails on any proof that is not decided. `make mutants` applies each
one-line fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs the
test named in its row; it fails if a fault survives without a written reason.

Longer runs stay outside CI:

| Target | What it runs | Last run |
| --- | --- | --- |
| `make test-random-long SEEDS=200` | 200 random programs | 43 minutes on one core |
| `make test-commit-full` | all 2,000 random commits | not run; 200 commits took 35 minutes |
| `make flop-domains` | regenerates the flop table of the idle-activity test from the RTL | 2 minutes |
| `make synth` | full-size synthesis and timing of `rqc_top` | see Measured results |
| `make pnr [UNIT=name]` | synthesis, layout and equivalence of each unit | see `syn/README.rst` |
| `make gate-sim` | the top-level Bell-state and reset tests on the `make synth` netlist | see Known issues |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Tone SFDR, single tone, 8,192-point FFT | at least 84 dBc | 120.0 dBc on a bin, 122.2 to 123.2 dBc between bins | `make test-tone_synth`, `make test-tone_synth8` |
| Error against the double-precision tone sum | at most 2 LSB | 0.60 LSB (four tones), 0.62 LSB (eight tones) | `make test-tone_synth`, `make test-tone_synth8` |
| Assignment error, 2,000 shots of 32-cycle windows | within binomial bounds of erfc | inside the 99.9% bounds on all 16 tones | `make test-readout` |
| Idle activity, 20 us with empty queues after a program | at most 3% of datapath flops clocked per cycle | 0.73% of 167,507 datapath flop bits; 12.4% of all 344,308 flop bits, the rest of them behind closed gates | `make test-top_power` |
| Lane cycles per pulse beyond the pulse, random single-qubit layers on all 16 qubits | at most 8 | 7.80 at worst, counted per cycle that starts pulses | `make test-top_power` |
| Phase after wake, gated against GATE_FORCE | bit-identical | 11,379 cycles of DAC words identical, both equal to the model | `make test-top_power` |
| Conditional pulse, last window sample to first DAC sample | 20 cycles | 20 cycles, both outcomes, both feedlines (19 is unresolved) | `make test-top_latency` |
| Branch feedback, same measure | at most 48 cycles | on time at 48 for both outcomes; smallest lead on time 35 cycles (branch not taken), 37 (taken) | `make test-top_latency` |
| Layer rate, fetch to queue write | one layer per 6 cycles | 6.00 cycles | `make test-cp_issue` |
| Random programs against the model | every compared value equal | 20 programs in CI; 197 of 200 in a long run on the RTL before this release's last merges, the other three differing only in a late window's record time, which the model has since taken from the specification (not rerun) | `make test-top_random`, `make test-random-long SEEDS=200` |
| Random commits with no mixed version | none mixed | 8 commits in CI; 202 copies, 7,757 records and 18,880 pulses in a 200-commit run on the RTL before this release's last merges; the 2,000-commit run has not been made | `make test-top_commit`, `make test-commit-full` |
| Line and branch coverage, and the test plan's cover points | 90%, every cover point | 100.0% of lines (423 of 423), 99.9% of branches (1,348 of 1,350); 66 of 68 cover points in the last full run, the other two hit since their binding was fixed (see the test plan) | `make coverage` |
| Queue order and no loss, gating safety of the lane and timeline gates, commit atomicity | proved | every proof and cover of `formal/` passed in the last CI run | `make formal` |
| Mutants killed | all, at most two waived | 29 of 31 rows killed (30 distinct faults, one row repeats another), one waived with its reason, and one marked equivalent, proved by `make mutants-prove` before tone synthesis was restructured and not proved again since | `make mutants` |
| Full-size synthesis at 360 MHz, estimate of the layout | no negative slack | misses by 13 ps (see Known issues) | `make synth` |
| Unit layouts at both corners | every net routed, no DRC violation, no negative slack, proved equal | all ten units routed with positive setup and hold slack and no DRC violation; nine proved equal, tone synthesis without a verdict | `make pnr` |

## Known issues

Each line is a limit, a missed target or a feature not built yet, with its
reason.

- The full-size synthesis misses the clock by 13 ps in the synthesis tool's
  estimate of the layout, on a path inside the readout from a tone's sample
  token to its kernel-sum register (`rqc_acq_sample.v`). This is the best of
  three full-size runs (158 ps and 51 ps before, on the tone phase sum, which
  is now fixed in the RTL). With ideal clocks and wires by fan-out, tone
  synthesis (-361 to -267 ps), the classical pipeline (-361 ps), readout
  (-283 ps) and quantum issue (-20 ps) miss at full size; the per-unit figures
  are in `syn/README.rst`. Every unit layout meets the clock at both corners.
- The routed tone-synthesis netlist has no equivalence verdict: its check
  was stopped after 2,539 s of its 3,600 s budget, and a second run needs
  about 16 GB, which the full-size runs left no room for.
- `make gate-sim` has not completed on the full netlist. In its second run
  (after `make synth`), started from unknown values, the reset check passed:
  every AXI handshake was low in reset and every control output and DAC word
  was known after it. The Bell-state test that follows had not finished after
  25 minutes with the simulator holding 19.7 GB, and was stopped. The first
  run had been stopped after 15 minutes. `rqc_top` has no size parameters, so
  no reduced netlist can stand in.
- A window queued after a shot marker on its acquisition queue is counted in
  the marker's closing shot, in the record and in the statistics alike, when
  it reports before the marker passes or in the same cycle. That happens when
  a longer window queued before the marker is still running, or when the
  window is presented in the same cycle as the marker (a measurement at the
  marker's own time). Reports carry no shot, and the lane inputs do not say
  which window of a cycle came after the marker.
- A late window starts when it reaches the lane, so its gap rule counts from
  its real end: the next window of its tone may be gap-muted although it is on
  time for its own queued time, and if the late window started more than that
  window's length plus 16 samples late, its result reports after the next
  one's, so sequence numbers and records leave window order.
- An event due in the two cycles after a cycle whose events fill all eight arm
  slots of its line is late. The specification states this as a programming
  rule (Timeline); the arm stage is not larger.
- REBASE counts a shot boundary that issue leaves after a new RUN took effect
  but that belongs to the previous program (a boundary held for record
  credits across HALT and RUN).
- After a core reset that drops a shot only one feedline had closed, a
  snapshot of the drained block still counts that shot's windows on the
  leading feedline in the IQ sums.
- Tone synthesis has no assertion that its envelope banks are selected only
  for reads in use and host writes (flux and readout have theirs, and all
  three check their idle multiplier operands). A first attempt, a bank
  selected only while a pulse plays or starts, fired in the tone-synthesis
  test; whether those reads are wasted or the property too narrow has not
  been worked out.
- Pulses on one tone that start in consecutive cycles, and flux pulses less
  than four cycles apart, are dropped and reported as CUT. Two envelope banks
  give two words a cycle, which covers back-to-back pulses of eight samples or
  more; the rule is in the specification under Tone synthesis and Flux.
- The commit test matches each pulse to a calibration version by amplitude
  profile, length and frequency rather than bit-exact phase, because the
  model cannot place commits made in the middle of a run. The full 2,000
  commits have not been run (200 have).
- The random programs compare neither ERR_INFO nor the activity counters,
  and the model starts every program with cleared mask registers, so tests
  that run a second program give the model its mask writes.
- STOP with issue waiting on a full queue is checked against bounds on how
  many bundles play, because the specification leaves the exact boundary to
  pipeline timing. An error event in the same cycle as the write that clears
  its bit is not tested at the top level.
- CI took 43 minutes on a shared eight-core machine, over its aim of half an
  hour. It has not been timed on two cores, where it will take longer.
