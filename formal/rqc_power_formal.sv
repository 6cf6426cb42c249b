`include "rqc_defs.vh"

// Proof harness for lane clock-gating safety in the power manager
module rqc_power_formal (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       core_rst_n,
    input logic                       test_mode,
    input logic                       gate_force,
    input logic                       copy_busy,
    input logic [ `RQC_NUM_LANES-1:0] lane_wake_next,
    input logic [ `RQC_NUM_LANES-1:0] lane_busy,
    input logic [ `RQC_NUM_LANES-1:0] lane_start,
    input logic                       lmem_req,
    input logic [`RQC_LMEM_SEL_W-1:0] lmem_sel,
    input logic                       rb_pwr_req,
    input logic [`RQC_AXI_ADDR_W-1:0] rb_addr
);

  localparam int LANES = `RQC_NUM_LANES;

  logic [LANES-1:0] lane_clk;
  logic [LANES-1:0] lane_en;

  // Outputs outside the proof
  // verilator lint_off UNUSEDSIGNAL
  logic             rb_pwr_ack;
  logic [     63:0] rb_pwr_rdata;
  // verilator lint_on UNUSEDSIGNAL

  rqc_power dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_rst_n    (core_rst_n),
      .test_mode     (test_mode),
      .gate_force    (gate_force),
      .copy_busy     (copy_busy),
      .lane_wake_next(lane_wake_next),
      .lane_busy     (lane_busy),
      .lane_start    (lane_start),
      .lmem_req      (lmem_req),
      .lmem_sel      (lmem_sel),
      .rb_pwr_req    (rb_pwr_req),
      .rb_addr       (rb_addr),
      .rb_pwr_ack    (rb_pwr_ack),
      .rb_pwr_rdata  (rb_pwr_rdata),
      .lane_clk      (lane_clk),
      .lane_en       (lane_en)
  );

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Lane of a lane memory select, from the select table
  function automatic logic [LANES-1:0] select_lane(logic [`RQC_LMEM_SEL_W-1:0] sel);
    logic [LANES-1:0] lanes;
    lanes = '0;
    if (sel < 32) begin
      lanes[`RQC_LANE_XY0+sel/8] = 1'b1;
    end else if (sel < 64) begin
      lanes[`RQC_LANE_RO0+(sel-32)/16] = 1'b1;
    end else if (sel < 80) begin
      lanes[`RQC_LANE_FLUX0+(sel-64)] = 1'b1;
    end else if (sel < 96) begin
      lanes[`RQC_LANE_ACQ0+(sel-80)/8] = 1'b1;
    end
    return lanes;
  endfunction

  // Host access windows, dropped by a reset
  wire  [LANES-1:0] request = lmem_req ? select_lane(lmem_sel) : '0;
  logic [LANES-1:0] request1_reg;
  logic [LANES-1:0] request2_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request1_reg <= '0;
      request2_reg <= '0;
    end else begin
      request1_reg <= request;
      request2_reg <= request1_reg;
    end
  end

  // Wake of the cycle, asked for a cycle ahead and dropped by either reset
  logic [LANES-1:0] wake_reg;

  always_ff @(posedge clk) begin
    wake_reg <= (rst_n && core_rst_n) ? lane_wake_next : '0;
  end

  // Flux lanes
  localparam logic [LANES-1:0] FLUX_LANES = LANES'({`RQC_NUM_FLUX{1'b1}}) << `RQC_LANE_FLUX0;

  // Gating safety
  always_ff @(posedge clk) begin
    if (started_reg) begin
      a_wake : assert ((wake_reg & ~lane_en) == '0);
      a_busy : assert ((lane_busy & ~lane_en) == '0);
      a_memory : assert (((request | request1_reg | request2_reg) & ~lane_en) == '0);
      a_reset : assert ((rst_n && core_rst_n) || lane_en == '1);
      a_force : assert (!gate_force || lane_en == '1);
      a_copy : assert (!copy_busy || (FLUX_LANES & ~lane_en) == '0);
      a_gate : assert (lane_clk == (lane_en | {LANES{test_mode}}));
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (started_reg) begin
      c_gated : cover (rst_n && core_rst_n && lane_clk == '0);
      c_memory_tail :
      cover (rst_n && request2_reg[`RQC_LANE_ACQ0+1] && lane_en == (1 << (`RQC_LANE_ACQ0 + 1)));
    end
  end

endmodule
