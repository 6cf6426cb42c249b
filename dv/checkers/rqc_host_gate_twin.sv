`include "rqc_defs.vh"

// Concurrent twins of the gate proof's properties for the host port

bind rqc_host_fifo rqc_gate_group_chk #(
    .WIDTH(WIDTH),
    .WORDS(DEPTH)
) u_storage_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (storage_en),
    .gclk     (storage_clk),
    .request  (push),
    .words    (entry_reg)
);

bind rqc_host_lmem rqc_gate_group_chk #(
    .WIDTH(4 * `RQC_LMEM_DATA_W + `RQC_LMEM_SEL_W + `RQC_LMEM_ADDR_W)
) u_word_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (word_en),
    .gclk     (word_clk),
    .request  (wr_valid || rd_gnt),
    .words    ('{{hold_tone_reg, hold_flux_reg, hold_weight_reg, sel_reg, addr_reg, wdata_reg}})
);

bind rqc_host_lmem rqc_gate_group_chk #(
    .WIDTH(`RQC_LMEM_DATA_W)
) u_rdata_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (rdata_en),
    .gclk     (rdata_clk),
    .request  (read_due_reg),
    .words    ('{rdata_reg})
);

bind rqc_host_regbus rqc_gate_group_chk #(
    .WIDTH(`RQC_AXI_ADDR_W - 3 + 64 + 8)
) u_field_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (field_en),
    .gclk     (field_clk),
    .request  (launch_wr || launch_rd),
    .words    ('{{addr_reg, wdata_reg, wstrb_reg}})
);

bind rqc_csr rqc_gate_group_chk #(
    .WIDTH(`RQC_PROG_ADDR_W + `RQC_ERR_W + `RQC_TIME_W + 6)
) u_settings_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (settings_en),
    .gclk     (settings_clk),
    .request  (wr_start_pc || wr_irq_en || wr_epoch || wr_record_cfg || !rst_n),
    .words    ('{{start_pc_reg, irq_en_reg, epoch_reg, record_cfg_reg}})
);

// The RAM arrays are left to the chip-select request, since comparing them
// whole every cycle would dominate the simulation
bind rqc_host_mem rqc_gate_group_chk #(
    .WIDTH(64)
) u_prog_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (u_prog_gate.en),
    .gclk     (prog_clk),
    .request  (prog_cs || fetch_d1_reg),
    .words    ('{{u_prog_ram.g_flops.rdata_reg, fetch_hold_reg}})
);

bind rqc_host_mem rqc_gate_group_chk #(
    .WIDTH(64)
) u_spad_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (u_spad_gate.en),
    .gclk     (spad_clk),
    .request  (spad_cs || spad_rd_d1_reg),
    .words    ('{{u_spad_ram.g_flops.rdata_reg, spad_hold_reg}})
);
