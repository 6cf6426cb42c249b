// Behavioral one-port SRAM macro, shared by the fakeram models
module rqc_sram_macro_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 128,
    parameter NAME  = "sram"
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output reg  [        WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // We rely on read data only in the cycle after a read, so the model drives
  // X at every other time to catch a wrapper that expects the macro to hold.
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (^{we_in, addr_in} === 1'bx) begin
        $error("%s %m: unknown control with ce_in high", NAME);
        rd_out <= {WIDTH{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      if (ce_in !== 1'b0) begin
        $error("%s %m: unknown ce_in", NAME);
      end
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
