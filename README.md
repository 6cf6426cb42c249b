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
`rtl/lint_waivers.vlt` gives the reason for each waiver. `make test` runs every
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

@@MEASURED@@
