// Cover points of the top level
`include "rqc_defs.vh"
module rqc_top_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       core_rst_n,
    input logic       run_pulse,
    input logic       commit_pending,
    input logic       copy_busy,
    input logic [1:0] acq_busy
);

  cp_top_commit_mid_window :
  cover property (@(posedge clk) rst_n && core_rst_n && commit_pending && |acq_busy);

  cp_top_run_during_copy :
  cover property (@(posedge clk) rst_n && run_pulse && copy_busy);

  cp_top_core_reset_during_copy :
  cover property (@(posedge clk) rst_n && !core_rst_n && copy_busy);

endmodule

bind rqc_top rqc_top_cover u_top_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_rst_n    (core_rst_n),
    .run_pulse     (run_pulse),
    .commit_pending(commit_pending),
    .copy_busy     (copy_busy),
    .acq_busy      (lane_busy[`RQC_LANE_ACQ0+:`RQC_NUM_ACQ_LINES])
);
