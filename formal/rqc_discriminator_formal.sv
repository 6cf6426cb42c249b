`include "rqc_defs.vh"

// Proof harness for the three-state classifier of one tone at full width.
// Inputs and registers are free, so the line values E1 and E2 and the mode
// take every value, and the state is checked against the largest of the
// scores 0, E1 and E1 + E2, formed here in a wider width.
module rqc_discriminator_formal (
    input logic                       clk,
    input logic                       load,
    input logic                       rotate,
    input logic                       join_products,
    input logic [ `RQC_ACQ_ACC_W-1:0] acc_i,
    input logic [ `RQC_ACQ_ACC_W-1:0] acc_q,
    input logic                       three_state,
    input logic [    `RQC_DISC_W-1:0] rot_cos,
    input logic [    `RQC_DISC_W-1:0] rot_sin,
    input logic [`RQC_DISC_THR_W-1:0] threshold,
    input logic [    `RQC_DISC_W-1:0] rot2_cos,
    input logic [    `RQC_DISC_W-1:0] rot2_sin,
    input logic [`RQC_DISC_THR_W-1:0] threshold2
);

  localparam int LINE_W = 35;
  localparam int SCORE_W = LINE_W + 3;

  // Unit under proof
  // verilator lint_off UNUSEDSIGNAL
  logic [`RQC_ACQ_ACC_W-1:0] value_i;
  logic [`RQC_ACQ_ACC_W-1:0] value_q;
  // verilator lint_on UNUSEDSIGNAL
  logic bit_out;
  logic leaked_out;

  rqc_discriminator u (
      .clk          (clk),
      .load         (load),
      .rotate       (rotate),
      .join_products(join_products),
      .acc_i        (acc_i),
      .acc_q        (acc_q),
      .three_state  (three_state),
      .rot_cos      (rot_cos),
      .rot_sin      (rot_sin),
      .threshold    (threshold),
      .rot2_cos     (rot2_cos),
      .rot2_sin     (rot2_sin),
      .threshold2   (threshold2),
      .value_i      (value_i),
      .value_q      (value_q),
      .bit_out      (bit_out),
      .leaked_out   (leaked_out)
  );

  // Scores of states 1 and 2 against state 0, and the state they give, a tie
  // going to the lower state
  wire signed [LINE_W-1:0] e1 = u.e1;
  wire signed [LINE_W-1:0] e2 = u.e2;
  wire signed [SCORE_W-1:0] score1 = SCORE_W'(e1);
  wire signed [SCORE_W-1:0] score2 = SCORE_W'(e1) + SCORE_W'(e2);
  wire [1:0] state = {leaked_out, bit_out};
  logic [1:0] state_expected;

  always_comb begin
    if (u.three_state_reg && score2 > score1 && score2 > 0) state_expected = 2'd2;
    else if (score1 > 0) state_expected = 2'd1;
    else state_expected = 2'd0;
  end

  always @(posedge clk) begin
    a_e3_sum : assert (SCORE_W'(u.e3) == score2);
    a_one_state : assert (state != 2'd3);
    a_state : assert (state == state_expected);
  end

  // Reachability: every state in three-state mode (state 0 with E2 > 0), both
  // ties, and state 1 of a two-state window whose second line would have made
  // it state 2
  always @(posedge clk) begin
    c_state0 : cover (u.three_state_reg && state == 2'd0 && e2 > 0);
    c_state1 : cover (u.three_state_reg && state == 2'd1);
    c_state2 : cover (u.three_state_reg && state == 2'd2);
    c_tie_02 : cover (u.three_state_reg && e2 > 0 && score2 == 0);
    c_tie_12 : cover (u.three_state_reg && e1 > 0 && e2 == 0);
    c_two_state : cover (!u.three_state_reg && state == 2'd1 && e2 > 0);
  end

endmodule
