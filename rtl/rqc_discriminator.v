`include "rqc_defs.vh"

// Two rotate-and-threshold lines of one tone's integrated I and Q, and the
// state they give. Each line takes its 32 x 16 products as two 16 x 16 halves
// in the rotate stage and joins them, less its threshold, into its line value
// in the next. The last stage adds the two line values and decides the state,
// so the state is ready three cycles after the operands load. The operand
// registers load once per window and double as the I and Q the tone reports.
module rqc_discriminator (
    input  wire                       clk,
    input  wire                       load,
    input  wire                       rotate,
    input  wire                       join_products,
    input  wire [ `RQC_ACQ_ACC_W-1:0] acc_i,
    input  wire [ `RQC_ACQ_ACC_W-1:0] acc_q,
    input  wire                       three_state,
    input  wire [    `RQC_DISC_W-1:0] rot_cos,
    input  wire [    `RQC_DISC_W-1:0] rot_sin,
    input  wire [`RQC_DISC_THR_W-1:0] threshold,
    input  wire [    `RQC_DISC_W-1:0] rot2_cos,
    input  wire [    `RQC_DISC_W-1:0] rot2_sin,
    input  wire [`RQC_DISC_THR_W-1:0] threshold2,
    output reg  [ `RQC_ACQ_ACC_W-1:0] value_i,
    output reg  [ `RQC_ACQ_ACC_W-1:0] value_q,
    output wire                       bit_out,
    output wire                       leaked_out
);

  localparam integer ACC_W = `RQC_ACQ_ACC_W;
  localparam integer HALF_W = ACC_W / 2;
  localparam integer DISC_W = `RQC_DISC_W;
  localparam integer THR_W = `RQC_DISC_THR_W;
  localparam integer SHIFT = `RQC_DISC_SHIFT;
  localparam integer HIGH_W = HALF_W + DISC_W + 1;
  localparam integer LOW_W = HALF_W + DISC_W + 2;
  localparam integer FULL_W = HIGH_W + HALF_W + 1;
  localparam integer LINE_W = FULL_W - SHIFT;
  localparam integer LINES = 2;

  // Operands. The second line loads zero in two-state mode, so its
  // registers and multipliers hold still whatever DISC2 holds.
  reg                    three_state_reg;
  reg [LINES*DISC_W-1:0] line_cos_reg;
  reg [LINES*DISC_W-1:0] line_sin_reg;
  reg [ LINES*THR_W-1:0] line_threshold_reg;

  always @(posedge clk) begin
    if (load) begin
      value_i            <= acc_i;
      value_q            <= acc_q;
      three_state_reg    <= three_state;
      line_cos_reg       <= {three_state ? rot2_cos : {DISC_W{1'b0}}, rot_cos};
      line_sin_reg       <= {three_state ? rot2_sin : {DISC_W{1'b0}}, rot_sin};
      line_threshold_reg <= {three_state ? threshold2 : {THR_W{1'b0}}, threshold};
    end
  end

  wire [       LINES-1:0] line_rotate = {rotate && three_state_reg, rotate};
  wire [       LINES-1:0] line_join = {join_products && three_state_reg, join_products};

  // Line values of both lines
  wire [LINES*LINE_W-1:0] line_value;

  genvar n;

  generate
    for (n = 0; n < LINES; n = n + 1) begin : g_line
      wire [DISC_W-1:0] cos_operand = line_cos_reg[DISC_W*n+:DISC_W];
      wire [DISC_W-1:0] sin_operand = line_sin_reg[DISC_W*n+:DISC_W];
      wire [THR_W-1:0] threshold_operand = line_threshold_reg[THR_W*n+:THR_W];

      // Operand isolation outside the line's rotate cycle
      wire [ACC_W-1:0] i_gated = line_rotate[n] ? value_i : {ACC_W{1'b0}};
      wire [ACC_W-1:0] q_gated = line_rotate[n] ? value_q : {ACC_W{1'b0}};
      wire [DISC_W-1:0] cos_gated = line_rotate[n] ? cos_operand : {DISC_W{1'b0}};
      wire [DISC_W-1:0] sin_inverted = line_rotate[n] ? ~sin_operand : {DISC_W{1'b0}};

      // Split products
      wire signed [HIGH_W-1:0] i_high = $signed(
          {{(HIGH_W - HALF_W) {i_gated[ACC_W-1]}}, i_gated[ACC_W-1:HALF_W]}
      );
      wire signed [HIGH_W-1:0] q_high = $signed(
          {{(HIGH_W - HALF_W) {q_gated[ACC_W-1]}}, q_gated[ACC_W-1:HALF_W]}
      );
      wire signed [HIGH_W-1:0] cos_high = $signed(
          {{(HIGH_W - DISC_W) {cos_gated[DISC_W-1]}}, cos_gated}
      );
      wire signed [HIGH_W-1:0] sin_inverted_high = $signed(
          {{(HIGH_W - DISC_W) {sin_inverted[DISC_W-1]}}, sin_inverted}
      );
      wire signed [LOW_W-1:0] i_low = $signed({{(LOW_W - HALF_W) {1'b0}}, i_gated[HALF_W-1:0]});
      wire signed [LOW_W-1:0] q_low = $signed({{(LOW_W - HALF_W) {1'b0}}, q_gated[HALF_W-1:0]});
      wire signed [LOW_W-1:0] cos_low = $signed(
          {{(LOW_W - DISC_W) {cos_gated[DISC_W-1]}}, cos_gated}
      );
      wire signed [LOW_W-1:0] sin_inverted_low = $signed(
          {{(LOW_W - DISC_W) {sin_inverted[DISC_W-1]}}, sin_inverted}
      );

      // Q sin is subtracted as Q ~sin + Q, which equals -Q sin and keeps both
      // sums free of a negation.
      wire signed [HIGH_W-1:0] high_sum = i_high * cos_high + q_high * sin_inverted_high + q_high;
      wire signed [LOW_W-1:0] low_sum = i_low * cos_low + q_low * sin_inverted_low + q_low;

      reg [HIGH_W-1:0] high_reg;
      reg [LOW_W-1:0] low_reg;

      always @(posedge clk) begin
        if (line_rotate[n]) begin
          high_reg <= $unsigned(high_sum);
          low_reg  <= $unsigned(low_sum);
        end
      end

      // Join less the threshold. The threshold goes in at the shift's scale,
      // because (P - thr 2^15) >>> 15 equals (P >>> 15) - thr exactly.
      wire signed [FULL_W-1:0] high_value = $signed({high_reg[HIGH_W-1], high_reg, {HALF_W{1'b0}}});
      wire signed [FULL_W-1:0] low_value = $signed(
          {{(FULL_W - LOW_W) {low_reg[LOW_W-1]}}, low_reg}
      );
      wire signed [FULL_W-1:0] threshold_value = $signed(
          {
            {(FULL_W - THR_W - SHIFT) {threshold_operand[THR_W-1]}},
            threshold_operand,
            {SHIFT{1'b0}}
          }
      );
      wire signed [FULL_W-1:0] rotated_full = high_value + low_value - threshold_value;

      reg [LINE_W-1:0] value_reg;

      always @(posedge clk) begin
        if (line_join[n]) begin
          value_reg <= rotated_full[FULL_W-1:SHIFT];
        end
      end

      assign line_value[LINE_W*n+:LINE_W] = value_reg;
    end
  endgenerate

  // State. E3 is the sum of the two line values in full width, never a
  // shift of the summed products, which can differ by one at a tie.
  wire signed [LINE_W-1:0] e1 = $signed(line_value[0+:LINE_W]);
  wire signed [LINE_W-1:0] e2 = $signed(line_value[LINE_W+:LINE_W]);
  wire signed [  LINE_W:0] e3 = $signed({e1[LINE_W-1], e1}) + $signed({e2[LINE_W-1], e2});

  wire                     e1_positive = !e1[LINE_W-1] && |e1;
  wire                     e2_positive = !e2[LINE_W-1] && |e2;
  wire                     e3_positive = !e3[LINE_W] && |e3;

  assign bit_out    = e1_positive && !(three_state_reg && e2_positive);
  assign leaked_out = three_state_reg && e2_positive && e3_positive;

endmodule
