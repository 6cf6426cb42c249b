`include "rqc_defs.vh"

// Lane clock gates and activity counters
//
// Each lane clock runs while the timeline presents an event to the lane, while
// the lane reports busy, for three cycles from a host access to its memories,
// during either reset, while a commit copy runs (flux lanes, which hold the
// offset on their outputs) and while GATE_FORCE is set. The enable is a plain
// OR of registered inputs, so a request opens the gate in its own cycle. The
// timeline hands us the wake a cycle early, and we register it here.
module rqc_power (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       core_rst_n,
    input  wire                       test_mode,
    input  wire                       gate_force,
    input  wire                       copy_busy,
    input  wire [ `RQC_NUM_LANES-1:0] lane_wake_next,
    input  wire [ `RQC_NUM_LANES-1:0] lane_busy,
    input  wire [ `RQC_NUM_LANES-1:0] lane_start,
    input  wire                       lmem_req,
    input  wire [                6:0] lmem_sel,
    input  wire                       rb_pwr_req,
    input  wire [`RQC_AXI_ADDR_W-1:0] rb_addr,
    output wire                       rb_pwr_ack,
    output wire [               63:0] rb_pwr_rdata,
    output wire [ `RQC_NUM_LANES-1:0] lane_clk,
    output wire [ `RQC_NUM_LANES-1:0] lane_en
);

  localparam LANES = `RQC_NUM_LANES;
  localparam [LANES-1:0] FLUX_LANES = {
    {(LANES - `RQC_LANE_ACQ0) {1'b0}}, {`RQC_NUM_FLUX{1'b1}}, {`RQC_LANE_FLUX0{1'b0}}
  };

  // Lane memory selects
  localparam [6:0] SEL_RO = 7'd32;
  localparam [6:0] SEL_FLUX = 7'd64;
  localparam [6:0] SEL_WEIGHT = 7'd80;
  localparam [6:0] SEL_END = 7'd96;

  localparam [4:0] LANE_RO0 = `RQC_LANE_RO0;
  localparam [4:0] LANE_FLUX0 = `RQC_LANE_FLUX0;
  localparam [4:0] LANE_ACQ0 = `RQC_LANE_ACQ0;

  // Lane of a lane memory select: XY tone envelopes go by tone / 4,
  // readout-drive ones by tone / 8, flux by channel and weights by feedline
  reg [4:0] mem_index;
  reg       mem_hit;
  always @(*) begin
    mem_hit = 1'b1;
    if (lmem_sel < SEL_RO) begin
      mem_index = {3'd0, lmem_sel[4:3]};
    end else if (lmem_sel < SEL_FLUX) begin
      mem_index = LANE_RO0 + {4'd0, lmem_sel[4]};
    end else if (lmem_sel < SEL_WEIGHT) begin
      mem_index = LANE_FLUX0 + {1'b0, lmem_sel[3:0]};
    end else if (lmem_sel < SEL_END) begin
      mem_index = LANE_ACQ0 + {4'd0, lmem_sel[3]};
    end else begin
      mem_index = 5'd0;
      mem_hit   = 1'b0;
    end
  end

  reg [LANES-1:0] mem_lane;
  integer l;
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      mem_lane[l] = mem_hit & (mem_index == l[4:0]);
    end
  end

  // Host access window: the request cycle and the two after it
  reg  [LANES-1:0] mem_hold1_reg;
  reg  [LANES-1:0] mem_hold2_reg;
  wire [LANES-1:0] mem_request = mem_lane & {LANES{lmem_req}};

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_hold1_reg <= {LANES{1'b0}};
      mem_hold2_reg <= {LANES{1'b0}};
    end else begin
      mem_hold1_reg <= mem_request;
      mem_hold2_reg <= mem_hold1_reg;
    end
  end

  // Wake of the cycle, cleared by either reset like the timeline's own copy
  reg [LANES-1:0] wake_reg;

  always @(posedge clk) begin
    if (!rst_n || !core_rst_n) begin
      wake_reg <= {LANES{1'b0}};
    end else begin
      wake_reg <= lane_wake_next;
    end
  end

  // Enables
  // The activity counters are held in reset while rst_n is low, so they count
  // open_lanes, which leaves that term out. That keeps the reset fan-out off
  // their carry chains.
  wire [LANES-1:0] open_lanes = wake_reg | lane_busy | mem_request | mem_hold1_reg |
                                mem_hold2_reg | (FLUX_LANES & {LANES{copy_busy}}) |
                                {LANES{~core_rst_n | gate_force}};
  wire [LANES-1:0] enable = open_lanes | {LANES{~rst_n}};

  genvar n;
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_gate
      rqc_clock_gate u_gate (
          .clk    (clk),
          .en     (enable[n]),
          .test_en(test_mode),
          .gclk   (lane_clk[n])
      );
    end
  endgenerate

  assign lane_en = enable;

  // Activity counters
  rqc_lane_counters #(
      .LANES(LANES),
      .INC_W(1),
      .BASE (`RQC_CSR_ACTIVITY)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .low_inc  (open_lanes | {LANES{test_mode}}),
      .high_inc (lane_start),
      .rb_req   (rb_pwr_req),
      .rb_addr  (rb_addr),
      .rb_ack   (rb_pwr_ack),
      .rb_rdata (rb_pwr_rdata)
  );

endmodule
