// Assertions on the clock gate of the phase merge's present stage

module rqc_phase_merge_gate_chk #(
    parameter int TONES = 4
) (
    input logic                clk,
    input logic                core_rst_n,
    input logic                present_en,
    input logic [   TONES-1:0] any,
    input logic [TONES*64-1:0] sum,
    input logic [   TONES-1:0] phase_valid,
    input logic [TONES*64-1:0] phase_inc
);

  // A shut gate only skips loads that would not change the registers
  a_present_held :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !present_en |-> any == phase_valid && sum == phase_inc)
  else $error("phase merge: gate shut on a change of the present stage");

endmodule

bind rqc_phase_merge rqc_phase_merge_gate_chk #(
    .TONES(TONES)
) u_gate_chk (
    .clk        (clk),
    .core_rst_n (core_rst_n),
    .present_en (present_en),
    .any        (any),
    .sum        (sum),
    .phase_valid(phase_valid),
    .phase_inc  (phase_inc)
);
