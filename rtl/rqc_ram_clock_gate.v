// Clock gate of one RAM wrapper, open in a select cycle and the cycle after it
module rqc_ram_clock_gate (
    input  wire clk,
    input  wire rst_n,
    input  wire test_mode,
    input  wire cs,
    output wire gclk
);

  // The wrapper keeps a read word at the edge after the read, so the gate
  // stays open one cycle past the select. The delayed select resets to one,
  // so a read in the last reset cycle still gets that edge.
  reg cs_d1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cs_d1_reg <= 1'b1;
    end else begin
      cs_d1_reg <= cs;
    end
  end

  wire en = cs | cs_d1_reg | ~rst_n;

  rqc_clock_gate u_gate (
      .clk    (clk),
      .en     (en),
      .test_en(test_mode),
      .gclk   (gclk)
  );

endmodule
