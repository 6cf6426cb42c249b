// Cover points of the timeline, its queues and its arm stages
`include "rqc_defs.vh"
module rqc_timeline_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        core_rst_n,
    input logic [15:0] err_set,
    input logic        sync_ignored_pulse,
    input logic        sync_done_pulse,
    input logic [15:0] win_valid,
    input logic [15:0] win_gap
);

  wire live = rst_n && core_rst_n;

  cp_timeline_unresolved :
  cover property (@(posedge clk) live && err_set[`RQC_ERR_UNRESOLVED]);

  cp_timeline_replaced :
  cover property (@(posedge clk) live && err_set[`RQC_ERR_REPLACED]);

  // An armed edge is ignored only while events are pending
  cp_timeline_sync_pending :
  cover property (@(posedge clk) live && sync_ignored_pulse);

  cp_timeline_sync_done :
  cover property (@(posedge clk) live && sync_done_pulse);

  cp_timeline_window_gap :
  cover property (@(posedge clk) live && |(win_valid & win_gap));

endmodule

module rqc_timeline_queue_cover (
    input logic       clk,
    input logic       core_rst_n,
    input logic       s_ready,
    input logic [5:0] occupancy,
    input logic       rel_valid,
    input logic [4:0] head_delta,
    input logic       head_order_late,
    input logic       head_is_marker,
    input logic       prev_forget
);

  localparam logic [4:0] MIN_LEAD = `RQC_MIN_LEAD;

  // The writer may only present an entry while ready is set, so a held write
  // shows as a full queue with ready low
  cp_timeline_queue_full :
  cover property (@(posedge clk) core_rst_n && !s_ready && occupancy == 6'(`RQC_QUEUE_DEPTH));

  cp_timeline_last_on_time :
  cover property (@(posedge clk) core_rst_n && rel_valid && !head_is_marker &&
      head_delta == MIN_LEAD && !head_order_late);

  cp_timeline_late_order :
  cover property (@(posedge clk) core_rst_n && rel_valid && !head_is_marker &&
      head_delta >= MIN_LEAD && head_order_late);

  cp_timeline_marker_past :
  cover property (@(posedge clk) core_rst_n && rel_valid && head_is_marker && head_delta < MIN_LEAD);

  cp_timeline_queue_forget :
  cover property (@(posedge clk) core_rst_n && prev_forget);

endmodule

module rqc_timeline_window_cover (
    input logic       clk,
    input logic       core_rst_n,
    input logic [7:0] forget
);

  cp_timeline_tone_forget :
  cover property (@(posedge clk) core_rst_n && forget != '0);

endmodule

module rqc_timeline_arm_cover #(
    parameter int TONES      = 4,
    parameter int QUBIT_BASE = 0
) (
    input logic             clk,
    input logic             core_rst_n,
    input logic [    255:0] result_reg,
    input logic [      7:0] leave,
    input logic [      7:0] unresolved,
    input logic [      7:0] is_window,
    input logic [      7:0] is_marker,
    input logic [      7:0] is_muted,
    input logic [     14:0] slot_cond_reg  [8],
    input logic [      1:0] slot_states_reg[8],
    input logic [TONES-1:0] slot_tones_reg [8]
);

  localparam int COND_EN = 14;
  localparam int COND_OWN = 13;
  localparam int STATE_TWO = 1;

  // Results whose sequence number changed in this cycle
  logic [255:0] result_before;

  always_ff @(posedge clk) result_before <= result_reg;

  function automatic logic fresh(int qubit, logic [7:0] seq);
    return result_reg[qubit*16+8+:8] == seq && result_before[qubit*16+8+:8] != seq;
  endfunction

  // A conditional slot that leaves resolved on a result of this very cycle
  logic [7:0] at_deadline;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      at_deadline[i] = 1'b0;
      if (leave[i] && !unresolved[i] && slot_cond_reg[i][COND_EN] && !is_window[i] &&
          !is_marker[i] && !is_muted[i]) begin
        if (slot_cond_reg[i][COND_OWN]) begin
          for (int t = 0; t < TONES; t++) begin
            if (slot_tones_reg[i][t] && fresh(QUBIT_BASE + t, slot_cond_reg[i][7:0])) begin
              at_deadline[i] = 1'b1;
            end
          end
        end else begin
          at_deadline[i] = fresh(int'(slot_cond_reg[i][11:8]), slot_cond_reg[i][7:0]);
        end
      end
    end
  end

  // Leaving conditions decided on a qubit in state 2, and those at the
  // deadline whose set holds state 2 (COND_SET 1 or 2)
  logic [7:0] on_leaked;
  logic [7:0] set_at_deadline;

  function automatic logic leaked(int qubit, logic [7:0] seq);
    return result_reg[qubit*16+8+:8] == seq && result_reg[qubit*16+`RQC_RR_LEAKED];
  endfunction

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      on_leaked[i] = 1'b0;
      if (leave[i] && slot_cond_reg[i][COND_EN] && !is_window[i] && !is_marker[i] && !is_muted[i]) begin
        if (slot_cond_reg[i][COND_OWN]) begin
          for (int t = 0; t < TONES; t++) begin
            if (slot_tones_reg[i][t] && leaked(QUBIT_BASE + t, slot_cond_reg[i][7:0])) begin
              on_leaked[i] = 1'b1;
            end
          end
        end else begin
          on_leaked[i] = leaked(int'(slot_cond_reg[i][11:8]), slot_cond_reg[i][7:0]);
        end
      end
      set_at_deadline[i] = at_deadline[i] && slot_states_reg[i][STATE_TWO];
    end
  end

  cp_timeline_condition_at_deadline :
  cover property (@(posedge clk) core_rst_n && at_deadline != '0);

  cp_timeline_leaked_condition :
  cover property (@(posedge clk) core_rst_n && on_leaked != '0);

  cp_timeline_set_at_deadline :
  cover property (@(posedge clk) core_rst_n && set_at_deadline != '0);

  cp_timeline_four_same_time :
  cover property (@(posedge clk) core_rst_n && $countones(leave) >= 4);

endmodule

bind rqc_timeline rqc_timeline_cover u_timeline_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .core_rst_n        (core_rst_n),
    .err_set           (err_set),
    .sync_ignored_pulse(u_timebase.sync_ignored_pulse),
    .sync_done_pulse   (sync_done_pulse),
    .win_valid         (win_valid),
    .win_gap           (win_gap)
);

bind rqc_event_queue rqc_timeline_queue_cover u_timeline_queue_cover (
    .clk            (clk),
    .core_rst_n     (core_rst_n),
    .s_ready        (s_ready),
    .occupancy      (occupancy_reg),
    .rel_valid      (rel_valid),
    .head_delta     (head_delta),
    .head_order_late(head_order_late_reg),
    .head_is_marker (head_is_marker),
    .prev_forget    (prev_forget)
);

bind rqc_window_release rqc_timeline_window_cover u_timeline_window_cover (
    .clk       (clk),
    .core_rst_n(core_rst_n),
    .forget    (forget)
);

bind rqc_arm_stage rqc_timeline_arm_cover #(
    .TONES     (TONES),
    .QUBIT_BASE(QUBIT_BASE)
) u_timeline_arm_cover (
    .clk            (clk),
    .core_rst_n     (core_rst_n),
    .result_reg     (result_reg),
    .leave          (leave),
    .unresolved     (unresolved),
    .is_window      (is_window),
    .is_marker      (is_marker),
    .is_muted       (is_muted),
    .slot_cond_reg  (slot_cond_reg),
    .slot_states_reg(slot_states_reg),
    .slot_tones_reg (slot_tones_reg)
);
