`include "rqc_defs.vh"

// Concurrent twins of the gate proof's properties for the calibration bank

bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(48),
    .WORDS(`RQC_NUM_TONES)
) u_tone_shadow_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (tone_shadow_en),
    .gclk     (tone_shadow_clk),
    .request  (wr_tone || !rst_n),
    .words    (tone_shadow_reg)
);

bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(32),
    .WORDS(`RQC_NUM_FLUX)
) u_flux_shadow_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (flux_shadow_en),
    .gclk     (flux_shadow_clk),
    .request  (wr_flux || !rst_n),
    .words    (flux_shadow_reg)
);

bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(64),
    .WORDS(`RQC_NUM_QUBITS)
) u_disc_shadow_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (disc_shadow_en),
    .gclk     (disc_shadow_clk),
    .request  (wr_disc || !rst_n),
    .words    (disc_shadow_reg)
);

// The three active arrays share one gate
bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(48),
    .WORDS(`RQC_NUM_TONES)
) u_tone_active_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (active_en),
    .gclk     (active_clk),
    .request  (copy || !rst_n),
    .words    (tone_active_reg)
);

bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(32),
    .WORDS(`RQC_NUM_FLUX)
) u_flux_active_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (active_en),
    .gclk     (active_clk),
    .request  (copy || !rst_n),
    .words    (flux_active_reg)
);

bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(64),
    .WORDS(`RQC_NUM_QUBITS)
) u_disc_active_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (active_en),
    .gclk     (active_clk),
    .request  (copy || !rst_n),
    .words    (disc_active_reg)
);

bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(`RQC_NUM_QUBITS)
) u_mode_shadow_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (mode_shadow_en),
    .gclk     (mode_shadow_clk),
    .request  (wr_mode || !rst_n),
    .words    ('{mode_shadow_reg})
);

bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(64),
    .WORDS(`RQC_NUM_QUBITS)
) u_disc2_shadow_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (disc2_shadow_en),
    .gclk     (disc2_shadow_clk),
    .request  (wr_disc2 || !rst_n),
    .words    (disc2_shadow_reg)
);

// The three-state active registers have a gate of their own, with the same
// enable as the other active arrays
bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(`RQC_NUM_QUBITS)
) u_mode_active_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (active_en),
    .gclk     (state_active_clk),
    .request  (copy || !rst_n),
    .words    ('{mode_active_reg})
);

bind rqc_calib_regs rqc_gate_group_chk #(
    .WIDTH(64),
    .WORDS(`RQC_NUM_QUBITS)
) u_disc2_active_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (active_en),
    .gclk     (state_active_clk),
    .request  (copy || !rst_n),
    .words    (disc2_active_reg)
);

bind rqc_calib_table rqc_gate_group_chk #(
    .WIDTH(`RQC_OP_ENTRY_W)
) u_hold_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (hold_en),
    .gclk     (hold_clk),
    .request  (host_wr_en),
    .words    ('{hold_reg})
);

// The RAM arrays are left to the chip-select request, since comparing them
// whole every cycle would dominate the simulation
bind rqc_calib_table rqc_gate_group_chk #(
    .WIDTH(`RQC_OP_ENTRY_W)
) u_shadow_ram_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (u_shadow_ram_gate.en),
    .gclk     (shadow_ram_clk),
    .request  (shadow_cs),
    .words    ('{u_shadow_ram.g_flops.rdata_reg})
);

bind rqc_calib_table rqc_gate_group_chk #(
    .WIDTH(`RQC_OP_ENTRY_W)
) u_active_ram_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (u_active_ram_gate.en),
    .gclk     (active_ram_clk),
    .request  (u_active_ram.cs),
    .words    ('{u_active_ram.g_flops.rdata_reg})
);

bind rqc_calib_bank rqc_gate_group_chk #(
    .WIDTH(64)
) u_rdata_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (rdata_en),
    .gclk     (rdata_clk),
    .request  (go || table_rd_wait_reg),
    .words    ('{rdata_reg})
);

// Flux filter registers: each channel's shadow group, written by the host and
// the derivation, and its active group
bind rqc_calib_filter_channel rqc_gate_group_chk #(
    .WIDTH(1 + `RQC_FILTER_TAPS * `RQC_FILTER_TAP_W + `RQC_FILTER_SECTIONS * `RQC_FILTER_SECTION_STORE_W)
) u_shadow_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (shadow_en),
    .gclk     (shadow_clk),
    .request  (write || derive || !rst_n),
    .words    ('{{enable_shadow_reg, taps_shadow_reg, sections_shadow_reg, derived_shadow_reg}})
);

bind rqc_calib_filter_channel rqc_gate_group_chk #(
    .WIDTH(1 + `RQC_FILTER_TAPS * `RQC_FILTER_TAP_W + `RQC_FILTER_SECTIONS * `RQC_FILTER_SECTION_STORE_W)
) u_active_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (active_en),
    .gclk     (active_clk),
    .request  (copy || !rst_n),
    .words    ('{{enable_active_reg, taps_active_reg, sections_active_reg, derived_active_reg}})
);

bind rqc_calib_filter_channel rqc_gate_group_chk #(
    .WIDTH(`RQC_FILTER_TAP_SUM_W)
) u_tap_sum_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (active_en),
    .gclk     (active_clk),
    .request  (copy || !rst_n),
    .words    ('{tap_sum_active_reg})
);

bind rqc_calib_derive rqc_gate_group_chk #(
    .WIDTH(2 * `RQC_FILTER_POLE_W + 1 + `RQC_FILTER_GAIN_W + `RQC_FILTER_A_W + `RQC_FILTER_B_W)
) u_operand_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (operand_en),
    .gclk     (operand_clk),
    .request  (start || busy_reg),
    .words    ('{{pole_reg, gain_reg, coef_reg, factor_reg, b_result_reg}})
);
