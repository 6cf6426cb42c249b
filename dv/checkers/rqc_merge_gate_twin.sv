// Gate twin for the pulse merge's fields

bind rqc_pulse_merge rqc_gate_group_chk #(
    .WIDTH(TONES * 53)
) u_fields_gate_twin (
    .clk      (clk),
    .rst_n    (core_rst_n),
    .test_mode(test_mode),
    .en       (fields_en),
    .gclk     (fields_clk),
    .request  (valid != '0),
    .words    ('{{pulse_pos, pulse_start, pulse_len, pulse_amp, pulse_flat}})
);
