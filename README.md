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
  splitting and record credits.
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
  versions, and credits that keep records from being lost.
- Calibration bank with shadow and active copies and a versioned commit at
  drained shot boundaries.
- Per-lane clock gating through one clock-gate wrapper, with predictive wake
  and activity counters.

The specification is in [doc/interface.rst](doc/interface.rst) and the unit
interfaces in [doc/microarchitecture.rst](doc/microarchitecture.rst). Software
uses [sw/rqc_regs.h](sw/rqc_regs.h).

## Building and testing

The flow needs the simulator, synthesis and lint tools listed in
[tools/README.rst](tools/README.rst), plus Python 3 and make. `make venv`
installs the pinned Python packages from `dv/requirements.txt` into
`build/venv`, and every test target does this itself when needed. All output
goes to `build/`.

The test command is

    make lint test elab mutants

which is what CI runs. `make lint` runs Verilator `-Wall` and slang on every
file list in `rtl/`, with and without macro mapping, and
`rtl/lint_waivers.vlt` gives the reason for each waiver. `make test` runs every
cocotb test declared in `dv/tests/*/test.mk` from a random initial state with
assertions on, and closes with `N passed, N failed`. `make test-NAME` runs one
test, and `make test-verilator-NAME` or `make test SIM=verilator` runs the
same testbench under Verilator. `make elab` elaborates each top in `ELAB_TOPS`
with chip rules and fails on any latch outside the clock gate, combinational
loop, or undriven or multiply driven net. `make mutants` applies each of the 30
one-line faults of `dv/mutants/mutants.tsv` to a copy of the tree and runs the
test named in its row; it fails if a fault survives without a written reason.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Tone SFDR, single tone, 8,192-point FFT | at least 84 dBc | 120.0 dBc on a bin, 122.2 to 123.2 dBc between bins | `make test-tone_synth`, `make test-tone_synth8` |
| Error against the double-precision tone sum | at most 2 LSB | 0.60 LSB (four tones), 0.62 LSB (eight tones) | `make test-tone_synth`, `make test-tone_synth8` |
| Layer rate, fetch to queue write | one layer per 6 cycles | 6.00 cycles | `make test-cp_issue` |
| Assignment error, 2,000 shots of 32-cycle windows | within binomial bounds of erfc | inside the 99.9% bounds on all 16 tones | `make test-readout` |
| Line and branch coverage, per source line | 90% | 99.8% of lines, 99.6% of branches (cover points not written) | `make coverage` |
| Queue order and no loss, gating safety, commit atomicity | proved | proved by full induction at full size (depths 3 to 6) | `make formal` |
| Mutants killed | all, at most two waived | 27 of 30 killed, one proved equivalent (`make mutants-prove`), two waived with reasons | `make mutants` |

## Known issues

Each line is a limit, a missed target or a feature not built yet, with its
reason.

- Pulses on one tone that start in consecutive cycles, and flux pulses less
  than four cycles apart, are dropped and reported as CUT. Two envelope banks
  give two words a cycle, which covers back-to-back pulses of eight samples or
  more; the rule is in the specification under Tone synthesis and Flux.
- Timing of the full design is not closed. `make synth` of `rqc_top` at full
  size (about 3.0 million cells) misses the clock by 158 ps in the synthesis
  tool's layout estimate; the worst path runs from the timeline's pulse fields
  through the tone phase sum (`rqc_tone_player.v`, `rqc_tone_phase.v`) in one
  stage, and no path has been fixed in the RTL yet. `make pnr` routes every
  unit run (tone synthesis at four tones, flux at two channels) with no router
  DRC violation, no negative setup or hold slack at both corners and a passing
  equivalence proof, but the timeline and readout have no size parameter, so
  only their largest blocks are laid out, and for flux and tone synthesis the
  proof runs without its glitch rule (see `syn/README.rst`).
- `make gate-sim` has not completed: the macro models flag an unknown chip
  select at the first clock edge from X, before reset reaches the RAM
  wrappers.
- The activity targets (3% of datapath flops clocked when idle, eight clocked
  cycles per pulse beyond the pulse) and the latency targets (20 cycles for a
  conditional pulse, 48 for branch feedback) are designed for but not measured
  by any test yet.
- `make coverage` fails: lines and branches pass the 90% goal, but the 68
  cover points named in `doc/test_plan.rst` are not yet written as cover
  properties in the checkers, and a missing cover point fails the target. It
  is not part of CI.
- The reference model's rebase floor after a shot boundary that follows a
  result-fetch stall is only a lower bound, so tests keep the cursor well
  ahead after such a boundary and check those window times as lower bounds.
- Results take a window's shot from the cycle it reports in, counting a report
  in the marker's cycle in the shot that marker closes. A window queued after a
  marker that reports before the marker or in its cycle, which the readout
  allows when a much longer window queued before the marker is still running,
  is therefore counted in the closing shot rather than the next one, in the
  record and in the statistics alike. Reports carry no shot yet.
- After a core reset that drops a shot only one feedline had closed, a
  snapshot of the drained block still counts that shot's windows on the
  leading feedline in the IQ sums, because the marker copy holds the sums up
  to the feedline's last marker rather than up to the kept count.
- Top-level tests do not yet cover STOP under traffic, AXI backpressure over
  whole programs, or random programs.
- The cursor that a shot boundary sets after a result-fetch stall cannot be
  known from outside the block. A read-only REBASE register that reports it
  is proposed for the specification (Shots and commits), and the model takes
  the reported value, but the RTL does not have it yet, so
  `top_random_host: random_rebase` fails and the other tests still check such
  event times only as lower bounds.
- A window that reports in the same cycle as its feedline's shot marker is
  counted in the closing shot by the record's shot index but in the next shot
  by the statistics.
- A snapshot request waits for the next shot boundary and never completes if
  the program closes no further shot.
- The record of a late window carries the sample at which the muted window
  started rather than the window's own time. The specification does not say
  which, the model takes the window's own time, and
  `top_random_host: late_window_record` fails until the two agree.
- Top-level tests do not yet cover STOP or reset under traffic. The random
  programs compare neither ERR_INFO nor the activity counters.
