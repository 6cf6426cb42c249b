`include "rqc_defs.vh"

// One lane's arm stage: eight slots between the queue and the lane
//
// Released events wait in slots with a small countdown to their entry cycle
// C - 10. There every due slot leaves at once and its condition is decided
// against the result registers. An age matrix over the slots lets us register
// the leaving group packed in queue order, so the merge stage finds the last
// pulse of a tone by position alone. Slots and group run on a clock that is
// gated while the stage is empty.
module rqc_arm_stage #(
    parameter TONES      = 4,
    parameter KIND       = 0,
    parameter QUBIT_BASE = 0,
    parameter PAYLOAD_W  = `RQC_TL_PAYLOAD_W
) (
    input  wire                                      clk,
    input  wire                                      core_rst_n,
    input  wire                                      test_mode,
    input  wire                                      rel_valid,
    input  wire [                `RQC_PAYLOAD_W-1:0] rel_payload,
    input  wire [                     PAYLOAD_W-1:0] rel_store,
    input  wire [                               1:0] rel_pos,
    input  wire [                               3:0] rel_wait,
    input  wire                                      rel_late,
    output wire                                      arm_room,
    input  wire [            `RQC_NUM_QUBITS*16-1:0] result_reg,
    output reg  [`RQC_ARM_DEPTH*`RQC_TL_CLASS_W-1:0] grp_class,
    output reg  [          `RQC_ARM_DEPTH*TONES-1:0] grp_pass,
    output reg  [              `RQC_ARM_DEPTH*2-1:0] grp_pos,
    output reg  [      `RQC_ARM_DEPTH*PAYLOAD_W-1:0] grp_payload,
    output reg  [                               3:0] grp_unresolved_count,
    output reg  [                               3:0] grp_unresolved_qubit,
    output wire                                      idle_next
);

  // Lane kinds, tone lines are the rest
  localparam KIND_FLUX = 1;
  localparam KIND_ACQ = 2;

  localparam SLOTS = `RQC_ARM_DEPTH;
  localparam RANK_W = $clog2(SLOTS);
  localparam CLASS_W = `RQC_TL_CLASS_W;
  localparam COND_W = 15;
  localparam [3:0] QUBIT_FIRST = QUBIT_BASE[3:0];

  // Condition bits, relative to the slot copy
  localparam COND_EN = 14;
  localparam COND_OWN = 13;
  localparam COND_POL = 12;

  // States of a condition's state set, one bit each
  localparam STATES_W = 2;
  localparam STATE_ONE = 0;
  localparam STATE_TWO = 1;

  // Slot contents
  reg [SLOTS-1:0] slot_valid_reg;
  reg [3:0] slot_wait_reg[0:SLOTS-1];
  reg [CLASS_W-1:0] slot_class_reg[0:SLOTS-1];
  reg [TONES-1:0] slot_tones_reg[0:SLOTS-1];
  reg [COND_W-1:0] slot_cond_reg[0:SLOTS-1];
  reg [STATES_W-1:0] slot_states_reg[0:SLOTS-1];
  reg [1:0] slot_pos_reg[0:SLOTS-1];
  reg [PAYLOAD_W-1:0] slot_payload_reg[0:SLOTS-1];

  // older_reg[i][j] is set when slot j holds an older event than slot i
  reg [SLOTS-1:0] older_reg[0:SLOTS-1];

  // Release filter by lane kind
  // Late pulses and phase updates keep their slot until their entry cycle
  // and then play nothing.
  wire [1:0] rel_type = rel_payload[`RQC_EV_TYPE];
  wire [7:0] rel_tones = rel_payload[`RQC_EV_TONES];
  wire rel_pulse = rel_type == `RQC_EV_PULSE;
  wire rel_phase = rel_type == `RQC_EV_PHASEUPD;
  wire                 rel_kind_ok = (KIND == KIND_ACQ)  ? ~rel_pulse & ~rel_phase :
                                     (KIND == KIND_FLUX) ? rel_pulse : rel_pulse | rel_phase;
  wire accept = rel_valid & rel_kind_ok;

  // Decode the state set at release, so that the deadline logic only ANDs
  // each result state with two held bits. COND_SET 0 and the reserved 3
  // both give {1}.
  wire [1:0] rel_set = rel_payload[`RQC_EV_COND_SET];
  wire [STATES_W-1:0] rel_states = {
    (rel_set == `RQC_OP_COND_SET_2) || (rel_set == `RQC_OP_COND_SET_12),
    rel_set != `RQC_OP_COND_SET_2
  };

  reg [CLASS_W-1:0] rel_class;
  always @(*) begin
    case (rel_type)
      `RQC_EV_PULSE:    rel_class = rel_late ? `RQC_TL_CLASS_MUTED : `RQC_TL_CLASS_PULSE;
      `RQC_EV_PHASEUPD: rel_class = rel_late ? `RQC_TL_CLASS_MUTED : `RQC_TL_CLASS_PHASE;
      `RQC_EV_WINDOW:   rel_class = rel_late ? `RQC_TL_CLASS_LATE_WIN : `RQC_TL_CLASS_WINDOW;
      default:          rel_class = `RQC_TL_CLASS_MARKER;
    endcase
  end

  // Free slot, lowest index first
  reg [SLOTS-1:0] free_onehot;
  integer f;
  always @(*) begin
    free_onehot = {SLOTS{1'b0}};
    for (f = SLOTS - 1; f >= 0; f = f - 1) begin
      if (!slot_valid_reg[f]) begin
        free_onehot    = {SLOTS{1'b0}};
        free_onehot[f] = 1'b1;
      end
    end
  end

  assign arm_room = ~&slot_valid_reg;

  // Due slots and their kinds
  reg [SLOTS-1:0] due;
  reg [SLOTS-1:0] is_window;
  reg [SLOTS-1:0] is_marker;
  reg [SLOTS-1:0] is_muted;
  integer s;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      due[s] = slot_valid_reg[s] & (slot_wait_reg[s] == 4'd0);
      is_window[s] = (slot_class_reg[s] == `RQC_TL_CLASS_WINDOW) |
                     (slot_class_reg[s] == `RQC_TL_CLASS_LATE_WIN);
      is_marker[s] = slot_class_reg[s] == `RQC_TL_CLASS_MARKER;
      is_muted[s] = slot_class_reg[s] == `RQC_TL_CLASS_MUTED;
    end
  end

  // Leaving slots
  // A feedline shows one window per tone and one marker per cycle. A due
  // window waits while an older window that shares a tone is still in a slot,
  // so a late window never overtakes an older one of its tone. A marker waits
  // until every older slot has left or leaves with it, so a shot never closes
  // ahead of its own windows.
  reg [SLOTS-1:0] leave_plain;
  reg [SLOTS-1:0] leave_marker;
  reg [SLOTS-1:0] leave;
  integer i;
  integer j;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      leave_plain[i] = due[i] & ~is_marker[i];
      if (KIND == KIND_ACQ) begin
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (older_reg[i][j] && slot_valid_reg[j] && is_window[j] && is_window[i] &&
              |(slot_tones_reg[i] & slot_tones_reg[j])) begin
            leave_plain[i] = 1'b0;
          end
        end
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      leave_marker[i] = (KIND == KIND_ACQ) & due[i] & is_marker[i];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (older_reg[i][j] && slot_valid_reg[j] && !leave_plain[j]) begin
          leave_marker[i] = 1'b0;
        end
      end
    end
    leave = leave_plain | leave_marker;
  end

  // Sequence number and state of each qubit's result register
  wire [7:0] result_seq[0:`RQC_NUM_QUBITS-1];
  wire [`RQC_NUM_QUBITS-1:0] result_bit;
  wire [`RQC_NUM_QUBITS-1:0] result_leaked;

  genvar q;
  generate
    for (q = 0; q < `RQC_NUM_QUBITS; q = q + 1) begin : g_result
      assign result_seq[q]    = result_reg[q*16+8+:8];
      assign result_bit[q]    = result_reg[q*16+`RQC_RR_BIT];
      assign result_leaked[q] = result_reg[q*16+`RQC_RR_LEAKED];
    end
  endgenerate

  // Conditions
  // Windows run whatever their condition says, because every issued
  // measurement must produce a result. Late events are not decided.
  reg     [TONES-1:0] tone_resolved        [0:SLOTS-1];
  reg     [TONES-1:0] tone_pass            [0:SLOTS-1];
  reg     [SLOTS-1:0] unresolved;
  reg     [      3:0] unresolved_qubit_slot[0:SLOTS-1];
  reg                 named_match;
  reg                 named_in_set;
  reg                 own_match;
  reg                 own_in_set;
  reg     [      3:0] own_qubit;
  integer             t;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      named_match = result_seq[slot_cond_reg[i][11:8]] == slot_cond_reg[i][7:0];
      named_in_set = (result_bit[slot_cond_reg[i][11:8]] & slot_states_reg[i][STATE_ONE]) |
                     (result_leaked[slot_cond_reg[i][11:8]] & slot_states_reg[i][STATE_TWO]);
      unresolved_qubit_slot[i] = slot_cond_reg[i][11:8];
      for (t = TONES - 1; t >= 0; t = t - 1) begin
        own_qubit = QUBIT_FIRST + t[3:0];
        own_match = result_seq[own_qubit] == slot_cond_reg[i][7:0];
        own_in_set = (result_bit[own_qubit] & slot_states_reg[i][STATE_ONE]) |
                     (result_leaked[own_qubit] & slot_states_reg[i][STATE_TWO]);
        if (!slot_cond_reg[i][COND_EN] || is_window[i] || is_marker[i] || is_muted[i]) begin
          tone_resolved[i][t] = 1'b1;
          tone_pass[i][t]     = 1'b1;
        end else if (slot_cond_reg[i][COND_OWN]) begin
          tone_resolved[i][t] = own_match;
          tone_pass[i][t]     = own_match & (own_in_set == slot_cond_reg[i][COND_POL]);
          if (slot_tones_reg[i][t] && !own_match) begin
            unresolved_qubit_slot[i] = own_qubit;
          end
        end else begin
          tone_resolved[i][t] = named_match;
          tone_pass[i][t]     = named_match & (named_in_set == slot_cond_reg[i][COND_POL]);
        end
      end
      unresolved[i] = leave[i] & |(slot_tones_reg[i] & ~tone_resolved[i]);
    end
  end

  // Unresolved events this cycle
  // Slots are reused lowest first, so the slot index says nothing about queue
  // order. We report the unresolved slot with no older unresolved slot.
  reg [3:0] unresolved_count;
  reg [3:0] unresolved_qubit;
  always @(*) begin
    unresolved_count = 4'd0;
    unresolved_qubit = 4'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      unresolved_count = unresolved_count + {3'd0, unresolved[i]};
      if (unresolved[i] && !(|(older_reg[i] & unresolved))) begin
        unresolved_qubit = unresolved_qubit | unresolved_qubit_slot[i];
      end
    end
  end

  // Queue order among the leaving slots
  reg [RANK_W-1:0] rank[0:SLOTS-1];
  reg [SLOTS-1:0] group_sel[0:SLOTS-1];
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      rank[i] = {RANK_W{1'b0}};
      for (j = 0; j < SLOTS; j = j + 1) begin
        rank[i] = rank[i] + {{(RANK_W - 1) {1'b0}}, older_reg[i][j] & leave[j]};
      end
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        group_sel[s][i] = leave[i] & (rank[i] == s[RANK_W-1:0]);
      end
    end
  end

  // Leaving group, packed oldest first
  reg [  CLASS_W-1:0] group_class  [0:SLOTS-1];
  reg [    TONES-1:0] group_pass   [0:SLOTS-1];
  reg [          1:0] group_pos    [0:SLOTS-1];
  reg [PAYLOAD_W-1:0] group_payload[0:SLOTS-1];
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      group_class[s]   = `RQC_TL_CLASS_NONE;
      group_pass[s]    = {TONES{1'b0}};
      group_pos[s]     = 2'd0;
      group_payload[s] = {PAYLOAD_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (group_sel[s][i]) begin
          group_class[s]   = slot_class_reg[i];
          group_pass[s]    = is_marker[i] ? {TONES{1'b0}} : slot_tones_reg[i] & tone_pass[i];
          group_pos[s]     = slot_pos_reg[i];
          group_payload[s] = slot_payload_reg[i];
        end
      end
    end
  end

  // Slot clock
  // Slots and the decided group change only while the stage takes, holds or
  // presents an event, and in reset. The valid bits stay on clk because they
  // open the gate.
  wire slots_en = accept | (|slot_valid_reg) | (|grp_class) | ~core_rst_n;
  wire slots_clk;

  rqc_clock_gate u_slots_gate (
      .clk    (clk),
      .en     (slots_en),
      .test_en(test_mode),
      .gclk   (slots_clk)
  );

  // Slot update
  wire [SLOTS-1:0] valid_next = (slot_valid_reg & ~leave) | (free_onehot & {SLOTS{accept}});

  always @(posedge clk) begin
    if (!core_rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
    end else begin
      slot_valid_reg <= valid_next;
    end
  end

  integer k;
  always @(posedge slots_clk) begin
    if (!core_rst_n) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        slot_wait_reg[k]  <= 4'd0;
        slot_class_reg[k] <= `RQC_TL_CLASS_NONE;
        older_reg[k]      <= {SLOTS{1'b0}};
      end
    end else begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (accept && free_onehot[k]) begin
          slot_wait_reg[k]  <= rel_wait;
          slot_class_reg[k] <= rel_class;
          older_reg[k]      <= slot_valid_reg & ~leave & ~free_onehot;
        end else begin
          if (slot_wait_reg[k] != 4'd0) begin
            slot_wait_reg[k] <= slot_wait_reg[k] - 4'd1;
          end
          if (accept) begin
            older_reg[k] <= older_reg[k] & ~free_onehot;
          end
        end
      end
    end
  end

  // Slot data, qualified by the valid bit
  always @(posedge slots_clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (accept && free_onehot[k]) begin
        slot_tones_reg[k]   <= rel_tones[TONES-1:0];
        slot_cond_reg[k]    <= rel_payload[`RQC_EV_COND];
        slot_states_reg[k]  <= rel_states;
        slot_pos_reg[k]     <= rel_pos;
        slot_payload_reg[k] <= rel_store;
      end
    end
  end

  // Decided group, seen by the merge stage in cycle C - 9
  always @(posedge slots_clk) begin
    if (!core_rst_n) begin
      grp_class            <= {SLOTS * CLASS_W{1'b0}};
      grp_pass             <= {SLOTS * TONES{1'b0}};
      grp_unresolved_count <= 4'd0;
      grp_unresolved_qubit <= 4'd0;
    end else begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        grp_class[k*CLASS_W+:CLASS_W] <= group_class[k];
        grp_pass[k*TONES+:TONES]      <= group_pass[k];
      end
      grp_unresolved_count <= unresolved_count;
      grp_unresolved_qubit <= unresolved_qubit;
    end
  end

  always @(posedge slots_clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (|group_sel[k]) begin
        grp_pos[k*2+:2]                     <= group_pos[k];
        grp_payload[k*PAYLOAD_W+:PAYLOAD_W] <= group_payload[k];
      end
    end
  end

  assign idle_next = ~|valid_next & ~|leave & ~|grp_class;

endmodule
