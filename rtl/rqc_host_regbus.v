`include "rqc_defs.vh"

// Register bus master shared by the host write and read engines
//
// One access is outstanding at a time. When both engines ask in the same
// cycle the write goes first, so a read of the same register returns the
// written value. The bus fields are registers loaded at the request and held
// until the target's acknowledge, behind a clock gate that opens for a
// request while the bus is free.
module rqc_host_regbus (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       test_mode,
    // Write engine
    input  wire                       wr_req,
    input  wire [                1:0] wr_target,
    input  wire [`RQC_AXI_ADDR_W-1:3] wr_addr,
    input  wire [               63:0] wr_wdata,
    input  wire [                7:0] wr_wstrb,
    output wire                       wr_done,
    // Read engine
    input  wire                       rd_req,
    input  wire [                1:0] rd_target,
    input  wire [`RQC_AXI_ADDR_W-1:3] rd_addr,
    output wire                       rd_done,
    output reg  [               63:0] rd_rdata,
    // Register bus
    output wire                       rb_cal_req,
    output wire                       rb_res_req,
    output wire                       rb_tl_req,
    output wire                       rb_pwr_req,
    output wire                       rb_we,
    output wire [`RQC_AXI_ADDR_W-1:0] rb_addr,
    output wire [               63:0] rb_wdata,
    output wire [                7:0] rb_wstrb,
    input  wire                       rb_cal_ack,
    input  wire [               63:0] rb_cal_rdata,
    input  wire                       rb_res_ack,
    input  wire [               63:0] rb_res_rdata,
    input  wire                       rb_tl_ack,
    input  wire [               63:0] rb_tl_rdata,
    input  wire                       rb_pwr_ack,
    input  wire [               63:0] rb_pwr_rdata
);

  reg                        busy_reg;
  reg  [                3:0] wr_select_reg;
  reg  [                3:0] rd_select_reg;
  reg  [                1:0] target_reg;
  reg  [                3:0] req_reg;
  reg                        we_reg;
  reg  [`RQC_AXI_ADDR_W-1:3] addr_reg;
  reg  [               63:0] wdata_reg;
  reg  [                7:0] wstrb_reg;

  reg                        ack;

  wire                       launch_wr = !busy_reg && wr_req;
  wire                       launch_rd = !busy_reg && !wr_req && rd_req;
  wire [                1:0] launch_target = launch_wr ? wr_target : rd_target;
  wire [                3:0] target_acks = {rb_pwr_ack, rb_tl_ack, rb_res_ack, rb_cal_ack};

  // Acknowledge of the addressed target
  always @(*) begin
    case (target_reg)
      `RQC_HP_RB_CAL: begin
        ack      = rb_cal_ack;
        rd_rdata = rb_cal_rdata;
      end
      `RQC_HP_RB_RES: begin
        ack      = rb_res_ack;
        rd_rdata = rb_res_rdata;
      end
      `RQC_HP_RB_TL: begin
        ack      = rb_tl_ack;
        rd_rdata = rb_tl_rdata;
      end
      default: begin
        ack      = rb_pwr_ack;
        rd_rdata = rb_pwr_rdata;
      end
    endcase
  end

  // Outstanding access
  // The owner and target are also kept as one-hot selects, empty while the
  // bus is free, so a target's acknowledge reaches the engines through one
  // AND-OR instead of the target mux.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      wr_select_reg <= 4'd0;
      rd_select_reg <= 4'd0;
      target_reg    <= `RQC_HP_RB_CAL;
      req_reg       <= 4'd0;
    end else begin
      req_reg <= 4'd0;
      if (launch_wr || launch_rd) begin
        busy_reg                     <= 1'b1;
        wr_select_reg[launch_target] <= launch_wr;
        rd_select_reg[launch_target] <= launch_rd;
        target_reg                   <= launch_target;
        req_reg[launch_target]       <= 1'b1;
      end else if (busy_reg && ack) begin
        busy_reg      <= 1'b0;
        wr_select_reg <= 4'd0;
        rd_select_reg <= 4'd0;
      end
    end
  end

  // Bus fields
  always @(posedge clk) begin
    if (!rst_n) begin
      we_reg <= 1'b0;
    end else if (launch_wr || launch_rd) begin
      we_reg <= launch_wr;
    end
  end

  wire field_en = ~busy_reg & (wr_req | rd_req);
  wire field_clk;

  rqc_clock_gate u_field_gate (
      .clk    (clk),
      .en     (field_en),
      .test_en(test_mode),
      .gclk   (field_clk)
  );

  always @(posedge field_clk) begin
    if (launch_wr) begin
      addr_reg  <= wr_addr;
      wdata_reg <= wr_wdata;
      wstrb_reg <= wr_wstrb;
    end else if (launch_rd) begin
      addr_reg <= rd_addr;
    end
  end

  assign wr_done    = |(wr_select_reg & target_acks);
  assign rd_done    = |(rd_select_reg & target_acks);

  assign rb_cal_req = req_reg[`RQC_HP_RB_CAL];
  assign rb_res_req = req_reg[`RQC_HP_RB_RES];
  assign rb_tl_req  = req_reg[`RQC_HP_RB_TL];
  assign rb_pwr_req = req_reg[`RQC_HP_RB_PWR];
  assign rb_we      = we_reg;
  assign rb_addr    = {addr_reg, 3'b000};
  assign rb_wdata   = wdata_reg;
  assign rb_wstrb   = wstrb_reg;

endmodule
