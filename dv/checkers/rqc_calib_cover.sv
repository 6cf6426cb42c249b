// Cover points of the calibration bank
`include "rqc_defs.vh"
module rqc_calib_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        rb_cal_req,
    input logic        rb_we,
    input logic [19:0] rb_addr,
    input logic        commit_pending,
    input logic        core_running,
    input logic        issue_at_shot,
    input logic        timeline_drained,
    input logic        copy_busy,
    input logic        copy_start,
    input logic        shadow_write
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
    .shadow_write    (u_regs.wr_en || u_table.host_wr_en)
);
