Roanoke-QCP interface specification
===================================

Roanoke-QCP is the digital half of a 4 K controller for 16 superconducting
qubits. A host loads a program, envelopes, weights and calibration through one
AXI4 slave port and starts the core. A five-stage classical pipeline runs the
program ahead of real time and hands quantum bundles to quantum issue, which
looks each operation up in a 256-entry opcode table and writes timed events into
24 per-line queues. Each queue feeds one lane: four XY and two readout-drive
lanes of tone synthesis, sixteen flux lanes and two acquisition lanes. Results
come back to the pipeline, to conditional events and to the host within the
same shot.

This page is what is seen at the ports and registers, fully enough to verify
from. The internal unit interfaces are in the microarchitecture notes.

Clock, reset and time
---------------------

There is one clock, ``clk``, at 360 MHz. Every port is synchronous to it. The
converters run at 1.44 GS/s, so every sample bus carries four samples a cycle.

The timebase is a 48-bit sample counter. It advances by four every cycle, so
its two low bits are always zero. The four samples on a sample bus in a cycle
are the samples whose times are ``TB``, ``TB+1``, ``TB+2`` and ``TB+3``, where
``TB`` is that cycle's timebase value. Sample ``k`` of a bus (``k`` = 0 to 3) is
the one at time ``TB+k``. An event at time ``T`` therefore lives in cycle
``C = T >> 2`` (the cycle whose timebase is ``T`` with its low bits cleared)
at lane position ``T[1:0]``. For the DAC buses this is the cycle in which the
sample leaves the port; for the ADC buses it is the cycle in which the sample
is presented at the port.

After ``rst_n`` the timebase is 4 in the first cycle after reset (zero in the
last reset cycle) and counts from there. SYNC can load it (see SYNC below).

Times are compared modulo 2^48. A time ``a`` is earlier than a time ``b`` when
``a - b``, taken as a signed 48-bit number, is negative.

The block remembers three times between events: each queue's last released
time, each readout tone's window limit and the cursor of quantum issue. So
that an idle lane, tone or program never turns their order round, none of
them is left to fall far behind the timebase. A remembered time is left far
behind in a cycle in which bits 47:32 of the timebase, taken modulo 2^16, run
2 to 2^15 - 1 ahead of its own bits 47:32. That first happens between 2^32
and 2^33 samples (3 to 6 seconds) after the timebase passed it. From the next
cycle on, the queue has no earlier event and the tone no earlier window, as
after a SYNC.

The cursor is pulled up instead. In every cycle in which the timebase's bits
47:32 run 3 to 2^15 - 1 ahead of the cursor's, issue sets the cursor's bits
47:32 to the timebase's minus 2 and keeps its low 32 bits. A wait taken in
that cycle adds to the pulled cursor, and an operation taken in that cycle
still gets the cursor from before the pull. The cursor is then still more
than 2^32 samples behind, so the events placed at it are late and a shot
boundary moves it. A RUN held behind the old program's entries (see Shots
and commits) loads the cursor in the same pulled form when, in any cycle of
the hold up to the load, the timebase's bits 47:32 run 3 to 2^15 - 1 ahead of
those of CURSOR_START. CURSOR_START itself keeps its value. An idle of any
length thus leaves these orders right for every event whose time lies within
2^46 samples (about 13.6 hours) of the timebase.

Reset domains
~~~~~~~~~~~~~

``rst_n`` is synchronous and active low and resets the whole block. At every
clock edge that samples it low, ``s_axi_awready``, ``s_axi_wready``,
``s_axi_arready``, ``s_axi_bvalid`` and ``s_axi_rvalid`` are low, so no
transfer takes place at such an edge. Because every output comes from a
register, every DAC bus is zero and ``irq`` is low from the cycle after the
first edge that samples ``rst_n`` low up to and including the cycle that ends
with the first edge that samples it high. In the first cycle after ``rst_n``
returns high the port may accept an address on both channels. Memories keep their contents through ``rst_n`` but are undefined
after power-up.

The core reset is ``CTRL.CORE_RESET``. While it is set, it holds the classical
pipeline, quantum issue (with its mask registers, cursor and issued counts),
the queues and arm stages, the lane pipelines (including tone frames, see
Tone synthesis) and the in-flight part of results (result registers and
windows not yet reported) in reset. The following are kept: the host port,
all control and status registers but HALT_INFO, the program, scratchpad,
envelope and weight memories, the calibration bank (shadow, active, version
and a commit copy in progress), the record FIFO, the statistics, the timebase
and the phase accumulators. During a core reset the DAC buses of tone lanes
are zero and each flux bus shows the settled value of its active offset (the
offset itself when the channel's filter is disabled, see Predistortion
filter), from the second cycle
after the write cycle (see Write timing) of the write that sets
``CORE_RESET`` until the core reset ends. In the three cycles before, each bus shows either what the
program would have played or that reset value. The AXI port stays up, and every
register reads its defined value (reset values for the held units). The core
state reads STOPPED from the first cycle after ``CORE_RESET`` is written to one.

While either reset is applied every clock gate in front of registers that
reset is held open, the lane gates and the gates of the queues, arm slots,
lane counters and results alike, so a gated register sees the reset. Record credits are recomputed during a core
reset (see Results, records and credits).

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 360 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset of the whole block
   * - ``sync_in``
     - in
     - 1
     - SYNC pulse, synchronous to ``clk``, registered once (not synchronized)
   * - ``test_mode``
     - in
     - 1
     - Forces every clock gate open (scan and test). It is registered once
       and reset by ``rst_n``, so it acts from the cycle after an edge that
       samples it high with ``rst_n`` high
   * - ``s_axi_*``
     - 
     - 
     - AXI4 slave, 64-bit data, address width 20, ID width parameter
       ``AXI_ID_WIDTH`` (default 4). Channels AW, W, B, AR, R with
       ``id``, ``addr``, ``len``, ``size``, ``burst``, ``lock``, ``cache``,
       ``prot``, ``qos`` (the last four are ignored), ``data``, ``strb``,
       ``last``, ``resp``, ``valid`` and ``ready``
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``ERR & IRQ_EN``
   * - ``dac_xy_data``
     - out
     - 4 x 128
     - XY line ``l`` at bits ``[128l+127:128l]``
   * - ``dac_ro_data``
     - out
     - 2 x 128
     - Readout-drive line ``l`` at bits ``[128l+127:128l]``
   * - ``dac_flux_data``
     - out
     - 16 x 64
     - Flux channel ``c`` at bits ``[64c+63:64c]``
   * - ``adc_data``
     - in
     - 2 x 96
     - Feedline ``l`` at bits ``[96l+95:96l]``

A complex DAC word of 128 bits holds sample ``k`` at bits ``[32k+31:32k]``,
with I in the low half and Q in the high half, each 16-bit two's complement.
A flux word holds sample ``k`` at ``[16k+15:16k]``. An ADC word of 96 bits
holds sample ``k`` at ``[24k+23:24k]``, I in the low 12 bits and Q in the high
12 bits, two's complement. Every output is driven from a register.

Qubits, lines, tones and lanes
------------------------------

The mapping is fixed. Qubit ``q`` is driven by XY line ``q/4`` at tone
``q%4``, readout-drive line ``q/8`` at tone ``q%8``, read on feedline ``q/8``
at tone ``q%8``, and flux channel ``q``. Tones have a global number: XY tone
of qubit ``q`` is tone ``q`` and its readout-drive tone is tone ``16+q``.

.. list-table::
   :header-rows: 1

   * - Lanes
     - Numbers
     - Tones per lane
   * - XY
     - 0 to 3
     - 4
   * - Readout drive
     - 4 and 5
     - 8
   * - Flux
     - 6 to 21
     - 1
   * - Acquisition
     - 22 and 23
     - 8

Queue ``n`` feeds lane ``n``. A tone mask of an event on a lane has one bit
per tone of the lane (bit ``t`` for tone ``t`` of the line; flux uses bit 0).

Address map
-----------

Addresses are byte addresses. An access outside the windows below gets
DECERR. Reads of write-only or reserved words inside a window return zero
with OKAY, and writes to read-only or reserved words are ignored with OKAY.

.. list-table::
   :header-rows: 1

   * - Base
     - Size
     - Window
   * - 0x00000
     - 4 KiB
     - Control and status registers
   * - 0x01000
     - 2 KiB
     - Calibration shadow copy (read and write)
   * - 0x01800
     - 2 KiB
     - Calibration active copy (read only)
   * - 0x02000
     - 8 KiB
     - Opcode table, shadow copy (256 entries of 32 bytes)
   * - 0x04000
     - 4 KiB
     - Results, records and statistics
   * - 0x06000
     - 4 KiB
     - Histogram (1,024 words of 32 bits, read only)
   * - 0x08000
     - 4 KiB
     - Scratchpad
   * - 0x10000
     - 64 KiB
     - Program (16,384 instructions)
   * - 0x20000
     - 64 KiB
     - Flux envelopes, 4 KiB per channel
   * - 0x30000
     - 64 KiB
     - Readout weights, 4 KiB per readout tone (qubit)
   * - 0x40000
     - 256 KiB
     - Tone envelopes, 8 KiB per tone (global tone number)

Memory windows
~~~~~~~~~~~~~~

The program and scratchpad hold 32-bit words, little endian, so a 64-bit beat
carries two words. Byte strobes work on every window: a partial word is
merged by the port (read, merge, write).

Envelope, weight and opcode-table memories have words wider than 64 bits and
no write mask. The port keeps one holding register per window kind. A write
beat merges its strobed bytes into the holding register at the beat's offset
within the wide word, and the wide word is written to the memory when the
beat that covers its highest 64 bits is written (offset 0x8 of a 128-bit word,
0x18 of an opcode entry). Host software writes each wide word low half first.
Reads return the addressed 64 bits of the stored word.

A tone envelope holds 2,048 complex samples. Sample ``s`` of tone ``t`` is at
byte ``0x40000 + 0x2000 t + 4 s``, I in the low 16 bits and Q in the high 16
bits. Internally word ``w = s >> 2`` lives in bank ``w & 1`` at RAM address
``w >> 1``. A flux envelope holds 2,048 real 16-bit samples, sample ``s`` of
channel ``c`` at ``0x20000 + 0x1000 c + 2 s``. A weight envelope holds 1,024
complex weights, weight ``m`` of readout tone ``q`` at
``0x30000 + 0x1000 q + 4 m``, I low, Q high.

Program writes are refused (SLVERR, no write, ``ERR.BUSY_WRITE``) while the
core is RUNNING. Program reads while RUNNING are refused the same way (SLVERR,
``ERR.BUSY_WRITE``), because the fetch owns the RAM. A program access in the
first cycle after the core halts is refused as well. Envelope and weight
accesses, read or write, are refused the same way unless the block is drained
(``STATUS.DRAINED``), because a lane may still read them.

The pipeline's scratchpad accesses and the fetch always go before the host's,
and the host waits. A pipeline store and a host write to one scratchpad word
land in either order, each whole, and a host write with a partial strobe never
undoes a pipeline store made while it merges.

Control and status registers
----------------------------

All registers are 64 bits wide at 8-byte offsets in the CSR window. Unlisted
bits read zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x52514350
     - Block identifier
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] RUN (write 1 pulses, reads 0), [1] STOP (write 1 pulses, reads 0),
       [2] CORE_RESET (level), [3] COMMIT (write 1 requests, reads as
       pending), [4] SYNC_ARM (write 1 arms, reads as armed), [8] GATE_FORCE
       (level, keeps every lane clock on)
   * - 0x010
     - START_PC
     - RW
     - 0
     - [13:0] first instruction of the program
   * - 0x018
     - STATUS
     - RO
     - 0x4
     - [1:0] core state (0 STOPPED, 1 RUNNING, 2 HALTED), [2] DRAINED,
       [3] COMMIT_PENDING, [4] SYNC_ARMED, [5] COPY_BUSY, [6] CORE_RESET
   * - 0x020
     - ERR
     - RW1C
     - 0
     - Sticky event bits, see Errors
   * - 0x028
     - IRQ_EN
     - RW
     - 0
     - [15:0] one enable per ERR bit
   * - 0x030
     - HALT_INFO
     - RO
     - 0
     - [13:0] PC of the instruction that halted, [19:16] cause (1 HALT,
       2 illegal instruction, 3 scratchpad address). Cleared by either
       reset, because the pipeline holds it.
   * - 0x038
     - EPOCH
     - RW
     - 0
     - [47:0] timebase value loaded by SYNC (the low two bits read back as
       written and are cleared by the load)
   * - 0x040
     - TIMEBASE
     - RO
     - 0
     - [47:0] timebase in the cycle the read is served
   * - 0x048
     - CURSOR_START
     - RO
     - 0
     - [47:0] cursor value set at the last RUN
   * - 0x050
     - LATE_INFO
     - RO
     - 0
     - [47:0] time and [52:48] lane of the first late event since ERR.LATE
       was last cleared
   * - 0x058
     - SAT
     - RW1C
     - 0
     - [5:0] saturation flag per tone line (lanes 0 to 5), [21:6] per flux
       channel
   * - 0x060
     - RECORD_CFG
     - RW
     - 0
     - [5:0] per-shot record reserve (credits that must be free at a shot
       boundary), values above 32 act as 32
   * - 0x068
     - VERSION
     - RO
     - 0
     - [15:0] active calibration version
   * - 0x070
     - ERR_INFO
     - RO
     - 0
     - [3:0] qubit and [12:8] lane of the last DUP_QUBIT, CUT, REPLACED,
       UNRESOLVED or WINDOW_GAP event (lane 0 for DUP_QUBIT, which no lane
       raises)
   * - 0x078
     - REBASE
     - RO
     - 0
     - [47:0] cursor set by the last RUN or by a shot boundary of its
       program, [63:48] that program's shot boundaries left since the RUN
       (modulo 2^16). Kept through core reset.
   * - 0x100 + 8n
     - LANE_CNT[n]
     - RO
     - 0
     - Lane ``n`` (0 to 23): [31:0] late events, [63:32] unresolved
       conditional events. Kept through core reset.
   * - 0x200 + 8n
     - ACTIVITY[n]
     - RO
     - 0
     - Lane ``n``: [31:0] cycles with the lane clock enabled, [63:32] cycles
       in which the timeline hands the lane at least one pulse or window,
       also when the lane then drops the pulse (pulse spacing, CUT) or the
       window is late or muted and takes no samples. A pulse that the arm
       stage passes on no tone (late, unresolved or failing its condition) is
       not handed over. Kept through core reset.

Writing CTRL with RUN set while the core is STOPPED or HALTED starts it (see
Core states). STOP while RUNNING stops it. RUN and STOP in one write, or RUN
while RUNNING, do nothing. A RUN in a write that sets CORE_RESET does nothing.
COMMIT written while a commit copy runs (COPY_BUSY) asks for one more commit
after it, so COMMIT then still reads as pending once the first copy is done.

Write timing
~~~~~~~~~~~~

A register write takes effect at the closing edge of one cycle, which we call
its write cycle, and the block sees the new value from the next cycle. For a
single-beat write the write cycle is the latest of three cycles: the second
cycle after the one whose closing edge accepts its AW beat, the first cycle
after the one that accepts its W beat, and the cycle after the write cycle of
the write before it on the channel. This holds while fewer than two B
responses wait for the host. A beat into the program or scratchpad RAM can
take more than one cycle. A beat to the calibration, results or histogram
window reaches its unit in the cycle after its write cycle when no read holds
the register bus, and later when one does. The beats behind such a beat wait
until it is done. A calibration or opcode-table beat is done one cycle after
it reaches the bank, and a results or histogram beat two cycles after it
reaches results. With ``P`` the beat's write cycle and no read holding the
register bus, the next beat's write cycle is therefore ``P + 3`` or ``P + 4``
at the earliest. A beat held by the derivation of a SECTION write that
reached the bank in ``W`` (see Shots and commits) is performed in ``W + 12``,
and the beats behind it follow from ``W + 14``. For example, three
single-beat CSR writes sent back to back to an idle port, the first with its
AW and W beats accepted in cycle ``A``, are performed in cycles ``A + 2``,
``A + 3`` and ``A + 4``.

Where a register write meets an event of the block in its write cycle ``P``
or a cycle next to it, the outcome is:

.. list-table::
   :header-rows: 1

   * - Write
     - Meets
     - Outcome
   * - RUN, clearing CORE_RESET
     - The end of the core reset
     - The core reset ends and the run takes effect in ``P + 1``, with the
       same outcome as a RUN written after the core reset
   * - RUN
     - Program accesses and STOP right behind it
     - The core is RUNNING from ``P + 1``. A program beat whose write cycle
       is ``P + 1`` or later is refused whole (SLVERR, nothing written,
       ERR.BUSY_WRITE), and a STOP in ``P + 1`` stops the run
   * - START_PC
     - A RUN
     - A RUN uses START_PC as it is in the RUN's write cycle, so a START_PC
       write behind the RUN on the channel applies to the next RUN
   * - STOP
     - A halt
     - If the halting instruction commits in ``P`` or earlier, so that the
       core state reads HALTED from ``P + 1``, the STOP is ignored and the
       core stays HALTED. If it would commit in ``P + 1`` or later, the core
       ends STOPPED, ERR.HALT is not set and HALT_INFO keeps its value
   * - SYNC_ARM
     - A SYNC edge judged in cycle ``J`` (see SYNC)
     - The edge does not see a write with ``P >= J``, so with SYNC_ARM clear
       and ``P = J`` the edge does nothing and the arm waits for the next
       edge. An honoured edge clears SYNC_ARM at the end of ``J + 1``, which
       also clears an arm written with ``P <= J``, while one written with
       ``P >= J + 1`` stays set
   * - EPOCH
     - A SYNC edge judged in cycle ``J``
     - The edge loads EPOCH as written before ``J``. An EPOCH write with
       ``P = J`` applies to the next edge
   * - COMMIT
     - A commit copy that starts in cycle ``S`` (see Shots and commits)
     - A COMMIT with ``P <= S`` joins the commit that the copy serves. One
       with ``P > S``, while COPY_BUSY reads 1, asks for one more commit
   * - RECORD_CFG
     - A shot boundary
     - Issue leaves a boundary in the first cycle in which at least RECORD_CFG
       credits are free, comparing with RECORD_CFG of that cycle. A write with
       ``P`` counts from ``P + 1``, so one written in the cycle a boundary is
       left applies to the next boundary

For example, a host that sends RUN and a program write back to back gets
SLVERR for the program write, and the program runs as it was loaded.

Errors
------

ERR bits are sticky and cleared by writing one. ``irq`` is high while
``ERR & IRQ_EN`` is non-zero, and it changes in the same cycle as ERR.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Case and outcome
   * - 0
     - HALT
     - The core halted (HALT instruction or an error below)
   * - 1
     - ILLEGAL
     - Illegal instruction: core halts, PC and cause captured
   * - 2
     - SPAD
     - Scratchpad address out of range or unaligned: core halts
   * - 3
     - LATE
     - Late event: muted, counted per lane, first lane and time captured
   * - 4
     - UNRESOLVED
     - Conditional event whose result was not there by its deadline: muted,
       counted per lane, reported
   * - 5
     - DUP_QUBIT
     - Two operations on one qubit in a bundle: the later operation is
       dropped whole
   * - 6
     - CUT
     - Pulse on a tone that is still playing: the old pulse is cut at the new
       pulse's first sample. A pulse closer than the pulse spacing to the
       previous pulse on its tone or flux channel is dropped instead, and the
       earlier pulse plays on
   * - 7
     - REPLACED
     - Two passing pulses on one tone in one cycle: the later in queue order
       replaces the earlier
   * - 8
     - RECORD_DROP
     - Window issued with no record credit: the window runs, its record is
       dropped
   * - 9
     - SAT
     - A line saturated (see SAT)
   * - 10
     - SYNC_IGNORED
     - SYNC arrived while armed but the block was not idle: ignored, arm kept
   * - 11
     - BUSY_WRITE
     - Program access while running, or envelope or weight access while not
       drained: SLVERR, no write
   * - 12
     - WINDOW_GAP
     - Window on a readout tone queued to start less than 16 samples after
       the end of an earlier window on that tone: muted, result flagged
   * - 13
     - SYNC_DONE
     - An armed SYNC loaded the timebase
   * - 14
     - COMMIT_DONE
     - A commit took effect

An unmapped address gets DECERR. A full queue stalls issue and is not an
error.

When an event reaches ERR in the same cycle as the write that clears its
bit, the event wins. The rule holds for every ERR bit and every SAT bit, and
its outcome in that cycle is:

.. list-table::
   :header-rows: 1

   * - Register or port
     - Outcome
   * - ERR bit of the event
     - Stays set. Other bits named in the write are cleared.
   * - SAT bit of the event (write to SAT)
     - Stays set. ERR.SAT is set by the event as well.
   * - LATE_INFO (write of one to ERR.LATE)
     - Holds the event's lane and time, because this event is the first late
       event since the clear. A later late event does not replace it.
   * - ERR_INFO
     - Takes the event's report. Writes to ERR never change ERR_INFO.
   * - ``irq``
     - Stays high, with no low cycle, if the event's bit is enabled in IRQ_EN.

An event that reaches ERR one cycle before the write is cleared with the
others (LATE_INFO then keeps its old value until the next late event), and
one that reaches it in the cycle after sets the bit again, with ``irq`` low
for that one cycle. When several late events reach ERR in one cycle,
LATE_INFO takes the lowest lane. An event late at its release reaches ERR in
the cycle after the release, and a window that is late because it left the
arm stage after ``C - 10`` reaches it in the third cycle after it leaves. If
both of one lane reach ERR in one cycle, LATE_INFO takes the window.

ERR_INFO takes one report a cycle. A lane event (UNRESOLVED, REPLACED,
WINDOW_GAP or CUT) reaches ERR and ERR_INFO in the third cycle after it
leaves its arm stage, which is cycle ``C - 7`` for an event on time, and
DUP_QUBIT reaches them in the cycle after issue drops the operation.
RECORD_DROP reaches ERR in the cycle after issue writes the window. When
reports meet in one cycle, ERR_INFO takes the first of these:

1. UNRESOLVED, REPLACED or WINDOW_GAP, from the lowest lane, and within that
   lane an unresolved event before a replaced pulse before a gap. The qubit
   is the condition qubit (the first unresolved own qubit for an own-qubit
   condition), the qubit of the lowest replaced tone, or the qubit of the
   lowest gap-muted readout tone. Of two unresolved events of one lane in
   one cycle, the first in queue order is taken.
2. DUP_QUBIT, with the lowest qubit the two operations share and lane 0.
3. CUT on a tone line, for the lowest tone that cut, with its lane and qubit.
4. CUT on a flux channel, for the lowest channel, with lane ``6 + c`` and
   qubit ``c``.

AXI4 slave
----------

The port takes INCR, FIXED and WRAP bursts of up to 256 beats, narrow sizes
and byte strobes. Reads and writes are handled concurrently and each channel
answers in order of acceptance (no reordering across IDs). A burst that
crosses windows is answered beat by beat: each beat gets its own outcome, and
the B response is the worst of the write beats (DECERR over SLVERR over OKAY).
Any channel may be stalled by the master at any time.

When a read and a write reach the same register or memory word in the same
cycle, the write is done first and the read returns the written value.

A single-beat read of the results, histogram or calibration window, or of
LANE_CNT and ACTIVITY, reaches its unit in the third cycle after the one
whose closing edge accepts its AR beat, when the read engine has no earlier
beat and no write holds the register bus. A read of RESULT or of an active
calibration register returns the value the register holds in that cycle, so
a RESULT read that reaches results in cycle ``W + 9`` of its window returns
the result before. A RECORD_HI read takes the record FIFO as it is at the
start of that cycle, so one that reaches results in the cycle in which a
record arrives at an empty FIFO reads zero and pops nothing, and the record
stays for the next read.

A single-beat read of a tone envelope, flux envelope or weight memory on a
drained block presents its R beat (``s_axi_rvalid`` high) from the seventh
cycle after the one whose closing edge accepts its AR beat, when the read
engine has no earlier beat and no write to these memories is performed at the
same time (the write then goes first).

Core states
-----------

The core is STOPPED after either reset. A RUN takes effect in the cycle after
its write cycle (see Write timing). It loads the PC from START_PC, sets
the timeline cursor to ``TIMEBASE + 4 * 48`` (the rebase lead, 48 cycles) of
the cycle the run takes effect, captures it in CURSOR_START, and the state
becomes RUNNING. HALT or an error halts it (HALTED); STOP stops it (STOPPED).
On a halt or stop the pipeline stops fetching and discards instructions after
the halting one. Quantum instructions already handed to issue are still
expanded and their events still play. Mask registers, general registers and
loop counters keep their values across STOP, HALT and RUN, and are cleared by
either reset.

The block is drained when the core is STOPPED or HALTED, the issue FIFO is
empty, issue is idle, every queue and arm stage is empty, no pulse or window
is active, every lane pipeline is empty and no result is on its way to the
result registers. While ``CORE_RESET`` is set the core is STOPPED and all of
these are held empty, so DRAINED reads 1 and envelope and weight accesses are
taken.

Instruction set
---------------

Instructions are 32 bits. The major opcode is bits [31:26]. ``rd``, ``rs1``
and ``rs2`` are at [25:21], [20:16] and [15:11]. Register ``r0`` reads zero
and ignores writes. Immediates are 16-bit (``imm16`` [15:0]), sign extended
unless stated. Any major opcode not listed, and an ALU funct not listed, is
illegal.

.. list-table::
   :header-rows: 1

   * - Major
     - Mnemonic
     - Format
     - Operation
   * - 0x00
     - ALU rd, rs1, rs2, f
     - [3:0] funct
     - ``rd = rs1 op rs2``: 0 ADD, 1 SUB, 2 AND, 3 OR, 4 XOR, 5 SLT, 6 SLTU,
       7 SLL, 8 SRL, 9 SRA (shifts by ``rs2[4:0]``); bits [10:4] must be zero
   * - 0x01 to 0x06
     - ADDI, ANDI, ORI, XORI, SLTI, SLTIU rd, rs1, imm16
     - rd, rs1, imm16
     - ``rd = rs1 op imm``; ANDI, ORI and XORI zero-extend the immediate,
       SLTIU compares unsigned against the sign-extended immediate
   * - 0x07 to 0x09
     - SLLI, SRLI, SRAI rd, rs1, sh
     - rd, rs1, [4:0]
     - Shift by a constant; bits [15:5] must be zero
   * - 0x0a
     - LUI rd, imm16
     - rd, imm16
     - ``rd = imm16 << 16``; rs1 field must be zero
   * - 0x10
     - LW rd, imm16(rs1)
     - rd, rs1, imm16
     - Load the scratchpad word at byte address ``rs1 + imm``
   * - 0x11
     - SW rs2, imm16(rs1)
     - [25:21] rs2, rs1, imm16
     - Store ``rs2`` to the scratchpad word at byte address ``rs1 + imm``
   * - 0x18 to 0x1d
     - BEQ, BNE, BLT, BGE, BLTU, BGEU rs1, rs2, off
     - [25:21] rs1, [20:16] rs2, imm16
     - If the comparison holds, ``PC = PC + off`` (words)
   * - 0x1e
     - JAL rd, off21
     - rd, [20:0]
     - ``rd = PC + 1``, ``PC = PC + off21`` (words, signed)
   * - 0x1f
     - JALR rd, rs1, imm16
     - rd, rs1, imm16
     - ``rd = PC + 1``, ``PC = rs1 + imm`` (words)
   * - 0x20
     - LSET lc, imm16
     - [22:21] lc, imm16
     - Loop counter ``lc`` (0 to 3) = zero-extended imm16
   * - 0x21
     - LSETR lc, rs1
     - [22:21] lc, rs1
     - Loop counter ``lc`` = ``rs1``
   * - 0x22
     - LOOP lc, off
     - [22:21] lc, imm16
     - If counter ``lc`` is not zero, decrement it, and if the new value is
       not zero, ``PC = PC + off``. A body ended by LOOP after ``LSET lc, N``
       runs N times for N of 1 or more, and once for N = 0
   * - 0x23
     - LGET rd, lc
     - rd, [17:16] lc
     - ``rd`` = loop counter ``lc``
   * - 0x28
     - FMR rd, q
     - rd, [3:0] q
     - Fetch measurement result of qubit ``q`` (see below)
   * - 0x30
     - QBUNDLE n, wait
     - [25:24] n-1, [23:0] wait
     - Bundle header: advance the cursor by ``wait`` samples, then the next
       ``n`` words (1 to 4) are operation words at the new cursor
   * - 0x31
     - QWAITR rs1
     - rs1
     - Advance the cursor by ``rs1`` samples (unsigned)
   * - 0x32
     - QMASK m, imm16
     - [23:21] m, imm16 (zero-extended)
     - Mask register ``m`` (0 to 7) = imm16
   * - 0x33
     - QMASKR m, rs1
     - [23:21] m, rs1
     - Mask register ``m`` = ``rs1[15:0]``
   * - 0x34
     - QSHOT
     - 
     - Shot boundary (see Shots and commits)
   * - 0x3f
     - HALT
     - 
     - Halt the core

An operation word inside a bundle is not decoded by its major opcode:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31:24]
     - Opcode, index into the opcode table
   * - [23]
     - 1: the mask is the immediate [22:7]; 0: the mask is mask register
       [9:7]
   * - [6]
     - Conditional
   * - [5]
     - Condition on each tone's own qubit (ignores [3:0])
   * - [4]
     - Polarity: play if the qubit's state is in the opcode's state set
       (1) or is not in it (0)
   * - [3:0]
     - Condition qubit

The pipeline has five stages, IF, ID, EX, MEM and WB, and issues one
instruction a cycle without hazards. Results are forwarded from EX, MEM and
WB, except a load's data, which is written back first. A load followed at
once by a use of its result costs two stall cycles, and a use with one
instruction between them costs one.
Branches, jumps and LOOP resolve in EX, and a taken one costs two cycles. A
bundle header followed by ``n`` operation words takes ``n+1`` cycles. Quantum
instructions, including HALT, are handed to issue in program order through a
16-entry FIFO, and the pipeline stalls while it is full. Issue's own stages
hold a few more bundles while an event queue is full, so how far the pipeline
runs ahead is not fixed. A branch into the
middle of a bundle, or a bundle cut by the end of the program memory, is
undefined.

Scratchpad addresses are byte addresses 0 to 4,092 and must be multiples of
four. Any other address halts the core with cause 3 and the store is not done.

FMR waits in two steps. It first waits until issue has expanded every
operation handed to it before the FMR. It then waits until the qubit's
completed-measurement count equals its issued-measurement count. Then ``rd``
is the qubit's result register: [0] bit (state 1), [1] late flag, [2] gap
flag, [3] leaked (state 2), [15:8] sequence number. A qubit read out in
two-state mode never has bit 3 set, so a program written for two-state
readout reads what it always read. A qubit with no issued measurement returns
its register at once (zero after reset).

Quantum operations
------------------

Issue keeps a 48-bit cursor in samples. A bundle header adds its wait, and
QWAITR adds a register. A cursor far behind the timebase is pulled up (see
Clock, reset and time). Every operation of a bundle gets the cursor value
after the header's wait. Issue expands one operation a cycle through one
opcode-table read, and writes all the events of that step to their queues in
the same cycle. A step waits while any of its queues is full; no event is
dropped.

An operation with opcode ``o`` and mask ``M`` (bit ``q`` for qubit ``q``) and
table entry ``E`` makes these events, all at cursor ``T`` unless stated:

.. list-table::
   :header-rows: 1

   * - Entry enable
     - Events
   * - XY_PHASE_EN
     - A phase update of ``E.XY_PHASE`` on each XY line ``l`` with
       ``M[4l+3:4l]`` non-zero, tone mask ``M[4l+3:4l]``
   * - XY_PULSE_EN
     - A pulse on each such XY line (envelope start, length, amplitude and
       flat top from the XY fields). When both are set, the phase update is
       written first, in an earlier step
   * - FLUX_EN
     - A pulse on flux lane ``6+q`` for each ``q`` in ``M``
   * - RO_EN
     - A pulse on each readout-drive line ``l`` with ``M[8l+7:8l]`` non-zero
   * - ACQ_EN
     - A window on each feedline ``l`` with ``M[8l+7:8l]`` non-zero, at time
       ``T + E.ACQ_DELAY``; each ``q`` in the mask counts one issued
       measurement

The steps of one operation are: phase updates (if any), then pulses and
windows. A window is never conditional; the condition fields of an operation
apply to its pulses and phase updates only. A conditional on each tone's own qubit whose tones expect different
sequence numbers is written as one event per distinct number, each with the
tones that expect it, in ascending tone order, one step each. Every step takes
one cycle.

Two operations of one bundle whose masks share a qubit: the later operation is
dropped whole and ERR.DUP_QUBIT is set with the first shared qubit. An
operation dropped this way is not compared with later ones.

A condition names a qubit (or each tone's own qubit, which is qubit ``4l+t``
for XY tone ``t`` of line ``l``, ``8l+t`` on readout lines and ``c`` on flux
channel ``c``), a polarity, a state set, and the expected sequence number,
which is the qubit's issued-measurement count (modulo 256) when the event is
written. The state set is the COND_SET field of the operation's opcode-table
entry, so every event of one operation carries the same set.

Opcode table entry
~~~~~~~~~~~~~~~~~~

An entry is 256 bits at ``0x2000 + 32 o``, bit ``b`` in byte ``b/8`` (little
endian).

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - XY_PULSE_EN
     - XY pulse
   * - [1]
     - XY_PHASE_EN
     - XY phase update
   * - [2]
     - FLUX_EN
     - Flux pulse
   * - [3]
     - RO_EN
     - Readout-drive pulse
   * - [4]
     - ACQ_EN
     - Acquisition window (a measurement)
   * - [6:5]
     - COND_SET
     - State set of the operation's condition: 0 gives {1}, 1 gives {2},
       2 gives {1, 2}. The value 3 is reserved and gives {1}
   * - [31:16]
     - XY_PHASE
     - Frame increment in units of 2^-16 turn
   * - [42:32], [59:48], [79:64], [91:80]
     - XY_START, XY_LEN, XY_AMP, XY_FLAT
     - XY pulse: first envelope sample, length in samples (1 to 2,048; 0
       plays nothing whatever the flat top and cuts nothing, but still
       replaces earlier pulses of its cycle), relative amplitude (unsigned,
       2^-16 units), flat-top hold count in samples
   * - [106:96], [123:112], [143:128], [155:144]
     - FLUX_START, FLUX_LEN, FLUX_AMP, FLUX_FLAT
     - Flux pulse, same meaning
   * - [170:160], [187:176], [207:192], [219:208]
     - RO_START, RO_LEN, RO_AMP, RO_FLAT
     - Readout-drive pulse, same meaning
   * - [235:224]
     - ACQ_LEN
     - Window length minus one (values below 31 run as 31)
   * - [245:236]
     - ACQ_WSTART
     - First weight
   * - [255:246]
     - ACQ_DELAY
     - Window delay after the operation's time, in samples

Queue entry
~~~~~~~~~~~

A queue entry is 128 bits, the 48-bit time in [127:80] and the payload in
[79:0]. The entry format is visible only through behaviour but fixes what an
event can carry.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [79:78]
     - Type: 0 pulse, 1 phase update, 2 window, 3 shot marker
   * - [77:70]
     - Tone mask
   * - [69], [68], [67], [66:63], [62:55], [52:51]
     - Condition: enable, own qubit, polarity, qubit, expected sequence,
       state set (COND_SET)
   * - [10:0], [22:11], [38:23], [50:39]
     - Pulse: envelope start, length, amplitude, flat top
   * - [15:0]
     - Phase update: increment
   * - [11:0], [21:12], [22]
     - Window: length minus one, first weight, record credit

Timeline
--------

The lane timing constants are in cycles before an event's cycle ``C``.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - Release lead
     - 20
     - A queue head is released into its lane's arm stage no earlier than
       cycle ``C - 20``
   * - Minimum lead
     - 12
     - An event released after cycle ``C - 12`` is late
   * - Entry lead
     - 10
     - All arm-stage entries whose cycle is ``C`` leave the arm stage in cycle
       ``C - 10``, where their conditions are decided
   * - Lane lead
     - 8
     - The decided and merged events reach the lane in cycle ``C - 8``
   * - Wake lead
     - 8
     - The lane clock is enabled from cycle ``C - 8``
   * - Result latency
     - 10
     - A window whose last sample is in ADC cycle ``W`` writes its result
       register so that it is seen from cycle ``W + 10``
   * - Rebase lead
     - 48
     - RUN and each shot boundary move the cursor to no earlier than
       ``TIMEBASE + 192`` samples. This leaves the pipeline and issue about
       36 cycles to write the first events before the minimum lead
   * - Window gap
     - 16 samples
     - Minimum gap between windows on one readout tone

Each queue holds 32 entries and releases its head, one a cycle, into its
lane's arm stage of eight entries when the head's cycle ``C`` is at most 20
cycles ahead and the arm stage has room. The head is released even if its time
is already past. All entries of a cycle leave the arm stage together in their
entry cycle and free their slots for releases from the next cycle on, so an
event due in the two cycles after a cycle whose events fill all eight slots of
its line finds no room in time and is late. A program must keep such events
apart, for example by placing them at least three cycles (12 samples) after a
full group. An event is late when it is released after cycle ``C - 12``,
or when its time is earlier than the time of the event released before it on
the same queue (unless the queue has forgotten that time, see Clock, reset and
time), and a window is late when it leaves the arm stage after
``C - 10`` and the gap does not mute it on every tone. A late pulse or phase
update is muted and never emitted. A late window never runs: it takes no samples and still produces a result
flagged late, at the cycle given under Readout, and its result and record
carry its queued time. Shot markers are never late. Each late event increments the lane's late count and sets
ERR.LATE; the first captures LATE_INFO. Whether an event is late depends only
on the queue contents and the timebase, never on the power state. The queues
are clock-gated while they hold nothing, and a queue that is not full still
accepts an event in every cycle, gated or not.

All arm-stage entries whose cycle is ``C`` leave together in cycle
``C - 10``. An entry released later than that leaves in the cycle after its
release. A window never leaves before an older window of its queue that
shares one of its tones: it leaves at the earliest in the cycle after that
window leaves. A window released in cycle ``R`` therefore leaves in cycle
``L = max(C - 10, R + 1, L' + 1)``, where ``L'`` is the latest leaving cycle
of the older windows of its tones that are still in the arm stage in cycle
``R``. A window that leaves after ``C - 10`` never runs.

When entries leave, each condition is decided: the event passes if it is not
conditional, or if the named qubit's result register holds the expected
sequence number and the qubit's state is in the event's state set when the
polarity is 1, or is not in it when the polarity is 0. With the set {1} of
COND_SET 0 this is the rule of two-state readout, in which the event passes
when the result bit equals the polarity. If the result register does
not yet hold the expected sequence number the event is muted as unresolved,
counted and reported. A conditional pulse that depends on a window whose last
sample is in ADC cycle ``W`` therefore plays if its cycle ``C`` is at least
``W + 20``. A muted phase update never changes the frame and a muted pulse
plays nothing.

Of the passing events for one tone in one cycle, the phase updates all apply
at their own samples, and of the pulses the last in queue order wins (earlier
ones are dropped and reported as REPLACED). A pulse on a tone still playing
cuts the old pulse at the new pulse's first sample (reported as CUT when the
new pulse reaches the lane, so a reset after that does not take the report
back). A phase
update and a pulse at the same sample apply the phase first.

SYNC
~~~~

``sync_in`` is registered once, and an edge is judged in the cycle after the
one in which ``sync_in`` first went high, with SYNC_ARM, EPOCH and the drained
state of that cycle. A rising edge of the registered SYNC while
SYNC_ARM is set is honoured when the block is drained (and the core is not
running): the timebase reads EPOCH (with the low bits cleared) in the second
cycle after the cycle in which ``sync_in`` first went high, every phase
accumulator reads zero in that cycle, SYNC_ARM clears and ERR.SYNC_DONE is
set. Otherwise the edge is ignored, SYNC_ARM stays set and ERR.SYNC_IGNORED is
set. An edge while SYNC_ARM is clear does nothing and sets no ERR bit.
STATUS.DRAINED, and so the block's drained state for SYNC, is low from the
cycle in which a RUN takes effect, so an edge judged in that cycle or the next
is ignored.

Tone synthesis
--------------

Each tone ``j`` has a 32-bit frequency word ``f`` and amplitude ``A`` in the
active calibration, a 32-bit phase accumulator ``acc`` and a 16-bit frame
``theta``. The accumulator never stops: in every cycle ``acc`` advances by
``4 f`` modulo 2^32. It is zero in the first cycle after ``rst_n`` and after a
SYNC. The phase of sample ``k`` of a cycle is
``p = acc + k f + (theta_k << 16)`` modulo 2^32, where ``theta_k`` is the
frame in force at that sample. A phase update of ``d`` at time ``T`` adds
``d`` to the frame from sample ``T`` on. The frame is zero after either
reset.

Sine and cosine come from a quarter-wave table with a first-order correction.
With ``K = 131071``, tables ``S[n] = round(K sin(pi n / 2048))`` and
``D[n] = round(16 K (pi / 2048) sin(pi n / 2048))`` for n = 0 to 1,024, the
quadrant ``Q = p[31:30]``, index ``i = p[29:20]`` and fraction ``r = p[19:4]``,
the first quadrant values are

``s = S[i] + ((D[1024 - i] r + 2^19) >> 20)``

``c = S[1024 - i] - ((D[i] r + 2^19) >> 20)``

and sine and cosine are ``(s, c)``, ``(c, -s)``, ``(-s, -c)`` and ``(-c, s)``
for quadrants 0 to 3. Both are 18-bit two's complement.

A pulse that starts at time ``T`` with envelope start ``e0``, length ``L``,
relative amplitude ``a`` and flat top ``F`` plays ``L + F`` samples. With
``h = L >> 1``, sample ``n`` of the pulse (``n`` = 0 to ``L + F - 1``) uses
envelope sample ``e0 + m`` (modulo 2,048) where ``m = n`` for ``n < h``,
``m = h`` for ``h <= n < h + F`` and ``m = n - F`` after. The effective
amplitude is ``g = (A a) >> 16``. The scaled envelope is
``u = (v g + 2^11) >>> 12`` for each of I and Q of the envelope sample ``v``
(20-bit). The tone contributes ``y_I = u_I c - u_Q s`` and
``y_Q = u_I s + u_Q c`` at full precision, the line sums the contributions of
its playing tones, and the output is ``(sum + 2^20) >>> 21`` saturated to 16
bits. A saturated sample sets the line's SAT bit and ERR.SAT. A line with no
tone playing outputs zero.

Pulse spacing. Each tone reads its envelope from two banks, which gives two
words a cycle. That covers back-to-back pulses of eight samples or more at
any offset, but not two starts in consecutive cycles. So a pulse whose cycle
``C`` is the cycle right after the cycle of the previous pulse started on the
same tone is dropped: it plays nothing, the earlier pulse plays on, and
ERR.CUT is set. Pulses that play nothing (length zero, muted, late or
dropped) do not count as previous pulses.

Flux
----

A flux pulse plays its envelope with the same length and flat-top rule. With
the channel's active scale ``S`` (signed 16-bit), offset ``O`` (signed
16-bit) and the pulse's amplitude ``a``, the effective scale is
``g = (S a) >>> 16`` and each sample is ``w = (v g + 2^14) >>> 15`` (17-bit).
The channel word is ``x = sat16(O + w)``. Between pulses the channel holds
``w`` of the last sample played, with the active offset, so a commit that
changes ``O`` moves the held output. After either reset ``w`` is zero. A flux
channel reads one word a cycle, so a flux pulse whose cycle ``C`` is less than
four cycles after the cycle of the previous pulse started on that channel is
dropped the same way.

Each channel ends in a predistortion filter. With the filter disabled the
flux bus shows ``x`` exactly as described above, in the same cycles, and the
offset in the word of DAC cycle ``C`` is the one active in cycle ``C - 1``.
With it enabled the bus shows the filter output ``y``, and the word ``x`` that
the filter takes for DAC cycle ``C`` uses the offset active in cycle
``C - 5``. The filter adds no latency: every lead of the timeline, the
conditional and branch figures and the pulse timing are those of a disabled
channel.

Predistortion filter
~~~~~~~~~~~~~~~~~~~~

The wiring to a qubit's flux line adds exponential tails and short ringing to
every step the DAC makes. The filter is the inverse: eight FIR taps ``h_j``
for the ringing and four exponential sections for the tails, all in
parallel::

    y[n] = sum_j h_j x[n-j]  +  sum_k g_k e_k[n]
    e_k[n] = r_k (e_k[n-1] + x[n] - x[n-1])

A section's response to a step of height ``s`` is ``g_k r_k^(i+1) s`` in the
``i``-th sample after it, a decaying exponential. The sections see only
differences of ``x``, so under a constant input they decay to zero and the
output settles to ``D x`` with ``D = sum_j h_j``. A cascade of first-order
corrections with distinct poles is written in this form by partial
fractions (see Computing coefficients below).

The host writes per channel an enable, the taps ``H_j`` (signed 16-bit,
``h_j = H_j / 2^14``), and per section a pole ``P_k`` (unsigned 24-bit,
``r_k = min(P_k, PMAX) / 2^24`` with ``PMAX = 2^24 - 2^9``) and a gain
``G_k`` (signed 16-bit, ``g_k = G_k / 2^15``). The identity is ``H_0 =
0x4000`` with every other tap and every gain zero. A section with
``G_k = 0`` is off. The pole limit gives time constants up to 2^15 samples
(22.8 us), the supported range, over which every output sample is within
2 LSB of the same filter computed in double precision from ``h``, ``r`` and
``g``, wherever neither saturates.

**Derived coefficients.** When the host writes a section (see Shots and
commits for the cycles) the calibration bank derives from its
``Pe = min(P, PMAX)`` and ``G``, with unsigned ``A`` and signed ``B``, and a
commit that takes the section makes them active with its other settings::

    A_1 = Pe << 8
    A_m = (A_(m-1) Pe + 2^23) >> 24          m = 2 .. 8
    B_m = (G A_m + 2^22) >>> 23               m = 1 .. 4

``A_m`` approximates ``r^m`` with 32 fraction bits and ``B_m`` approximates
``g r^m`` with 24 fraction bits (25-bit signed). Every product is exact
before its rounding.

**Block arithmetic.** The filter works a cycle of four samples at a time.
For DAC cycle ``c`` let ``x_0 .. x_3`` be the four input samples, ``x_-1 ..
x_-7`` the samples before them, and ``d_p = x_p - x_(p-1)`` (17-bit). Each
section keeps a state ``L[c]`` in units of ``2^-16`` LSB (33-bit signed),
stepped two cycles at a time, so two interleaved chains share the section::

    V     = A_8 L[c-2] + (2^32 - 1 if L[c-2] < 0 else 0)
    L[c]  = (V + 2^16 (sum_i A_(8-i) d_i[c-1] + sum_i A_(4-i) d_i[c])) >>> 32

with ``i = 0 .. 3``, ``d_i[c-1]`` the differences of the previous cycle. The
added constant makes the decay of a negative state round toward zero, so
under a constant input a nonzero state shrinks in every step. When all eight
differences are zero and the result lies strictly between ``-2^14`` and
``2^14`` (a quarter LSB), ``L[c]`` is zero instead. Each position then takes
the section's term, in units of ``2^-14``::

    C_p = (B_(p+1) (L[c-1] >>> 10) + 2^6 sum_(i=0..p) B_(p+1-i) d_i + 2^15) >>> 16

and the output is::

    y_p = sat16((sum_(j=0..7) H_j x_(p-j) + sum_k C_(k,p) + 2^13) >>> 14)

where ``>>>`` is an arithmetic shift (a floor) and ``sat16`` clamps to
``[-32768, 32767]``. A clamp sets the channel's SAT bit, like a saturated
``x``. A section that is off has ``L = 0`` and ``C = 0``. ``L`` always stays
within ``(-2^32, 2^32)``: under the pole limit ``|e| <= r (max x - min x)``,
and the roundings add less than one LSB, so the state needs no clamp.

**Settling.** A channel's filter is settled when its input has been constant
for the last three cycles and every section state is zero. Its output is then
``sat16((D x + 2^13) >>> 14)``, the settled value of ``x``. The state refers to
the word on the flux bus: a channel is settled in cycle ``C`` when the words
``x`` of DAC cycles ``C - 2`` to ``C`` are flat and equal and ``L[C - 1]`` and
``L[C]`` of every section that is on are zero, so the bus shows the settled
value in ``C`` and holds it while ``x`` stays constant. With ``N`` the
largest over the channel's sections that are on of
``ceil(18 ln 2 / ln(2^32 / A_8))``, an enabled filter is settled no later than
``2 N + 12`` cycles after the last DAC cycle whose word ``x`` differs from the
one before. At the pole limit ``N`` is 51,104, so a settle takes at most
102,220 cycles (284 us). A 2 us tail (2,880 samples) settles within 8,996
cycles.

FILTER_SETTLING shows the channels that were not settled in the cycle
before, so a channel settled from cycle ``C`` reads settled from ``C + 1``,
and the commit wait, the lane clock and ACTIVITY take the same delayed flag.
A disabled filter holds no state and is always settled. A channel whose
filter is not settled keeps its lane clock enabled, and ACTIVITY counts
those cycles. A settling filter holds off no DRAINED, SYNC, envelope access
or commit that leaves its settings alone.

**Loading.** At either reset, and at a commit that leaves a dirty
channel's filter enabled, the filter is loaded: its input history takes the
channel's word ``x``, its sections clear, and the bus shows the settled
value ``sat16((D x + 2^13) >>> 14)`` under the new taps, so no stale sample
or step reaches the DAC. During a core reset ``x`` is ``O`` (``w`` is zero),
so each flux bus shows the settled value of its active offset where release
1.0 showed the offset, with the same cycles (see Reset domains), and the
filter leaves the reset settled. The filter takes ``x = O`` for every DAC
cycle up to ``E + 5``, where ``E`` is the last cycle of the core reset,
whatever the channel presented in the reset's first cycle, so the bus shows
that settled value up to ``E + 4``. A clamped settled value sets SAT, after a
core reset as after a load. A block reset clears the calibration, so every
filter is disabled and every flux bus is zero.

At a commit the loading cycle is ``S + 2`` (see Shots and commits). The
history takes the word ``x`` of DAC cycle ``S + 3``, which still carries the
offset active before the commit (the channel is drained, so every word in
flight is that same word), and the bus shows its settled value from
``S + 3``. A new offset in the same commit reaches ``x`` from DAC cycle
``S + 7``, and the filter corrects that step like any other. A commit that
disables a filter makes the bus show ``x`` from ``S + 3``. A commit that
changes only the offset of a channel with an enabled filter moves ``x`` and
the filter corrects that step, also from DAC cycle ``S + 7``.

**Computing coefficients.** A measured line is described as a cascade of
first-order distortions, each a step response ``1 + a_i exp(-t / tau_i)``.
In samples, with ``alpha_i = exp(-1 / tau_i)`` and ``tau_i`` in samples
(1.44 per ns), stage ``i`` is::

    v[n] = u[n] + a_i z[n],   z[n] = alpha_i z[n-1] + u[n] - u[n-1]

Its inverse is ``1 + c_i (1 - z^-1) / (1 - beta_i z^-1)`` with
``beta_i = (alpha_i + a_i) / (1 + a_i)`` and ``c_i = -a_i / (1 + a_i)``. The
product of the inverses over all stages has distinct poles ``beta_i`` and
unit gain at DC, so partial fractions write it as ``K + sum_i R_i / (1 -
beta_i z^-1)``, and the filter takes ``r_i = beta_i``,
``g_i = -R_i / (1 - beta_i)`` and ``h_0 = K - sum_i g_i``, which is one. A
measured short response is corrected by taps ``h_1 .. h_7`` on top, as the
FIR inverse of that response with ``h_0`` scaled to keep the sum of the taps
at one. The registers take ``H_j = round(2^14 h_j)``, ``P_i =
round(2^24 r_i)`` and ``G_i = round(2^15 g_i)``. For one stage this gives
``r = (alpha + a) / (1 + a)`` and ``g = -a / (alpha + a)``; a 5% overshoot
with a 20 ns time constant, for example, gives ``P = 0xF7ADFF`` and
``G = -1,613``. The reference model holds the same routine.

Readout
-------

Each feedline has eight tones. Tone ``t`` of feedline ``l`` (qubit
``q = 8l + t``) demodulates with the phase accumulator of readout-drive tone
``16 + q``, without its frame. A window at time ``T`` of length ``N`` (32 to
4,096) with first weight ``m0`` takes the ADC samples at times ``T`` to
``T + N - 1``. For sample ``n`` of the window, ``m = min(m0 + n, 1023)`` and
``(w_I, w_Q)`` is weight ``m``, ``(c, s)`` are the cosine and sine of
``acc + k f`` for that sample (frame excluded), and the kernel is

``k_I = (w_I c + w_Q s + 2^16) >>> 17``,
``k_Q = (w_Q c - w_I s + 2^16) >>> 17``.

With the ADC sample ``(x_I, x_Q)``, the products are
``x_I k_I - x_Q k_Q`` and ``x_I k_Q + x_Q k_I``. In each cycle the products of
the window's samples in that cycle are summed and the sum, shifted right
arithmetically by 9, is added to the 32-bit accumulators ``(I, Q)``, which
start at zero.

At the end the discriminator classifies ``(I, Q)`` into a state, 0 or 1 in
two-state mode and 0, 1 or 2 in three-state mode (see Three-state
discrimination below). In two-state mode, the reset mode, it forms
``R = (I cos - Q sin) >>> 15`` with the tone's active rotation ``cos`` and
``sin`` (signed 16-bit), and the state is 1 when ``R > thr`` with the tone's
signed 32-bit threshold, and 0 otherwise. The result bit is state 1. The
result register of qubit ``q`` takes the state, the late and gap flags and
the incremented sequence number.

Weights are kept in one single-port bank per tone, so windows on a tone must
not overlap. A window at time ``T`` is muted by the window gap on tone ``t``
(gap flag, ERR.WINDOW_GAP) when ``T`` is earlier than ``T' + N' + 16`` for any
earlier window on that tone, in queue order, with time ``T'`` and length
``N'``. Every earlier window counts, whether it ran, was muted by the gap or
was late, so whether a window is muted by the gap depends only on the queued
times and lengths, never on lateness. Either reset and an honoured SYNC clear
the earlier windows, and a tone forgets an earlier window once the timebase
has left its ``T' + N' + 16`` far behind (see Clock, reset and time). For
example, after a 4,096-sample window at ``T``, a 32-sample window at
``T + 100`` is muted, and so is a window at ``T + 4,100``, while one at
``T + 4,112`` runs.

A window runs only if it is neither late nor muted by the gap. Its result is
seen in the result register from cycle ``W + 10``, in either mode. A muted
window (late, gap or both) takes no samples and completes with ``I = Q = 0``,
state 0 and its flags set, whatever the discriminator would make of
``(0, 0)``. It is seen in the result register from cycle

``max(W + 10, L + 5, P + 1)``,

where ``W`` is the cycle of its last sample by its queued time and length,
``L`` is the cycle it leaves the arm stage (Timeline), and ``P`` is the cycle
from which the previous window of its tone, in queue order, is seen. So a
muted window completes at its own end if it can, a window whose end has
passed completes five cycles after it leaves the arm stage, and no window
completes before an earlier window of its tone. Results and sequence numbers
stay in window order on every tone, and each window steps the sequence number
once. For example, if a 1,024-sample window at time 4,000
is followed in its queue by a 32-sample window at time 1,000 on the same
tone, the second one is late and muted, and it completes one cycle after the
first (seen from cycle 1,266, the first from 1,265).

A tone holds at most four muted windows between the cycle after they leave
the arm stage and the cycle before they are seen. A program that keeps more
waiting on one tone, which takes five or more gap-muted or late windows
queued inside the span of one earlier window of that tone, gets undefined
results.

Three-state discrimination
~~~~~~~~~~~~~~~~~~~~~~~~~~

A transmon that leaks to its second excited state reads out at a third point
of the IQ plane. Each readout tone therefore has a mode bit (DISC_MODE) and,
beside the line of DISC, a second line (DISC2). With the first line
``(cos1, sin1, thr1)`` from DISC and the second ``(cos2, sin2, thr2)`` from
DISC2, the discriminator forms

``E1 = ((I cos1 - Q sin1) >>> 15) - thr1``,
``E2 = ((I cos2 - Q sin2) >>> 15) - thr2``,
``E3 = E1 + E2``.

Every product and difference is taken in full width (the products are 48-bit,
``E1`` and ``E2`` 35-bit and ``E3`` 36-bit signed), and the two arithmetic
shifts are the only steps that drop bits, so the classification is exact. In
three-state mode the state is

.. list-table::
   :header-rows: 1

   * - State
     - Condition
   * - 1
     - ``E1 > 0`` and ``E2 <= 0``
   * - 2
     - ``E2 > 0`` and ``E3 > 0``
   * - 0
     - otherwise

These are the regions of the largest of three linear scores: ``E1`` is score
1 less score 0, ``E2`` is score 2 less score 1 and ``E3`` score 2 less score
0. So every ``(I, Q)`` gets exactly one state whatever the registers hold,
and a point on a boundary goes to the lower state. In two-state mode the state
is 1 when ``E1 > 0`` and 0 otherwise, which is the rule above, and DISC2 is
not used. The lines need not have unit norm: only the signs of ``E1``, ``E2``
and ``E3`` matter, so a line may be scaled to use the full 16-bit range of the
weights, as long as both lines of a tone share one scale when ``E3`` is to
compare scores 2 and 0. Note that ``E3`` is the sum of the two lines after each
line's own shift, which can differ by one from a shift of the summed
products. For example, with ``cos1 = 1``, ``sin1 = 0``, ``cos2 = 0``,
``sin2 = -1``, both thresholds 0 and ``(I, Q) = (-1, 32,769)``, ``E1 = -1``
and ``E2 = 1``, so ``E3 = 0``, a tie, and the state is 0, where the shifted
sum of the products would give 1 and state 2.

A window on a three-state tone is seen in its result register from the same
cycle as in two-state mode, so the conditional and branch figures of the
Timeline section hold for it. A muted window reports state 0. The mode and
the second line are calibration registers with shadow and active copies, so
they change only at a commit, and a window always runs with one version of
both.

Results, records and credits
----------------------------

The results window holds:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000 + 8q
     - RESULT[q]
     - RO
     - [0] bit (state 1), [1] late, [2] gap, [3] leaked (state 2), [15:8]
       sequence number of qubit ``q``. Reset by either reset
   * - 0x100
     - RECORD_LO
     - RO
     - Low 64 bits of the oldest record (no pop)
   * - 0x108
     - RECORD_HI
     - RO, pops
     - High 64 bits of the oldest record; the read pops it. An empty FIFO
       reads zero (valid bit clear) and pops nothing
   * - 0x110
     - RECORD_COUNT
     - RO
     - [5:0] records held, [13:8] free credits
   * - 0x118
     - SHOT_COUNT
     - RO
     - [31:0] shots closed since ``rst_n``
   * - 0x138
     - RECORD_DROPS
     - RO
     - [31:0] records dropped for lack of credit since ``rst_n``, kept through
       a core reset

A record is written for every window, one per window per feedline.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [47:0]
     - Window time
   * - [63:48]
     - Calibration version the window ran under
   * - [71:64]
     - Tone mask
   * - [79:72]
     - Result bits, bit ``t`` for tone ``t``
   * - [80], [81]
     - Late, gap
   * - [82]
     - Feedline
   * - [95:88]
     - Leaked bits, bit ``88 + t`` set when tone ``t`` reports state 2
   * - [126:96]
     - Shot index: the feedline shot the window belongs to by line order (see
       Shot states), also when the window reports before the marker that closes
       the shot before it
   * - [127]
     - Valid (set in every record)

A window's record is built in the cycle in which its record tone reports. The
record tone is the lowest tone of the mask on which the window runs, or the
lowest tone of the mask if the window is muted on all of them. The record
holds the result bit and the leaked bit of every tone of the mask, both 0 for
a muted tone, and its
late and gap flags are set when the window is late or muted by the gap on any
of its tones. Records go into the FIFO in the order they are built, and those
built in one cycle go in ascending order of feedline and then of record tone.

A muted tone can report long after the window's other tones when it waits
behind an earlier window of its own tone (see Readout), and the record does
not wait for it. For example, take a 4,096-sample window on tone 1 and then a
32-sample window on tones 0 and 1, queued 100 samples later. The second window
runs on tone 0 and is muted by the gap on tone 1. Its record is built with
tone 0's result, which is seen from ``W + 10``, and holds tone 0's bit, bit 1
clear and the gap flag. RESULT of tone 1 shows the gap result only about
1,000 cycles later, after the long window's.

The FIFO holds 32 records. Issue takes one credit per window it writes and
the credit returns when the host pops the record. A window that issue writes
from the cycle after the RECORD_HI read reaches results can take it. A window
written with no credit left still runs, but its record is dropped, counted in RECORD_DROPS
when its record tone reports, and reported as RECORD_DROP. While a core reset
is applied, the free credit count is the FIFO's free entries, and records of
windows cancelled by the reset are never written. A record reaches the FIFO two cycles after its record tone reports at the
earliest, one record a cycle, and records that have not reached it when the
core reset starts are not written either. Records already in the FIFO stay,
including those of shots that the reset drops (see Shot states). Their shot
index is at least the SHOT_COUNT read after the reset, and they come before
every record written after it.

Accumulation
------------

Results also keep statistics over whole shots: per-qubit excited and leaked
counts, a histogram of 1,024 bins over up to ten chosen qubits (or 729 bins
over up to six in ternary mode), and per-tone sums of the
window I and Q values with the number of windows summed. The host reads them as
a snapshot. A snapshot holds the shots from the previous snapshot's boundary up
to its own boundary, so consecutive snapshots cover consecutive shots with none
lost or repeated, and the host adds them up for totals. Counting goes on while
the host reads a snapshot.

Shot states
~~~~~~~~~~~

Shots are numbered from zero after ``rst_n`` in the order they close, so shot
``s`` is the one that makes ``SHOT_COUNT`` step from ``s`` to ``s + 1``. A
window belongs to one shot of its feedline, the one that line order gives: a
window queued before a marker on its acquisition queue belongs to the shot that
marker closes, and a window queued after it to a later shot. The record's shot
index, the shot states, the excited and leaked counts, the histogram and the
IQ sums all
use that shot, whatever the order in which windows and markers report. A
marker passes no earlier than the cycle in which the last window queued before
it reports, so a window can report in the cycle of the marker that closes its
shot. A window of the next shot can report before that marker, or in its
cycle, for example a short window queued after the marker while a longer one
queued before it still runs.

A program must keep every window from reporting before the cycle after the
one in which the marker two shots before its own passes. For example, a
window of shot ``s + 2`` must not report while a 4,096-sample window of shot
``s`` still holds back marker ``s``. The shot such a window counts in is
undefined.

Each feedline keeps, per tone, the state of the last window of that tone in
the shot, or 0 if there is none. When the marker passes, these eight states
are the feedline's states of the shot. When a shot closes, state ``q`` of its
16 states is the state of qubit ``q`` (feedline ``q/8``, tone ``q%8``), and
its shot bit is 1 when that state is 1. Then the excited count of every qubit
whose state is 1 steps, the leaked count of every qubit whose state is 2
steps, and the histogram bin chosen by HIST_CFG steps.

For example, if tone 2 of feedline 0 reports state 1, then state 0 in the
cycle of the feedline's marker, and again state 1 in the next cycle, the shot
that marker closes has state 0 for qubit 2, and the third window counts in
the next shot. If instead the third window was queued after the marker but
reported before it, the closing shot still has state 0 and the next shot
state 1.

In binary mode (HIST_CFG.TERNARY clear) bit ``k`` of the bin number is the
shot bit of qubit ``SEL[k]`` for ``k`` below ``COUNT``, and 0 otherwise. A
COUNT above 10 acts as 10. For example, with ``SEL[0] = 3``, ``SEL[1] = 9``
and ``COUNT = 2``, a shot with qubit 3 excited and qubit 9 not counts in bin
1, and a shot with both excited counts in bin 3. A leaked qubit has shot bit 0
there. In ternary mode the bin number is the sum over ``k`` below ``COUNT`` of
the state of qubit ``SEL[k]`` times ``3^k``, and a COUNT above 6 acts as 6, so
no bin past 728 is ever counted. With the same SEL and COUNT in ternary mode,
qubit 3 in state 2 and qubit 9 in state 1 count in bin 5, and both in state 2
in bin 8.

The mode, SEL and COUNT are taken together once per shot, when the shot starts
to be counted, so a shot never mixes two settings. A HIST_CFG write applies
whole to the shots that start to be counted after its write cycle (a shot that
starts in that cycle uses the old or the new setting, whole) and clears
nothing, so the host normally writes HIST_CFG and then CLEAR. A mode change
does not move counts between bins.

IQ sums
~~~~~~~

Each readout tone (qubit ``q``) sums the ``I`` and ``Q`` of its windows,
sign-extended to 64 bits, and counts them. Windows that report with the late or
gap flag are left out, and so are the windows of a lost shot (see Snapshots),
so the sums cover exactly the counted shots. A window belongs to the snapshot
that holds its shot, whenever it reports. So a window of the snapshot's last
shot that reports in the cycle of that shot's marker is in the snapshot, and a
window of the first shot after the boundary is in the next snapshot, even if
it reported before the boundary marker passed.

Snapshots
~~~~~~~~~

Writing TAKE to SNAPSHOT starts a snapshot. READY clears and BUSY is set. The
block first clears the histogram copy that held the previous snapshot, which
takes 512 cycles, and then chooses the boundary ``E``. If both feedlines have
passed the same number of markers ``N`` and no window that belongs to a shot
after marker ``N``, by line order, has reported on either feedline, ``E = N``.
Otherwise ``E`` is two more than the larger number of markers passed, counting
markers in that cycle, so the boundary is the second marker still to come on
the leading feedline. When shot ``E - 1`` has closed and has been counted, the
snapshot holds exactly the shots from the previous boundary (zero after
``rst_n``) to ``E - 1``, END reads ``E``, BUSY clears and READY is set.

A program that stops closes no further shot, so a boundary still to come could
wait for ever. When the boundary is chosen, or in any cycle while a snapshot
waits for its boundary, if the core is STOPPED or HALTED, the block is drained
(STATUS.DRAINED) and both feedlines have passed the same number of markers
``N``, the boundary becomes ``E = N``. Windows that reported after marker ``N``
belong to a later shot and so to the next snapshot. The snapshot then
completes as soon as shot ``N - 1`` is counted, at once if it already is. For
example, a program that measures after its last QSHOT and halts leaves those
windows for the next snapshot, and a TAKE after the halt returns the shots up
to that QSHOT.

Writing CLEAR does the same, but the shots up to the boundary are discarded
and READY stays clear, while END still reads the boundary. TAKE and CLEAR in
one write act as CLEAR. A write of TAKE or CLEAR while BUSY is set is ignored.
END reads zero while BUSY is set and otherwise the boundary of the last
request. The other snapshot words (SNAP_SHOTS, EXCITED, LEAKED, the IQ words
and the histogram window) read zero while READY is clear.

Counting takes one shot a cycle, and at worst one in two cycles when
consecutive shots fall into different bins with the same bin bit 0. A feedline
holds the states of up to 16 shots that it has closed but that are not counted
yet, because the other feedline has not closed them or counting is behind. A
shot whose marker passes while its feedline already holds 16, or while an
earlier shot of that feedline is lost and not yet counted, is lost. A lost shot
closes as usual and counts in LOST, but not in the excited or leaked counts,
the histogram or the IQ sums. In every snapshot
``COUNTED + LOST`` is END less the previous boundary.

All counts, bins, COUNTED, LOST and END are 32 bits and wrap modulo 2^32, and
the I and Q sums wrap modulo 2^64.

``rst_n`` zeroes the statistics, the snapshot, HIST_CFG, READY and BUSY, and
the block then clears both histogram copies in 512 cycles. Shots that close
meanwhile wait and are counted afterwards, within the 16-shot limit above. A
TAKE or CLEAR written meanwhile starts its own clear when that clear ends. A
core reset keeps the statistics, the snapshot, HIST_CFG and a snapshot in
progress with its boundary. It drops each feedline's open shot, windows that
reported ahead for the shot after it, and the shots that only one feedline has
closed, as for SHOT_COUNT. A dropped shot counts nowhere: not in the shot
states, the excited or leaked counts, the histogram, COUNTED or LOST, or the
IQ sums. Its shot
number is used again by the shot that closes next, which is counted as usual.
For example, if feedline 0 has passed marker 7 and feedline 1 has not, a core
reset drops shot 7, and a snapshot with boundary 8 taken after the program
reruns holds the rerun's shot 7 and nothing of the dropped one. The same holds
for any lead. If feedline 1 waits at marker 7 behind a 4,096-sample window
while feedline 0 passes markers 7, 8 and 9, a core reset drops shots 7 to 9
and none of their windows is in a later snapshot.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x120
     - HIST_CFG
     - RW
     - [39:0] SEL, ten qubit numbers, ``SEL[k]`` at ``[4k+3:4k]``,
       [43:40] COUNT, [48] TERNARY
   * - 0x128
     - SNAPSHOT
     - RW
     - Write: [0] TAKE, [1] CLEAR (write 1). Read: [0] READY, [1] BUSY,
       [63:32] END
   * - 0x130
     - SNAP_SHOTS
     - RO
     - [31:0] COUNTED (shots counted), [63:32] LOST
   * - 0x200 + 8q
     - EXCITED[q]
     - RO
     - [31:0] shots with qubit ``q`` in state 1
   * - 0x300 + 8q
     - LEAKED[q]
     - RO
     - [31:0] shots with qubit ``q`` in state 2
   * - 0x400 + 0x20q
     - IQ_I[q]
     - RO
     - [63:0] sum of ``I`` of readout tone ``q``
   * - 0x408 + 0x20q
     - IQ_Q[q]
     - RO
     - [63:0] sum of ``Q``
   * - 0x410 + 0x20q
     - IQ_WINDOWS[q]
     - RO
     - [31:0] windows summed

Bin ``b`` of the snapshot is the 32-bit word at ``0x06000 + 4b``, so the 64-bit
word at ``0x06000 + 8w`` holds bin ``2w`` in its low half and bin ``2w + 1`` in
its high half.

Shots and commits
-----------------

QSHOT writes a shot marker into both acquisition queues at the cursor. A
shot closes when both feedlines' markers have passed every window queued
before them. A marker never passes an event queued before it on its
acquisition queue, whatever their times, so such a window belongs to the shot
that the marker closes, and two markers at one time close two shots.
Then issue sets the cursor to the later of the cursor and
``TIMEBASE + 192``, taking the timebase of the cycle in which issue leaves the
boundary. In that cycle REBASE takes the new cursor and its count steps by
one, also when the cursor does not move. RUN sets REBASE to CURSOR_START with
a count of zero in the cycle the run takes effect, and a RUN wins over a
boundary left in the same cycle. A host that polls REBASE while the program
runs can tell from the count which boundary each value belongs to. A read in
the cycle of an update returns either value. Before issue leaves a boundary,
it stalls while fewer credits are free than RECORD_CFG asks, and while a
commit is pending it stalls until the block's timeline is drained, the commit
copy runs and the version steps.

A RUN can take effect while issue still holds quantum entries of the previous
program, for example a boundary waiting for record credits after that program
halted, with more entries behind it. Those entries are expanded first, in
order, on the previous program's cursor, and such a boundary still waits for
credits and any pending commit and still re-bases that old cursor. It leaves
REBASE unchanged, so after a RUN REBASE shows only the new program's
boundaries (count 1 for its first QSHOT). Issue loads the cursor with
CURSOR_START only when the last old entry and boundary have left, and the new
program's entries wait in the FIFO until then. Their times are counted from
CURSOR_START whatever the wait was, so a long wait can make them late, and a
wait of seconds loads CURSOR_START in the pulled form of Clock, reset and
time. A host
that wants no such wait starts the next program only after DRAINED is set.

A commit copies the shadow calibration to the active copy: the registers at
once and the opcode table one entry a cycle, then the version increments.
While the copy runs (COPY_BUSY), quantum issue does not expand, in every core
state and through a core reset, and host writes to the shadow copy and the
opcode table wait (the AXI write is not completed). Reads of the opcode table
wait the same way, and reads of the calibration registers are served during
the copy. A copy starts in a cycle ``S`` and COPY_BUSY is set from ``S + 1``.
The new register values are active from ``S + 2``, and opcode table entry
``k`` from ``S + 3 + k``. With the block drained and the core STOPPED or
HALTED, ``S`` is the cycle after the write cycle of the COMMIT (see Write
timing). A shadow write that
reaches the calibration bank in ``S`` or earlier is part of the new version,
and one that reaches it later waits and lands after the copy. So a shadow write sent
before a COMMIT is always in the version that commit makes, and on a drained,
stopped block a shadow write right behind the COMMIT is not. A commit
requested while the core is STOPPED or HALTED waits
for the block to drain and then takes effect. A pulse or window always runs
with one version, and records carry it.

Flux filter settings take part in a commit like every other register, with
two additions. A shadow write to a channel's FILTER, TAPS or SECTION register
sets that channel's bit in FILTER_DIRTY, whatever its byte strobes, and the
copy that takes the write clears the bit in ``S``. A write to the reserved
word of a channel sets nothing. A write that lands after ``S`` sets it again
for the next commit. A copy starts only in a cycle in which no channel is
both dirty and not settled (FILTER_SETTLING of that cycle), so no tail ever
runs on two coefficient sets. A filter write that reaches the bank in ``S``
itself counts as dirty for that check. Channels that are not dirty never
delay a commit, whatever their tails, and the wait is bounded by the settle
time of the dirty channels under their active settings. For example, if
channel 3 is dirty and settles from cycle ``F`` on, FILTER_SETTLING clears
in ``F + 1`` and, if nothing else holds the commit, ``S`` is ``F + 1``. In
``S + 2`` every dirty channel whose filter is enabled in the new version is
loaded (see Predistortion filter).

A shadow write to SECTION[c][k] that reaches the calibration bank in cycle
``W`` makes the bank derive that section's coefficients with its one
multiplier in ``W + 1`` to ``W + 11``, from the pole and gain as that write
leaves them, whatever its byte strobes. A calibration or opcode-table write
that reaches the bank in those cycles waits and is performed in ``W + 12``,
so a second SECTION write right behind the first derives in ``W + 13`` to
``W + 23``. Writes to the active window and all reads are served as usual.
No copy starts in ``W`` to ``W + 11``, so ``S`` is ``W + 12`` at the
earliest and a copy always takes the finished coefficients of every SECTION
write in its version. A SECTION write and a start that fall in the same
cycle are resolved in favour of the write, and the copy waits.

Calibration registers
~~~~~~~~~~~~~~~~~~~~~

Offsets within the calibration shadow window (the active window has the same
layout).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x000 + 8j
     - TONE[j]
     - Tone ``j`` (0 to 31): [31:0] frequency, [47:32] amplitude (unsigned)
   * - 0x100 + 8c
     - FLUX[c]
     - Channel ``c``: [15:0] scale, [31:16] offset (signed)
   * - 0x180 + 8q
     - DISC[q]
     - Readout tone of qubit ``q``: [15:0] cos, [31:16] sin (signed), [63:32]
       threshold (signed)
   * - 0x200 + 0x40 c
     - FILTER[c]
     - Channel ``c``: [0] filter enable
   * - 0x208 + 0x40 c
     - TAPS_LO[c]
     - Taps ``H_0`` [15:0], ``H_1`` [31:16], ``H_2`` [47:32], ``H_3``
       [63:48] (signed)
   * - 0x210 + 0x40 c
     - TAPS_HI[c]
     - Taps ``H_4`` to ``H_7``, in the same places
   * - 0x218 + 0x40 c + 8k
     - SECTION[c][k]
     - Section ``k`` (0 to 3): [23:0] pole ``P``, [47:32] gain ``G``
       (signed)
   * - 0x600
     - FILTER_DIRTY
     - [15:0] channels whose filter registers were written since the copy
       that last took them (read only, shadow window only)
   * - 0x608
     - FILTER_SETTLING
     - [15:0] channels whose filter was not settled in the cycle before the
       read is served (read only, shadow window only)
   * - 0x610
     - DISC_MODE
     - [15:0] three-state mode, bit ``q`` for readout tone ``q`` (0 is
       two-state)
   * - 0x680 + 8q
     - DISC2[q]
     - Second line of readout tone ``q``: [15:0] cos2, [31:16] sin2 (signed),
       [63:32] threshold thr2 (signed)

All calibration registers and FILTER_DIRTY reset to zero on ``rst_n`` and
keep their values through a core reset, so every readout tone leaves
``rst_n`` in two-state mode. Offset 0x238 + 0x40 c is reserved.
The active window reads the registered pole and gain, not the derived
coefficients.

Example: the Bell-state program
-------------------------------

The unified quantum platform paper (Workflow Verification section, Table II)
prepares a Bell state with a Hadamard on qubit 0, a CNOT from qubit 0 to 1 and
a measurement of both qubits, each fetched after it. In this encoding the
Hadamard is a frame turn of pi plus a Y90 pulse, and the CNOT a Y-90 on the
target, a CZ flux pulse and a Y90 on the target. The opcode table for it is

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Entry
   * - 0x01
     - H
     - XY phase 0x8000, XY pulse of the Y90 envelope
   * - 0x02
     - Y90
     - XY pulse of the Y90 envelope
   * - 0x03
     - YM90
     - XY pulse of the Y-90 envelope
   * - 0x04
     - CZ
     - Flux pulse
   * - 0x10
     - MEAS
     - Readout-drive pulse and a window

and the program is::

    0x000  c8000001  QMASK   m0, 0x0001        ; q0
    0x001  c8200002  QMASK   m1, 0x0002        ; q1
    0x002  c0000000  QBUNDLE 1, wait 0
    0x003  01000000    H     m0
    0x004  c0000020  QBUNDLE 1, wait 32
    0x005  03000080    YM90  m1
    0x006  c0000020  QBUNDLE 1, wait 32
    0x007  04000000    CZ    m0
    0x008  c0000040  QBUNDLE 1, wait 64
    0x009  02000080    Y90   m1
    0x00a  c1000020  QBUNDLE 2, wait 32
    0x00b  10000000    MEAS  m0
    0x00c  10000080    MEAS  m1
    0x00d  a0200000  FMR     r1, q0
    0x00e  a0400001  FMR     r2, q1
    0x00f  44200000  SW      r1, 0(r0)
    0x010  44400004  SW      r2, 4(r0)
    0x011  fc000000  HALT

Both measurements share one bundle, so both windows start at the same sample
on feedline 0. Each fetch stalls until its window has been discriminated.
