`include "rqc_defs.vh"

// Concurrent twins of the issue gates' held properties of the commit proof

bind rqc_quantum_issue rqc_gate_group_chk #(
    .WIDTH(16),
    .WORDS(8)
) u_mask_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (state_en),
    .gclk     (state_clk),
    .request  (rst || mask_go),
    .words    (mask_reg)
);

bind rqc_quantum_issue rqc_gate_group_chk #(
    .WIDTH(`RQC_NUM_QUBITS * `RQC_SEQ_W)
) u_count_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (state_en),
    .gclk     (state_clk),
    .request  (rst || count_step),
    .words    ('{count_reg})
);

bind rqc_quantum_issue rqc_gate_group_chk #(
    .WIDTH(208)
) u_hold_gate_twin (
    .clk(clk),
    .rst_n(rst_n),
    .test_mode(test_mode),
    .en(hold_en),
    .gclk(hold_clk),
    .request(hold_en && !s1_advance),
    .words(
    '{
        {
          hold_enables_reg,
          hold_cond_set_reg,
          hold_xy_phase_reg,
          hold_xy_pulse_reg,
          hold_flux_pulse_reg,
          hold_ro_pulse_reg,
          hold_acq_len_reg,
          hold_acq_wstart_reg,
          hold_acq_delay_reg
        }
    }
    )
);

bind rqc_quantum_issue rqc_gate_group_chk #(
    .WIDTH(452)
) u_operation_gate_twin (
    .clk(clk),
    .rst_n(rst_n),
    .test_mode(test_mode),
    .en(u_expand.operation_en),
    .gclk(u_expand.operation_clk),
    .request(u_expand.s2_load || u_expand.s2_step),
    .words(
    '{
        {
          u_expand.s2_marker_reg,
          u_expand.s2_mask_reg,
          u_expand.s2_time_reg,
          u_expand.s2_win_low_reg,
          u_expand.s2_cond_en_reg,
          u_expand.s2_cond_own_reg,
          u_expand.s2_cond_pol_reg,
          u_expand.s2_cond_qubit_reg,
          u_expand.s2_cond_set_reg,
          u_expand.s2_named_seq_reg,
          u_expand.s2_seq_reg,
          u_expand.s2_enables_reg,
          u_expand.s2_xy_phase_reg,
          u_expand.s2_xy_pulse_reg,
          u_expand.s2_flux_pulse_reg,
          u_expand.s2_ro_pulse_reg,
          u_expand.s2_acq_len_reg,
          u_expand.s2_acq_wstart_reg,
          u_expand.s2_phase_mode_reg,
          u_expand.s2_xy_left_reg,
          u_expand.s2_feed_left_reg,
          u_expand.s2_flux_left_reg,
          u_expand.s2_acq_left_reg
        }
    }
    )
);

bind rqc_quantum_issue rqc_gate_group_chk #(
    .WIDTH(530)
) u_output_gate_twin (
    .clk(clk),
    .rst_n(rst_n),
    .test_mode(test_mode),
    .en(u_expand.output_en),
    .gclk(u_expand.output_clk),
    .request(u_expand.s3_load),
    .words(
    '{
        {
          u_expand.s3_lanes_reg,
          u_expand.s3_time_reg,
          u_expand.s3_acq_time_reg,
          u_expand.s3_xy_phase_reg,
          u_expand.s3_xy_data_reg,
          u_expand.s3_ro_data_reg,
          u_expand.s3_flux_data_reg,
          u_expand.s3_acq_marker_reg,
          u_expand.s3_acq_data_reg,
          u_expand.s3_cond_reg,
          u_expand.s3_cond_set_reg,
          u_expand.s3_xy_tones_reg,
          u_expand.s3_feed_tones_reg,
          u_expand.s3_acq_tones_reg,
          u_expand.s3_xy_seq_reg,
          u_expand.s3_feed_seq_reg,
          u_expand.s3_flux_seq_reg
        }
    }
    )
);
