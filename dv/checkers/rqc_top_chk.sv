// Top-level invariants across units
module rqc_top_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        copy_busy,
    input wire        timeline_empty,
    input wire [23:0] lane_busy,
    input wire        results_busy,
    input wire [23:0] q_valid,
    input wire [15:0] version
);

  // No pulse or window mixes versions: nothing is queued, playing or on its
  // way to the result registers while the commit copy runs, and issue writes
  // no event during it
  a_copy_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_busy |-> timeline_empty && lane_busy == 0 && !results_busy && q_valid == 0);

  // The version moves only at the end of a copy
  a_version_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && version != $past(
      version
  ) |-> $past(
      copy_busy
  ));

endmodule

bind rqc_top rqc_top_chk u_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .copy_busy     (copy_busy),
    .timeline_empty(timeline_empty),
    .lane_busy     (lane_busy),
    .results_busy  (results_busy),
    .q_valid       (q_valid),
    .version       (version)
);
