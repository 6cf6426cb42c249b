`include "rqc_defs.vh"

// One 64-bit sum of sign-extended 32-bit values.
// We add into the lower half and leave its carry, less the value's sign, as a
// pending step that the upper half takes in the next cycle, so no path holds
// more than one 32-bit add. The sum output has the pending step taken. A
// restart starts again from the value of that cycle, and a drop subtracts
// another 64-bit sum, which is only done with no step pending.
module rqc_iq_acc #(
    parameter integer VALUE_W = `RQC_ACQ_ACC_W,
    parameter integer SUM_W   = `RQC_STATS_IQ_SUM_W
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               add,
    input  wire               restart,
    input  wire [VALUE_W-1:0] value,
    input  wire               drop,
    input  wire [  SUM_W-1:0] other,
    output wire [  SUM_W-1:0] sum
);

  localparam integer UPPER_W = SUM_W - VALUE_W;

  reg [VALUE_W-1:0] lower_reg;
  reg [UPPER_W-1:0] upper_reg;
  reg step_up_reg;
  reg step_down_reg;

  // Upper half plus and minus one, from prefix terms so that the step is no
  // ripple through the half
  wire [UPPER_W-1:0] upper_up;
  wire [UPPER_W-1:0] upper_down;

  genvar b;

  generate
    for (b = 0; b < UPPER_W; b = b + 1) begin : g_step
      localparam [UPPER_W:0] ONE_AT = {{UPPER_W{1'b0}}, 1'b1} << b;
      localparam [UPPER_W:0] BELOW_WIDE = ONE_AT - {{UPPER_W{1'b0}}, 1'b1};
      localparam [UPPER_W-1:0] BELOW = BELOW_WIDE[UPPER_W-1:0];
      assign upper_up[b]   = upper_reg[b] ^ &(upper_reg | ~BELOW);
      assign upper_down[b] = upper_reg[b] ^ ~|(upper_reg & BELOW);
    end
  endgenerate

  wire [UPPER_W-1:0] upper = step_up_reg ? upper_up : step_down_reg ? upper_down : upper_reg;

  wire [VALUE_W:0] lower_sum = {1'b0, lower_reg} + {1'b0, value};
  wire negative = value[VALUE_W-1];
  wire carry = lower_sum[VALUE_W];

  // Subtraction of a whole sum, with the borrow left pending
  wire [VALUE_W:0] lower_less = {1'b0, lower_reg} - {1'b0, other[VALUE_W-1:0]};
  wire [UPPER_W-1:0] upper_less = upper_reg - other[SUM_W-1:VALUE_W];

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
    end else if (drop) begin
      lower_reg     <= lower_less[VALUE_W-1:0];
      upper_reg     <= upper_less;
      step_up_reg   <= 1'b0;
      step_down_reg <= lower_less[VALUE_W];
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

  assign sum = {upper, lower_reg};

endmodule
