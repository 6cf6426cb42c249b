// Clock-gate cell that passes every edge, for proofs of the registers behind
// a gate
//
// The harness reads the gate enable itself and checks that nothing behind a
// shut gate would have changed. The gate proof shows that the cell passes an
// edge exactly when its enable or test enable was high.
module ICGx1_ASAP7_75t_R (
    input  wire CLK,
    // verilator lint_off UNUSEDSIGNAL
    input  wire ENA,
    input  wire SE,
    // verilator lint_on UNUSEDSIGNAL
    output wire GCLK
);

  assign GCLK = CLK;

endmodule
