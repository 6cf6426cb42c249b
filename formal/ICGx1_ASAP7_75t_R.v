// Clock-gate cell as the power proof sees it
//
// GCLK is high in a cycle whose closing clock edge the cell passes. The gate
// proof shows this for the cell's latch model, so the single-clock power
// proof can check the gate enables without modelling the latch.
module ICGx1_ASAP7_75t_R (
    // verilator lint_off UNUSEDSIGNAL
    input  wire CLK,
    // verilator lint_on UNUSEDSIGNAL
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);

  assign GCLK = ENA | SE;

endmodule
