`include "rqc_defs.vh"

// One 64-bit sum of sign-extended 32-bit values.
// We add into the lower half and leave its carry, less the value's sign, as a
// pending step that the upper half takes in the next cycle, so no path holds
// more than one 32-bit add. The sum output has the pending step taken. A
// restart starts again from the value of that cycle.
module rqc_iq_acc #(
    parameter integer VALUE_W = `RQC_ACQ_ACC_W,
    parameter integer SUM_W   = `RQC_STATS_IQ_SUM_W
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               add,
    input  wire               restart,
    input  wire [VALUE_W-1:0] value,
    output wire [  SUM_W-1:0] sum,
    output wire               pending
);

  localparam integer UPPER_W = SUM_W - VALUE_W;

  reg [VALUE_W-1:0] lower_reg;
  reg [UPPER_W-1:0] upper_reg;
  reg step_up_reg;
  reg step_down_reg;

  // Upper half plus and minus one, from prefix terms so that the step is no
  // ripple through the half
  wire [UPPER_W-1:0] upper;

  rqc_iq_step #(
      .WIDTH(UPPER_W)
  ) u_step (
      .value    (upper_reg),
      .step_up  (step_up_reg),
      .step_down(step_down_reg),
      .result   (upper)
  );

  wire [VALUE_W:0] lower_sum = {1'b0, lower_reg} + {1'b0, value};
  wire negative = value[VALUE_W-1];
  wire carry = lower_sum[VALUE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      lower_reg     <= {VALUE_W{1'b0}};
      upper_reg     <= {UPPER_W{1'b0}};
      step_up_reg   <= 1'b0;
      step_down_reg <= 1'b0;
    end else if (restart) begin
      lower_reg     <= add ? value : {VALUE_W{1'b0}};
      upper_reg     <= {UPPER_W{add && negative}};
      step_up_reg   <= 1'b0;
      step_down_reg <= 1'b0;
    end else if (add) begin
      lower_reg     <= lower_sum[VALUE_W-1:0];
      upper_reg     <= upper;
      step_up_reg   <= carry && !negative;
      step_down_reg <= negative && !carry;
    end else if (step_up_reg || step_down_reg) begin
      upper_reg     <= upper;
      step_up_reg   <= 1'b0;
      step_down_reg <= 1'b0;
    end
  end

  assign sum     = {upper, lower_reg};
  assign pending = step_up_reg || step_down_reg;

endmodule
