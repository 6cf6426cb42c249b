// Cover points of quantum issue
`include "rqc_defs.vh"
module rqc_issue_cover (
    input logic          clk,
    input logic          rst_n,
    input logic          core_rst_n,
    input logic          s_qi_valid,
    input logic [   2:0] s_qi_kind,
    input logic          s_qi_ready,
    input logic [  23:0] m_q_ready,
    input logic          copy_busy,
    input logic [   5:0] credits_free,
    input logic [   5:0] record_reserve,
    input logic          issue_at_shot,
    input logic [  15:0] err_set,
    input logic          step_valid,
    input logic [  23:0] step_lanes,
    input logic          fifo_head_valid,
    input logic          own,
    input logic          expand_load,
    input logic          expand_step,
    input logic          step_emits,
    input logic          step_last,
    input logic          pulse_mode,
    input logic [  15:0] xy_group,
    input logic [  15:0] xy_left,
    input logic [  15:0] feed_group,
    input logic [  15:0] feed_left,
    input logic [   1:0] expand_set,
    input logic [  23:0] m_q_valid,
    input logic [3071:0] m_q_entry,
    input logic          shot_release,
    input logic          run_load,
    input logic          cursor_far,
    input logic          start_far,
    input logic          start_behind
);

  wire        live = rst_n && core_rst_n;

  // Operations since the last bundle header, and own-qubit steps of the
  // operation in expansion
  logic [2:0] ops_in_bundle;
  logic       own_step_seen;

  always_ff @(posedge clk) begin
    if (!live) begin
      ops_in_bundle <= '0;
      own_step_seen <= 1'b0;
    end else begin
      if (s_qi_valid && s_qi_ready) begin
        if (s_qi_kind == `RQC_IF_KIND_OP) begin
          ops_in_bundle <= ops_in_bundle == 3'd7 ? ops_in_bundle : ops_in_bundle + 3'd1;
        end else begin
          ops_in_bundle <= '0;
        end
      end
      if (expand_load) begin
        own_step_seen <= 1'b0;
      end else if (own && expand_step && step_emits) begin
        own_step_seen <= 1'b1;
      end
    end
  end

  cp_issue_four_ops :
  cover property (@(posedge clk) live && s_qi_valid && s_qi_ready && s_qi_kind == `RQC_IF_KIND_OP &&
      ops_in_bundle == 3'd3);

  cp_issue_dup_qubit :
  cover property (@(posedge clk) live && err_set[`RQC_ERR_DUP_QUBIT]);

  cp_issue_own_split :
  cover property (@(posedge clk) live && own && expand_step && step_emits && step_last &&
      own_step_seen);

  // A step that leaves tones of a line for a later step, so the line gets
  // more than one event of the operation
  wire split_step = own && expand_step && step_emits &&
      (xy_group != xy_left || (pulse_mode && feed_group != feed_left));

  cp_issue_set_own_split :
  cover property (@(posedge clk) live && split_step && expand_set != 2'd0);

  // A written event with the reserved COND_SET
  logic [            23:0] reserved_set;
  logic [`RQC_ENTRY_W-1:0] entry;

  always_comb begin
    for (int l = 0; l < 24; l++) begin
      entry = m_q_entry[l*`RQC_ENTRY_W+:`RQC_ENTRY_W];
      reserved_set[l] = m_q_valid[l] && entry[`RQC_EV_COND_SET] == 2'd3;
    end
  end

  cp_issue_set_reserved :
  cover property (@(posedge clk) live && reserved_set != '0);

  cp_issue_queue_full :
  cover property (@(posedge clk) live && step_valid && !copy_busy && (step_lanes & ~m_q_ready) != '0);

  cp_issue_reserve_stall :
  cover property (@(posedge clk) live && issue_at_shot && credits_free < record_reserve);

  cp_issue_record_drop :
  cover property (@(posedge clk) live && err_set[`RQC_ERR_RECORD_DROP]);

  cp_issue_copy_hold :
  cover property (@(posedge clk) live && copy_busy && fifo_head_valid);

  // The cursor pulled up near the timebase, and a held RUN that loads a
  // start left 2^47 samples or more behind, which only the flag still knows
  cp_issue_cursor_pulled :
  cover property (@(posedge clk) live && cursor_far && !run_load && !shot_release);

  cp_issue_held_start_pulled :
  cover property (@(posedge clk) live && run_load && start_behind && !start_far);

endmodule

bind rqc_quantum_issue rqc_issue_cover u_issue_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_rst_n     (core_rst_n),
    .s_qi_valid     (s_qi_valid),
    .s_qi_kind      (s_qi_kind),
    .s_qi_ready     (s_qi_ready),
    .m_q_ready      (m_q_ready),
    .copy_busy      (copy_busy),
    .credits_free   (credits_free),
    .record_reserve (record_reserve),
    .issue_at_shot  (issue_at_shot),
    .err_set        (err_set),
    .step_valid     (u_expand.s3_valid_reg),
    .step_lanes     (u_expand.s3_lanes_reg),
    .fifo_head_valid(u_fifo.head_valid_reg),
    .own            (u_expand.own),
    .expand_load    (u_expand.s2_load),
    .expand_step    (u_expand.s2_step),
    .step_emits     (u_expand.step_emits),
    .step_last      (u_expand.step_last),
    .pulse_mode     (u_expand.pulse_mode),
    .xy_group       (u_expand.xy_group),
    .xy_left        (u_expand.s2_xy_left_reg),
    .feed_group     (u_expand.feed_group),
    .feed_left      (u_expand.s2_feed_left_reg),
    .expand_set     (u_expand.s2_cond_set_reg),
    .m_q_valid      (m_q_valid),
    .m_q_entry      (m_q_entry),
    .shot_release   (shot_release),
    .run_load       (run_load),
    .cursor_far     (cursor_far),
    .start_far      (start_far),
    .start_behind   (start_behind_reg)
);
