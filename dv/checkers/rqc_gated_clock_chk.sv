// A gated clock passes an edge exactly when its gate was open before it
//
// Checks start in the second cycle of the first reset, since state before it
// is random and the gate's latch takes a known enable only in the first low
// phase of reset. A data gate has no reset term, so from unknown values its
// enable can still be unknown in a reset cycle, and such an edge is not
// judged.
module rqc_gated_clock_chk (
    input  logic clk,
    input  logic rst_n,
    input  logic gclk,
    input  logic pass,
    output logic seen_reset,
    output logic passed,
    output logic checking
);

  logic edge_toggle;
  logic toggle_before;
  logic pass_before;
  logic reset_before;
  logic armed;

  initial begin
    seen_reset  = 1'b0;
    edge_toggle = 1'b0;
    armed       = 1'b0;
    checking    = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  always @(posedge gclk) begin
    edge_toggle <= ~edge_toggle;
  end

  always @(posedge clk) begin
    toggle_before <= edge_toggle;
    pass_before   <= pass;
    reset_before  <= !rst_n;
    armed         <= seen_reset;
    checking      <= armed;
  end

  a_gated_edge :
  assert property (@(posedge clk) disable iff (!checking || (reset_before && $isunknown(pass_before)))
      (edge_toggle ^ toggle_before) == pass_before)
  else $error("gated clock edge against its enable");

  // Whether the gate passed the last edge, for held-state checks
  assign passed = pass_before;

endmodule
