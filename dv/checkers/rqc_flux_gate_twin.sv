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

// Concurrent twin of each channel's envelope path gate: open for a pulse in
// the path, a host access and reset, and the path holds behind it
bind rqc_flux_channel rqc_gate_group_chk #(
    .WIDTH(1 + 11 + 14 + 13 + 16 + 3 + 16 + 2 + 8 + 4 + 4 + 64 + 68 + 4 + 17 + 4 + 1 + 8)
) u_front_gate_twin (
    .clk(lane_clk),
    .rst_n(rst_n),
    .test_mode(test_mode),
    .en(front_en),
    .gclk(front_clk),
    .request  (accept || play_active_reg || (|recent_reg) || (|fetch_valid_reg) ||
        (push_count != 2'd0) || (ram_cs && !ram_we) || (|plan_live) || (|plan_live_reg) ||
        (|pick_live_reg) || (|scaled_live_reg) || (|tail_reg) || host_hit || host_read_reg ||
        !core_rst_n || !rst_n),
    .words(
    '{
        {
          play_active_reg,
          play_start_reg,
          play_base_reg,
          play_total_reg,
          play_amp_reg,
          recent_reg,
          play_gain_reg,
          fetch_valid_reg,
          scheduled_reg,
          plan_live_reg,
          pick_live_reg,
          pick_sample_reg,
          scaled_reg,
          scaled_live_reg,
          held_reg,
          tail_reg,
          host_read_reg,
          tag_reg[0]
        }
    }
    )
);
