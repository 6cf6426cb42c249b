// Concurrent twins of the gating proof's properties and assumptions
module rqc_power_formal_twin (
    input logic        clk,
    input logic        rst_n,
    input logic        core_rst_n,
    input logic        test_mode,
    input logic        gate_force,
    input logic        copy_busy,
    input logic [23:0] lane_wake_next,
    input logic [23:0] lane_busy,
    input logic        lmem_req,
    input logic [ 6:0] lmem_sel,
    input logic [23:0] lane_clk,
    input logic [23:0] lane_en
);

  localparam int LANES = 24;
  localparam logic [LANES-1:0] FLUX_LANES = 24'h3f_ffc0;

  // Lane of a lane memory select, from the select table
  function automatic logic [LANES-1:0] select_lane(logic [6:0] sel);
    logic [LANES-1:0] lanes;
    lanes = '0;
    if (sel < 32) begin
      lanes[sel/8] = 1'b1;
    end else if (sel < 64) begin
      lanes[4+(sel-32)/16] = 1'b1;
    end else if (sel < 80) begin
      lanes[6+(sel-64)] = 1'b1;
    end else if (sel < 96) begin
      lanes[22+(sel-80)/8] = 1'b1;
    end
    return lanes;
  endfunction

  // Checks start with the first reset, since state before it is random
  logic seen_reset;
  logic checking;

  initial begin
    seen_reset = 1'b0;
    checking   = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
    checking <= seen_reset;
  end

  // Host access windows, dropped by a reset
  wire  [LANES-1:0] request_lanes = lmem_req ? select_lane(lmem_sel) : '0;
  logic [LANES-1:0] request1;
  logic [LANES-1:0] request2;

  always @(posedge clk) begin
    if (!rst_n) begin
      request1 <= '0;
      request2 <= '0;
    end else begin
      request1 <= request_lanes;
      request2 <= request1;
    end
  end

  // Wake of the cycle, asked for a cycle ahead and dropped by either reset
  logic [LANES-1:0] lane_wake;

  always @(posedge clk) begin
    lane_wake <= (rst_n && core_rst_n) ? lane_wake_next : '0;
  end

  // Gated edges on each lane clock, as one toggle per lane
  wire  [LANES-1:0] toggles;
  logic [LANES-1:0] toggles_before;
  logic [LANES-1:0] pass_before;

  for (genvar n = 0; n < LANES; n++) begin : g_lane
    logic edge_toggle;

    initial edge_toggle = 1'b0;

    always @(posedge lane_clk[n]) begin
      edge_toggle <= ~edge_toggle;
    end

    assign toggles[n] = edge_toggle;
  end

  // The previous cycle is kept in flops, because Verilator takes $past of a
  // variable declared inside a generate loop from another iteration.
  always @(posedge clk) begin
    toggles_before <= toggles;
    pass_before    <= lane_en | {LANES{test_mode}};
  end

  // Gating safety
  a_wake :
  assert property (@(posedge clk) disable iff (!seen_reset) (lane_wake & ~lane_en) == '0)
  else $error("lane gated while an event is due");

  a_busy :
  assert property (@(posedge clk) disable iff (!seen_reset) (lane_busy & ~lane_en) == '0)
  else $error("busy lane gated");

  a_memory :
  assert property (@(posedge clk) disable iff (!seen_reset)
      ((request_lanes | request1 | request2) & ~lane_en) == '0)
  else $error("lane gated during a host access");

  a_reset :
  assert property (@(posedge clk) disable iff (!seen_reset) !rst_n || !core_rst_n |-> lane_en == '1)
  else $error("a gate closed during a reset");

  a_force :
  assert property (@(posedge clk) disable iff (!seen_reset) gate_force |-> lane_en == '1)
  else $error("a gate closed under GATE_FORCE");

  a_copy :
  assert property (@(posedge clk) disable iff (!seen_reset) copy_busy |-> (FLUX_LANES & ~lane_en) == '0)
  else $error("a flux gate closed during a commit copy");

  // A lane clock edge passes exactly when the enable or test mode was high
  a_gate :
  assert property (@(posedge clk) disable iff (!checking) (toggles ^ toggles_before) == pass_before)
  else $error("lane clock edges %06x against enables %06x", toggles ^ toggles_before, pass_before);

endmodule

bind rqc_power rqc_power_formal_twin u_power_formal_twin (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_rst_n    (core_rst_n),
    .test_mode     (test_mode),
    .gate_force    (gate_force),
    .copy_busy     (copy_busy),
    .lane_wake_next(lane_wake_next),
    .lane_busy     (lane_busy),
    .lmem_req      (lmem_req),
    .lmem_sel      (lmem_sel),
    .lane_clk      (lane_clk),
    .lane_en       (lane_en)
);
