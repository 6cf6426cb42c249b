// One step up or down of a register value, from prefix terms so that the
// step is no ripple through the word
module rqc_iq_step #(
    parameter integer WIDTH = 32
) (
    input  wire [WIDTH-1:0] value,
    input  wire             step_up,
    input  wire             step_down,
    output wire [WIDTH-1:0] result
);

  wire [WIDTH-1:0] up;
  wire [WIDTH-1:0] down;

  genvar b;

  generate
    for (b = 0; b < WIDTH; b = b + 1) begin : g_bit
      localparam [WIDTH:0] ONE_AT = {{WIDTH{1'b0}}, 1'b1} << b;
      localparam [WIDTH:0] BELOW_WIDE = ONE_AT - {{WIDTH{1'b0}}, 1'b1};
      localparam [WIDTH-1:0] BELOW = BELOW_WIDE[WIDTH-1:0];
      assign up[b]   = value[b] ^ &(value | ~BELOW);
      assign down[b] = value[b] ^ ~|(value & BELOW);
    end
  endgenerate

  assign result = step_up ? up : step_down ? down : value;

endmodule
