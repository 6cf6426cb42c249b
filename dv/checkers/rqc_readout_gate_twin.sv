// Concurrent twins of the readout's clock gates: the feedline's muted slot
// payload and the frequency copy

bind rqc_feedline rqc_gate_group_chk #(
    .WIDTH(PAYLOAD_W),
    .WORDS(TONES * MUTED_DEPTH)
) u_muted_gate_twin (
    .clk      (clk),
    .rst_n    (core_rst_n),
    .gclk     (muted_store_clk),
    .en       (muted_store_en),
    .test_mode(test_mode),
    .request  (|muted_take),
    .words    (muted_payload)
);

bind rqc_readout rqc_gate_group_chk #(
    .WIDTH(FREQ_W)
) u_freq_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (freq_clk),
    .en       (freq_en),
    .test_mode(test_mode),
    .request  (ro_freq_load || !rst_n),
    .words    ('{freq_reg})
);
