// Cover points of readout, per feedline
`include "rqc_defs.vh"
module rqc_readout_cover (
    input logic        clk,
    input logic        core_rst_n,
    input logic [ 7:0] win_valid,
    input logic [95:0] win_len,
    input logic [ 7:0] win_late,
    input logic [ 7:0] win_gap,
    input logic [ 7:0] res_valid,
    input logic [ 7:0] res_late,
    input logic [ 7:0] res_gap,
    input logic [ 7:0] res_leaked,
    input logic [ 7:0] disc_mode,
    input logic        busy
);

  // Window starts by length, muted ones left out. A length field below the
  // floor runs as 32 samples.
  logic [7:0] start_min;
  logic [7:0] start_max;

  always_comb begin
    for (int t = 0; t < 8; t++) begin
      start_min[t] = win_valid[t] && !win_late[t] && !win_gap[t] &&
          win_len[12*t+:12] <= 12'(`RQC_WIN_LEN_MIN);
      start_max[t] = win_valid[t] && !win_late[t] && !win_gap[t] && win_len[12*t+:12] == 12'd4095;
    end
  end

  cp_readout_min_window :
  cover property (@(posedge clk) core_rst_n && start_min != '0);

  cp_readout_max_window :
  cover property (@(posedge clk) core_rst_n && start_max != '0);

  cp_readout_muted_window :
  cover property (@(posedge clk) core_rst_n && |(res_valid & (res_late | res_gap)));

  cp_readout_reset_in_window :
  cover property (@(posedge clk) !core_rst_n && busy);

  cp_readout_eight_ends :
  cover property (@(posedge clk) core_rst_n && &res_valid);

  cp_readout_leaked :
  cover property (@(posedge clk) core_rst_n && |(res_valid & res_leaked));

  cp_readout_muted_three_state :
  cover property (@(posedge clk) core_rst_n && |(res_valid & (res_late | res_gap) & disc_mode));

  cp_readout_modes_together :
  cover property (@(posedge clk) core_rst_n && |(res_valid & ~res_late & ~res_gap & disc_mode) &&
      |(res_valid & ~res_late & ~res_gap & ~disc_mode));

endmodule

// A three-state window on the boundary between states 0 and 2, decided in
// the cycle after the join
module rqc_discriminator_cover (
    input logic        clk,
    input logic        join_products,
    input logic        three_state_reg,
    input logic [35:0] e3
);

  logic decided = 1'b0;

  always_ff @(posedge clk) decided <= join_products;

  cp_readout_three_state_tie :
  cover property (@(posedge clk) decided && three_state_reg && e3 == 0);

endmodule

bind rqc_feedline rqc_readout_cover u_readout_cover (
    .clk       (clk),
    .core_rst_n(core_rst_n),
    .win_valid (win_valid),
    .win_len   (win_len),
    .win_late  (win_late),
    .win_gap   (win_gap),
    .res_valid (res_valid),
    .res_late  (res_late),
    .res_gap   (res_gap),
    .res_leaked(res_leaked),
    .disc_mode (disc_mode),
    .busy      (busy)
);

bind rqc_discriminator rqc_discriminator_cover u_discriminator_cover (
    .clk            (clk),
    .join_products  (join_products),
    .three_state_reg(three_state_reg),
    .e3             (e3)
);
