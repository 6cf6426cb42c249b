`include "rqc_defs.vh"

// Derived coefficients of one filter section
//
// A start takes the section's new pole and gain and runs 11 steps on one
// multiplier, one product a cycle. The pole steps build A_2 to A_8 from
// A_1 = Pe << 8, and each gain step forms B_m from the A_m held at that
// moment, so the steps interleave (B_1, A_2, B_2, A_3, B_3, A_4, B_4, A_5 to
// A_8) and no A is read back from the store.
module rqc_calib_derive #(
    parameter TARGET_W = 6
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          test_mode,
    // Start, with the section's merged register value
    input  wire                          start,
    input  wire [          TARGET_W-1:0] start_target,
    input  wire [`RQC_FILTER_POLE_W-1:0] start_pole,
    input  wire [`RQC_FILTER_GAIN_W-1:0] start_gain,
    // Results, one a cycle while busy
    output wire                          busy,
    output wire [          TARGET_W-1:0] target,
    output reg  [                   6:0] a_write,
    output reg  [                   3:0] b_write,
    output wire [   `RQC_FILTER_A_W-1:0] a_result,
    output wire [   `RQC_FILTER_B_W-1:0] b_result
);

  localparam POLE_W = `RQC_FILTER_POLE_W;
  localparam GAIN_W = `RQC_FILTER_GAIN_W;
  localparam A_W = `RQC_FILTER_A_W;
  localparam B_W = `RQC_FILTER_B_W;
  localparam [POLE_W-1:0] POLE_MAX = `RQC_CAL_SECTION_POLE_MAX;
  localparam [3:0] LAST_STEP = 4'd10;
  localparam PRODUCT_W = A_W + POLE_W + 2;
  localparam signed [PRODUCT_W-1:0] A_HALF = {{(PRODUCT_W - 24) {1'b0}}, 1'b1, 23'd0};
  localparam signed [PRODUCT_W-1:0] B_HALF = {{(PRODUCT_W - 23) {1'b0}}, 1'b1, 22'd0};

  // Step control
  reg                busy_reg;
  reg [         3:0] step_reg;
  reg [TARGET_W-1:0] target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b0;
      step_reg   <= 4'd0;
      target_reg <= {TARGET_W{1'b0}};
    end else if (start) begin
      busy_reg   <= 1'b1;
      step_reg   <= 4'd0;
      target_reg <= start_target;
    end else if (busy_reg) begin
      busy_reg <= (step_reg != LAST_STEP);
      step_reg <= step_reg + 4'd1;
    end
  end

  // Result slots: B_1, A_2, B_2, A_3, B_3, A_4, B_4, then A_5 to A_8
  always @(*) begin
    a_write = 7'd0;
    b_write = 4'd0;
    if (busy_reg) begin
      case (step_reg)
        4'd0: b_write[0] = 1'b1;
        4'd1: a_write[0] = 1'b1;
        4'd2: b_write[1] = 1'b1;
        4'd3: a_write[1] = 1'b1;
        4'd4: b_write[2] = 1'b1;
        4'd5: a_write[2] = 1'b1;
        4'd6: b_write[3] = 1'b1;
        4'd7: a_write[3] = 1'b1;
        4'd8: a_write[4] = 1'b1;
        4'd9: a_write[5] = 1'b1;
        default: a_write[6] = 1'b1;
      endcase
    end
  end

  wire gain_step = |b_write;

  // Operands
  // They hold between derivations, so the multiplier does not switch while
  // the bank idles.
  wire [POLE_W-1:0] start_clamped = (start_pole > POLE_MAX) ? POLE_MAX : start_pole;
  reg [POLE_W-1:0] pole_reg;
  reg [GAIN_W-1:0] gain_reg;
  reg [A_W-1:0] coef_reg;

  wire operand_en = start | busy_reg;
  wire operand_clk;

  rqc_clock_gate u_operand_gate (
      .clk    (clk),
      .en     (operand_en),
      .test_en(test_mode),
      .gclk   (operand_clk)
  );

  always @(posedge operand_clk) begin
    if (start) begin
      pole_reg <= start_clamped;
      gain_reg <= start_gain;
      coef_reg <= {start_clamped, {(A_W - POLE_W) {1'b0}}};
    end else if (|a_write) begin
      coef_reg <= a_result;
    end
  end

  // Shared multiplier, with the rounding constant of the step
  wire signed [PRODUCT_W-1:0] factor_a = $signed({{(PRODUCT_W - A_W) {1'b0}}, coef_reg});
  wire signed [PRODUCT_W-1:0] factor_b = gain_step ? $signed(
      {{(PRODUCT_W - GAIN_W) {gain_reg[GAIN_W-1]}}, gain_reg}
  ) : $signed(
      {{(PRODUCT_W - POLE_W) {1'b0}}, pole_reg}
  );
  wire signed [PRODUCT_W-1:0] product = factor_a * factor_b;
  wire signed [PRODUCT_W-1:0] rounded = product + (gain_step ? B_HALF : A_HALF);

  assign a_result = rounded[A_W+23:24];
  assign b_result = rounded[B_W+22:23];
  assign busy     = busy_reg;
  assign target   = target_reg;

endmodule
