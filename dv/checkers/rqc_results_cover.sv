// Cover points of results and accumulation
`include "rqc_defs.vh"
module rqc_results_cover #(
    parameter int DEPTH   = 32,
    parameter int COUNT_W = 6,
    parameter int SHOTS_W = 16,
    parameter int BIN_W   = 10
) (
    input logic               clk,
    input logic               rst_n,
    input logic               core_rst_n,
    input logic [       15:0] res_valid,
    input logic [       15:0] res_leaked,
    input logic [        5:0] credits_free,
    input logic [COUNT_W-1:0] held,
    input logic               request,
    input logic               request_empty,
    input logic               rb_we,
    input logic [       19:0] rb_addr,
    input logic [SHOTS_W-1:0] shot_count,
    input logic [SHOTS_W-1:0] closed_next,
    input logic               snap_busy,
    input logic               hist_valid,
    input logic               hist_ready,
    input logic               hist_token,
    input logic [  BIN_W-1:0] hist_bin,
    input logic               hist_copy,
    input logic               hist_ternary,
    input logic               cfg_write,
    input logic               shot_in_s
);

  localparam logic [19:0] RECORD_HI = `RQC_BASE_RESULTS + 20'(`RQC_RES_RECORD_HI);

  wire              live = rst_n && core_rst_n;
  wire              shot_closes = closed_next != shot_count;
  wire              bin_counted = hist_valid && hist_ready && !hist_token;

  // The histogram update of the cycle before
  logic             bin_counted_before;
  logic [BIN_W-1:0] bin_before;
  logic             copy_before;

  always_ff @(posedge clk) begin
    bin_counted_before <= rst_n && bin_counted;
    bin_before         <= hist_bin;
    copy_before        <= hist_copy;
  end

  cp_results_fifo_full :
  cover property (@(posedge clk) rst_n && held == COUNT_W'(DEPTH));

  cp_results_empty_pop :
  cover property (@(posedge clk) rst_n && request && !rb_we && request_empty && rb_addr == RECORD_HI);

  cp_results_sixteen_reports :
  cover property (@(posedge clk) live && &res_valid);

  cp_results_no_credit :
  cover property (@(posedge clk) live && credits_free == 6'd0);

  cp_results_shot_close :
  cover property (@(posedge clk) live && shot_closes);

  cp_results_snapshot_running :
  cover property (@(posedge clk) live && snap_busy && shot_closes);

  cp_results_same_bin :
  cover property (@(posedge clk) rst_n && bin_counted && bin_counted_before &&
      hist_bin == bin_before && hist_copy == copy_before);

  cp_results_leaked_report :
  cover property (@(posedge clk) live && |(res_valid & res_leaked));

  cp_results_ternary_top_bin :
  cover property (@(posedge clk) rst_n && bin_counted && hist_ternary &&
      32'(hist_bin) == 32'(`RQC_HIST_TERNARY_BINS - 1));

  cp_results_cfg_write_in_pipeline :
  cover property (@(posedge clk) live && cfg_write && shot_in_s);

endmodule

bind rqc_results rqc_results_cover #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .SHOTS_W(SHOTS_W),
    .BIN_W  (`RQC_HIST_BIN_W)
) u_results_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .core_rst_n   (core_rst_n),
    .res_valid    (res_valid),
    .res_leaked   (res_leaked),
    .credits_free (credits_free),
    .held         (held),
    .request      (request_reg),
    .request_empty(request_empty),
    .rb_we        (rb_we),
    .rb_addr      (rb_addr),
    .shot_count   (shot_count),
    .closed_next  (closed),
    .snap_busy    (u_shot_stats.snap_busy),
    .hist_valid   (u_histogram.upd_valid),
    .hist_ready   (u_histogram.upd_ready),
    .hist_token   (u_histogram.upd_token),
    .hist_bin     (u_histogram.upd_bin),
    .hist_copy    (u_histogram.upd_copy),
    .hist_ternary (u_shot_stats.s_ternary_reg),
    .cfg_write    (hist_cfg_write),
    .shot_in_s    (u_shot_stats.s_valid_reg && !u_shot_stats.s_token_reg)
);
