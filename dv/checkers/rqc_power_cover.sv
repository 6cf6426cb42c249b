// Cover points of the power manager
module rqc_power_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        core_rst_n,
    input logic        test_mode,
    input logic        gate_force,
    input logic [23:0] lane_wake_next,
    input logic [23:0] lane_busy,
    input logic [23:0] lane_start,
    input logic        lmem_req,
    input logic [ 6:0] lmem_sel,
    input logic [23:0] lane_en
);

  // Lane of a lane memory select
  function automatic int sel_lane(logic [6:0] sel);
    if (sel < 32) return sel[4:3];
    if (sel < 64) return 4 + sel[4];
    if (sel < 80) return 6 + sel[3:0];
    if (sel < 96) return 22 + sel[3];
    return -1;
  endfunction

  // Wake of the cycle and of the cycle before
  logic [23:0] lane_wake;
  logic [23:0] wake_before;

  always_ff @(posedge clk) begin
    lane_wake   <= (rst_n && core_rst_n) ? lane_wake_next : '0;
    wake_before <= lane_wake;
  end

  cp_power_event_inside_wake :
  cover property (@(posedge clk) rst_n && core_rst_n && |(lane_start & ~wake_before));

  cp_power_reset_open :
  cover property (@(posedge clk) (!rst_n || !core_rst_n) && &lane_en);

  // The lane is open for the access alone, with no event or busy flag
  int   access_lane;
  logic host_only;

  always_comb begin
    access_lane = sel_lane(lmem_sel);
    host_only = access_lane >= 0 && lane_en[access_lane] && !lane_wake[access_lane] &&
        !lane_busy[access_lane];
  end

  cp_power_host_open :
  cover property (@(posedge clk) rst_n && core_rst_n && !gate_force && lmem_req && host_only);

  // test_mode opens the clock gates through their test enable, not lane_en
  cp_power_force_open :
  cover property (@(posedge clk) rst_n && core_rst_n && (gate_force && &lane_en || test_mode));

endmodule

bind rqc_power rqc_power_cover u_power_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_rst_n    (core_rst_n),
    .test_mode     (test_mode),
    .gate_force    (gate_force),
    .lane_wake_next(lane_wake_next),
    .lane_busy     (lane_busy),
    .lane_start    (lane_start),
    .lmem_req      (lmem_req),
    .lmem_sel      (lmem_sel),
    .lane_en       (lane_en)
);
