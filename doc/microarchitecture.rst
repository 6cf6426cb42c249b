Roanoke-QCP microarchitecture
=============================

``rqc_top`` holds ten units and the wiring between them. This page gives the
signals that pass between the units, so that each can be built and tested on
its own. Widths and fields come from ``rtl/rqc_defs.vh``. Signals named
``*_pulse`` are high for one cycle. Every unit output listed here is driven
from a register unless the table says otherwise.

Clocks and resets
-----------------

Every unit takes ``clk`` and ``rst_n``. The units held by the core reset also
take ``core_rst_n``, which is low while ``rst_n`` is low or ``CTRL.CORE_RESET``
is set (the host port drives it from a register). A unit resets its core-side
state when ``core_rst_n`` is low and its kept state only when ``rst_n`` is low.

Lane datapaths run on gated clocks from the power manager, ``lane_clk[n]``
for lane ``n``. The clock gate passes the rising edge that ends cycle ``c`` when
the lane enable is high in cycle ``c``, so a request presented in cycle ``c``
must raise the enable in that cycle. Phase accumulators, arm stages and the
units outside the lanes run on ``clk``.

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

One access is outstanding at a time. ``rb_addr`` is the full byte address of
the 64-bit word. A target may hold its acknowledge back (the calibration bank
does so for shadow writes during a commit copy).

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
       request and zero otherwise; the host port ORs them

The host port only sends on this bus while the block is drained. The power
manager opens the selected lane's clock in the request cycle and the two
cycles after it.

Host port
---------

``rqc_host_port`` contains the AXI slave, the control and status registers,
the program RAM and the scratchpad.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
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
       ``record_reserve[5:0]``, ``drained``
   * - Status in
     - ``core_state[1:0]``, ``halt_pc[13:0]``, ``halt_cause[3:0]``,
       ``issue_idle``, ``timeline_empty``, ``lane_busy[23:0]``,
       ``results_busy``, ``copy_busy``, ``commit_done_pulse``,
       ``sync_done_pulse``, ``timebase[47:0]``, ``cursor_start[47:0]``,
       ``version[15:0]``, ``late_info[52:0]``
   * - Events in
     - ``err_set[15:0]`` (OR of the units' event pulses, one bit per ERR
       bit), ``err_info_pulse`` with ``err_info[12:0]`` (``[3:0]`` qubit,
       ``[12:8]`` lane), ``sat_set[21:0]``
   * - Out
     - ``irq``

``drained`` is ``core_state != RUNNING``, ``issue_idle``,
``timeline_empty``, no ``lane_busy`` and not ``results_busy``, registered.

Calibration bank
----------------

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Commit
     - in ``commit_pending``, ``core_running``, ``issue_at_shot``,
       ``timeline_drained``; out ``copy_busy``, ``commit_done_pulse``,
       ``version[15:0]``
   * - Opcode read
     - in ``op_rd_en``, ``op_rd_addr[7:0]``; out ``op_rd_data[255:0]`` one
       cycle later
   * - Active values
     - out ``tone_freq[32*32-1:0]``, ``tone_amp[32*16-1:0]``,
       ``flux_scale[16*16-1:0]``, ``flux_offset[16*16-1:0]``,
       ``disc_cos[16*16-1:0]``, ``disc_sin[16*16-1:0]``,
       ``disc_thr[16*32-1:0]``

A commit starts when ``commit_pending`` and ``timeline_drained`` are high and
either the core is not running or issue is stalled at a shot boundary
(``issue_at_shot``). The copy takes the registers in its first cycle, the
table over 256 cycles, then increments the version and pulses
``commit_done_pulse``. ``timeline_drained`` is ``timeline_empty``, no
``lane_busy`` and not ``results_busy``.

Classical pipeline
------------------

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Control
     - in ``run_pulse``, ``stop_pulse``, ``start_pc``; out ``core_state``,
       ``halt_pc``, ``halt_cause``, ``halt_pulse`` (and ``err_set`` bits
       HALT, ILLEGAL, SPAD)
   * - Issue FIFO
     - out ``m_qi_valid``, ``m_qi_kind[2:0]``, ``m_qi_data[31:0]``; in
       ``m_qi_ready``
   * - Result fetch
     - in ``issue_idle``, ``issued_count[16*8-1:0]``,
       ``result_reg[16*16-1:0]``

FIFO kinds: ADVANCE (data is the wait in samples, and starts a bundle), OP
(the operation word), MASK (``[18:16]`` register, ``[15:0]`` value), SHOT,
HALT.

Quantum issue
-------------

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - FIFO
     - in ``s_qi_valid``, ``s_qi_kind``, ``s_qi_data``; out ``s_qi_ready``
   * - Opcode read
     - out ``op_rd_en``, ``op_rd_addr``; in ``op_rd_data``
   * - Queues
     - out ``m_q_valid[23:0]``, ``m_q_entry[24*128-1:0]``; in
       ``m_q_ready[23:0]``. Valid is raised only on queues that are all ready
       in that cycle, and every valid entry is taken
   * - Control
     - in ``run_pulse``, ``timebase``, ``copy_busy``, ``commit_pending``,
       ``credits_free[5:0]``, ``record_reserve``; out ``issue_idle``,
       ``issue_at_shot``, ``issued_count``, ``cursor_start``,
       ``credit_take[1:0]`` (one bit per feedline window written this cycle)
   * - Events
     - ``err_set`` bits DUP_QUBIT and RECORD_DROP, ``err_info``

Timeline
--------

The timeline holds the timebase, SYNC, the 24 queues and the 24 arm stages.
The arm stages decide conditions in cycle ``C - 10`` and present merged events
to the lanes in cycle ``C - 8`` from registers on ``clk``.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Queues
     - in ``s_q_valid``, ``s_q_entry``; out ``s_q_ready``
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
       ``win_mask[16*8]`` (the event's tone mask), ``win_credit[16]``; per
       feedline ``marker_valid[2]``
   * - Power and status
     - out ``lane_wake[24]`` (an event reaches the lane next cycle or this),
       ``lane_start[24]``, ``timeline_empty``, ``late_info``, counters on the
       register bus
   * - Events
     - ``err_set`` bits LATE, UNRESOLVED, REPLACED, WINDOW_GAP, SYNC_DONE,
       SYNC_IGNORED, ``err_info``

An event in the lane inputs in cycle ``E`` has cycle ``C = (timebase >> 2) +
8`` where ``timebase`` is the value in cycle ``E``.

Tone synthesis
--------------

``rqc_tone_synth #(TONES, TONE_BASE)`` is one line. ``TONE_BASE`` is the
global number of its tone 0 and selects its calibration and lane memory
selects.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
   * - Clocks
     - ``clk``, ``lane_clk``, ``rst_n``, ``core_rst_n``, ``sync_clear_pulse``
   * - Events
     - the line's slice of the timeline's tone-lane signals
   * - Calibration
     - ``tone_freq``, ``tone_amp`` slices
   * - Memory
     - lane memory bus; out ``lmem_rdata``
   * - Out
     - ``dac_data[127:0]``, ``busy``, ``acc_out[TONES*32]`` (the phase
       accumulators in the current cycle, for readout), ``cut_pulse`` with
       ``cut_tone``, ``sat_pulse``

An event presented in cycle ``E`` plays its first sample at the DAC port in
cycle ``E + 8``. ``busy`` is high while a pulse is active or data is in the
pipeline, and drops no later than the cycle after the DAC register holds zero.

Flux
----

``rqc_flux`` holds 16 channels, each on its own lane clock, with the
timeline's flux-lane signals, ``flux_scale``, ``flux_offset``, ``copy_busy``,
the lane memory bus, and out ``dac_flux_data``, ``busy[16]``, ``cut`` and
``sat`` events. An event presented in cycle ``E`` plays at cycle ``E + 8``.

Readout
-------

``rqc_readout`` holds both feedlines, each on its own lane clock. It takes
``adc_data``, the readout-drive accumulators and frequencies, the timeline's
acquisition signals, ``disc_cos``, ``disc_sin``, ``disc_thr``, ``timebase``
and the lane memory bus. A window presented in cycle ``E`` starts in ADC cycle
``E + 8``. Its per-tone result comes out in cycle ``W + 9``, where ``W`` is
the ADC cycle of its last sample:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``res_valid[16]``, ``res_bit[16]``, ``res_late[16]``, ``res_gap[16]``
     - Result of readout tone ``q``
   * - ``res_i[16*32]``, ``res_q[16*32]``
     - Accumulators
   * - ``res_time[16*48]``, ``res_first[16]``, ``res_mask[16*8]``,
       ``res_credit[16]``
     - Window time and the descriptor passed from the timeline
   * - ``res_marker[2]``
     - A feedline's shot marker, after the results of every window that
       entered before it
   * - ``busy[2]``
     - A window active or data in the pipeline

Results
-------

``rqc_results`` takes the readout outputs and ``version``, ``credit_take``
from issue, and the register bus. It drives ``result_reg[16*16-1:0]`` (the
result registers, written at the end of the cycle with ``res_valid``),
``credits_free``, ``results_busy`` and the record FIFO. A record is built in
the cycle a tone with ``res_first`` reports: its bits are the ``res_bit`` of
every tone of ``res_mask`` in that cycle. Records from one cycle enter the FIFO
in ascending tone order.

Power manager
-------------

``rqc_power`` holds the 24 ``rqc_clock_gate`` instances. Lane ``n`` is enabled
when ``lane_wake[n]``, ``lane_busy[n]``, a lane memory request for it (and two
cycles after), either reset, ``copy_busy`` (flux lanes), ``gate_force`` or
``test_mode`` is high. It counts enabled cycles and ``lane_start`` per lane and
serves them on the register bus. It also drives ``lane_en[24]`` to the lanes
for chip-select and operand gating.
