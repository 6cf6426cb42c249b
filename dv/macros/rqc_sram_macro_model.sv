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
  reg ce_known;
  integer i;

  initial ce_known = 1'b0;

  // A possible write with unknown enable or address spoils what it may have
  // reached: one word, or every word when the address is unknown
  task automatic spoil;
    begin
      if (^addr_in === 1'bx) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
          mem[i] <= {WIDTH{1'bx}};
        end
      end else begin
        mem[addr_in] <= {WIDTH{1'bx}};
      end
    end
  endtask

  // We rely on read data only in the cycle after a read, so the model drives
  // X at every other time to catch a wrapper that expects the macro to hold.
  //
  // An unknown chip select is not an error. It happens at the first edges
  // from power-up, before the synchronous reset has reached the state that
  // drives it, and the real part then does one access or none, with contents
  // that are undefined after power-up anyway. The model shows that by
  // spoiling the read data and whatever a write may have reached. A chip
  // select that turns unknown after it was once known, and a known one with
  // unknown controls, are still errors.
  always @(posedge clk) begin
    if (ce_in === 1'b0 || ce_in === 1'b1) begin
      ce_known <= 1'b1;
    end else if (ce_known) begin
      $error("%s %m: ce_in unknown after it was known", NAME);
    end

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
      if (ce_in !== 1'b0 && we_in !== 1'b0) begin
        spoil();
      end
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
