// Gate-enable and register-bus assertions for the power manager
module rqc_power_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        core_rst_n,
    input logic        gate_force,
    input logic        copy_busy,
    input logic [23:0] lane_wake_next,
    input logic [23:0] lane_busy,
    input logic        lmem_req,
    input logic [ 6:0] lmem_sel,
    input logic [23:0] lane_en,
    input logic        rb_pwr_req,
    input logic        rb_pwr_ack
);

  // Lane of a lane memory select, from the selects' table
  function automatic int sel_lane(logic [6:0] sel);
    if (sel < 64) begin
      int tone = sel >> 1;
      return tone < 16 ? tone / 4 : 4 + (tone - 16) / 8;
    end
    if (sel < 80) return 6 + (sel - 64);
    if (sel < 96) return 22 + (sel - 80) / 8;
    return -1;
  endfunction

  // The timeline asks for the wake a cycle ahead, and either reset drops it
  logic [23:0] lane_wake;

  always_ff @(posedge clk) begin
    lane_wake <= (rst_n && core_rst_n) ? lane_wake_next : '0;
  end

  // Never gated while an event is presented or the lane is busy
  a_wake_opens :
  assert property (@(posedge clk) (lane_wake & ~lane_en) == '0)
  else $error("lane gated while an event is presented");

  a_busy_opens :
  assert property (@(posedge clk) (lane_busy & ~lane_en) == '0)
  else $error("busy lane gated");

  // Every gate open during either reset and under GATE_FORCE
  a_reset_opens :
  assert property (@(posedge clk) !rst_n || !core_rst_n || gate_force |-> &lane_en)
  else $error("a gate closed during reset or GATE_FORCE");

  a_copy_opens_flux :
  assert property (@(posedge clk) copy_busy |-> &lane_en[21:6])
  else $error("a flux gate closed during a commit copy");

  // A host access opens its lane for the request cycle and two more
  for (genvar n = 0; n < 24; n++) begin : g_lane
    a_memory_opens :
    assert property (@(posedge clk) disable iff (!rst_n) lmem_req && sel_lane(
        lmem_sel
    ) == n |-> lane_en[n] ##1 lane_en[n] ##1 lane_en[n])
    else $error("lane %0d gated during a host access", n);
  end

  // Register bus
  a_rb_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_pwr_req |=> rb_pwr_ack)
  else $error("register bus request not acknowledged in one cycle");

  a_rb_no_stray_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && rb_pwr_ack |-> $past(
      rb_pwr_req
  ))
  else $error("register bus acknowledge without a request");

endmodule

bind rqc_power rqc_power_chk u_power_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_rst_n    (core_rst_n),
    .gate_force    (gate_force),
    .copy_busy     (copy_busy),
    .lane_wake_next(lane_wake_next),
    .lane_busy     (lane_busy),
    .lmem_req      (lmem_req),
    .lmem_sel      (lmem_sel),
    .lane_en       (lane_en),
    .rb_pwr_req    (rb_pwr_req),
    .rb_pwr_ack    (rb_pwr_ack)
);
