`include "rqc_defs.vh"

// Bound checker of the shot statistics: pairing, bins and snapshot
// consistency
module rqc_shot_stats_chk #(
    parameter int COUNT_W = 32,
    parameter int BIN_W   = 10
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 core_rst_n,
    input logic [          1:0] res_marker,
    input logic [         15:0] res_valid,
    input logic                 settle,
    input logic [          1:0] push_reg,
    input logic [2*COUNT_W-1:0] line_shots,
    input logic [          1:0] passing,
    input logic                 capture,
    input logic [          2:0] state_reg,
    input logic                 arm,
    input logic                 quiet,
    input logic [          1:0] captured_reg,
    input logic [  COUNT_W-1:0] target_reg,
    input logic [  COUNT_W-1:0] last_reg,
    input logic [  COUNT_W-1:0] popped_reg,
    input logic [  COUNT_W-1:0] total0,
    input logic [  COUNT_W-1:0] total1,
    input logic                 pair_pop,
    input logic                 load_token,
    input logic                 token_pending_reg,
    input logic                 token_go,
    input logic [  COUNT_W-1:0] live_counted_reg,
    input logic [  COUNT_W-1:0] live_lost_reg,
    input logic                 token_done,
    input logic                 snap_ready,
    input logic                 snap_busy,
    input logic [  COUNT_W-1:0] snap_end,
    input logic [  COUNT_W-1:0] snap_counted,
    input logic [  COUNT_W-1:0] snap_lost,
    input logic [         31:0] open_states_reg,
    input logic [         31:0] next_states_reg,
    input logic [          1:0] head_lost,
    input logic [         31:0] head_states,
    input logic                 load_shot,
    input logic [         39:0] hist_sel,
    input logic [          3:0] hist_count,
    input logic                 hist_ternary,
    input logic                 s_valid_reg,
    input logic                 s_token_reg,
    input logic                 s_lost_reg,
    input logic [         31:0] s_states_reg,
    input logic                 s_ternary_reg,
    input logic                 hist_valid,
    input logic [    BIN_W-1:0] hist_bin
);

  localparam logic [2:0] SNAP_ARM = 3'd3;
  localparam logic [2:0] SNAP_WAIT = 3'd4;

  default clocking cb @(posedge clk);
  endclocking

  wire [COUNT_W-1:0] line0 = line_shots[0+:COUNT_W];
  wire [COUNT_W-1:0] line1 = line_shots[COUNT_W+:COUNT_W];

  // Every shot a feedline has closed is paired already, queued, or about to
  // be queued from the previous cycle's marker
  a_line0_conserved :
  assert property (disable iff (!rst_n || !core_rst_n) !$rose(
      core_rst_n
  ) |-> popped_reg + total0 + push_reg[0] == line0);
  a_line1_conserved :
  assert property (disable iff (!rst_n || !core_rst_n) !$rose(
      core_rst_n
  ) |-> popped_reg + total1 + push_reg[1] == line1);

  // Pairing stops at the boundary until the token has gone in
  a_no_pop_past_boundary :
  assert property (disable iff (!rst_n) pair_pop && token_pending_reg |-> popped_reg != target_reg);
  a_token_at_boundary :
  assert property (disable iff (!rst_n) load_token |-> popped_reg == target_reg && token_pending_reg);

  // Each feedline passes the boundary once per request, and the IQ sums
  // capture when the second one does, which closes the shot before it. Both
  // have passed by the time the token goes in.
  a_pass_once :
  assert property (disable iff (!rst_n) (passing & captured_reg) == 2'b00);
  a_capture_when_armed :
  assert property (disable iff (!rst_n) capture |-> state_reg == SNAP_WAIT || arm);
  a_capture_closes_boundary :
  assert property (disable iff (!rst_n || !core_rst_n) capture && !arm |->
      (captured_reg | passing) == 2'b11 && captured_reg != 2'b11 ##1
      (line0 == target_reg && line1 >= target_reg) || (line1 == target_reg && line0 >= target_reg));
  a_captured_at_token :
  assert property (disable iff (!rst_n || !core_rst_n) load_token |-> captured_reg == 2'b11);
  a_boundary_ahead :
  assert property (disable iff (!rst_n) state_reg == SNAP_ARM |=>
      target_reg > line0 && target_reg > line1 && last_reg + 1 == target_reg);

  // A drained boundary is the last marker both feedlines passed, and no
  // window reports while the IQ sums move it, because they take the sums
  // whole and with no carry pending
  a_settle_boundary :
  assert property (disable iff (!rst_n || !core_rst_n) settle |->
      target_reg == line0 && line0 == line1 && captured_reg == 2'b11);
  a_settle_quiet :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && settle |-> $past(
      res_valid
  ) == '0 && res_valid == '0 ##1 res_valid == '0);

  // A token per request, and READY only with the request done
  a_token_in_wait :
  assert property (disable iff (!rst_n) load_token |-> state_reg == SNAP_WAIT);
  a_done_in_wait :
  assert property (disable iff (!rst_n) token_done |-> state_reg == SNAP_WAIT);
  a_ready_idle :
  assert property (disable iff (!rst_n) snap_ready |-> !snap_busy);

  // No state is ever 3, in the open shots, at a queue head or in S
  function automatic logic has_three(logic [31:0] states);
    for (int q = 0; q < 16; q++) begin
      if (states[2*q+:2] == 2'd3) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic open_three;
  logic head_three;
  logic s_three;

  always_comb begin
    open_three = has_three(open_states_reg) || has_three(next_states_reg);
    head_three = has_three(head_states);
    s_three    = has_three(s_states_reg);
  end

  a_open_states :
  assert property (disable iff (!rst_n || !core_rst_n) !open_three);
  a_head_states :
  assert property (disable iff (!rst_n) load_shot && head_lost == 2'b00 |-> !head_three);
  a_s_states :
  assert property (disable iff (!rst_n) s_valid_reg && !s_token_reg && !s_lost_reg |-> !s_three);

  // The bin of a shot, from its states and one HIST_CFG setting: bit k is set
  // for state 1 of qubit SEL[k] in binary mode, and digit k weighs 3^k in
  // ternary mode, up to six digits
  function automatic logic [BIN_W-1:0] reference_bin(logic [31:0] states, logic [39:0] select,
                                                     logic [3:0] count, logic ternary);
    int number = 0;
    int weight = 1;
    for (int k = 0; k < (ternary ? 6 : 10); k++) begin
      if (k < count) begin
        int state = int'(states[2*select[4*k+:4]+:2]);
        number += ternary ? state * weight : (state == 1 ? weight : 0);
      end
      weight *= ternary ? 3 : 2;
    end
    return BIN_W'(number);
  endfunction

  // Every shot's bin follows from the setting of the cycle in which it is
  // paired, so its fields come from one write, whatever is written while it
  // waits. No ternary bin passes 728.
  logic [BIN_W-1:0] expected_bin;
  logic             expected_ternary;

  always_ff @(posedge clk) begin
    if (load_shot) begin
      expected_bin     <= reference_bin(head_states, hist_sel, hist_count, hist_ternary);
      expected_ternary <= hist_ternary;
    end
  end

  a_bin_setting :
  assert property (disable iff (!rst_n) hist_valid && !s_token_reg |->
      hist_bin == expected_bin && s_ternary_reg == expected_ternary)
  else $error("histogram bin %0d, expected %0d", hist_bin, expected_bin);
  a_ternary_bound :
  assert property (disable iff (!rst_n) hist_valid && !s_token_reg && s_ternary_reg |->
      32'(hist_bin) <= 32'(`RQC_HIST_TERNARY_BINS - 1));

  // Consecutive snapshots cover consecutive shots: the shots counted and
  // lost in an interval are exactly the shots between its two boundaries
  logic [COUNT_W-1:0] previous_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_end <= '0;
    end else if (token_go) begin
      a_interval :
      assert (live_counted_reg + live_lost_reg == target_reg - previous_end)
      else
        $error(
            "snapshot %0d..%0d holds %0d counted and %0d lost shots",
            previous_end,
            target_reg,
            live_counted_reg,
            live_lost_reg
        );
      previous_end <= target_reg;
    end
  end

  logic [COUNT_W-1:0] interval_shots;

  always_ff @(posedge clk) begin
    if (token_go) begin
      interval_shots <= target_reg - previous_end;
    end
  end

  a_snapshot_words :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      snap_ready
  ) |-> snap_end == previous_end && snap_counted + snap_lost == interval_shots);

endmodule

bind rqc_shot_stats rqc_shot_stats_chk #(
    .COUNT_W(COUNT_W),
    .BIN_W  (BIN_W)
) u_rqc_shot_stats_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .core_rst_n       (core_rst_n),
    .res_marker       (res_marker),
    .res_valid        (res_valid),
    .settle           (settle),
    .push_reg         (push_reg),
    .line_shots       (line_shots),
    .passing          (passing),
    .capture          (capture),
    .state_reg        (state_reg),
    .arm              (arm),
    .quiet            (quiet),
    .captured_reg     (captured_reg),
    .target_reg       (target_reg),
    .last_reg         (last_reg),
    .popped_reg       (popped_reg),
    .total0           (total[0]),
    .total1           (total[1]),
    .pair_pop         (pair_pop),
    .load_token       (load_token),
    .token_pending_reg(token_pending_reg),
    .token_go         (token_go),
    .live_counted_reg (live_counted_reg),
    .live_lost_reg    (live_lost_reg),
    .token_done       (token_done),
    .snap_ready       (snap_ready),
    .snap_busy        (snap_busy),
    .snap_end         (snap_end),
    .snap_counted     (snap_counted),
    .snap_lost        (snap_lost),
    .open_states_reg  (open_states_reg),
    .next_states_reg  (next_states_reg),
    .head_lost        (head_lost),
    .head_states      (head_states),
    .load_shot        (load_shot),
    .hist_sel         (hist_sel),
    .hist_count       (hist_count),
    .hist_ternary     (hist_ternary),
    .s_valid_reg      (s_valid_reg),
    .s_token_reg      (s_token_reg),
    .s_lost_reg       (s_lost_reg),
    .s_states_reg     (s_states_reg),
    .s_ternary_reg    (s_ternary_reg),
    .hist_valid       (hist_valid),
    .hist_bin         (hist_bin)
);
