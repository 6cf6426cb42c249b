// Concurrent twin of the flux read word gate: open for every change of the word

bind rqc_flux rqc_gate_group_chk #(
    .WIDTH(128)
) u_rdata_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (rdata_en),
    .gclk     (rdata_clk),
    .request  (rdata_any != lmem_rdata || !rst_n),
    .words    ('{lmem_rdata})
);
