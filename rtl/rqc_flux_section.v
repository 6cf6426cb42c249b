`include "rqc_defs.vh"

// One exponential section of the flux predistortion filter. It sums the
// injection and B d products of each cycle's differences, steps its state two
// cycles at a time through a two-stage loop, so two interleaved chains share
// it, and forms the four position terms C_p from the state of the cycle before.
module rqc_flux_section (
    input  wire         lane_clk,
    input  wire         test_mode,
    input  wire         clear,
    input  wire         active,
    input  wire         active_change,
    input  wire         input_en,
    input  wire         input_ran,
    input  wire [255:0] coef_a,
    input  wire [ 99:0] coef_b,
    input  wire [ 67:0] diff,
    input  wire         steady,
    output wire [127:0] terms,
    output wire [ 32:0] state,
    output wire         nonzero,
    output wire         state_en
);

  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer DIFF_W = 17;
  localparam integer A_W = 32;
  localparam integer B_W = 25;
  localparam integer STATE_W = 33;
  localparam integer DECAY_W = 65;
  localparam integer HIGH_W = 49;
  localparam integer LOW_W = 48;
  localparam integer INJECT_W = 49;
  localparam integer BD_W = 42;
  localparam integer TERM_W = 48;
  localparam integer TERM_OUT_W = 32;
  localparam integer IN_GROUP_W = 2 * INJECT_W + POSITIONS * BD_W;
  localparam integer STATE_GROUP_W = STATE_W + HIGH_W + LOW_W + 2 + POSITIONS * TERM_OUT_W;
  localparam signed [TERM_W-1:0] TERM_HALF = 48'sd32768;

  // Injection and B d sums, behind the section input gate
  reg [INJECT_W-1:0] inject_reg;
  reg [INJECT_W-1:0] carry_reg;
  reg [POSITIONS*BD_W-1:0] bd_reg;

  reg signed [INJECT_W-1:0] inject_sum;
  reg signed [INJECT_W-1:0] carry_sum;
  reg signed [BD_W-1:0] bd_sum;
  reg [POSITIONS*BD_W-1:0] bd_now;
  reg signed [INJECT_W-1:0] a_wide;
  reg signed [INJECT_W-1:0] diff_inject;
  reg signed [BD_W-1:0] b_wide;
  reg signed [BD_W-1:0] diff_bd;
  integer i;
  integer p;

  always @(*) begin
    inject_sum = $signed(carry_reg);
    carry_sum  = {INJECT_W{1'b0}};
    for (i = 0; i < POSITIONS; i = i + 1) begin
      diff_inject =
          $signed({{(INJECT_W - DIFF_W) {diff[i*DIFF_W+DIFF_W-1]}}, diff[i*DIFF_W+:DIFF_W]});
      a_wide = $signed({{(INJECT_W - A_W) {1'b0}}, coef_a[(3-i)*A_W+:A_W]});
      inject_sum = inject_sum + a_wide * diff_inject;
      a_wide = $signed({{(INJECT_W - A_W) {1'b0}}, coef_a[(7-i)*A_W+:A_W]});
      carry_sum = carry_sum + a_wide * diff_inject;
    end
    for (p = 0; p < POSITIONS; p = p + 1) begin
      bd_sum = {BD_W{1'b0}};
      for (i = 0; i <= p; i = i + 1) begin
        diff_bd = $signed({{(BD_W - DIFF_W) {diff[i*DIFF_W+DIFF_W-1]}}, diff[i*DIFF_W+:DIFF_W]});
        b_wide  = $signed({{(BD_W - B_W) {coef_b[(p-i)*B_W+B_W-1]}}, coef_b[(p-i)*B_W+:B_W]});
        bd_sum  = bd_sum + b_wide * diff_bd;
      end
      bd_now[p*BD_W+:BD_W] = $unsigned(bd_sum);
    end
  end

  wire [IN_GROUP_W-1:0] in_group_next =
      (clear || !active) ? {IN_GROUP_W{1'b0}} : {inject_sum, carry_sum, bd_now};
  wire in_en = (input_en && active) || clear || active_change;
  wire in_clk;

  rqc_clock_gate u_in_gate (
      .clk    (lane_clk),
      .en     (in_en),
      .test_en(test_mode),
      .gclk   (in_clk)
  );

  always @(posedge in_clk) begin
    {inject_reg, carry_reg, bd_reg} <= in_group_next;
  end

  // State loop, behind the section state gate
  // The first loop cycle registers A_8 times each half of the state, and the
  // second adds them with the rounding constant and the injection.
  reg [STATE_W-1:0] state_reg;
  reg [HIGH_W-1:0] high_reg;
  reg [LOW_W-1:0] low_reg;
  reg negative_reg;
  reg nonzero_reg;
  reg [POSITIONS*TERM_OUT_W-1:0] term_reg;

  wire [A_W-1:0] a_eight = coef_a[7*A_W+:A_W];
  wire signed [DECAY_W-1:0] decay = $signed(
      {high_reg, 16'd0}
  ) + $signed(
      {17'd0, low_reg}
  ) + $signed(
      {33'd0, {32{negative_reg}}}
  ) + $signed(
      {inject_reg, 16'd0}
  );
  wire [STATE_W-1:0] state_sum = decay[DECAY_W-1-:STATE_W];
  wire state_small = (state_sum[STATE_W-1:14] == {(STATE_W - 14) {1'b0}}) ||
      ((state_sum[STATE_W-1:14] == {(STATE_W - 14) {1'b1}}) && (|state_sum[13:0]));
  wire snap = steady && state_small;

  wire signed [HIGH_W-1:0] a_high = $signed({{(HIGH_W - A_W) {1'b0}}, a_eight});
  wire signed [HIGH_W-1:0] state_high = $signed(
      {{(HIGH_W - STATE_W + 16) {state_reg[STATE_W-1]}}, state_reg[STATE_W-1:16]}
  );
  wire signed [HIGH_W-1:0] high_now = a_high * state_high;
  wire [LOW_W-1:0] low_now = {{(LOW_W - A_W) {1'b0}}, a_eight} *
      {{(LOW_W - 16) {1'b0}}, state_reg[15:0]};

  // Term C_p = (B_(p+1) (L >>> 10) + 2^6 bd_p + 2^15) >>> 16
  reg [POSITIONS*TERM_OUT_W-1:0] term_now;
  reg signed [TERM_W-1:0] term_sum;
  reg signed [TERM_W-1:0] b_term;
  integer term_position;
  wire signed [TERM_W-1:0] state_term = $signed(
      {{(TERM_W - STATE_W + 10) {state_reg[STATE_W-1]}}, state_reg[STATE_W-1:10]}
  );

  always @(*) begin
    for (term_position = 0; term_position < POSITIONS; term_position = term_position + 1) begin
      b_term = $signed({{(TERM_W - B_W) {coef_b[term_position*B_W+B_W-1]}},
                        coef_b[term_position*B_W+:B_W]});
      term_sum = b_term * state_term + $signed({bd_reg[term_position*BD_W+:BD_W], 6'd0}) +
          TERM_HALF;
      term_now[term_position*TERM_OUT_W+:TERM_OUT_W] = term_sum[TERM_W-1-:TERM_OUT_W];
    end
  end

  wire [STATE_GROUP_W-1:0] state_group_next =
      (clear || !active) ? {STATE_GROUP_W{1'b0}} :
      {snap ? {STATE_W{1'b0}} : state_sum, high_now, low_now, state_reg[STATE_W-1], |state_reg,
       term_now};
  wire state_clk;

  assign state_en = (active && (input_en || input_ran)) || (|state_reg) || nonzero_reg || clear ||
      active_change;

  rqc_clock_gate u_state_gate (
      .clk    (lane_clk),
      .en     (state_en),
      .test_en(test_mode),
      .gclk   (state_clk)
  );

  always @(posedge state_clk) begin
    {state_reg, high_reg, low_reg, negative_reg, nonzero_reg, term_reg} <= state_group_next;
  end

  assign terms   = active ? term_reg : {POSITIONS * TERM_OUT_W{1'b0}};
  assign state   = state_reg;
  assign nonzero = nonzero_reg;

endmodule
