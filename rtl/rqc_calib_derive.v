`include "rqc_defs.vh"

// Derived coefficients of one filter section
//
// A start takes the section's new pole and gain and runs 11 steps on one
// multiplier, one product a cycle. The pole steps build A_2 to A_8 from
// A_1 = Pe << 8, and each gain step forms B_m from the A_m held at that
// moment, so the steps interleave (B_1, A_2, B_2, A_3, B_3, A_4, B_4, A_5 to
// A_8) and no A is read back from the store. Each result leaves through a
// register, a cycle after its step.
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
    // Results, one a cycle in the cycle after each step
    output wire                          busy,
    output wire [          TARGET_W-1:0] target,
    output wire [                   6:0] a_write,
    output wire [                   3:0] b_write,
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
  reg [6:0] a_step;
  reg [3:0] b_step;

  always @(*) begin
    a_step = 7'd0;
    b_step = 4'd0;
    if (busy_reg) begin
      case (step_reg)
        4'd0: b_step[0] = 1'b1;
        4'd1: a_step[0] = 1'b1;
        4'd2: b_step[1] = 1'b1;
        4'd3: a_step[1] = 1'b1;
        4'd4: b_step[2] = 1'b1;
        4'd5: a_step[2] = 1'b1;
        4'd6: b_step[3] = 1'b1;
        4'd7: a_step[3] = 1'b1;
        4'd8: a_step[4] = 1'b1;
        4'd9: a_step[5] = 1'b1;
        default: a_step[6] = 1'b1;
      endcase
    end
  end

  // The next step's kind and operand are registered, so the multiplier
  // starts from flops
  wire next_gain_step = (step_reg == 4'd1) || (step_reg == 4'd3) || (step_reg == 4'd5);
  reg  gain_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_step_reg <= 1'b0;
    end else if (start) begin
      gain_step_reg <= 1'b1;
    end else if (busy_reg) begin
      gain_step_reg <= next_gain_step;
    end
  end

  // Operands
  // They hold between derivations, so the multiplier does not switch while
  // the bank idles.
  wire [POLE_W-1:0] start_clamped = (start_pole > POLE_MAX) ? POLE_MAX : start_pole;
  reg [POLE_W-1:0] pole_reg;
  reg [GAIN_W-1:0] gain_reg;
  reg [A_W-1:0] coef_reg;
  reg [POLE_W:0] factor_reg;

  wire [A_W-1:0] a_product;
  wire operand_en = start | busy_reg;
  wire operand_clk;

  rqc_clock_gate u_operand_gate (
      .clk    (clk),
      .en     (operand_en),
      .test_en(test_mode),
      .gclk   (operand_clk)
  );

  wire [POLE_W:0] gain_factor = {{(POLE_W + 1 - GAIN_W) {gain_reg[GAIN_W-1]}}, gain_reg};
  wire [POLE_W:0] pole_factor = {1'b0, pole_reg};

  always @(posedge operand_clk) begin
    if (start) begin
      pole_reg   <= start_clamped;
      gain_reg   <= start_gain;
      coef_reg   <= {start_clamped, {(A_W - POLE_W) {1'b0}}};
      factor_reg <= {{(POLE_W + 1 - GAIN_W) {start_gain[GAIN_W-1]}}, start_gain};
    end else if (busy_reg) begin
      if (|a_step) begin
        coef_reg <= a_product;
      end
      factor_reg <= next_gain_step ? gain_factor : pole_factor;
    end
  end

  // Shared multiplier, with the rounding constant of the step
  wire signed [PRODUCT_W-1:0] factor_a = $signed({{(PRODUCT_W - A_W) {1'b0}}, coef_reg});
  wire signed [PRODUCT_W-1:0] factor_b = $signed(
      {{(PRODUCT_W - POLE_W - 1) {factor_reg[POLE_W]}}, factor_reg}
  );
  wire signed [PRODUCT_W-1:0] product = factor_a * factor_b;
  wire signed [PRODUCT_W-1:0] rounded = product + (gain_step_reg ? B_HALF : A_HALF);
  assign a_product = rounded[A_W+23:24];

  // Result stage
  // The store fans the result out to every section, and that load does not
  // fit behind the multiplier in one cycle, so the result is registered
  // first. An A is written from the operand register, which already holds
  // it. The last write lands in the cycle after busy falls, still ahead of
  // the earliest copy.
  reg [6:0] a_write_reg;
  reg [3:0] b_write_reg;
  reg [B_W-1:0] b_result_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_write_reg <= 7'd0;
      b_write_reg <= 4'd0;
    end else begin
      a_write_reg <= a_step;
      b_write_reg <= b_step;
    end
  end

  always @(posedge operand_clk) begin
    if (|b_step) begin
      b_result_reg <= rounded[B_W+22:23];
    end
  end

  assign a_write  = a_write_reg;
  assign b_write  = b_write_reg;
  assign a_result = coef_reg;
  assign b_result = b_result_reg;
  assign busy     = busy_reg;
  assign target   = target_reg;

endmodule
