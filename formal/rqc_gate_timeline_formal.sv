`include "rqc_defs.vh"

// Proof harness for the timeline's clock gates: queue storage, arm slots and
// lane counters never miss a change they should take
module rqc_gate_timeline_formal (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          core_rst_n,
    input logic                          test_mode,
    // Queue
    input logic                          sync_clear,
    input logic                          s_valid,
    input logic [      `RQC_ENTRY_W-1:0] s_entry,
    input logic [       `RQC_TIME_W-3:0] now_cycle,
    input logic [       `RQC_TIME_W-3:0] now_next,
    input logic                          arm_room,
    // Arm stages
    input logic                          rel_valid,
    input logic [    `RQC_PAYLOAD_W-1:0] rel_payload,
    input logic [                   1:0] rel_pos,
    input logic [                   3:0] rel_wait,
    input logic                          rel_late,
    input logic [`RQC_NUM_QUBITS*16-1:0] result_reg,
    // Lane counters
    input logic [                   7:0] low_inc,
    input logic [                   7:0] high_inc,
    input logic                          rb_req,
    input logic [   `RQC_AXI_ADDR_W-1:0] rb_addr
);

  localparam int SLOTS = `RQC_ARM_DEPTH;
  localparam int LANES = 2;

  // Units under proof
  // verilator lint_off UNUSEDSIGNAL
  logic                               s_ready;
  logic                               s_spare;
  logic                               queue_rel_valid;
  logic [           `RQC_ENTRY_W-1:0] queue_rel_entry;
  logic [                        3:0] queue_rel_wait;
  logic                               queue_rel_late;
  logic                               queue_idle;
  logic                               tone_room;
  logic                               acq_room;
  logic                               tone_idle;
  logic                               acq_idle;
  logic                               rb_ack;
  logic [                       63:0] rb_rdata;
  logic [  SLOTS*`RQC_TL_CLASS_W-1:0] tone_class;
  logic [                SLOTS*4-1:0] tone_pass;
  logic [                SLOTS*2-1:0] tone_pos;
  logic [SLOTS*`RQC_TL_PAYLOAD_W-1:0] tone_payload;
  logic [                        3:0] tone_unresolved_count;
  logic [                        3:0] tone_unresolved_qubit;
  logic [  SLOTS*`RQC_TL_CLASS_W-1:0] acq_class;
  logic [                SLOTS*8-1:0] acq_pass;
  logic [                SLOTS*2-1:0] acq_pos;
  logic [SLOTS*`RQC_TL_PAYLOAD_W-1:0] acq_payload;
  logic [                        3:0] acq_unresolved_count;
  logic [                        3:0] acq_unresolved_qubit;
  // verilator lint_on UNUSEDSIGNAL

  rqc_event_queue u_queue (
      .clk       (clk),
      .core_rst_n(core_rst_n),
      .test_mode (test_mode),
      .sync_clear(sync_clear),
      .s_valid   (s_valid),
      .s_entry   (s_entry),
      .s_ready   (s_ready),
      .s_spare   (s_spare),
      .now_next  (now_next),
      .now_high  (now_cycle[`RQC_TIME_W-3:`RQC_FORGET_LSB-2]),
      .arm_room  (arm_room),
      .rel_valid (queue_rel_valid),
      .rel_entry (queue_rel_entry),
      .rel_wait  (queue_rel_wait),
      .rel_late  (queue_rel_late),
      .idle_next (queue_idle)
  );

  rqc_arm_stage #(
      .TONES     (4),
      .KIND      (0),
      .QUBIT_BASE(4)
  ) u_tone_arm (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .test_mode           (test_mode),
      .rel_valid           (rel_valid && tone_room),
      .rel_payload         (rel_payload),
      .rel_store           (rel_payload[`RQC_TL_PAYLOAD_W-1:0]),
      .rel_pos             (rel_pos),
      .rel_wait            (rel_wait),
      .rel_late            (rel_late),
      .arm_room            (tone_room),
      .result_reg          (result_reg),
      .grp_class           (tone_class),
      .grp_pass            (tone_pass),
      .grp_pos             (tone_pos),
      .grp_payload         (tone_payload),
      .grp_unresolved_count(tone_unresolved_count),
      .grp_unresolved_qubit(tone_unresolved_qubit),
      .idle_next           (tone_idle)
  );

  rqc_arm_stage #(
      .TONES     (8),
      .KIND      (2),
      .QUBIT_BASE(8)
  ) u_acq_arm (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .test_mode           (test_mode),
      .rel_valid           (rel_valid && acq_room),
      .rel_payload         (rel_payload),
      .rel_store           (rel_payload[`RQC_TL_PAYLOAD_W-1:0]),
      .rel_pos             (rel_pos),
      .rel_wait            (rel_wait),
      .rel_late            (rel_late),
      .arm_room            (acq_room),
      .result_reg          (result_reg),
      .grp_class           (acq_class),
      .grp_pass            (acq_pass),
      .grp_pos             (acq_pos),
      .grp_payload         (acq_payload),
      .grp_unresolved_count(acq_unresolved_count),
      .grp_unresolved_qubit(acq_unresolved_qubit),
      .idle_next           (acq_idle)
  );

  rqc_lane_counters #(
      .LANES(LANES),
      .INC_W(4),
      .BASE (`RQC_CSR_LANE_CNT)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .low_inc  (low_inc),
      .high_inc (high_inc),
      .rb_req   (rb_req),
      .rb_addr  (rb_addr),
      .rb_ack   (rb_ack),
      .rb_rdata (rb_rdata)
  );

  // Start in both resets, and write the queue only while it is ready
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n && !core_rst_n);
    if (core_rst_n) assume (!s_valid || s_ready);
  end

  // The time follows the timebase's next value of the cycle before, except
  // after a reset cycle
  logic [`RQC_TIME_W-3:0] now_next_reg;
  logic                   queue_reset_reg;

  always @(posedge clk) begin
    now_next_reg    <= now_next;
    queue_reset_reg <= !core_rst_n;
  end

  always_comb begin
    if (started_reg && !queue_reset_reg) assume (now_cycle == now_next_reg);
  end

  // Everything behind each gate, and whether the gate passed the last edge
  // The clock-gate cell of this proof passes every edge, so a register whose
  // gate was shut must come out of that edge unchanged by itself.
  localparam int TONE_SLOT_W = 89;
  localparam int ACQ_SLOT_W = 93;

  wire [SLOTS*TONE_SLOT_W-1:0] tone_slots;
  wire [ SLOTS*ACQ_SLOT_W-1:0] acq_slots;

  for (genvar k = 0; k < SLOTS; k++) begin : g_state
    assign tone_slots[k*TONE_SLOT_W+:TONE_SLOT_W] = {
      u_tone_arm.slot_wait_reg[k],
      u_tone_arm.slot_class_reg[k],
      u_tone_arm.slot_tones_reg[k],
      u_tone_arm.slot_cond_reg[k],
      u_tone_arm.slot_states_reg[k],
      u_tone_arm.slot_pos_reg[k],
      u_tone_arm.slot_payload_reg[k],
      u_tone_arm.older_reg[k]
    };
    assign acq_slots[k*ACQ_SLOT_W+:ACQ_SLOT_W] = {
      u_acq_arm.slot_wait_reg[k],
      u_acq_arm.slot_class_reg[k],
      u_acq_arm.slot_tones_reg[k],
      u_acq_arm.slot_cond_reg[k],
      u_acq_arm.slot_states_reg[k],
      u_acq_arm.slot_pos_reg[k],
      u_acq_arm.slot_payload_reg[k],
      u_acq_arm.older_reg[k]
    };
  end

  wire [1023:0] tone_group = {
    tone_class, tone_pass, tone_pos, tone_payload, tone_unresolved_count, tone_unresolved_qubit
  };
  wire [1023:0] acq_group = {
    acq_class, acq_pass, acq_pos, acq_payload, acq_unresolved_count, acq_unresolved_qubit
  };
  wire [`RQC_ENTRY_W-1:0] fetch_entry = u_queue.fetch_entry;
  wire [`RQC_ENTRY_W-1:0] head_entry = u_queue.head_entry_reg;
  wire [`RQC_TIME_W-3:0] queue_now = u_queue.now_cycle_reg;
  wire [`RQC_TIME_W:0] queue_last = {u_queue.prev_valid_reg, u_queue.prev_time_reg};
  // The last released time is forgotten once the timebase's bits 47:32 run 2
  // to 2^15 - 1 ahead of its own
  wire [15:0] queue_last_age = now_cycle[`RQC_TIME_W-3:`RQC_FORGET_LSB-2] -
      u_queue.prev_time_reg[`RQC_TIME_W-1:`RQC_FORGET_LSB];
  wire queue_forget = u_queue.prev_valid_reg && queue_last_age >= 16'd2 &&
      queue_last_age < 16'h8000;
  wire [63:0] count0 = {u_counters.g_lane[0].high_count_reg, u_counters.g_lane[0].low_count_reg};
  wire [63:0] count1 = {u_counters.g_lane[1].high_count_reg, u_counters.g_lane[1].low_count_reg};

  logic queue_pass_reg;
  logic tone_pass_reg;
  logic acq_pass_reg;
  logic [LANES-1:0] count_pass_reg;
  logic [`RQC_ENTRY_W-1:0] fetch_entry_reg;
  logic [`RQC_ENTRY_W-1:0] head_entry_reg;
  logic [`RQC_TIME_W-3:0] queue_now_reg;
  logic [`RQC_TIME_W:0] queue_last_reg;
  logic [SLOTS*TONE_SLOT_W-1:0] tone_slots_reg;
  logic [SLOTS*ACQ_SLOT_W-1:0] acq_slots_reg;
  logic [1023:0] tone_group_reg;
  logic [1023:0] acq_group_reg;
  logic [63:0] count0_reg;
  logic [63:0] count1_reg;
  logic read_pass_reg;
  logic [63:0] rb_rdata_reg;

  always @(posedge clk) begin
    queue_pass_reg  <= u_queue.storage_en || test_mode;
    tone_pass_reg   <= u_tone_arm.slots_en || test_mode;
    acq_pass_reg    <= u_acq_arm.slots_en || test_mode;
    count_pass_reg  <= u_counters.count_en | {LANES{test_mode}};
    fetch_entry_reg <= fetch_entry;
    head_entry_reg  <= head_entry;
    queue_now_reg   <= queue_now;
    queue_last_reg  <= queue_last;
    tone_slots_reg  <= tone_slots;
    acq_slots_reg   <= acq_slots;
    tone_group_reg  <= tone_group;
    acq_group_reg   <= acq_group;
    count0_reg      <= count0;
    count1_reg      <= count1;
    read_pass_reg   <= u_counters.read_en || test_mode;
    rb_rdata_reg    <= rb_rdata;
  end

  // Properties
  always @(posedge clk) begin
    if (started_reg) begin
`ifndef RQC_FORMAL_SLOTS
      // Queue storage: RAM writes and reads, head loads, reset
      a_queue_write : assert (!s_valid || u_queue.storage_en);
      a_queue_read : assert (!u_queue.ram_read || u_queue.storage_en);
      a_queue_head : assert (!u_queue.head_load || u_queue.storage_en);
      a_queue_forget : assert (!queue_forget || u_queue.storage_en);
      a_queue_reset : assert (core_rst_n || u_queue.storage_en);
      a_queue_held :
      assert (queue_pass_reg || (fetch_entry == fetch_entry_reg && head_entry == head_entry_reg &&
                                 queue_now == queue_now_reg && queue_last == queue_last_reg));
      a_queue_now :
      assert (!core_rst_n || !(u_queue.fetch_valid_reg || u_queue.head_valid_reg) ||
              queue_now == now_cycle);
`endif

`ifndef RQC_FORMAL_STORAGE
      // Arm slots and the decided group
`ifndef RQC_FORMAL_ACQ
      a_tone_load : assert (!u_tone_arm.accept || u_tone_arm.slots_en);
      a_tone_group :
      assert ((tone_class == '0 && tone_pass == '0 && tone_unresolved_count == '0 &&
                              tone_unresolved_qubit == '0) || u_tone_arm.slots_en);
      a_tone_reset : assert (core_rst_n || u_tone_arm.slots_en);
      a_tone_held :
      assert (tone_pass_reg || (tone_slots == tone_slots_reg && tone_group == tone_group_reg));
`endif
`ifndef RQC_FORMAL_TONE
      a_acq_load : assert (!u_acq_arm.accept || u_acq_arm.slots_en);
      a_acq_group :
      assert ((acq_class == '0 && acq_pass == '0 && acq_unresolved_count == '0 &&
                             acq_unresolved_qubit == '0) || u_acq_arm.slots_en);
      a_acq_reset : assert (core_rst_n || u_acq_arm.slots_en);
      a_acq_held :
      assert (acq_pass_reg || (acq_slots == acq_slots_reg && acq_group == acq_group_reg));
`endif
`endif

`ifndef RQC_FORMAL_SLOTS
      // Lane counters
      a_count_step :
      assert (((low_inc[3:0] | high_inc[3:0]) == '0 || u_counters.count_en[0]) &&
                             ((low_inc[7:4] | high_inc[7:4]) == '0 || u_counters.count_en[1]));
      a_count_reset : assert (rst_n || &u_counters.count_en);
      a_count_held :
      assert ((count_pass_reg[0] || count0 == count0_reg) &&
                             (count_pass_reg[1] || count1 == count1_reg));
      a_read_request : assert (!rb_req || u_counters.read_en);
      a_read_reset : assert (rst_n || u_counters.read_en);
      a_read_held : assert (read_pass_reg || rb_rdata == rb_rdata_reg);
`endif

      c_queue_shut : cover (core_rst_n && !u_queue.storage_en && !test_mode);
      c_queue_open : cover (core_rst_n && s_valid && u_queue.occupancy_reg == '0);
      c_queue_forget :
      cover (core_rst_n && queue_forget && u_queue.occupancy_reg == '0 && !s_valid && !sync_clear);
      c_tone_shut :
      cover (core_rst_n && !u_tone_arm.slots_en && !test_mode && tone_class == '0 && started_reg);
      c_acq_leave : cover (core_rst_n && |u_acq_arm.leave && !rel_valid);
    end
  end

  // Helpers
  // The queue's occupancy counts the RAM, fetch and head entries, so it is
  // not zero while any of them holds one.
  localparam int DEPTH = `RQC_QUEUE_DEPTH;

`ifndef RQC_FORMAL_SLOTS
  always @(posedge clk) begin
    if (started_reg && core_rst_n) begin
      a_queue_count :
      assert (u_queue.occupancy_reg == u_queue.ram_count_reg +
                              6'(u_queue.fetch_valid_reg) + 6'(u_queue.head_valid_reg));
      a_queue_range :
      assert (u_queue.occupancy_reg <= 6'(DEPTH) && u_queue.ram_count_reg <= 6'(DEPTH));
      a_queue_ready : assert (!u_queue.ready_reg || u_queue.occupancy_reg != 6'(DEPTH));
    end
  end
`endif

  // A free slot has no countdown and a held slot has a class, so a closed
  // gate finds every slot still and the decided group empty.
`ifndef RQC_FORMAL_STORAGE
  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    always @(posedge clk) begin
      if (started_reg && core_rst_n) begin
`ifndef RQC_FORMAL_ACQ
        a_tone_free_still :
        assert (u_tone_arm.slot_valid_reg[k] || u_tone_arm.slot_wait_reg[k] == 4'd0);
        a_tone_held_class :
        assert (!u_tone_arm.slot_valid_reg[k] || u_tone_arm.slot_class_reg[k] != `RQC_TL_CLASS_NONE);
`endif
`ifndef RQC_FORMAL_TONE
        a_acq_free_still :
        assert (u_acq_arm.slot_valid_reg[k] || u_acq_arm.slot_wait_reg[k] == 4'd0);
        a_acq_held_class :
        assert (!u_acq_arm.slot_valid_reg[k] || u_acq_arm.slot_class_reg[k] != `RQC_TL_CLASS_NONE);
`endif
      end
    end
  end
`endif

endmodule
