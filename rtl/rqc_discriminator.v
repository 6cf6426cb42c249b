`include "rqc_defs.vh"

// Rotate-and-threshold of one tone's integrated I and Q.
// We take the 32 x 16 rotation products as two 16 x 16 halves in the first
// stage and join them with the threshold compare in the second, so the bit is
// ready one cycle after the products. The operand registers load once per
// window, together with the tone's rotation and threshold, and double as the
// I and Q the tone reports.
module rqc_discriminator (
    input  wire                       clk,
    input  wire                       load,
    input  wire                       rotate,
    input  wire [ `RQC_ACQ_ACC_W-1:0] acc_i,
    input  wire [ `RQC_ACQ_ACC_W-1:0] acc_q,
    input  wire [    `RQC_DISC_W-1:0] rot_cos,
    input  wire [    `RQC_DISC_W-1:0] rot_sin,
    input  wire [`RQC_DISC_THR_W-1:0] threshold,
    output reg  [ `RQC_ACQ_ACC_W-1:0] value_i,
    output reg  [ `RQC_ACQ_ACC_W-1:0] value_q,
    output wire                       bit_out
);

  localparam integer ACC_W = `RQC_ACQ_ACC_W;
  localparam integer HALF_W = ACC_W / 2;
  localparam integer DISC_W = `RQC_DISC_W;
  localparam integer THR_W = `RQC_DISC_THR_W;
  localparam integer SHIFT = `RQC_DISC_SHIFT;
  localparam integer HIGH_W = HALF_W + DISC_W + 1;
  localparam integer LOW_W = HALF_W + DISC_W + 2;
  localparam integer FULL_W = HIGH_W + HALF_W + 1;
  localparam integer ROTATED_W = FULL_W - SHIFT;

  // Operands
  reg [DISC_W-1:0] cos_reg;
  reg [DISC_W-1:0] sin_reg;
  reg [ THR_W-1:0] threshold_reg;

  always @(posedge clk) begin
    if (load) begin
      value_i       <= acc_i;
      value_q       <= acc_q;
      cos_reg       <= rot_cos;
      sin_reg       <= rot_sin;
      threshold_reg <= threshold;
    end
  end

  // Operand isolation outside the rotate cycle
  wire [ACC_W-1:0] i_gated = rotate ? value_i : {ACC_W{1'b0}};
  wire [ACC_W-1:0] q_gated = rotate ? value_q : {ACC_W{1'b0}};
  wire [DISC_W-1:0] cos_gated = rotate ? cos_reg : {DISC_W{1'b0}};
  wire [DISC_W-1:0] sin_inverted = rotate ? ~sin_reg : {DISC_W{1'b0}};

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
  wire signed [LOW_W-1:0] cos_low = $signed({{(LOW_W - DISC_W) {cos_gated[DISC_W-1]}}, cos_gated});
  wire signed [LOW_W-1:0] sin_inverted_low = $signed(
      {{(LOW_W - DISC_W) {sin_inverted[DISC_W-1]}}, sin_inverted}
  );
  wire signed [HIGH_W-1:0] high_sum;
  wire signed [LOW_W-1:0] low_sum;

  // Q sin is subtracted as Q ~sin + Q, which equals -Q sin and keeps both
  // sums free of a negation.
  assign high_sum = i_high * cos_high + q_high * sin_inverted_high + q_high;
  assign low_sum  = i_low * cos_low + q_low * sin_inverted_low + q_low;

  reg [HIGH_W-1:0] high_reg;
  reg [ LOW_W-1:0] low_reg;

  always @(posedge clk) begin
    if (rotate) begin
      high_reg <= $unsigned(high_sum);
      low_reg  <= $unsigned(low_sum);
    end
  end

  // Join and compare
  wire signed [FULL_W-1:0] high_value = $signed({high_reg[HIGH_W-1], high_reg, {HALF_W{1'b0}}});
  wire signed [FULL_W-1:0] low_value = $signed({{(FULL_W - LOW_W) {low_reg[LOW_W-1]}}, low_reg});
  wire signed [FULL_W-1:0] rotated_full = high_value + low_value;
  wire signed [ROTATED_W-1:0] rotated = $signed(rotated_full[FULL_W-1:SHIFT]);
  wire signed [ROTATED_W-1:0] threshold_value = $signed(
      {{(ROTATED_W - THR_W) {threshold_reg[THR_W-1]}}, threshold_reg}
  );

  assign bit_out = rotated > threshold_value;

endmodule
