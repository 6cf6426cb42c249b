Roanoke-QCP microarchitecture
=============================

``rqc_top`` holds ten units and the wiring between them. This page gives the
signals that pass between the units, so that each can be built and tested on
its own. Widths and fields come from ``rtl/rqc_defs.vh``. Signals named
``*_pulse`` are high for one cycle. Every unit output listed here is driven
from a register unless the table says otherwise.

Clocks and resets
-----------------

Every unit but the readout takes ``clk`` and ``rst_n``. The readout runs on
its lane clocks alone and resets with ``core_rst_n``. The units held by the
core reset take ``core_rst_n``, which is low while ``rst_n`` is low or
``CTRL.CORE_RESET`` is set (the host port drives it from a register). A unit resets its core-side
state when ``core_rst_n`` is low and its kept state only when ``rst_n`` is low.

Lane datapaths run on gated clocks from the power manager, ``lane_clk[n]``
for lane ``n``. The clock gate passes the rising edge that ends cycle ``c`` when
the lane enable is high in cycle ``c``, so a request presented in cycle ``c``
must raise the enable in that cycle. Phase accumulators and the units
outside the lanes run on ``clk``. The timeline, the power manager, the
calibration bank, the host port and the classical pipeline also gate their
own large register groups, as the power manager section describes.
``test_mode`` opens every gate. The top registers it once, with ``rst_n``,
before it fans out to the gates, and the units take that register.

Register bus
------------

The host port decodes AXI addresses and forwards accesses to the calibration
bank (calibration and opcode-table windows), results (results and histogram
windows), the timeline (``LANE_CNT``) and the power manager (``ACTIVITY``) over
one register bus with a request line and an acknowledge per target.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (host port)
     - Meaning
   * - ``rb_<t>_req``
     - out
     - One-cycle request to target ``t`` (``cal``, ``res``, ``tl``, ``pwr``)
   * - ``rb_we``, ``rb_addr[19:0]``, ``rb_wdata[63:0]``, ``rb_wstrb[7:0]``
     - out
     - Shared, stable from the request until the acknowledge
   * - ``rb_<t>_ack``
     - in
     - One-cycle acknowledge, one or more cycles after the request
   * - ``rb_<t>_rdata[63:0]``
     - in
     - Read data, valid with the acknowledge

A write is acknowledged with zero read data. One access is outstanding at a time. ``rb_addr`` is the full byte address of
the 64-bit word. A target may hold its acknowledge back (the calibration bank
does so for shadow writes during a commit copy). The port keeps the engine and
target of the outstanding access as one-hot selects that are empty while the
bus is free, so an acknowledge reaches the engines through a single AND-OR.

Lane memory bus
---------------

Envelope and weight RAMs sit in the lanes, on lane clocks. The host port
builds 128-bit words and sends them on one bus.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``lmem_req``
     - One-cycle request
   * - ``lmem_we``
     - Write
   * - ``lmem_sel[6:0]``
     - 0 to 63: tone envelope bank ``sel & 1`` of global tone ``sel >> 1``;
       64 to 79: flux channel ``sel - 64``; 80 to 95: weights of readout tone
       ``sel - 80``
   * - ``lmem_addr[7:0]``, ``lmem_wdata[127:0]``
     - RAM address and data
   * - ``lmem_rdata_<unit>[127:0]``
     - Read data from each lane unit, valid exactly two cycles after the
       request and zero otherwise; the host port ORs them and registers the
       result

The host port only sends on this bus while the block is drained. The power
manager opens the selected lane's clock in the request cycle and the two
cycles after it.

Host port
---------

``rqc_host_port #(AXI_ID_WIDTH, TONE_LINES)`` contains the AXI slave, the
control and status registers, the program RAM and the scratchpad, and it is
the master of the register bus and the lane memory bus.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Clocks
     - ``clk``, ``rst_n``, ``test_mode``
   * - AXI
     - ``s_axi_*`` as the top-level ports, and ``irq``
   * - Program fetch
     - in ``prog_rd_en``, ``prog_rd_addr[13:0]``; out ``prog_rd_data[31:0]``
       (one cycle after the request, held)
   * - Scratchpad
     - in ``spad_req``, ``spad_we``, ``spad_addr[9:0]`` (word),
       ``spad_wdata[31:0]``; out ``spad_rdata[31:0]`` (one cycle after, held).
       The pipeline always wins; host accesses wait
   * - Control out
     - ``run_pulse``, ``stop_pulse``, ``start_pc[13:0]``, ``core_rst_n``,
       ``commit_pending``, ``sync_arm``, ``epoch[47:0]``, ``gate_force``,
       ``record_reserve[5:0]``, ``drained``, ``late_clear``
   * - Status in
     - ``core_state[1:0]``, ``halt_pc[13:0]``, ``halt_cause[3:0]``,
       ``issue_idle``, ``timeline_empty``, ``lane_busy[23:0]``,
       ``results_busy``, ``copy_busy``, ``commit_done_pulse``,
       ``sync_done_pulse``, ``timebase[47:0]``, ``cursor_start[47:0]``,
       ``rebase[63:0]``, ``version[15:0]``, ``late_info[52:0]``
   * - Events in
     - ``err_set_classical[15:0]``, ``err_set_issue[15:0]`` and
       ``err_set_timeline[15:0]`` (each unit's event pulses, one bit per ERR
       bit), ``cut_set[6:0]`` (tone-synthesis lines 0 to 5, then flux),
       ``err_info_pulse`` with ``err_info[12:0]`` (``[3:0]`` qubit,
       ``[12:8]`` lane), ``sat_set[21:0]``
   * - Register bus
     - out ``rb_cal_req``, ``rb_res_req``, ``rb_tl_req``, ``rb_pwr_req``,
       ``rb_we``, ``rb_addr[19:0]``, ``rb_wdata[63:0]``, ``rb_wstrb[7:0]``;
       in ``rb_<t>_ack`` and ``rb_<t>_rdata[63:0]`` per target
   * - Lane memory bus
     - out ``lmem_req``, ``lmem_we``, ``lmem_sel[6:0]``, ``lmem_addr[7:0]``,
       ``lmem_wdata[127:0]``; in ``lmem_rdata_tone[TONE_LINES*128-1:0]``
       (tone-synthesis line ``l`` at ``[128l+127:128l]``, XY lines 0 to 3 and
       readout-drive lines 4 and 5), ``lmem_rdata_flux[127:0]``,
       ``lmem_rdata_readout[127:0]``

``drained`` is ``core_state != RUNNING``, ``issue_idle``,
``timeline_empty``, no ``lane_busy`` and not ``results_busy``, registered,
and it is held low in the ``run_pulse`` cycle and while the port's running
flag is set, so it falls in the cycle a RUN takes effect.
``core_rst_n`` is a register, so it rises one cycle after ``rst_n`` does and
falls in the cycle after CTRL.CORE_RESET is written. While CORE_RESET is set
the port reports the core as STOPPED itself. ``run_pulse`` is sent only for a
RUN without STOP or CORE_RESET while the core is not RUNNING, and
``stop_pulse`` only for a STOP without RUN while it is RUNNING.
``commit_pending`` falls in the cycle after ``commit_done_pulse`` unless
COMMIT was written during the copy, and ``sync_arm`` falls in the cycle after
``sync_done_pulse``. ``late_clear`` is high in the cycle of a write of one to
ERR.LATE, not registered, so it meets the ERR.LATE pulse of the same cycle.
``commit_done_pulse`` and ``sync_done_pulse`` set ERR.COMMIT_DONE and
ERR.SYNC_DONE, any ``cut_set`` bit sets ERR.CUT, and any ``sat_set`` bit sets
ERR.SAT.

The event vectors come straight from the units, and the top level puts no
gate between them and the port. The port takes from each vector only the bits
that unit reports (HALT, ILLEGAL and SPAD from the classical pipeline,
DUP_QUBIT and RECORD_DROP from quantum issue, LATE, UNRESOLVED, REPLACED,
WINDOW_GAP and SYNC_IGNORED from the timeline) and merges them next to the
sticky register, so every other bit is a constant there. The timeline's
SYNC_DONE bit is left out because it is the same register as
``sync_done_pulse``.

The AXI engines check program accesses against a registered running flag,
which is set in the cycle ``run_pulse`` reaches the core and drops with a
STOP, but one cycle after a halt, because a halt is only seen from
``core_state``. In the ``run_pulse`` cycle the port also reports the core as
RUNNING and takes a STOP, since the core's own state follows a cycle later. Each AXI
channel passes a small flop FIFO that keeps its entries in place behind read
and write pointers, so a late push or pop only reaches the pointers and the
write enables, not every stored bit. The head is an AND-OR over the entries.
The ready and valid outputs are gated by ``rst_n``, so nothing is accepted or offered in any reset cycle and an
address is accepted in the first cycle after it. The write engine runs one beat
a cycle into the CSRs and the lane memory bus, and one 32-bit word a cycle
into the program RAM and scratchpad; a word with a partial strobe takes a
read, a cycle for the merge and a write, and starts again from the read if the
pipeline stores to that word in between. The read engine issues one access a
cycle. CSR and RAM data return one cycle after issue and lane memory data four
cycles after, and an access only issues when its data cannot arrive before
that of an earlier one. A register bus access waits until the earlier read
data has arrived. LANE_CNT and ACTIVITY writes are dropped in the port.

The lane memory read takes one cycle for the bus request register, two in the
lane and one more for a register that holds the OR of the lanes' read data.
That register sits behind its own clock gate, which opens in the cycle the
data arrives. The lanes' data comes from registers in other units, and it
goes into this register before any mux of the read engine, so the path
between the units holds nothing but the OR. The R FIFO has six entries. A
beat takes its credit at issue and gives it back when the master takes the
beat, so a credit is held for six cycles at the least (issue, four cycles to
the FIFO and the cycle the beat leaves), and six entries keep a lane memory
burst at one beat a cycle.

Calibration bank
----------------

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Clocks
     - ``clk``, ``rst_n``, ``test_mode``
   * - Register bus
     - in ``rb_cal_req``, ``rb_we``, ``rb_addr[19:0]``, ``rb_wdata[63:0]``,
       ``rb_wstrb[7:0]``; out ``rb_cal_ack``, ``rb_cal_rdata[63:0]``
   * - Commit
     - in ``commit_pending``, ``core_running``, ``issue_at_shot``,
       ``timeline_drained``; out ``copy_busy``, ``commit_done_pulse``,
       ``version[15:0]``
   * - Opcode read
     - in ``op_rd_en``, ``op_rd_addr[7:0]``; out ``op_rd_data[255:0]`` one
       cycle later
   * - Active values
     - out ``tone_freq[32*32-1:0]``, ``tone_freq_load``,
       ``tone_amp[32*16-1:0]``,
       ``flux_scale[16*16-1:0]``, ``flux_offset[16*16-1:0]``,
       ``disc_cos[16*16-1:0]``, ``disc_sin[16*16-1:0]``,
       ``disc_thr[16*32-1:0]``, ``disc_mode[15:0]``,
       ``disc2_cos[16*16-1:0]``, ``disc2_sin[16*16-1:0]``,
       ``disc2_thr[16*32-1:0]``
   * - Flux filters
     - in ``filter_settling[16]``; out ``filter_enable[16]``,
       ``filter_taps[16*8*16]``, ``filter_on[16*4]``,
       ``filter_coef_a[16*4*8*32]``, ``filter_coef_b[16*4*4*25]``,
       ``filter_tap_sum[16*19]``, ``filter_load[16]``

A commit starts when ``commit_pending`` and ``timeline_drained`` are high,
either the core is not running or issue is stalled at a shot boundary
(``issue_at_shot``), and the filter registers do not hold it (below).
``timeline_drained`` is ``timeline_empty``, no ``lane_busy``, not
``results_busy``, and issue either idle or stalled at a shot boundary.

If the start condition holds in cycle ``S``, ``copy_busy`` is high from
``S + 1`` to ``S + 257``. The registers are copied at the end of ``S + 1``.
Shadow table entry ``k`` is read in cycle ``S + 1 + k`` and written into the
active table in the next cycle. The version steps and ``commit_done_pulse``
is high in ``S + 258``, and a new commit can start from ``S + 259``. A
register bus access performed in ``S`` or earlier is part of the copy.

Every active value but ``tone_freq`` comes straight from an active register.
The frequencies feed the phase adders of tone synthesis and readout, so they
must reach those units' adders from a register at the unit's own boundary.
The bank therefore shows each frequency one cycle ahead. In every cycle
``n`` in which ``rst_n`` is high, ``tone_freq`` equals the active frequency
that the interface specification gives for cycle ``n + 1``. It is the shadow
frequency in ``S + 1``, muxed from the registers by the copy strobe, and the
active register in every other cycle. ``tone_freq_load`` comes from a
register and is high in ``S + 1`` alone. Every receiver follows one rule:

- it registers ``tone_freq`` once, in a cycle with ``tone_freq_load`` high;
- the register sits behind a clock gate whose enable is ``tone_freq_load``
  or ``rst_n`` low;
- it is reset to zero by ``rst_n`` alone and keeps its value through a core
  reset, like the active copy.

The receiver's register then holds the active frequency of every cycle. For
example, a commit that starts in ``S`` shows the new frequency on
``tone_freq`` in ``S + 1``, the receivers take it at the end of that cycle,
and the accumulators step by it for the first time from ``S + 2`` to
``S + 3``, as they did when they read the active register itself. The active
window reads the active registers, so it returns the new frequency from
``S + 2`` as before. Tone synthesis and the acquisition tones of readout
(``readout_freq`` at the top level) are the receivers.

The bank acknowledges a register access one cycle after the request and an
opcode-table read two cycles after. Shadow writes and opcode-table reads that
arrive while ``copy_busy`` is high are performed, and acknowledged, after the
copy. The active opcode table is written only under ``copy_busy``, and issue
must not raise ``op_rd_en`` then.

The three-state registers live in ``rqc_calib_regs`` beside DISC and behave
like it. DISC_MODE keeps 16 bits and DISC2 one 64-bit word per readout tone,
each in a shadow and an active copy, and the copy takes them at the end of
``S + 1`` with the other registers, so the readout sees a new mode and second
line from ``S + 2``. ``disc_mode`` has bit ``q`` for readout tone ``q``, and
``disc2_cos``, ``disc2_sin`` and ``disc2_thr`` are packed as ``disc_cos``,
``disc_sin`` and ``disc_thr`` are (tone ``q`` at ``[16q +: 16]`` and
``[32q +: 32]``). The top level slices them for the readout tones it builds,
as it does the first line. Both copies together hold 2,080 flop bits. The
DISC_MODE and DISC2 shadow copies each have a clock gate that opens for a host
write to them, and their active copies share a gate of their own that opens
with the copy strobe.

Flux filter registers
~~~~~~~~~~~~~~~~~~~~~

``rqc_calib_filter`` holds the filter rows of the calibration window, one
``rqc_calib_filter_channel`` per channel and the derivation unit
``rqc_calib_derive``. A channel keeps its enable, its eight taps and, per
section, the pole and gain and a derived store with ``A_2`` to ``A_8`` and
``B_1`` to ``B_4``, in a shadow and an active copy. ``A_1`` is not stored,
because it is only the clamped pole shifted left by eight, so the active
side forms it from the active pole. The sum of the taps, which the filter
needs for its settled value, is added up from the shadow taps and registered
into the active copy with them. It covers the first ``FILTER_TAPS`` taps
only (a parameter of the bank that ``rqc_top`` passes down), so a reduced
filter settles to its own steady state. The active copy drives the flux unit.

.. list-table::
   :header-rows: 1

   * - Output
     - Layout
   * - ``filter_enable``
     - channel ``c`` at bit ``c``
   * - ``filter_taps``
     - ``H_j`` of channel ``c`` at ``[(8c + j) * 16 +: 16]``
   * - ``filter_on``
     - section ``k`` of channel ``c`` at bit ``4c + k``, high when its
       active gain is nonzero (combinational)
   * - ``filter_coef_a``
     - ``A_m`` at ``[((4c + k) * 8 + m - 1) * 32 +: 32]``; ``A_1`` is
       combinational from the active pole
   * - ``filter_coef_b``
     - ``B_m`` at ``[((4c + k) * 4 + m - 1) * 25 +: 25]``
   * - ``filter_tap_sum``
     - ``D``, the signed sum of the channel's taps, at ``[19c +: 19]``
   * - ``filter_load``
     - one-cycle pulse in ``S + 2`` for every channel dirty at the start

A SECTION write merges its strobed bytes into the shadow pole and gain once,
and the same merged value goes to the register and to the derivation, which
starts in the next cycle. The derivation has one 33 x 25 signed multiplier and
one rounding adder, and it runs eleven steps, one product a cycle, in the
order ``B_1``, ``A_2``, ``B_2``, ``A_3``, ``B_3``, ``A_4``, ``B_4``, ``A_5``,
``A_6``, ``A_7``, ``A_8``. Each gain step uses the ``A`` that the operand
register holds at that moment, so no coefficient is read back from the store.
The kind of the next step and its second operand are registered a cycle
ahead, so the multiplier starts from flops, and every result goes through a
register before it fans out to the stores of all 64 sections. For a SECTION
write performed in ``W`` the steps run in ``W + 1`` to ``W + 11``
(``deriving``) and the store is written in ``W + 2`` to ``W + 12``, which is
still ahead of the earliest register copy at the end of ``W + 13``.

The loop from the operand register through the multiplier and the rounding
adder back into it is the bank's worst path. In ``make synth-module
MODULE=rqc_calib_bank MODULE_LIST=rtl/rqc_calib_bank.f`` (192,885 cells,
58,238 flop bits) it meets 360 MHz by 11 ps in the synthesis estimate of the
layout and misses by 205 ps with ideal clocks and wires by fan-out (total
negative slack 673 ps, all of it on that loop). With the result written
straight into the stores the same run missed by 133 ps with a total of
55,898 ps over the store inputs. The bank is not laid out at this size.
The product is exact, and the rounding constant is ``2^23`` for a pole step
and ``2^22`` for a gain step. A pole of ``exp(-1/2880)`` (2 us), for
example, is ``P = 0xFFE940`` and gives ``A_1 = 0xFFE94000`` and
``A_2 = 0xFFD28206``.

While the derivation runs (``deriving``), shadow and opcode-table writes are
held like writes during a copy, and reads go ahead. The commit start is held
by ``commit_hold``, which is the OR of ``deriving``, a SECTION write performed
in that cycle, and a channel that is both dirty and settling. A write
performed in ``S`` is part of the copy, so its channel counts as dirty for the
settle check and for the load, although the dirty bits clear in ``S``.

A filter write to channel ``c`` sets ``dirty[c]`` (FILTER_DIRTY). In the
start cycle the dirty bits, with the writes of that cycle, move into a load
register and clear, and in ``S + 2`` they leave as ``filter_load``, the cycle
in which the active settings copied at the end of ``S + 1`` are first seen.
The flux unit ignores the pulse on a channel whose filter is disabled.
FILTER_SETTLING reads ``filter_settling`` as it is in the cycle the read goes
ahead.

Classical pipeline
------------------

``rqc_classical #(PC_W, SPAD_ADDR_W)`` is the five-stage pipeline. All of its
state is core-side, so it resets on either reset.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Resets and test
     - ``rst_n``, ``core_rst_n``, ``test_mode``
   * - Control
     - in ``run_pulse``, ``stop_pulse``, ``start_pc[13:0]``; out
       ``core_state[1:0]``, ``halt_pc[13:0]``, ``halt_cause[3:0]``,
       ``halt_pulse``, ``err_set[15:0]`` (bits HALT, ILLEGAL, SPAD)
   * - Program fetch
     - out ``prog_rd_en``, ``prog_rd_addr[13:0]``; in ``prog_rd_data[31:0]``
   * - Scratchpad
     - out ``spad_req``, ``spad_we``, ``spad_addr[9:0]``,
       ``spad_wdata[31:0]``; in ``spad_rdata[31:0]``
   * - Issue FIFO
     - out ``m_qi_valid``, ``m_qi_kind[2:0]``, ``m_qi_data[31:0]``; in
       ``m_qi_ready``
   * - Result fetch
     - in ``issue_idle``, ``issued_count[16*8-1:0]``,
       ``result_reg[16*16-1:0]``

FIFO kinds: ADVANCE (data is the wait in samples, and starts a bundle), OP
(the operation word), MASK (``[18:16]`` register, ``[15:0]`` value), SHOT,
HALT. SHOT and HALT carry zero data.

IF presents ``pc_reg`` to the program RAM and the word arrives in ID in the
next cycle. While ID is stalled we drop ``prog_rd_en`` and rely on the RAM
holding its read data, which is why ``prog_rd_en`` is the one output that is
not a register. ID decodes, reads the registers (with the write-back value
bypassed) and counts the operation words after a bundle header, so those are
never decoded by their major opcode. EX forwards from MEM, then WB, and is the
commit point: branches, jumps and LOOP redirect from there (the new PC is
registered, so a taken one costs two cycles), loop counters are written there,
and illegal words and bad scratchpad addresses halt there, so nothing after
the halting instruction has any effect. MEM sends the scratchpad request, and
a load's data is taken from ``spad_rdata`` in WB. A load followed at once by
a use of its result holds ID for two cycles. The link value of JAL and JALR is
``(PC + 1) mod 16384``.

Each stage is one register-to-register step at 360 MHz. IF holds the PC
increment and the redirect mux. ID holds the decoder, the register read with
the write-back bypass, the branch target add and the load interlock. EX holds
the forwarding muxes, the ALU, the branch compare, the loop counter read and
the scratchpad address check, and ends in the commit and hold decision that
enables every ID-to-EX register, so it is the longest stage. MEM and WB only
register. The scratchpad data arrives late in WB, straight from the RAM
through the host port, so we write it back and bypass it into ID but never
forward it into EX. Forwarded, it ran through the ALU into the address check
and the halt decision, which was the worst path of the unit. The price is the
second interlock cycle after a load. Branch feedback keeps its cycles: FMR
takes the result register in EX, and a branch right after it gets the value
forwarded from MEM. A halt also stays off the ID-to-EX enables. It does not
flush the front in its own cycle, the next instruction enters EX and is
dropped there, because nothing commits once the core has left RUNNING, and
the front is cleared in the cycles that follow.

Quantum instructions leave EX into the ``m_qi_*`` output register, and EX
holds while that register is full and not taken. FMR holds in EX until the
output register is empty, ``issue_idle`` is high and the qubit's completed
count ``result_reg[16q+15:16q+8]`` equals ``issued_count[8q+7:8q]``. Then
``rd`` takes the whole 16-bit result register.

STOP discards the instructions in IF, ID and EX (EX included, even one that
is waiting) and lets MEM and WB finish. An entry already in the output
register is still handed to issue. The "must be zero" fields of ALU, shift
and LUI words make the word illegal.

Quantum issue
-------------

``rqc_quantum_issue`` holds the issue FIFO, the mask registers, the cursor
and the issued-measurement counts, and expands one operation step a cycle.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Resets
     - ``rst_n``, ``core_rst_n``, ``test_mode``
   * - FIFO
     - in ``s_qi_valid``, ``s_qi_kind[2:0]``, ``s_qi_data[31:0]``; out
       ``s_qi_ready``
   * - Opcode read
     - out ``op_rd_en``, ``op_rd_addr[7:0]``; in ``op_rd_data[255:0]``
   * - Queues
     - out ``m_q_valid[23:0]``, ``m_q_entry[24*128-1:0]``; in
       ``m_q_ready[23:0]``, ``m_q_spare[23:0]``, ``m_q_release[23:0]``.
       Valid is raised only on queues that are all ready in that cycle, and
       every valid entry is taken
   * - Control
     - in ``run_pulse``, ``timebase[47:0]``, ``copy_busy``,
       ``commit_pending``, ``credits_free[5:0]``, ``record_reserve[5:0]``;
       out ``issue_idle``, ``issue_at_shot``, ``issued_count[16*8-1:0]``,
       ``cursor_start[47:0]``, ``rebase[63:0]`` (the REBASE register),
       ``credit_take[1:0]`` (one bit per feedline window written this cycle)
   * - Events
     - ``err_set[15:0]`` (bits DUP_QUBIT and RECORD_DROP),
       ``err_info_pulse`` with ``err_info[12:0]`` (DUP_QUBIT only: the lowest
       shared qubit, lane field zero)

Entries wait in a 16-entry FIFO built on ``rqc_ram_1r1w``, with the oldest
read ahead into the RAM's output register. An entry pushed in cycle ``t`` is
at the head in ``t + 2``. Dispatch takes one entry a cycle: ADVANCE adds to
the cursor and starts a new bundle for the duplicate check, MASK writes a
mask register, HALT is dropped, and an operation resolves its mask, is
dropped whole if it shares a qubit with an earlier kept operation of its
bundle, and otherwise reads the opcode table. The table's data is used in the next
cycle, or copied into a hold register if expansion is still busy, because
the table does not hold its read data.

Expansion walks an operation's steps (phase updates, then pulses and
windows, with own-qubit conditionals split as the interface specification
says) and registers each step into an output stage that drives
``m_q_entry``. ``m_q_valid`` and ``credit_take`` are the output stage's
lanes gated by "every one of them is ready" and so are not registers, and
``op_rd_en`` is dispatch's decision in the same cycle. ``issue_idle`` is the
AND of registered flags (FIFO empty, no operation looked up or being
expanded, no shot boundary in progress), so it falls in the cycle after a
push. A window's time is the cursor plus the acquisition delay from the
table, which arrives late in the lookup cycle, so we add only the low ten bits
there and carry into the high bits when the step is registered.

The "ready" that the output stage waits for is issue's own copy of each
queue's ready, a register in ``rqc_issue_expand``, so the write decision does
not start at the timeline's register across the unit boundary. The queue
tells us a cycle ahead what its ready will be: the copy takes ``m_q_release
| m_q_spare | (m_q_ready & ~m_q_valid)``, where ``m_q_spare`` is the queue's
registered flag for two entries or more free and ``m_q_release`` is its head
leaving in this cycle. That is the queue's own next ready in every case (a
release frees an entry, two free entries survive one write, and otherwise
the queue stays as it is unless we write into its last entry). Both copies
leave reset low, and in the first cycle after it the queue's spare flag is
already set, so the copy rises in the same cycle as the queue's ready. The
issue checker compares the two from the second cycle after a reset, and the
queue proof shows that the rule is exact.

Windows are never conditional and are written whole, in the first pulse
step of their operation, because a muted window would leave a counted
measurement that never completes. Their length field is ``ACQ_LEN`` raised
to at least 31.

The entry's COND_SET (bits [6:5]) travels with the operation from the lookup
stage, through the hold register when expansion is busy, to the output
stage. It is written into bits [52:51] of every pulse and phase update of
the operation, conditional or not, on all three kinds of line and in every
step of an own-qubit split, and windows and markers carry zero there. Issue
passes the value on as it is, so the reserved value 3 reaches the queues and
the arm stage reads it as {1}. Issued counts step when an operation enters expansion, so
its own conditions see the counts from before its measurement. A window's
credit bit is decided in its write cycle from ``credits_free`` (feedline 0
first), so the results unit must count this cycle's ``credit_take`` in the
next cycle's ``credits_free``.

At QSHOT the markers go out like a step, dispatch stops until they are
written, and issue then raises ``issue_at_shot`` until ``credits_free`` is
at least ``record_reserve``, ``commit_pending`` is low and ``copy_busy`` is
low. A ``record_reserve`` above 32 is taken as 32, the number of record
credits. In the cycle it leaves, the cursor becomes the later of itself and
the timebase plus 192 (four times the rebase lead). Later means a positive
difference as a signed 48-bit number, so the boundary works across the wrap
of the timebase. The compare uses a copy of the timebase registered one cycle
earlier plus 196, which is the same value.

A program that falls behind, or spins in a classical loop, can leave the
cursor behind the timebase for longer than 2^47 samples, and then the sign of
the difference turns round, both at the boundary and for the events placed
at the cursor. So issue keeps the cursor near. It takes bits 47:32 of the
timebase minus those of the cursor as a 16-bit number, and while that lies
between 3 and 2^15 - 1 it writes the timebase's bits minus two into the
cursor's upper bits, with any wait of the cycle added by the cursor's one
adder. The timebase's upper bits step by one, so the difference never
jumps past that range, and the cursor stays between 2^32 and 2^34 samples
behind however long the program idles. Events placed there are late, as they
were, and the boundary compare stays right. CURSOR_START can wait just as
long behind old entries, so ``start_behind_reg`` records, while a RUN is
held, that it has been left far behind, and the RUN then loads it with the
same upper bits. A SYNC can move the timebase
anywhere, but it is honoured only with the core stopped or halted, so a RUN
loads the cursor before the next event.
The CURSOR_START and REBASE registers sit in issue, next to the cursor, so
they change on the same edge, but they are reset by ``rst_n`` alone. ``issue_at_shot`` is the
state register itself, so a commit that sees it high can rely on issue still
being there. Nothing is looked up or written
while ``copy_busy`` is high. The copy must start only while ``issue_at_shot``
or ``issue_idle`` is high, or an operation already looked up would play
under the new version.

``run_pulse`` must be high only in the cycle a RUN takes effect (core not
RUNNING, no STOP or CORE_RESET in the same write), because issue captures
``timebase + 192`` in CURSOR_START on every pulse. At the pulse issue counts
the entries still in the FIFO, plus one that the pipeline has offered since an
earlier cycle, as the previous program's, and marks a boundary in progress as old. The old
entries dispatch on the old cursor, an old boundary leaves REBASE alone, and
the new program's head waits until the count is zero and no boundary is in
progress. Then CURSOR_START is copied into the cursor, and ``issue_idle`` stays
low until that copy is done. With nothing left over this takes one cycle after
the pulse, well before the pipeline's first entry arrives.

Three clock gates in issue stop registers that have nothing to do. The
FIFO's RAM is clocked while an entry is offered or stored, the mask registers
and issued counts while a mask write is dispatched or an operation sits in
the lookup stage, and the lookup hold registers while a fresh lookup sits
there. Two more gates stop the expansion stages' fields: the operation
stage's while it holds an operation or is offered one (a load or a step),
and the output stage's while the operation stage holds one (only a step
loads it). Each enable covers its registers' load conditions, the commit
proof in ``formal/`` shows that nothing behind a shut gate would have
changed, and ``rqc_issue_gate_twin`` repeats that in every simulation with
issue.

A layer of one mask write and a bundle of four single-step operations takes
six cycles at dispatch and four at expansion, so layers are sustained every
six cycles from fetch to queue write. The first queue write follows the
first fetch of a program by 10 cycles.

Timeline
--------

The timeline holds the timebase, SYNC, the 24 queues and the 24 arm stages.
The arm stages decide conditions in cycle ``C - 10`` and present merged events
to the lanes in cycle ``C - 8`` from registers on ``clk``. Queue storage, arm
slots and the lane counters sit behind clock gates of their own (see Power
manager).

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Resets and test
     - ``rst_n``, ``core_rst_n``, ``test_mode``
   * - Queues
     - in ``s_q_valid``, ``s_q_entry``; out ``s_q_ready``, ``s_q_spare``,
       ``s_q_release``
   * - Time
     - in ``sync_in``, ``sync_arm``, ``epoch``, ``drained``; out
       ``timebase[47:0]``, ``sync_clear_pulse`` (high in the cycle whose
       timebase is the new epoch), ``sync_done_pulse``
   * - Results
     - in ``result_reg[16*16-1:0]``
   * - Tone lanes
     - per tone ``t`` of a line, packed by global tone:
       ``tone_pulse_valid[32]``, ``tone_pulse_pos[32*2]``,
       ``tone_pulse_start[32*11]``, ``tone_pulse_len[32*12]``,
       ``tone_pulse_amp[32*16]``, ``tone_pulse_flat[32*12]``,
       ``tone_phase_valid[32]``, ``tone_phase_inc[32*64]`` (increment at
       position ``k`` in bits ``[16k+15:16k]`` of the tone's 64)
   * - Flux lanes
     - ``flux_pulse_valid[16]``, ``flux_pulse_pos[16*2]``,
       ``flux_pulse_start[16*11]``, ``flux_pulse_len[16*12]``,
       ``flux_pulse_amp[16*16]``, ``flux_pulse_flat[16*12]``
   * - Acquisition lanes
     - per readout tone ``q``: ``win_valid[16]``, ``win_pos[16*2]``,
       ``win_len[16*12]`` (length minus one, at least 31),
       ``win_wstart[16*10]``, ``win_late[16]``, ``win_gap[16]``,
       ``win_first[16]`` (lowest tone of its window event),
       ``win_mask[16*8]`` (the event's tone mask), ``win_credit[16]``,
       ``win_shot[16]``, ``win_time[16*48]`` (queued time),
       ``win_delay[16*11]`` (cycles after ``C - 8`` at which the window is
       shown, saturated at 2,047); per feedline ``marker_valid[2]``
   * - Power and status
     - out ``lane_wake_next[24]``, ``lane_wake[24]``, ``lane_start[24]``,
       ``timeline_empty``, ``late_info[52:0]``; in ``late_clear``
   * - Register bus
     - in ``rb_tl_req``, ``rb_addr``; out ``rb_tl_ack``, ``rb_tl_rdata``
   * - Events
     - ``err_set`` bits LATE, UNRESOLVED, REPLACED, WINDOW_GAP and
       SYNC_IGNORED, ``err_info_pulse`` with ``err_info``. SYNC_DONE goes out
       on ``sync_done_pulse`` alone, and its ``err_set`` bit is always clear

An event in the lane inputs in cycle ``E`` has cycle ``C = (timebase >> 2) +
8`` where ``timebase`` is the value in cycle ``E``. Data fields of the lane
inputs are valid only with their valid bit. ``tone_phase_inc`` is zero where
no update falls.

Queue and release
~~~~~~~~~~~~~~~~~

A queue is a 32-entry RAM followed by a fetch register and a head register,
so the head can be released every cycle. ``s_q_ready`` is low when 32 entries
are held (written and not yet released), and it is low in the first cycle
after a core reset. ``s_q_spare`` is a register that is high while at least
two entries are free, and high after a reset, and ``s_q_release`` is high in
each cycle in which the head is released. Issue keeps its own copy of
``s_q_ready`` from these two (see Quantum issue). The head is released when
its cycle is at most ``now + 20`` and its arm stage holds fewer than eight
entries at the start of the cycle. Entries that leave the arm stage in the
same cycle do not make room for it.

At release the queue judges lateness. An event is late when it is released
after ``C - 12`` or when its time is earlier than the time of the event
released just before it on the same queue, whatever that event was (late
events and markers included). Times are compared modulo 2^48, so we subtract
the two 48-bit times and take the sign bit of the difference. The last time
has a valid flag beside it, and the order check is skipped while the flag is
clear. Either reset and an honoured SYNC clear the flag, because the new epoch
may be lower.

The sign of the difference is right only while the two times lie within 2^47
samples, and a queue can idle longer than that. So the queue also clears the
flag once the timebase has left the last time far behind, in the sense of
the specification: bits 47:32 of the registered timebase minus those of the
last time, as a 16-bit number, lie between 2 and 2^15 - 1. The timebase has
then passed the time by more than 2^32 samples, so no event on time can be
earlier. The timeline hands every queue and window release those 16 bits
(``now_high``), which change once in 2^30 cycles, and the clear opens the
storage gate for its one cycle. The 16-bit subtractor switches only when the
last time or those bits change. Shot markers are never late. A late pulse or
phase update is counted at release, holds its arm slot until it leaves like
any other event and then plays nothing. Events of a kind the lane does not
play are dropped at release without a count: windows and markers on tone and
flux queues, phase updates on flux queues, and pulses and phase updates on
acquisition queues.

The release decision needs the head's distance to its cycle, clamped to five
bits, in the cycle the head is released. We register it a cycle ahead. Each
cycle both the fetch register and the head register are measured against
``now`` into registers of their own, and in the cycle after a head load the
head uses the fetch measure. The subtraction is 46 bits wide, so we split it
in two halves of 23 bits and form the upper half for both carries. The
release decision (arm-stage room, head valid) only picks between two
registered measures. Nothing was added to the latency: an entry written in
cycle ``W`` can still be released in ``W + 3``.

Each queue measures against its own copy of ``now``, which takes the
timebase's next value in every cycle in which the queue holds or takes an
entry. While the queue is empty the copy, the fetch register and the head
stand still, so the two subtractors do not switch with the timebase. A
cycle with a fetch entry or a head always follows a cycle in which the queue
held an entry, so the copy is current whenever a measure is used. The copy
also takes the timebase's fan-out to 24 queues off the compare path, which
now starts at a register next to its subtractors.

Arm stage and decision
~~~~~~~~~~~~~~~~~~~~~~

An arm slot counts down to its event's entry cycle ``C - 10``. An event
released at ``C - 11`` or earlier leaves exactly at ``C - 10``. A late window
released at ``C - 10`` or later has missed that cycle and leaves in the cycle
after its release, unless an older window of its tone is still in a slot.
It never runs, and the readout reports it muted with its queued time.

In the entry cycle each condition is decided against ``result_reg`` as the
interface specification says. A condition on each tone's own qubit is decided
per tone (XY line ``l`` tone ``t`` uses qubit ``4l+t``, readout-drive line
``l`` tone ``t`` qubit ``8l+t``, flux channel ``c`` qubit ``c``). An event
with at least one unresolved tone in its mask counts once in the lane's
unresolved count. Windows and markers ignore their condition fields, because
every issued measurement must complete.

The state of qubit ``q`` is {``result_reg`` bit 3, bit 0} of its register,
and the results unit never sets both bits. At release the arm stage decodes
the event's COND_SET into two slot bits, one for state 1 and one for state 2
in the set, which gives {1} for 0 and 3, {2} for 1 and {1, 2} for 2. In the
entry cycle a resolved condition passes when ``(bit 0 and the state-1 bit)
or (bit 3 and the state-2 bit)`` equals the polarity. The decision therefore
adds only an AND-OR of two held bits beside the sequence-number compare,
which stays the longest path from ``result_reg``, and it stays in cycle
``C - 10``. We synthesized an eight-tone arm stage alone with ``make
synth-module`` before and after the change. In both runs the worst path
from ``result_reg`` ends in the unresolved count (1,048 ps of slack before,
1,023 ps after, with the port's input delay of a quarter period), and the
paths into the pass bits keep about 300 ps more than that. The set bits
stay in the slot and never reach the merge stage, so the slot copy of the
payload is still 51 bits. The arm stage checker asserts that no state read
by a leaving condition is 3.

The leaving events are registered in queue order. In the next cycle, for
every tone, the increments of the passing phase updates are summed per sample
position, and the last passing pulse in queue order is kept.

Windows and markers
~~~~~~~~~~~~~~~~~~~

A feedline shows at most one window per readout tone and one marker per
cycle. A due window waits in its slot while an older window that shares a
tone is still in the arm stage, and leaves one cycle after it, so a window
never overtakes an older one of its tone however late it is. A window that is
held this way never runs. The merge stage sees it arrive after ``C - 9`` and
marks it late on every tone, unless the gap mutes it on all of its tones, in
which case it is only gap-muted. A marker leaves in the first cycle, at or
after its entry cycle, in which every older event of its queue has left or
leaves with it.

The gap rule and the shot parity are decided where the queue releases an
entry (``rqc_window_release``), because that is the one place that sees the
windows in line order with their full queued times. Each readout tone keeps
the first free sample, the latest ``T + N + 16`` of all its windows so far,
as a 48-bit register with a valid flag, and a window whose time is earlier
than it gets its tone's gap bit. Both compares take the sign of the 48-bit
difference, as the queue's order check does. Either reset and an honoured SYNC
clear the flag, and so does a limit that the timebase has left far behind,
judged as in the queue. A tone whose flag is clear has no earlier window. Each feedline keeps one shot
parity bit, flipped by every marker released, and a window takes the parity
in force when it is released. The gap bits, the parity and the queued cycle
travel with the window in its arm slot, which is 78 bits wide on the
acquisition lanes instead of 51.

The merge stage presents ``win_shot`` and ``win_time`` and the number of
cycles the window comes after ``C - 8``, ``win_delay``, which the readout
needs to report a muted window at its own end.

``win_shot`` is the parity of the shot a window belongs to by line order:
windows queued before a marker carry the marker's parity, windows queued
after it the other one, whichever of them reaches the lane first. Shot 0 of a
feedline, counted from either reset, has parity 0.

Status
~~~~~~

``lane_wake[n]`` is a register that is high in every cycle in which the lane
inputs of lane ``n`` carry a pulse, phase update, window or marker.
``lane_wake_next[n]`` is the same flag a cycle ahead, worked out from the
decided group that the merge stage registers into the lane inputs. The
power manager registers it itself, so the enable at each lane gate starts
at one of its own registers. Every event reaches the lane inputs through the
decided group, a late one and one queued closer than the wake lead
included, so the early flag never misses one. At the top only the power
manager's copy is used.
``lane_start[n]`` is high in the cycles in which they carry a pulse or a
window, once per cycle however many tones start. ``timeline_empty`` is high
when every queue, arm slot and merge register is empty, and it rises one
cycle after the last lane inputs were presented.

``late_info`` holds ``{lane, time}`` of the first late event after the last
``late_clear`` pulse or ``rst_n``. The host port pulses ``late_clear`` when
software writes one to ERR.LATE. The event is registered first and the
capture is decided in the cycle of its ERR.LATE pulse, so a ``late_clear`` in
that cycle re-arms the capture for this event, as the clear leaves the ERR
bit set. ``late_info`` changes in the cycle after the pulse, together with
ERR. When several lanes have late events in one cycle, the lowest lane wins.

An event late at release is counted in the cycle after its release. A window
that becomes late because it was held in the arm stage is only known there
when it leaves, so the merge stage reports it with the lane's other events of
that cycle: its ERR.LATE pulse and its count come in the third cycle after it
leaves, and its time is the window's queued time. If a lane reports a held
window and a late release in one cycle, both are counted and ``late_info``
takes the held window, because it is older in queue order. Of several held
windows of one cycle it takes the oldest.

``err_info`` reports the lowest lane with an event in the cycle, and in that
lane an unresolved event before a replaced pulse before a gap. Its qubit is
the named condition qubit or the first unresolved own qubit, the qubit of the
lowest replaced tone, or the qubit of the lowest gap-muted readout tone.

``LANE_CNT`` reads at ``0x100 + 8n``. The counters and ``late_info`` are reset
by ``rst_n`` alone. The register bus acknowledges one cycle after the request
and ignores writes.

Sizes
~~~~~

The line counts and the queue depth are parameters of ``rqc_timeline``. They
default to the full block. The reduced top of the gate-level runs passes only
``QUEUE_DEPTH`` down (4 entries), and the smaller line counts only serve the
layout trial of ``make pnr``. Lanes are
numbered XY first, then readout drive, flux and acquisition, and tones by XY
tones first, so a reduced block keeps the order of the full one.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``XY_LINES``
     - 4
     - XY lines of four tones
   * - ``RO_LINES``
     - 2
     - Readout-drive lines of eight tones (may be 0)
   * - ``FLUX_CHANNELS``
     - 16
     - Flux lanes
   * - ``ACQ_LINES``
     - 2
     - Acquisition lanes of eight tones
   * - ``QUEUE_DEPTH``
     - 32
     - Entries per queue

Tone synthesis
--------------

``rqc_tone_synth #(TONES, TONE_BASE)`` is one line. ``TONE_BASE`` is the
global number of its tone 0 and selects its calibration and lane memory
selects. Each tone has a phase accumulator (``rqc_phase_acc``) on ``clk``, an
envelope player (``rqc_tone_player``) with its two envelope banks, and a phase
path (``rqc_tone_phase``) with one ``rqc_sincos`` per sample position. The
mixer (``rqc_tone_mix``) takes every tone's scaled envelope and sine and
cosine and loads the DAC register.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Clocks
     - ``clk``, ``lane_clk``, ``rst_n``, ``core_rst_n``, ``test_mode``,
       ``sync_clear_pulse``
   * - Events
     - ``tone_pulse_valid[TONES]``, ``tone_pulse_pos[TONES*2]``,
       ``tone_pulse_start[TONES*11]``, ``tone_pulse_len[TONES*12]``,
       ``tone_pulse_amp[TONES*16]``, ``tone_pulse_flat[TONES*12]``,
       ``tone_phase_valid[TONES]``, ``tone_phase_inc[TONES*64]``: the line's
       slice of the timeline's tone-lane signals
   * - Calibration
     - ``tone_freq[TONES*32]``, ``tone_freq_load``, ``tone_amp[TONES*16]``
   * - Memory
     - ``lmem_req``, ``lmem_we``, ``lmem_sel[6:0]``, ``lmem_addr[7:0]``,
       ``lmem_wdata[127:0]``; out ``lmem_rdata[127:0]``
   * - Out
     - ``dac_data[127:0]``, ``busy``, ``acc_out[TONES*32]``, ``cut_pulse``,
       ``cut_tone[4:0]``, ``sat_pulse``

An event presented in cycle ``E`` plays its first sample at the DAC port in
cycle ``E + 8``. The lane clock must run in ``E``. Everything from the
envelope read to the DAC register is on ``lane_clk``. The frequency ``f`` in
the table is the line's own copy of the active frequencies (below):

.. list-table::
   :header-rows: 1

   * - Cycle
     - Envelope
     - Phase
   * - ``E``
     - Plan the four samples of the DAC cycle, read the new pulse's first
       words in free banks, load the read address register, hold ``a``
     - ``acc + 32f + kf + ((theta + d_0 + .. + d_k) << 16)`` for every
       position as one sum
   * - ``E + 1``
     - Read the remaining words, ``g = (A a) >> 16``
     - Table lookup
   * - ``E + 2``
     - Select the samples from the last three words of each bank and the
       gain of each position
     - Slope product and sum
   * - ``E + 3``
     - ``u = (v g + 2^11) >>> 12``
     - Quadrant
   * - ``E + 4``
     - Partial products of ``u`` with sine and cosine split at bit 9
     -
   * - ``E + 5``
     - Full-precision ``y`` of each tone
     -
   * - ``E + 6``
     - Tone sum plus ``2^20``
     -
   * - ``E + 7``
     - ``>>> 21``, saturation, DAC register
     -

The event cycle only does what cannot wait. The plan depends on the pulse
fields, and the phase sum on the accumulator of that very cycle, so these two
run side by side and neither waits for the other. The phase sum takes the
accumulator masked to zero unless a pulse plays or arrives
(``play_active_reg`` or ``tone_pulse_valid``), which is known straight from
registers, and the plan's live bits only decide which positions load their
phase register. The increments of the cycle (``d_j``, zero without
``tone_phase_valid``) and the frame go into the same sum as the accumulator
and the frequency terms, so synthesis builds one carry-save tree with a
single carry chain. The frequency needs no mask because it only changes at a
commit. The gain multiply runs in ``E + 1`` from the held amplitude, and the
select stage takes the new pulse's gain from its register in ``E + 2``.

Each tone needs at most two new envelope words when a pulse starts and one a
cycle after that, and the two banks give two reads a cycle. Reads for the
running pulse have priority. A new pulse's first words go out in the event
cycle in the banks that are free and the rest one cycle later, which never
meets the running pulse's next read in the same bank. Each bank keeps its last
three words (RAM output and two hold registers, with their addresses), which
covers a new pulse's first word being followed by the cut pulse's last read
and the next pulse's first read before its second cycle plays. A bank never
reads the same word in two cycles in a row. A word that its bank already
shows, or reads in that cycle, is not read again, whether a new pulse or the
running one wants it, and neither is the running pulse's next word when the
prefetch reads it for a new pulse. This happens around a cut, when the new
pulse starts in or next to the word the cut pulse plays. The select stage
finds such a word by its tag like any other.

A bank is selected only for the host or for a word that a live position
takes in the select stage, one cycle after a registered read and two after
an event-cycle read. The registered read that brings a pulse's last word
comes in the cycle after the last plan, when ``play_active_reg`` may already
be low, so a select rule tied to the pulse state is too narrow. The bound
checker follows every read to the select stage instead.

The reads cannot keep up with pulses that start in consecutive cycles on one
tone (six- and two-sample pulses in turn need 2.5 words a cycle), so a pulse
whose start cycle is the cycle after the start cycle of the previous pulse on
its tone is dropped. It plays nothing, the earlier pulse plays on as if it had
not come, and it is reported like a cut. A pulse of length zero is ignored
whatever its flat top (it neither plays nor cuts).

The accumulator is ``acc_reg`` masked to zero in the ``sync_clear_pulse``
cycle, so ``acc_out`` reads zero in that cycle as the specification asks,
from a register and one gate. The phase path forms the DAC cycle's
accumulator as ``acc + 32f`` in cycle ``E`` and the gain from ``A`` in
``E + 1``. This is exact because ``f`` and ``A`` change only at a commit,
which waits for a drained timeline, and SYNC clears only a drained block, and
issue puts the next event at least 24 cycles later.

``cut_pulse`` and ``cut_tone`` (the global tone number, the lowest one when
several tones cut in a cycle) are registered on ``clk`` and are high in
``E + 1``. ``busy`` is registered on ``clk`` and is high from ``E + 1`` while a
pulse is active or a sample is in the pipeline. It drops in the cycle in which
the DAC register holds zero again. ``sat_pulse`` is high with every DAC word
that has a saturated sample. Host read data comes two cycles after the
request, and the host path is reset by ``rst_n`` alone, because the envelopes
stay open to the host through a core reset.

The line keeps its own copy of its tones' frequencies in one register on
``clk``, which the accumulators and the phase path read. It follows the
receiver rule of the calibration bank: it takes ``tone_freq`` in a cycle with
``tone_freq_load``, so it always holds the active frequency of the cycle,
and it is reset to zero by ``rst_n`` alone. Its clock gate opens only in those
cycles. Without the copy, the phase adders took the bank's active registers
directly, and that path missed the clock in the full-size synthesis.

``rqc_sincos (clk, en, phase[31:0], sin[17:0], cos[17:0])`` is shared with
readout. A phase presented in cycle ``c`` gives its sine and cosine in
``c + 3``. Its three stages advance only in cycles with ``en`` high.

Flux
----

``rqc_flux #(CHANNELS, TAPS, SECTIONS)`` holds the flux channels
(``rqc_flux_channel``), each on its own lane clock ``lane_clk[c]`` (lane
``6 + c`` at the top). A channel plays its envelope with its scale and offset,
holds the last sample between pulses and hands its word to its predistortion
filter (``rqc_flux_filter``), which owns the DAC register. ``TAPS`` and
``SECTIONS`` size every filter, so a reduced layout can shrink them.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Clocks
     - ``clk``, ``lane_clk[CHANNELS]``, ``rst_n``, ``core_rst_n``,
       ``test_mode``
   * - Events
     - ``flux_pulse_valid[CHANNELS]``, ``flux_pulse_pos[CHANNELS*2]``,
       ``flux_pulse_start[CHANNELS*11]``, ``flux_pulse_len[CHANNELS*12]``,
       ``flux_pulse_amp[CHANNELS*16]``, ``flux_pulse_flat[CHANNELS*12]``
   * - Calibration
     - ``flux_scale[CHANNELS*16]``, ``flux_offset[CHANNELS*16]``
   * - Filter
     - ``filter_enable[CHANNELS]``, ``filter_taps[CHANNELS*TAPS*16]``,
       ``filter_tap_sum[CHANNELS*19]``, ``filter_on[CHANNELS*SECTIONS]``,
       ``filter_coef_a[CHANNELS*SECTIONS*8*32]``,
       ``filter_coef_b[CHANNELS*SECTIONS*4*25]``, ``filter_load[CHANNELS]``
   * - Memory
     - lane memory bus, selects 64 to 79; out ``lmem_rdata[127:0]``
   * - Out
     - ``dac_flux_data[CHANNELS*64]``, ``busy[CHANNELS]``, ``cut_pulse``,
       ``cut_channel[3:0]``, ``sat_pulse[CHANNELS]``,
       ``filter_settling[CHANNELS]``

Channel ``c`` takes the slice of each filter input that starts at ``c``
times its width. The settings come from the active calibration, and
``filter_load`` is the commit's load pulse in cycle ``S + 2``.

An event presented in cycle ``E`` plays at cycle ``E + 8``. The channel
needs four cycles and the filter the other four:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - ``E``
     - Plan the four samples of the DAC cycle, read a new pulse's first
       word, queue the last words of the coming plans, hold ``a``
   * - ``E + 1``
     - Pick each position's sample from the RAM output or the two words
       read before it, read a queued word, ``g = (S a) >>> 16``
   * - ``E + 2``
     - ``w = (v g + 2^14) >>> 15``, a late position taking its sample
       straight from the RAM output
   * - ``E + 3``
     - Hold, ``x = sat16(O + w)`` with the offset of this cycle, to the
       filter as ``x_next``, ``w_next`` and ``x_sat_next``
   * - ``E + 4`` to ``E + 7``
     - Filter, DAC register

Reads
~~~~~

The channel has one RAM port, which gives one word of eight samples a
cycle. A pulse moves at most four samples a cycle and its sample index never
falls, so a plan only uses the last word of the plan before it and its own
last word, and a pulse crosses into a new word at most every second plan.
What needs care is the start of a pulse. Its first plan can need two new
words and the cut pulse two words of its own, all by the pick stage.

We therefore fetch the running pulse ahead. In every cycle the channel works
out the last word of the plan two cycles on, for the pulse that will be
playing then, and queues it when it differs from the last word it scheduled.
The queue has two entries and issues one a cycle from a register, so each of
these words is read by the cycle of the plan that first needs it. That
leaves the event cycle and the cycle after it free for a new pulse. Its first
word is read in ``E`` straight from ``pulse_start``, and the new pulse cancels
what the queue still holds for the pulse it cuts. If its first plan runs into
the next word, that word is queued first and read in ``E + 1``, too late for
the pick stage. Those positions are marked late and the scale stage takes
their samples directly from the RAM output. For example, a pulse at position
1 with envelope start 0x0E6 plays samples 0x0E6, 0x0E7 and 0x0E8 in its first
DAC cycle. Word 0x1C is read in ``E`` and word 0x1D in ``E + 1``, and position
3 is late.

The late path (RAM access, one sample multiplexer and the 16 x 16 multiply
with its rounding constant) is the longest in the channel. It fits the
stage budget of a multiply and an add, and every other stage is lighter.

A chip select is asserted for a new pulse's first word, for a queued word
and for the host. The only read that can go unused is the one in ``E - 1``
for the cut pulse's plan ``E``, when the new pulse starts before the sample
that needed it. This happens only at a cut, which is reported.

The pick stage finds a plan's words among the RAM output and two hold
registers with their addresses, newest first. Three words are enough: the
new pulse's first word and the cut pulse's last two. Pulses on one channel
must still start at least four cycles apart, because a pulse whose first plan
spans two words keeps the port busy in ``E + 1`` and its queued word in
``E + 2``. A pulse that starts sooner is dropped and reported like a cut.

Scale and hold
~~~~~~~~~~~~~~

The gain product of a pulse is registered in ``E + 1`` from the held
amplitude. The pick stage takes the running pulse's gain from
``play_gain_reg``, and the scale stage takes a new pulse's gain from there
one cycle later, so no multiply sits behind the plan in the event cycle.
Multiplier operands are zero for positions without a sample.

In ``E + 3`` each position without a sample repeats the last ``w``, from
earlier in the cycle or from ``held_reg``, and the channel forms
``x = sat16(O + w)`` with the offset of that cycle, which is ``C - 5`` for DAC
cycle ``C``. The filter gets the four ``x`` (``x_next``), the saturation flag
(``x_sat_next``) and the four ``w`` after the hold rule (``w_next``, 17 bits
each). A disabled filter delays ``w`` and adds the offset of ``C - 1`` in its
last stage, exactly as the DAC stage of release 1.0 did, so the bus does not
change when the filter is off. An enabled filter works on ``x``.

Busy and settling
~~~~~~~~~~~~~~~~~

Every register of the channel ahead of the filter, and the envelope RAM,
sits behind the channel's own gate (``u_front_gate``) on the lane clock. It
is open while a pulse is in the path (``active`` or a pulse start in the last
three cycles), for a host access and the cycle after it, and in either reset.
The lane clock keeps running while a filter settles, but then only the
filter's own gates decide which of its registers take edges. The RAM wrapper
needs an edge after every read, and it gets one, because a pulse is still in
the path then and a host read keeps ``host_read_reg`` set for that cycle.

``busy[c]`` is registered on ``clk`` and covers the pulse pipeline alone: the
playing pulse, queued reads, the three channel stages after the plan and four
more cycles for the samples in the filter's stages. It is high from
``E + 1`` up to and including the DAC cycle of the pulse's last plan, the
same cycles as without a filter, because it feeds DRAINED and the commit
drain. It also covers the filter's five cycles after the last changed
``x_next`` of a pulse, which the filter's ``settled`` flag does not see yet.
``filter_settling[c]`` is the filter's ``settled`` inverted and registered
on ``clk``, so it shows the state of the cycle before, as FILTER_SETTLING and
the commit wait take it. The top ORs it into the flux lane's busy for the
power manager, so the lane clock runs while a tail settles, but DRAINED and
a commit that leaves the filter alone never wait for it.

The held ``w`` and the pulse state are cleared by ``core_rst_n``. The filter
sets the bus in either reset and at a load. ``sat_pulse[c]`` comes from the
filter and is high with every DAC word of the channel that has a saturated
sample, held ones included. ``cut_pulse`` and ``cut_channel`` behave as in
tone synthesis. Host read data comes two cycles after the request, and the
host path is reset by ``rst_n`` alone, because the envelopes stay open to the
host through a core reset.

Predistortion filter
~~~~~~~~~~~~~~~~~~~~

``rqc_flux_filter #(TAPS, SECTIONS)`` runs the block arithmetic of the
specification on the four samples of a cycle, with each section in an
instance of ``rqc_flux_section``. It registers the channel's
words of DAC cycle ``C`` at the end of ``C - 5`` and has three stages behind
that input register before the DAC register:

.. list-table::
   :header-rows: 1

   * - Cycle
     - FIR and output
     - Each section
   * - ``C - 4``
     - Differences ``d_p``, tap pairs ``H_j x + H_(j+1) x``
     -
   * - ``C - 3``
     - FIR sum of the pairs
     - Injection sums ``sum A_(4-i) d_i`` plus the carried
       ``sum A_(8-i) d_i`` of ``C - 1``, the ``B d`` sums, and ``A_8``
       times each half of ``L[C - 2]``
   * - ``C - 2``
     - FIR sum delayed
     - ``L[C]`` from the two halves, the rounding constant, the injection
       and the snap; ``C_p`` from ``B (L[C - 1] >>> 10)`` and the ``B d`` sums
   * - ``C - 1``
     - ``y = sat16(...)``, or ``sat16(O + w)`` with the offset of ``C - 1``
       when disabled, into ``dac_data``
     -

The state loop is the only feedback. Its first cycle multiplies ``A_8`` by
the low 16 bits and by the signed high 17 bits of the state, each about
32 x 17, and its second adds the two products, the constant ``2^32 - 1`` for
a negative state, and the injection shifted up by 16, keeps bits 64 to 32 and
snaps the result to zero when it is small and both cycles' differences are
zero. Because the loop takes two cycles and a state is stepped from the one
two cycles back, the section holds two interleaved chains, ``L[C]`` in
``state_reg`` and ``L[C - 1]`` in the products. The sums are taken modulo
``2^65``, which loses nothing because ``|L| < 2^32``. The ``C_p`` sums keep
only bits 47 to 16, and the injection sums only the 49 bits that reach the
state.

Each stage fits one multiply and one add. The widest are the injection sums,
four 32 x 17 products and the carried sum in one tree, and the state sum,
four operands of 65 bits and the snap test.

**Gates.** Every register group sits behind its own ``rqc_clock_gate`` on the
lane clock, and each gate's enable covers every edge that would change its
group, so a shut gate never changes the result. Each gate is open while
either reset is applied.

.. list-table::
   :header-rows: 1

   * - Gate
     - Registers
     - Open while
   * - Input
     - ``x_reg``, history, differences, tap pairs, FIR sums, word flags
     - Enabled and ``x_next`` is not four copies of the last sample, or
       one of the six cycles after such a word, or a load
   * - Delay
     - ``w`` delay, offset copy
     - ``w_next`` or the offset changes, and the three cycles after
   * - Section input (one per section)
     - Injection and ``B d`` sums
     - The input gate is open and the section is on, a load, or the
       section turns on or off
   * - Section state (one per section)
     - State, the two products, the ``C_p`` terms
     - The section is on and the input gate is or was open in the last
       cycle, either chain is not zero, a load, or the section turns on or
       off
   * - Output
     - ``dac_data``, ``sat_pulse``, hold count, activity bits
     - Any other gate is or was open in the last cycle, a hold count is
       running, or the enable or a section switches

While a tail decays under a constant input, only the section state gates
and the output gate run. A section that is off, or a disabled filter, holds
zero in every section register, and its multipliers see constant operands.
The input stage is held while the filter is disabled. The settled value
``sat16((D x + 2^13) >>> 14)`` has a multiplier of its own whose operand is
zero outside a load or a core reset. Both of its operands come from
registers, so the stage holds one multiply, its rounding and a clamp: ``D``
is ``tap_sum``, which the calibration bank sums from the shadow taps and
makes active with them, and ``x`` is the load word below.

**Load and reset.** A load in ``S + 2`` fills the history with the word in
flight, and takes ``x_next`` as the next word as usual. The delay group keeps
that word as ``sat16(O + w)`` of position 0 with the offset and ``w`` of the
cycle before, which is the word of every stage because the channel is
drained. It clears the sections, the differences and every
section register, and writes the settled value under the new taps into
``dac_data``. The bus then holds that word for three more cycles, until the
first word computed from the loaded history reaches the DAC register in
``S + 6``. A core reset does the same in every cycle with ``x = O``, so after
its last cycle ``E`` the history, and with it DAC cycle ``E + 5``, is ``O``.
The settled value it shows uses the live offset.
A block reset zeroes every register. With the filter disabled the core reset
writes ``O`` to the bus and clears the ``w`` delay, as release 1.0 did.

**Settled flag.** Each word entering ``x_reg`` gets two flags, flat (four equal
samples) and steady (four copies of the sample before it), which travel with
the word. In cycle ``C - 1`` the flags of DAC cycles ``C`` and ``C - 1`` are in
stages 3 and 4 and that of ``C - 2`` in stage 5, and each section has
``L[C]`` in ``state_reg`` and ``L[C - 1] != 0`` in ``nonzero_reg``, so the
registered flag in ``C`` is the specification's settled state of DAC cycle
``C``. The same steady flags give the snap its test for zero differences.

Synthesized alone at full size (``make synth-module MODULE=rqc_flux_filter
MODULE_LIST=rtl/rqc_flux.f``) the filter is about 100,000 cells, 3,560 of them
registers (see the synthesis notes).

Readout
-------

``rqc_readout`` holds both feedlines (``rqc_feedline``), each on its own lane
clock ``lane_clk[22 + l]``. A feedline has eight tones (``rqc_acq_tone``), and
each tone has its own 256 x 128 weight RAM, four sample datapaths
(``rqc_acq_sample``: phase, sine and cosine, kernel and ADC product) and a
discriminator. A window presented in cycle ``E`` starts in ADC cycle
``S = E + 8``. Its result comes out in cycle ``W + 9`` exactly, where ``W`` is
the ADC cycle of its last sample, so the result register is seen from
``W + 10``.

The parameters ``LINES`` and ``TONES`` set the number of feedlines and of
tones per feedline. They default to the full size of two and eight. The
layout runs use one feedline of one tone, and the reduced top of the
gate-level runs keeps both feedlines with its ``RO_TONES`` tones on each. Tone ``t`` of feedline ``l`` keeps
its weight select ``80 + 8l + t`` at any size.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Clocks
     - ``clk``, ``lane_clk[2]``, ``rst_n``, ``core_rst_n`` (the unit keeps
       nothing through a core reset except its weight RAMs and its copy of the
       frequencies), ``test_mode``
   * - Inputs
     - ``timebase``, ``adc_data[2*96]``, ``ro_acc[16*32]`` (accumulator of
       readout-drive tone ``16 + q`` at bits ``[32q+31:32q]``),
       ``ro_freq[16*32]`` and ``ro_freq_load`` (the bank's frequencies of
       those tones, a cycle ahead, see below), the timeline's ``win_*`` and
       ``marker_valid[2]``, ``disc_cos``, ``disc_sin``, ``disc_thr``, and the
       three-state ``disc_mode``, ``disc2_cos``, ``disc2_sin``, ``disc2_thr``
   * - Memory
     - lane memory bus (weights of readout tone ``q`` at ``lmem_sel = 80 + q``);
       out ``lmem_rdata``
   * - Out
     - the result signals below and ``busy[2]``

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``res_valid[16]``, ``res_bit[16]``, ``res_late[16]``, ``res_gap[16]``
     - Result of readout tone ``q``
   * - ``res_leaked[16]``
     - With ``res_valid``, the tone reports state 2. It is clear in every
       other cycle and for a muted window, and never set with ``res_bit``
   * - ``res_i[16*32]``, ``res_q[16*32]``
     - Accumulators
   * - ``res_time[16*48]``, ``res_mask[16*8]``, ``res_credit[16]``
     - Queued window time and the descriptor passed from the timeline
   * - ``res_record_next[16]``, ``res_record_gap_next[16]``
     - One cycle ahead of a report, whether it is the report of the window's
       record tone, and the window's gap flag (set when any tone of the window
       is muted by the gap). Both are clear for a tone that does not report
       in the next cycle
   * - ``res_shot[16]``
     - Shot parity of the window, as ``win_shot``
   * - ``res_marker[2]``
     - A feedline's shot marker, after the results of every window that
       entered before it
   * - ``res_marker_shot[2]``
     - With ``res_marker``, the parity of the shot the marker closes. A result
       in the same cycle with the same parity belongs to that shot, one with
       the other parity to the next
   * - ``busy[2]``
     - A window active or data in the pipeline

A running window goes through the tone pipeline on this schedule, where ``c``
is an ADC cycle of the window and ``j = c - S``:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - ``E``, ``E + 1``
     - Frequency taken, then the look-ahead step ``(24 + k) f`` of sample ``k``
   * - ``S - 4 + j``
     - Read weight word ``((m0 - p0) >> 2) + j`` (``p0`` the start position),
       up to ``W - 3``. Words past 255 repeat weight 1,023
   * - ``c - 7``
     - The accumulator's next value ``acc + 4 f``, kept by the tone
   * - ``c - 6``
     - Phase ``acc + (24 + k) f`` for sample ``k``, from the value kept in
       ``c - 7``, which is the phase of cycle ``c`` because the accumulator
       advances by ``4 f`` a cycle
   * - ``c - 5`` to ``c - 3``
     - Sine and cosine
   * - ``c - 2``
     - Sine and cosine registered, zero outside the window, and the sine
       negated
   * - ``c - 1``
     - Kernel sums, rounded
   * - ``c``
     - Kernel, zero for samples outside the window, and the tone's own copy
       of the ADC samples
   * - ``c + 1``, ``c + 2``, ``c + 3``
     - ADC products, sum and shift, integration
   * - ``W + 5``
     - Discriminator operands, with the tone's mode and both lines
   * - ``W + 6``
     - Split rotation products of both lines
   * - ``W + 7``
     - Join less the threshold into ``E1`` and ``E2``
   * - ``W + 8``
     - ``E3 = E1 + E2`` and the state, into the result registers

The lookahead needs the frequency to stay put from ``E`` to ``W``, which holds
because a commit and a SYNC both wait for the block to drain.

Timing
~~~~~~

We took the long paths of the unit apart as follows, and none of these
stages adds a cycle between the last sample and the result register. The
slack they reach is in Synthesis and layout, under Measured results.

- The kernel takes two cycles, the sums of the weight and trig products in
  ``c - 1`` and the window mask in ``c``. The extra cycle sits in the lead
  from capture to the first ADC cycle, and the weights are read from
  ``S - 4``. The last sample still meets its kernel in ``W``.
- The sine and cosine are registered once more in ``c - 2``, gated to zero
  outside the window, so the sum token, which fans out to all four samples of
  a tone, no longer drives the kernel-sum multipliers. The phase is formed a
  cycle earlier for it, at ``c - 6``.
- The drive tone's accumulator comes from another unit and reached the phase
  adders late, so each tone adds its ``4 f`` step a cycle early, in ``c - 7``,
  and the phase adders start from that register. A SYNC clear of the
  accumulator cannot fall inside a window, because SYNC waits for a drained
  block.
- Each tone loads its own copy of the feedline's ADC samples while its kernel
  runs. A single register per feedline fed the multipliers of all eight
  tones and missed the clock on its fan-out.
- The same register holds the negated sine, so ``k_Q`` is a sum of two
  products like ``k_I``, with no third operand. The rotation in the
  discriminator sums ``Q`` with the sine inverted and adds ``Q``, because
  ``Q (~s) + Q = -Q s``.
- The discriminator takes the mode, the rotations and the thresholds into
  registers with its operands in ``W + 5``, instead of multiplying the
  calibration ports directly, which arrive a quarter of the period late.
- Each line's join adds its two product halves and its threshold at the
  shift's scale in one sum, because ``(P - thr 2^15) >>> 15`` equals
  ``(P >>> 15) - thr`` exactly. ``E3`` and the state take a stage of their
  own, because a second carry chain after the join does not fit its cycle.
  ``E3`` is the sum of the registered ``E1`` and ``E2``, never a shift of the
  summed products.
- The feedline registers the timebase and subtracts ``J + 7`` cycles instead
  of ``J + 8`` to get the window time. The lane clock runs from a window's
  capture to its report, so the register always holds the previous cycle.
- Muted windows keep a registered flag for a zero count, so the report
  choice does not wait for an 11-bit compare.
- The report horizon registers each tone's window length as it arrives and
  finds the longest in a balanced tree a cycle later. The horizon then counts
  from a lead of 14 instead of 15, and markers wait one more register stage,
  so markers leave in the same cycle as before.

The state stage took one of the two cycles that were spare between the
integrator and the discriminator, so only ``W + 4`` is spare now. The state
is in the result register from ``W + 10`` in either mode, as the bit was in
release 1.1.

Weights and operands
~~~~~~~~~~~~~~~~~~~~

The single weight bank relies on the window gap rule. A running window must
start at least 16 samples after the last sample of the previous running window
on its tone, which the timeline ensures by muting closer windows, and a bound
assertion checks it. Muted windows (late or gap) read no weights.

The weight RAM chip select is asserted for host accesses and for window reads
of words that hold a weight in use, so each window reads the words of weights
``m0`` to ``min(m0 + N - 1, 1023)`` once each. The two-word window would also
touch the word before ``m0`` when ``((m0 - p0) & 3) + p0 >= 4``, and the word
after the last weight when ``((m0 - p0) & 3) + pl < 4`` (``pl`` the position
of the last sample). Those words only reach lanes outside the window, so they
are taken as zero and the RAM stays deselected. For example, a window with
``m0 = 5`` at position 3 would have read word 0 for weights 2 and 3, which
fall before its first sample.

Every multiplier sees zero operands outside the cycle that uses it:

.. list-table::
   :header-rows: 1

   * - Multiplier
     - Operands
     - Held at zero by
   * - Kernel sums
     - weights, sine and cosine
     - the weight registers and the registered sine and cosine, which load
       zero outside the kernel-sum cycles
   * - ADC products
     - kernel, ADC sample
     - the kernel registers, which load zero outside the window, and gates on
       the ADC sample
   * - Rotation, first line
     - ``I``, ``Q``, rotation
     - gates on the registered operands outside the rotate cycle
   * - Rotation, second line
     - ``I``, ``Q``, second rotation
     - gates on the registered operands outside the rotate cycle of a
       three-state window. In two-state mode the second line's operand
       registers also load zero, so DISC2 can change without a toggle

The step multiply ``(24 + k) f`` is by a constant and runs once per window.

The calibration bank shows each tone's frequency on ``ro_freq`` a cycle
before it is active, together with ``ro_freq_load`` in the commit's copy
cycle, and the unit registers it once on ``clk``. So its copy ``freq_reg``
holds the active frequency of the current cycle, and the tones see exactly
the values that they saw when they took the bank's output directly. The copy
sits behind its own gate, ``u_freq_gate``, which opens for ``ro_freq_load``
and while ``rst_n`` is low. It is reset by ``rst_n`` only, as the bank's
active copy is, so it keeps its value through a core reset.

Apart from the frequency copy, every register and weight RAM of the unit is
behind a lane clock gate and an idle feedline clocks nothing. Inside the lane
clock, the payload of the muted slots (late, gap, record tone, window gap
flag, mask, credit, shot parity and queued time, 62 bits for each of 32 slots
of a feedline) sits behind a gate of its own, ``u_muted_gate``, which opens
only in a cycle in which some tone takes a muted window. The slots' counts
stay on the lane clock, because they step while a window waits.

Results and markers
~~~~~~~~~~~~~~~~~~~

Muted windows take no samples. Each tone keeps them in a queue of four
(``MUTED_DEPTH``) with their descriptor, shot parity and queued time, and
reports them with ``I = Q = 0`` and state 0. A window shown in cycle ``E`` with
``win_delay`` ``d`` and ``J`` ADC cycles after its first gets a count of
``max(15 + J - d, 0)``, so it is due in its own ``W + 8`` if that is still
ahead and in ``E + 1`` otherwise. It also counts the running windows of its
tone still ahead of it, and each result of the tone's pipeline takes one
off. Only the oldest muted window may report, once it is due and nothing is
ahead of it, and it reports in the next cycle. Results of a tone therefore
leave in window order, a running window always at its own ``W + 9``. The
window gap keeps every running window at least three cycles clear of the
muted windows before it, and assertions check that a muted window always
finds room and never holds up a running one.

The feedline picks each window's record tone as the window arrives, from
``win_mask``, ``win_first`` and the late and gap bits of the tones presented
in that cycle, which are all of the window's tones. It is the lowest tone that
runs, or ``win_first`` when no tone runs. The choice and the window's gap flag
travel with the descriptor, in ``rqc_acq_tone`` for a running tone and in the
muted queue for a muted one. Because a running tone always reports in
``W + 9`` and a muted tone's bit and flags are known on arrival, the record
tone's report cycle has everything the record needs. A muted tone that waits
behind a long earlier window of its tone reports later and builds nothing.

The record flags leave a cycle ahead of their report, on
``res_record_next`` and ``res_record_gap_next``. They come from the cycle in
which the tone's pipeline or the muted queue hands a report to the result
registers, so they are the next values of those registers, and results keeps
its own registered copy. Results uses the flags in the report cycle through a
deep cone, and a unit output reaches its neighbour only late in the cycle, so
the cone must start at a register of results.

Each feedline keeps the latest report cycle of all windows presented so far,
counting a muted window that came late by its count instead of its length.
A marker presented in cycle ``E`` leaves one cycle after the report cycle of
every window presented in ``E`` or earlier, and after any waiting muted
result. ``res_marker_shot`` comes from a parity bit that the feedline flips
after each marker, because markers leave in line order. Markers that leave together share one of four pending groups
(``MARKER_DEPTH``). When all four are in use a new marker joins the youngest
group, which only makes it later.

``busy`` is registered: it is high in every cycle that follows a cycle with a
window, marker, muted window, pipeline stage or result register in use, or with
a window or marker presented. Host read data is registered per feedline in
the second cycle after the request, and ``lmem_rdata`` is the OR of the
feedline registers.

Results
-------

``rqc_results`` takes the readout outputs, ``version``, ``credit_take`` from
issue, the core state and the drained status, and the register bus. It drives
``result_reg[16*16-1:0]`` (the result registers, written at the end of the
cycle with ``res_valid``), ``credits_free``, ``results_busy`` and the record
FIFO.

A tone reports its state on two lines, ``res_bit`` for state 1 and
``res_leaked`` for state 2, so the two are never set together, and both are
clear for a muted window. The result register keeps both, ``res_leaked`` in
bit 3 of ``result_reg``, so the pipeline and the timeline's arm stages see the
state {bit 3, bit 0} from ``W + 10``, in the same cycle as the bit. The width
of ``result_reg`` is unchanged.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Clocks
     - ``clk``, ``rst_n``, ``core_rst_n``, ``test_mode``
   * - Readout
     - every ``res_*`` output of the readout, including ``res_leaked`` for
       state 2, and ``res_i`` and ``res_q`` for the IQ sums
   * - Calibration and issue
     - in ``version[15:0]``, ``credit_take[1:0]``; out ``credits_free[5:0]``
   * - Core
     - in ``core_state[1:0]`` and ``drained`` from the host port's CSRs
       (STATUS.DRAINED)
   * - Register bus
     - ``rb_res_req``, ``rb_we``, ``rb_addr``, ``rb_wdata``, ``rb_wstrb``
       (for HIST_CFG and SNAPSHOT); out ``rb_res_ack``, ``rb_res_rdata``
   * - Status
     - out ``result_reg[16*16]``, ``results_busy``

The unit has size parameters for layout runs at a reduced size. The
specification holds at the defaults only.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``RECORD_DEPTH``
     - 32
     - Records in the FIFO, credits, and the depth of the staging ring
       (``STAGE_DEPTH``)
   * - ``STATS_QUBITS``
     - 16
     - Qubits from 0 up with excited counts and IQ sums, the others read zero
   * - ``HIST_BINS``
     - 1,024
     - Histogram bins, so ``COUNT`` bits of the bin above its width are
       dropped and higher bins read zero

A record is built in the cycle a tone with ``res_credit`` reports whose
record flag came on ``res_record_next`` in the cycle before, which results
registers in ``record_reg``. When that tone ran (late and gap clear), the record's result bits
and leaked bits are the ``res_bit`` and ``res_leaked`` of the tones of
``res_mask`` that report in that cycle with the same ``res_mask``. These are
exactly the window's running tones. A tone of the
mask on which the window is muted may report an earlier window in that cycle,
but an earlier window with the same mask also holds the record tone, and
because this window runs there, the window gap puts its start at least 16
samples after that window's end, so the two never end in one cycle. When the
record tone is muted, no tone of the window ran and the bits are zero. Late is
the record tone's ``res_late`` and gap its ``res_record_gap_next`` of the
cycle before, registered in ``record_gap_reg``. The shot index
is the number of markers the feedline has passed before that
cycle, plus one for a report of the next shot. The built records are registered, and in the next cycle those of one
cycle are staged in ascending tone order, up to sixteen at once. They drain
into the FIFO one a cycle. The staging holds 32 records, because every staged
record holds a credit and there are only 32. The version is added as a record
enters the FIFO, which is the version of its window since a commit waits for
``results_busy`` to drop. ``results_busy`` is high while a record is built,
registered or staged.

``credits_free`` is 32 less the records held, the records staged and the
windows issued with a credit that have not reported yet. A pop returns one
credit. During a core reset, staged records and windows in flight are dropped
and ``credits_free`` becomes the FIFO's free entries. The FIFO and
``SHOT_COUNT`` are kept.

A shot closes when both feedlines have passed its marker, so ``SHOT_COUNT`` is
the smaller of the two feedline marker counts, registered a cycle after the
counts. A core reset sets both counts to the smaller one, which drops a marker
that only one feedline had passed.

The register bus is answered two cycles after the request, with the values
of the cycle after it, but a ``RESULT`` read returns the result register of
the request cycle. ``RECORD_LO`` and ``RECORD_HI`` return zero when the
FIFO was empty in the request cycle, and only a read of ``RECORD_HI`` from a
non-empty FIFO pops. HIST_CFG and SNAPSHOT take writes in the request cycle,
and other writes are acknowledged and ignored.

The stages that meet the clock are placed as follows. The result registers are
written at the end of the report cycle with nothing added, so a window's
result is seen from ``W + 10``, within the conditional budget. Everything
behind them takes extra cycles instead.

.. list-table::
   :header-rows: 1

   * - Path
     - Stage
   * - Record flags from readout
     - ``res_record_next`` and ``res_record_gap_next`` come a cycle ahead and
       are registered at the boundary, so the record build and the drop
       count start from flops of their own
   * - Record build to staging ring
     - Built records are registered with the rank of each among its
       feedline's records, so placing up to sixteen of them in the ring starts
       from flops rather than from the ports
   * - Markers to ``SHOT_COUNT``
     - The line counts only step by one, and ``SHOT_COUNT`` takes the smaller
       of them a cycle later
   * - Shot states
     - The states of a marker's cycle are queued a cycle after the marker
   * - Histogram bin
     - Two cycles of shifts and adds, the first as the shot is paired into
       stage S, the second from S into the histogram's stage A (see
       Statistics)
   * - IQ sums
     - Reports are registered, the upper half takes the carry a cycle later,
       and the one-step carry uses prefix terms rather than a ripple
   * - Captures and settles into the IQ sums
     - Four cycles, from registers, so the fold of the capture marker is in
   * - Folds into the closed sums
     - The bank, or the lead queue's head, goes to a fold copy first, and the
       closed sums add the copy from registers, with the upper half taking
       the carry a cycle later. The queue's head is a 16-way select on a
       registered pointer with nothing in front of it
   * - Host reads of the record FIFO
     - The head record is read out ahead, in the cycle after a pop or after a
       write into an empty FIFO, so a host read of ``RECORD_LO`` or
       ``RECORD_HI`` only picks up the read data register

Statistics
~~~~~~~~~~

Three submodules keep the statistics. ``rqc_shot_stats`` keeps each
feedline's states of its open shot and of the shot after it, two bits per
tone, {``res_leaked``, ``res_bit``}. A report whose
``res_shot`` parity differs from the open shot's belongs to the next shot
(``res_ahead``). In a marker's cycle the open shot takes that cycle's reports
of its own parity, the states are queued in the next cycle into its
``rqc_shot_fifo`` (16 shots, then a 16-bit count of lost ones behind them),
and the next shot's states, with that cycle's reports of the other parity,
become the open ones. When both queues have a head it pairs them into stage
S, where the excited counters step for state 1 and the leaked counters for
state 2. ``rqc_histogram`` counts the bins. Nothing in them changes in a
cycle without a report, a marker or a shot in the pipeline.

The bin is formed over two cycles with shifts and adds. HIST_CFG is taken
whole in the cycle a shot is paired, with a write of that cycle already in,
so a write applies from the cycle after its write cycle and a shot never
mixes two settings. In that cycle the binary bin is selected (bit ``k`` is
state 1 of qubit ``SEL[k]``), or in ternary mode the six digits
``d_k = state(SEL[k])`` for ``k`` below COUNT are summed in pairs,
``p0 = d0 + 3 d1``, ``p1 = d2 + 3 d3`` and ``p2 = d4 + 3 d5``, each at most 8.
S holds the mode and this first half. From S to the histogram's stage A the
ternary bin is ``p0 + 9 p1 + 81 p2``, formed as
``p0 + 8 p1 + p1 + 64 p2 + 16 p2 + p2``, which is at most 728. For example,
``SEL[0]`` in state 2, ``SEL[1]`` in state 1 and the others in state 0 give
``p0 = 5`` and bin 5. Both halves sit in cycles the pipeline already has,
the pairing and the hand-over from S to A, so no shot waits longer to be
counted than it would for a plain selection. A shot that waits in S keeps its
bin.

The leaked counts sit behind a gate of their own, which opens only for a shot
in S with a leaked qubit or for the token, so a program that only reads out
in two-state mode never clocks them. They move to the snapshot with the
excited counts.

We keep the open shot's parity per feedline in ``rqc_results``
(``open_parity_reg``), reset by either reset because the timeline restarts
its parity with the core reset. The readout guarantees that a report belongs
to the open shot or the next one. The record takes the line count, or the
line count plus one (``next_shot``, from the register), as its shot index.

``rqc_iq_sums`` forms the line timing below, and each tone's sums sit in an
``rqc_iq_tone``. A tone registers each report and sums it into one of two
banks, chosen by its parity, each bank being two ``rqc_iq_acc`` (I and Q) that
add into the lower 32 bits and let the upper half take the carry a cycle
later. The banks of one parity hold exactly one shot, because a report is at
most one shot ahead. A marker in cycle ``t`` closes the bank of its shot at
the end of ``t + 2`` and restarts it (with a report of that cycle, if one
comes). The closed sums (``rqc_iq_fold``, two halves with the carry pending
as well) take a shot only once both feedlines have passed its marker, so they
never hold a shot that a core reset can drop.

``rqc_shot_stats`` sorts each marker by the line counts of its cycle. If the
other feedline has already passed the marker, or passes it in the same cycle,
the marker closes the shot (``fold_own``) and its bank goes to the tone's
fold copy. Otherwise the feedline is ahead (``hold``) and the bank goes into
the lead queue ``rqc_iq_lead_fifo``, one entry per shot with the eight banks
of the feedline. When the other feedline's marker then closes that shot
(``fold_held``), the queue's head goes to the leading feedline's fold copies
in the same cycle as the other feedline folds its own bank. At the end of
``t + 3`` the closed sums of both feedlines add their fold copies. For
example, with feedline 0 at 9 markers and feedline 1 at 7, the queue holds
shots 7 and 8 of feedline 0. Feedline 1's marker 7 folds its own bank and
the queue's shot 7 together, and a marker of feedline 0 in the same cycle
pushes shot 9 behind shot 8.

One queue serves both feedlines, because only one can be ahead at a time
and the queue is empty whenever the counts are equal. A marker's lost flag
comes from its shot queue's push in ``t + 1``. A lost shot is folded into
neither feedline's closed sums, whichever feedline's shot queue lost it. The
lead queue stores only kept shots. As in the shot queues, the lost shots of
a lead all come after the kept ones, so a pop from an empty lead queue gives
back a lost shot. The kept shots ahead are at most the 16 of the shot queue,
so the lead queue has 16 entries of 1,280 bits. Every entry sits behind its
own clock gate, which opens only for the push that writes it.

A capture or settle in cycle ``c`` moves the closed sums to the snapshot at
the end of ``c + 4``, with the fold of the capture marker in, and restarts
them with a fold of that cycle if there is one. Both feedlines capture
together, in the cycle the shot before the boundary closes, which is when
the second of them passes the boundary marker. So the snapshot holds exactly
the shots before the boundary, and windows of later shots wait in the banks
or the lead queue. A settle needs nothing else, because the windows since
the last marker are still in the banks.

A core reset trims the leading queue to the shots both feedlines have closed.
The trim runs from the second cycle of the core reset, from a registered flag,
so the push of a marker from just before the reset has landed, and pairing
pauses while it runs.

In the IQ sums the banks and the lead queue hold only shots the reset drops,
so they restart at the end of ``r + 2``, where ``r`` is the first cycle of the
core reset, after a marker of ``r - 1`` has closed its bank. The closed sums
are left as they are. If a feedline alone had passed the boundary marker of
a request, the reset drops that marker, and ``rqc_shot_stats`` clears its
passed flag in ``r``, so the capture waits for the rerun.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``fold_own[2]``, ``fold_held[2]``, ``hold[2]``
     - Feedline ``l``'s marker closes its shot, the other feedline's marker
       closes a shot that ``l`` holds in the lead queue, and ``l``'s marker
       passes ahead of the other feedline (from ``rqc_shot_stats``,
       combinational)
   * - ``shot_lost[2]``
     - The shot queue of feedline ``l`` counts the shot of last cycle's
       marker as lost
   * - ``capture``, ``settle``
     - The IQ sums move to the snapshot four cycles later (from
       ``rqc_shot_stats``, ``capture`` combinational and ``settle``
       registered)
   * - ``hist_valid``, ``hist_token``, ``hist_bin[10]``, ``hist_copy``,
       ``hist_ready``
     - A shot's bin, or the snapshot token, into the histogram, held while
       ``hist_ready`` is low
   * - ``token_done``
     - The token has left the histogram pipeline, so every shot before it
       has been written
   * - ``sweep_start``, ``frozen_copy``, ``sweep_busy``, ``sweep_done``
     - Clear the copy that is not counting (512 cycles)

The histogram has two copies of 1,024 bins, each as two ``rqc_ram_sp``
banks of 512 x 32 split by bin bit 0. Shots count into the live copy while
the host reads the frozen one, so the two never share a bank. The pipeline
reads the bin in stage A, adds one in B and writes it in C. A bin that equals
the one in B is taken from C's sum in the next cycle, and a bin that equals the
one in C is taken from a copy of C's sum, so neither reads the RAM. A read
that meets C's write on the same bank waits a cycle, so the pipeline counts
one shot a cycle, or one in two cycles at worst. After ``rst_n`` both copies
are cleared and the pipeline waits.

A request moves through five states: sweep (wait for the histogram to be
free), clearing (the frozen copy), arm, wait (boundary chosen, token pending)
and back to idle on ``token_done``. In the cycle the clearing ends we either
take the quiet boundary at once or note the leading count and its marker, and
in the arm cycle we add two to it from registers, because no feedline can
reach that boundary before the wait state starts. The quiet case needs equal
counts, no report of the open or the next shot since the last markers and no
report in that cycle. A feedline has passed the
boundary in the cycle its marker count goes from ``E - 1`` to ``E``, and
``capture`` rises once, in the cycle the second feedline passes, or at once in
the quiet case. While the token is pending and neither feedline has passed, a
registered ``core_idle`` (core not RUNNING and ``drained``) with equal counts
``N`` below the target moves the target to ``N``, marks both feedlines as
passed and raises ``settle``. The pairing stage puts the token in
once ``E`` shots have been paired, ahead of shot ``E``. As the token leaves S
the counts move to the snapshot and the live copy flips, and shots behind it
count into the other copy. A bound checker compares every histogram write with
a mirror of the RAM, checks that each feedline passes the boundary once, and
checks that the shots counted and lost between two tokens are exactly the
shots between their boundaries.

Power manager
-------------

``rqc_power`` holds the 24 lane clock gates. Lane ``n`` is enabled
when its wake, ``lane_busy[n]``, a lane memory request for it (in the
request cycle and the two after it), either reset, ``copy_busy`` (flux lanes),
``gate_force`` or ``test_mode`` is high. The wake is our own register of the
timeline's ``lane_wake_next[n]`` from the cycle before, cleared by either
reset, so it is high in exactly the cycles of the timeline's ``lane_wake[n]``
and the wake term of the enable has no logic from another unit in front of
it. The enable is an OR of registered inputs, so a request opens the gate in
its own cycle. ``lane_en[24]`` is that enable without ``test_mode``, and goes
to the lanes for chip-select and operand gating.

At the top, the power manager's ``lane_busy`` input is the units' own busy
vector with the flux unit's ``filter_settling`` ORed into the flux lanes, so
a lane whose filter has not settled keeps its clock and ACTIVITY counts those
cycles. The host port's ``lane_busy``, and with it DRAINED and
``timeline_drained``, takes the units' vector alone, so a settling tail holds
off no drain. The load pulse in ``S + 2`` needs no enable of its own,
because ``copy_busy`` keeps every flux lane open from ``S + 1`` to
``S + 257``. Inside a flux lane the channel's envelope path gate
(``u_front_gate``) and the filter's input, delay, section and output gates
sit on the lane clock, so while a tail settles the lane gate is open but only
the section states and the output stage take edges (see Flux).

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Resets and modes
     - in ``rst_n``, ``core_rst_n``, ``test_mode``, ``gate_force``,
       ``copy_busy``
   * - Lanes
     - in ``lane_wake_next[24]``, ``lane_busy[24]``, ``lane_start[24]``; out
       ``lane_clk[24]``, ``lane_en[24]`` (combinational)
   * - Lane memory bus
     - in ``lmem_req``, ``lmem_sel``
   * - Register bus
     - in ``rb_pwr_req``, ``rb_addr``; out ``rb_pwr_ack``, ``rb_pwr_rdata``

A lane memory select goes to a lane as follows: tone envelope selects 0 to 31
to XY lane ``sel / 8``, 32 to 63 to readout-drive lane ``4 + (sel - 32) / 16``,
flux selects 64 to 79 to lane ``6 + sel - 64`` and weight selects 80 to 95 to
acquisition lane ``22 + (sel - 80) / 8``.

``ACTIVITY[n]`` reads at ``0x200 + 8n``. Its low word counts the cycles in
which lane ``n``'s gate passes the clock (``lane_en[n]`` or ``test_mode``),
and its high word the cycles with ``lane_start[n]``. Both are reset by
``rst_n`` alone. The register bus acknowledges one cycle after the request and
ignores writes.

Gates outside the lanes
~~~~~~~~~~~~~~~~~~~~~~~

The datapath flops of the requirements' activity target are those of tone
synthesis, flux and readout, and the lane gates above cover them. The event
queues are not datapath, but they hold about a third of the design's
registers (24 queues of 32 entries of 128 bits), so we gate them anyway, and
with them the arm slots and the lane counters. Each gate is an
``rqc_clock_gate`` instance inside the unit that owns the registers, and each
opens during either reset so that synchronous resets reach the registers.

.. list-table::
   :header-rows: 1

   * - Gate
     - Registers behind it
     - Enable
   * - Queue storage, one per queue
     - the RAM with its read register, the head entry, the copy of ``now``,
       the last released time
     - ``s_valid``, or any entry held (RAM, fetch or head), or the SYNC
       pulse, or reset (the copy's own enable has only the first two)
   * - Arm slots, one per arm stage
     - slot countdown, class, tones, condition, position and payload, the
       age matrix, the decided group
     - an entry accepted from the queue, or any slot valid, or a decided
       group still presented, or reset
   * - Lane counters, one per lane in the timeline and in the power manager
     - the two 32-bit counters of the lane
     - an increment of either counter, or ``rst_n`` low
   * - Phase present stage, one per tone line
     - ``phase_valid`` and ``phase_inc``
     - a passing phase update in the decided group, or any ``phase_valid``,
       or reset
   * - Pulse fields, one per tone line and flux channel
     - position, start, length, amplitude and flat length of each tone
     - a passing pulse in the decided group (the fields' load condition)
   * - Window release, one per acquisition lane
     - the gap limits of the eight tones and the shot parity
     - an entry released, or reset, or an honoured SYNC
   * - Window fields, one per acquisition lane
     - the presented window fields except the valid and gap bits
     - a window presented in the next cycle

The enable includes ``s_valid`` itself, so a queue takes a write in every
cycle in which ``s_q_ready`` is high, even from a shut gate. What stays on
``clk`` is small: the timebase, the queue pointers, counts and valid flags,
the release measures, the slot valid bits, the pulse valid and replaced
flags, the window valid and gap bits, the lane flags and the status and error
registers.

The gates are proved like the lane gates. The proofs in ``formal/`` cover
every gate in the table above. They show that every register behind a shut
gate would have kept its value anyway, and the gate proof shows that the cell
passes exactly the edges its enable asks for. The pulse and window fields
load only under their own gate's enable, so for them the proof also checks
that a tone presented with its valid bit carries the fields decided in the
cycle before. An enable that missed a pulse or a window fails there. Bound
checkers repeat the properties in every simulation that includes them.

The table counts the flip-flop bits of the full-size timeline by their clock,
from the rows of unit ``u_timeline`` in the flop table that ``make
flop-domains`` writes (a Yosys netlist after ``proc`` and ``memory_collect``,
with the clock-gate cell left as a black box). Before these gates went in,
every one of them was on ``clk``. Most of the flops left on ``clk`` are the
queues' pointers, counts and measures and the arm slots' valid bits.

.. list-table::
   :header-rows: 1

   * - Flops of ``rqc_timeline``
     - Bits
   * - On ``clk``
     - 1,725
   * - Behind a gate
     - 143,986

Gates on the free-running clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the lanes, queues and arm slots gated, the registers left on ``clk``
still took about an eighth of the block's flop clock edges in an idle
stretch, and at 4 K the clock tree into them costs more than the datapath.
So every register group of more than about 64 bits that holds its value
while the block idles has a gate of its own in the unit that owns it. An
enable is either a register output with a little decode, or a request in its
own cycle, and it opens the gate for the edge that ends that cycle. Every
gate whose registers have a reset is open during that reset.

A RAM wrapper is gated as a whole through ``rqc_ram_clock_gate``, which opens
in a select cycle and the cycle after it, when the wrapper keeps the read
word. Its delayed select resets to one, so a read in the last reset cycle
still gets that second edge. The macro then sees no clock between accesses.

.. list-table::
   :header-rows: 1

   * - Unit
     - Gate
     - Registers behind it
     - Bits
     - Enable
   * - Calibration bank
     - tone, flux and discriminator shadow, one gate each
     - the shadow arrays
     - 1,536, 512, 1,024
     - a host write to that array, or ``rst_n`` low
   * - Calibration bank
     - active copy
     - the three active arrays
     - 3,072
     - the copy strobe of the commit's first cycle, or ``rst_n`` low
   * - Calibration bank
     - DISC_MODE and DISC2 shadow, one gate each
     - the shadow registers
     - 16, 1,024
     - a host write to that register, or ``rst_n`` low
   * - Calibration bank
     - three-state active copy
     - DISC_MODE and DISC2 active
     - 1,040
     - the copy strobe of the commit's first cycle, or ``rst_n`` low
   * - Calibration bank
     - filter shadow copy, one gate per channel
     - enable, taps, poles and gains, derived store
     - 1,585 each
     - a host write to the channel's filter rows, the derivation of one of
       its sections, or ``rst_n`` low
   * - Calibration bank
     - filter active copy, one gate per channel
     - the same registers and the tap sum
     - 1,604 each
     - the copy strobe of the commit's first cycle, or ``rst_n`` low
   * - Calibration bank
     - derivation operands and result
     - clamped pole, gain, the running ``A``, the next step's factor and the
       last ``B``
     - 122
     - a SECTION write, or a derivation running
   * - Calibration bank
     - table holding register
     - the merged entry
     - 256
     - a host write to the table window
   * - Calibration bank
     - shadow and active table RAMs, one gate each
     - the macro and the wrapper's read hold
     - 257 each
     - the RAM's select, or the delayed select
   * - Calibration bank
     - read data
     - the register bus read word
     - 64
     - an access that goes ahead, or the table read's second cycle
   * - Host port
     - one per channel FIFO (AW, W, B, AR, R)
     - the entries
     - 74, 144, 12, 74, 426
     - a push
   * - Host port
     - lane memory words
     - the three holding words and the bus fields
     - 527
     - a write beat or a read request
   * - Host port
     - lane memory read data
     - the OR of the lanes' read words
     - 128
     - read data due from the lanes in that cycle
   * - Host port
     - register bus fields
     - address, write data and strobes
     - 89
     - a request while the bus is free
   * - Host port
     - run settings in the control registers
     - START_PC, IRQ_EN, EPOCH and RECORD_CFG
     - 84
     - a host write to one of them, or ``rst_n`` low
   * - Host port
     - program and scratchpad RAMs, one gate each
     - the macros, the wrapper's read hold and the core's hold register
     - 68, 67
     - the RAM's select, or the delayed select
   * - Classical pipeline
     - register file
     - r1 to r31
     - 992
     - a write-back, or either reset
   * - Classical pipeline
     - loop counters
     - the four counters
     - 128
     - a loop instruction in EX, or either reset
   * - Classical pipeline
     - ID to EX data
     - operands, immediate, PCs and decoded fields
     - 173
     - ID holds an instruction and EX does not stall, or EX stalls while
       MEM or WB can still forward
   * - Classical pipeline
     - MEM, WB and issue output data
     - results, scratchpad address and data, the quantum word
     - 154
     - EX holds an instruction and does not stall, or MEM holds one
   * - Quantum issue
     - FIFO RAM, mask state, lookup hold, operation stage, output stage
     - the FIFO entries, the mask registers and issued counts, the lookup
       hold registers, and the fields of the two expansion stages
     - 595, 256, 206, 450, 528
     - as listed under Quantum issue
   * - Lane counters (power manager and timeline)
     - read data, one per instance
     - the register bus read word
     - 64
     - a register bus request, or ``rst_n`` low
   * - Flux
     - read word
     - the lane memory read word, outside the channels
     - 128
     - a channel answering a read, a word not yet cleared, or ``rst_n`` low
   * - Tone synthesis
     - frequency copy, one per line
     - the line's active frequencies
     - 128 (XY), 256 (readout drive)
     - ``tone_freq_load``, or ``rst_n`` low

The loop counter gate opens for any loop instruction in EX rather than for
the counter write itself, because the write waits for the commit decision.
Both stage data gates use the stall decision, which selects those registers'
data already, and neither uses the branch redirect. A stall with MEM and WB
drained reloads the same operands into EX, so the gate stays shut through a
long result fetch.

What stays on ``clk``
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Why they stay
   * - Timeline
     - the timebase and SYNC registers, and the queue and arm-stage control
       listed above
     - the timebase advances every cycle, and the control moves with it
   * - Tone synthesis
     - the phase accumulators (32 bits per tone)
     - they never stop, so the phase after any gating equals the never-gated
       phase
   * - Tone synthesis and flux
     - the registered ``busy``, ``cut_pulse`` and ``cut_tone`` or
       ``cut_channel`` outputs (7 bits per tone line, 21 in flux)
     - control outputs to the power manager and the error registers, far
       below the 64 bits that pay for a gate
   * - Power manager
     - lane enable state, the lane memory request window (48 bits) and the
       register bus acknowledge
     - they open the lane gates and must see every cycle
   * - Host port
     - CTRL, sticky and captured status registers, the AXI channel
       pointers, counts, ready and valid flags,
       the burst engines (about 45 bits each), the read slots (about 50
       bits), the write merge word and the read low word (32 bits each), the
       delayed RAM selects
     - control state that moves whenever a transfer can start, or data
       groups under 64 bits, where a gate's own clock load and enable logic
       take back much of what it saves
   * - Calibration bank
     - the copy sequencer, version, access state, read beat and the two
       delayed RAM selects, and for the filters the dirty bits, the load
       register and pulse and the derivation's step, target, busy flag, step
       kind and result strobes
     - control state, 115 bits in all
   * - Classical pipeline
     - core state, PC, ID PC, valid bits, bundle count, halt PC and cause,
       error pulses (about 75 bits)
     - control state that moves whenever the core runs, and the PC's enable
       carries the redirect, which is the pipeline's latest signal
   * - Quantum issue
     - the cursor, CURSOR_START, the REBASE and shot state, the lookup
       stage's fields, the error report and the FIFO's pointers (356 bits)
     - control state and the cursor, which moves with the timebase at every
       shot boundary
   * - Top
     - the ``test_mode`` register (1 bit)
     - it drives the test enable of every gate
   * - Timeline merge stages, readout window outputs, results
     - see those units' own gate lists
     - gated by their owners

Each gate is proved safe in ``make formal`` the same way as the lane and
queue gates. With a cell that passes every edge, the proof shows that no
register behind a gate would have changed on an edge its gate blocked, and
that the gate is open for every write, select, push and reset. The bound
checker ``rqc_gate_group_chk`` repeats both properties for each gate in every
simulation that includes the unit's gate checkers, and also counts the gated
edges against the enable.

Gates in results
~~~~~~~~~~~~~~~~

Results holds 47,775 flop bits, and nearly all of them keep their value while
the block idles: the IQ sums and their lead queue, the record staging ring and
FIFO, the excited and leaked counts and the snapshot copies. Each group sits behind its
own ``rqc_clock_gate`` in the module that owns it. An enable is an OR of
registers and at most one request of the same cycle, which is itself a readout
or register-bus output register (``res_valid``, ``res_marker``,
``rb_res_req``) with a few gates in front. Every enable is also high while
either reset is applied, as the specification asks of every gate, so the table
leaves the resets out.

.. list-table::
   :header-rows: 1

   * - Gate
     - Registers behind it
     - Enable
   * - ``u_result_gate``
     - the 16 result registers
     - any ``res_valid``
   * - ``u_shots_gate``
     - line counts, SHOT_COUNT, open-shot parities
     - a marker or a reset, in its cycle and the next (SHOT_COUNT follows a
       cycle later)
   * - ``u_build_gate``
     - built records and their ranks
     - any ``build_valid``
   * - ``u_stage.u_entry_gate``
     - the staging ring's entries
     - any record arriving
   * - ``u_fifo.u_records_gate``
     - the record FIFO (32 x 128 in flops) and its read register
     - a write or ``refresh_reg``
   * - ``u_drops_gate``
     - RECORD_DROPS
     - ``drop_any_reg``, the registered OR of last cycle's drops
   * - ``u_bus_gate``
     - HIST_CFG, the read data register and the request flags it loads
     - ``rb_res_req`` or ``request_reg``
   * - ``u_shot_stats.u_open_gate``
     - the open and next shot states of both feedlines and the states queued
       at a marker
     - any ``res_valid`` or ``res_marker``
   * - ``u_shot_stats.u_live_gate``
     - live excited counts, COUNTED and LOST of the live interval,
       ``popped_reg``, and stage S's states, mode and first half of the bin
     - ``s_valid_reg``, or both shot queues holding a head
   * - ``u_shot_stats.u_leaked_gate``
     - live leaked counts
     - a shot in stage S with a leaked qubit, or the token in S
   * - ``u_shot_stats.u_snap_gate``
     - the snapshot's excited and leaked counts, END, COUNTED and LOST
     - the token in stage S
   * - ``u_shot_stats.u_boundary_gate``
     - the snapshot boundary registers
     - a request in progress (state not idle)
   * - ``u_fifo.u_entry_gate`` of each shot queue
     - the queue's 16 entries of shot states
     - ``push_reg``
   * - ``u_histogram.u_stage_gate``
     - stage A, B and C data of the histogram pipeline
     - ``upd_valid``, ``a_valid_reg`` or ``b_valid_reg``
   * - ``u_histogram.u_ram_gate``
     - the four histogram banks (their macros' clocks and read hold
       registers)
     - ``a_valid_reg``, ``c_valid_reg``, ``sweep_busy``, a host read, or a
       read in the cycle before
   * - ``u_bank_gate`` of each tone
     - the report register and both parity banks
     - a report, ``good_reg``, a bank step pending, a marker closing the
       bank or a bank restart
   * - ``u_fold_gate`` of each tone
     - the fold copy
     - the fold pulse
   * - ``u_lead.g_entry[e].u_entry_gate``
     - entry ``e`` of the lead queue (eight banks, 1,280 bits)
     - a push of a kept shot into entry ``e``
   * - ``u_closed_gate`` of each tone
     - the closed sums
     - a fold add, a take or a step pending
   * - ``u_snap_gate`` of each tone
     - the IQ snapshot
     - a take

What stays on ``clk`` in results is 274 bits, all control state that either
loads every cycle or is too small to pay for a gate: the valid flags of the
record build, staging and histogram stages, the staging and FIFO pointers and
counts, the shot queues' pointers, held and lost counts, the lead queue's
pointers and held count, the snapshot state machine with its captured and
token flags, stage S's valid, token and lost flags,
the IQ line pipeline flags and each tone's ``good_reg``, the record flags
from readout (``record_reg``, ``record_gap_reg``), ``drop_reg``,
``credits_free``, ``results_busy``, ``core_idle_reg``, the register-bus
request and acknowledge, and the flags that hold a gate open for one more
cycle (``shots_moved_reg``, ``drop_any_reg``, ``ram_read_reg``). The other
47,533 bits are behind the gates above. The counts are from the flop table of
the idle-activity test (``make flop-domains``), which takes each of these
gates as a domain of its own. No enable of these gates is raised while the
block idles, so results then clocks 242 flop bits a cycle.

The results gates are proved like the timeline's, on the unit at a small size
(see the formal notes), and ``dv/checkers/rqc_results_gate_twin.sv`` binds the
same properties into every test that builds results.
