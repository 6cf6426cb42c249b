`include "rqc_defs.vh"

// Concurrent twins of the results gate proof, one checker per gated group

bind rqc_results rqc_gate_group_chk #(
    .WIDTH(QUBITS * RR_W)
) u_result_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (result_clk),
    .en       (result_en),
    .test_mode(test_mode),
    .request  (|res_valid || !rst_n || !core_rst_n),
    .words    ('{result_reg})
);

bind rqc_results rqc_gate_group_chk #(
    .WIDTH(3 * SHOTS_W + LINES)
) u_shots_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (shots_clk),
    .en       (shots_en),
    .test_mode(test_mode),
    .request  (|res_marker || !rst_n || !core_rst_n),
    .words    ('{{line_shots[1], line_shots[0], shot_count, open_parity_reg}})
);

bind rqc_results rqc_gate_group_chk #(
    .WIDTH(QUBITS * (STAGED_W + STAGE_COUNT_W))
) u_build_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (build_clk),
    .en       (build_en),
    .test_mode(test_mode),
    .request  (|build_valid || !rst_n || !core_rst_n),
    .words    ('{{build_data_reg, build_rank_reg}})
);

bind rqc_results rqc_gate_group_chk #(
    .WIDTH(`RQC_RES_DROPS_W)
) u_drops_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (drops_clk),
    .en       (drops_en),
    .test_mode(test_mode),
    .request  (|drop_reg || !rst_n || !core_rst_n),
    .words    ('{record_drops})
);

bind rqc_results rqc_gate_group_chk #(
    .WIDTH(HIST_CFG_W + 1 + `RQC_RR_W + 66)
) u_bus_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (bus_clk),
    .en       (bus_en),
    .test_mode(test_mode),
    .request  (rb_res_req || request_reg || !rst_n || !core_rst_n),
    .words    ('{{
      hist_cfg_reg, hist_ternary_reg, request_empty, request_result, hist_read_reg, rb_res_rdata
    }})
);

bind rqc_record_stage rqc_gate_group_chk #(
    .WIDTH(WIDTH),
    .WORDS(DEPTH)
) u_entry_gate_twin (
    .clk      (clk),
    .rst_n    (clear_n),
    .gclk     (entry_clk),
    .en       (entry_en),
    .test_mode(test_mode),
    .request  (|in_valid || !clear_n),
    .words    (entry)
);

bind rqc_shot_fifo rqc_gate_group_chk #(
    .WIDTH(WIDTH),
    .WORDS(DEPTH)
) u_entry_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (entry_clk),
    .en       (entry_en),
    .test_mode(test_mode),
    .request  ((push_keep && !truncate) || !rst_n || !core_rst_n),
    .words    (entry)
);

bind rqc_record_fifo rqc_gate_group_chk #(
    .WIDTH(WIDTH),
    .WORDS(DEPTH)
) u_records_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (records_clk),
    .en       (records_en),
    .test_mode(test_mode),
    .request  (wr_en || !rst_n || !core_rst_n),
    .words    (u_records.g_flops.mem)
);

bind rqc_record_fifo rqc_gate_group_chk #(
    .WIDTH(WIDTH)
) u_read_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (records_clk),
    .en       (records_en),
    .test_mode(test_mode),
    .request  (refresh_reg || !rst_n || !core_rst_n),
    .words    ('{rd_data})
);

bind rqc_shot_stats rqc_gate_group_chk #(
    .WIDTH(2 * COUNT_W + 1)
) u_boundary_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (boundary_clk),
    .en       (boundary_en),
    .test_mode(test_mode),
    .request  (arm || settle_due || state_reg == SNAP_ARM || !rst_n || !core_rst_n),
    .words    ('{{target_reg, last_reg, lead_marker_reg}})
);

bind rqc_shot_stats rqc_gate_group_chk #(
    .WIDTH(3 * STATES_W)
) u_open_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (open_clk),
    .en       (open_en),
    .test_mode(test_mode),
    .request  (|res_valid || |res_marker || !rst_n || !core_rst_n),
    .words    ('{{open_states_reg, next_states_reg, push_states_reg}})
);

bind rqc_shot_stats rqc_gate_group_chk #(
    .WIDTH(3 * COUNT_W + EXCITED_W + STATES_W + 1 + PARTIAL_W)
) u_live_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (live_clk),
    .en       (live_en),
    .test_mode(test_mode),
    .request  (pair_pop || s_go || !rst_n || !core_rst_n),
    .words    ('{{
      popped_reg,
      live_counted_reg,
      live_lost_reg,
      live_excited_reg,
      s_states_reg,
      s_ternary_reg,
      s_partial_reg
    }})
);

bind rqc_shot_stats rqc_gate_group_chk #(
    .WIDTH(EXCITED_W)
) u_leaked_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (leaked_clk),
    .en       (leaked_en),
    .test_mode(test_mode),
    .request  (token_go || (shot_go && s_leaked_any) || !rst_n || !core_rst_n),
    .words    ('{live_leaked_reg})
);

bind rqc_shot_stats rqc_gate_group_chk #(
    .WIDTH(3 * COUNT_W + 2 * EXCITED_W)
) u_snap_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (snap_clk),
    .en       (snap_en),
    .test_mode(test_mode),
    .request  (token_go || !rst_n || !core_rst_n),
    .words    ('{{snap_end, snap_counted, snap_lost, snap_excited_reg, snap_leaked_reg}})
);

bind rqc_histogram rqc_gate_group_chk #(
    .WIDTH(3 * $clog2(BINS) + 2 * 3 + 2 + 3 * COUNT_W)
) u_stage_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (stage_clk),
    .en       (stage_en),
    .test_mode(test_mode),
    .request  ((upd_valid && upd_ready) || a_go || b_valid_reg || !rst_n || !core_rst_n),
    .words    ('{{
      a_token_reg,
      a_bin_reg,
      a_copy_reg,
      b_token_reg,
      b_bin_reg,
      b_copy_reg,
      b_source_reg,
      b_hold_reg,
      c_token_reg,
      c_bin_reg,
      c_copy_reg,
      c_sum_reg
    }})
);

bind rqc_iq_tone rqc_gate_group_chk #(
    .WIDTH(2 * VALUE_W + 1 + 2 * COUNT_W + 4 * SUM_W + 4)
) u_bank_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (bank_clk),
    .en       (bank_en),
    .test_mode(test_mode),
    .request  (good || good_reg || |bank_pending || close || clear || !rst_n || !core_rst_n),
    .words    ('{{
      value_i_reg,
      value_q_reg,
      shot_reg,
      bank_windows_reg[0],
      bank_windows_reg[1],
      bank_i[0],
      bank_i[1],
      bank_q[0],
      bank_q[1],
      bank_pending
    }})
);

bind rqc_iq_tone rqc_gate_group_chk #(
    .WIDTH(2 * SUM_W + COUNT_W)
) u_fold_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (fold_clk),
    .en       (fold_en),
    .test_mode(test_mode),
    .request  (fold || !rst_n || !core_rst_n),
    .words    ('{{fold_i_reg, fold_q_reg, fold_windows_reg}})
);

bind rqc_iq_tone rqc_gate_group_chk #(
    .WIDTH(2 * SUM_W + COUNT_W + 2)
) u_closed_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (closed_clk),
    .en       (closed_en),
    .test_mode(test_mode),
    .request  (add || take || |closed_pending || !rst_n || !core_rst_n),
    .words    ('{{closed_i, closed_q, closed_windows_reg, closed_pending}})
);

bind rqc_iq_tone rqc_gate_group_chk #(
    .WIDTH(2 * SUM_W + COUNT_W)
) u_snap_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (snap_clk),
    .en       (snap_en),
    .test_mode(test_mode),
    .request  (take || !rst_n || !core_rst_n),
    .words    ('{{snap_i, snap_q, snap_windows}})
);

bind rqc_histogram rqc_gate_group_chk #(
    .WIDTH(4 * COUNT_W)
) u_ram_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .gclk     (ram_clk),
    .en       (ram_en),
    .test_mode(test_mode),
    .request  (a_read || c_shot || sweep_busy || host_read || ram_read_reg || !rst_n || !core_rst_n),
    .words    ('{{bank_rdata[3], bank_rdata[2], bank_rdata[1], bank_rdata[0]}})
);

bind rqc_iq_lead_fifo rqc_gate_rows_chk #(
    .WIDTH(WIDTH),
    .WORDS(DEPTH)
) u_entry_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (entry_en),
    .gclk     (entry_clk),
    .request  ((DEPTH'(push_keep) << tail_reg) | {DEPTH{!rst_n || !core_rst_n}}),
    .words    (entry)
);
