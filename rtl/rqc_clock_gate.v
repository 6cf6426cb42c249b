// Clock gate with a low-phase enable latch
module rqc_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef SYNTHESIS

  // The platform marks ICG cells as don't-use, so the cell is named here
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

  // Enable latch
  // Blocking assignments and a continuous AND keep the gated edge in the same
  // delta as clk, so flops on gclk sample the same data as flops on clk.
  reg enable_latch;

  always @(*) begin
    if (!clk) begin
      enable_latch = en | test_en;
    end
  end

  assign gclk = clk & enable_latch;

`endif

endmodule
