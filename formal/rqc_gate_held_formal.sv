// One register group behind a clock gate in a gate proof: with a cell that
// passes every edge, a group whose gate was shut must keep its value, and
// the gate must be open in the resets given
module rqc_gate_held_formal #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             checking,
    input logic             test_mode,
    input logic             en,
    // low in a reset the gate must open for
    input logic             resets_n,
    input logic [WIDTH-1:0] group
);

  logic             pass_reg;
  logic [WIDTH-1:0] group_reg;

  always @(posedge clk) begin
    pass_reg  <= en || test_mode;
    group_reg <= group;
  end

  always @(posedge clk) begin
    if (checking) begin
      a_held : assert (pass_reg || group == group_reg);
      a_reset : assert (resets_n || en);
    end
  end

endmodule
