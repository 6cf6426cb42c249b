// A register group behind its own clock gate: the gate is open for every
// request that may change the group, and the group holds over a blocked edge
//
// The group comes packed, or as WORDS words of WIDTH bits for an array. The
// request is the OR of every condition under which the RTL writes the group,
// its reset included.
module rqc_gate_group_chk #(
    parameter int WIDTH = 64,
    parameter int WORDS = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             test_mode,
    input logic             en,
    input logic             gclk,
    input logic             request,
    input logic [WIDTH-1:0] words    [WORDS]
);

  logic seen_reset;
  logic checking;
  logic pass_before;

  rqc_gated_clock_chk u_edges (
      .clk       (clk),
      .rst_n     (rst_n),
      .gclk      (gclk),
      .pass      (en | test_mode),
      .seen_reset(seen_reset),
      .passed    (pass_before),
      .checking  (checking)
  );

  logic [WIDTH*WORDS-1:0] group;

  always_comb begin
    for (int k = 0; k < WORDS; k++) begin
      group[k*WIDTH+:WIDTH] = words[k];
    end
  end

  a_gate_request :
  assert property (@(posedge clk) disable iff (!seen_reset) request |-> en)
  else $error("register group written with its clock gate shut");

  a_gate_held :
  assert property (@(posedge clk) disable iff (!checking) !pass_before |-> $stable(group))
  else $error("register group changed behind a shut clock gate");

endmodule
