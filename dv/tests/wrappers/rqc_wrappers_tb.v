// Wrapper test top: the RAM sizes the design maps and one clock gate
module rqc_wrappers_tb (
    input  wire         clk,
    input  wire         rst,
    // single-port RAMs
    input  wire [  5:0] sp_cs,
    input  wire [  5:0] sp_we,
    input  wire [ 13:0] sp_addr,
    input  wire [255:0] sp_wdata,
    output wire [127:0] env_rdata,
    output wire [255:0] optable_rdata,
    output wire [ 31:0] prog_rdata,
    output wire [ 31:0] spad_rdata,
    output wire [ 31:0] hist_rdata,
    output wire [ 63:0] small_rdata,
    // 1R1W RAM
    input  wire         rd_en,
    input  wire [  4:0] rd_addr,
    output wire [127:0] rd_data,
    input  wire         wr_en,
    input  wire [  4:0] wr_addr,
    input  wire [127:0] wr_data,
    // clock gate
    input  wire         gate_en,
    input  wire         gate_test_en,
    output wire         gclk,
    output wire [  7:0] source_count,
    output wire [  7:0] gated_capture,
    output wire [  7:0] gated_count
);

  localparam SP_ENV = 0;
  localparam SP_OPTABLE = 1;
  localparam SP_PROG = 2;
  localparam SP_SPAD = 3;
  localparam SP_HIST = 4;
  localparam SP_SMALL = 5;

  reg [7:0] source_count_reg;
  reg [7:0] gated_capture_reg;
  reg [7:0] gated_count_reg;

  // Single-port RAMs
  rqc_ram_sp #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_env (
      .clk  (clk),
      .cs   (sp_cs[SP_ENV]),
      .we   (sp_we[SP_ENV]),
      .addr (sp_addr[7:0]),
      .wdata(sp_wdata[127:0]),
      .rdata(env_rdata)
  );

  rqc_ram_sp #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_optable (
      .clk  (clk),
      .cs   (sp_cs[SP_OPTABLE]),
      .we   (sp_we[SP_OPTABLE]),
      .addr (sp_addr[7:0]),
      .wdata(sp_wdata),
      .rdata(optable_rdata)
  );

  rqc_ram_sp #(
      .DEPTH(16384),
      .WIDTH(32)
  ) u_prog (
      .clk  (clk),
      .cs   (sp_cs[SP_PROG]),
      .we   (sp_we[SP_PROG]),
      .addr (sp_addr),
      .wdata(sp_wdata[31:0]),
      .rdata(prog_rdata)
  );

  rqc_ram_sp #(
      .DEPTH(1024),
      .WIDTH(32)
  ) u_spad (
      .clk  (clk),
      .cs   (sp_cs[SP_SPAD]),
      .we   (sp_we[SP_SPAD]),
      .addr (sp_addr[9:0]),
      .wdata(sp_wdata[31:0]),
      .rdata(spad_rdata)
  );

  rqc_ram_sp #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_hist (
      .clk  (clk),
      .cs   (sp_cs[SP_HIST]),
      .we   (sp_we[SP_HIST]),
      .addr (sp_addr[8:0]),
      .wdata(sp_wdata[31:0]),
      .rdata(hist_rdata)
  );

  rqc_ram_sp #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_small (
      .clk  (clk),
      .cs   (sp_cs[SP_SMALL]),
      .we   (sp_we[SP_SMALL]),
      .addr (sp_addr[5:0]),
      .wdata(sp_wdata[63:0]),
      .rdata(small_rdata)
  );

  // 1R1W RAM
  rqc_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(128)
  ) u_queue (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Clock gate
  rqc_clock_gate u_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(gate_test_en),
      .gclk   (gclk)
  );

  always @(posedge clk) begin
    if (rst) begin
      source_count_reg <= 8'd0;
    end else begin
      source_count_reg <= source_count_reg + 8'd1;
    end
  end

  // A gated flop must see the value source_count_reg held before the edge
  always @(posedge gclk) begin
    if (rst) begin
      gated_count_reg <= 8'd0;
    end else begin
      gated_count_reg <= gated_count_reg + 8'd1;
    end
    gated_capture_reg <= source_count_reg;
  end

  assign source_count  = source_count_reg;
  assign gated_capture = gated_capture_reg;
  assign gated_count   = gated_count_reg;

endmodule
