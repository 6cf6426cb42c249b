// Cover points of the calibration bank
`include "rqc_defs.vh"
module rqc_calib_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         rb_cal_req,
    input logic         rb_we,
    input logic [ 19:0] rb_addr,
    input logic         commit_pending,
    input logic         core_running,
    input logic         issue_at_shot,
    input logic         timeline_drained,
    input logic         copy_busy,
    input logic         copy_start,
    input logic         shadow_write,
    input logic [  7:0] rb_wstrb,
    input logic [ 15:0] disc_mode,
    input logic [255:0] disc2_cos,
    input logic [255:0] disc2_sin,
    input logic [511:0] disc2_thr
);

  wire shadow_or_table = rb_addr[19:11] == 9'(`RQC_BASE_CAL_SHADOW >> 11) ||
      rb_addr[19:13] == 7'(`RQC_BASE_OPTABLE >> 13);

  cp_calib_commit_not_drained :
  cover property (@(posedge clk) rst_n && commit_pending && !timeline_drained);

  cp_calib_commit_at_shot :
  cover property (@(posedge clk) rst_n && copy_start && core_running && issue_at_shot);

  cp_calib_write_held :
  cover property (@(posedge clk) rst_n && rb_cal_req && rb_we && shadow_or_table && copy_busy);

  cp_calib_write_at_copy_start :
  cover property (@(posedge clk) rst_n && copy_start && shadow_write);

  // Three-state registers
  wire disc_write = rb_cal_req && rb_we && rb_addr[19:11] == 9'(`RQC_BASE_CAL_SHADOW >> 11) &&
      (rb_addr[10:0] == `RQC_CAL_DISC_MODE || rb_addr[10:7] == 4'(`RQC_CAL_DISC2 >> 7));

  logic disc_out_of_reset;
  logic [15:0] disc_mode_last;
  logic [1023:0] disc2_last;

  always_ff @(posedge clk) begin
    disc_out_of_reset <= rst_n;
    disc_mode_last    <= disc_mode;
    disc2_last        <= {disc2_thr, disc2_sin, disc2_cos};
  end

  cp_calib_disc_partial_write :
  cover property (@(posedge clk) rst_n && disc_write && rb_wstrb != 8'hFF && rb_wstrb != 8'h00);

  cp_calib_disc_change :
  cover property (@(posedge clk) rst_n && disc_out_of_reset &&
      (disc_mode != disc_mode_last || {disc2_thr, disc2_sin, disc2_cos} != disc2_last));

endmodule

bind rqc_calib_bank rqc_calib_cover u_calib_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rb_cal_req      (rb_cal_req),
    .rb_we           (rb_we),
    .rb_addr         (rb_addr),
    .commit_pending  (commit_pending),
    .core_running    (core_running),
    .issue_at_shot   (issue_at_shot),
    .timeline_drained(timeline_drained),
    .copy_busy       (copy_busy),
    .copy_start      (u_table.copy_start),
    .shadow_write    (u_regs.wr_en || u_table.host_wr_en),
    .rb_wstrb        (rb_wstrb),
    .disc_mode       (disc_mode),
    .disc2_cos       (disc2_cos),
    .disc2_sin       (disc2_sin),
    .disc2_thr       (disc2_thr)
);
