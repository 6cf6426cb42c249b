`include "rqc_defs.vh"

// Program RAM and scratchpad with their port arbitration
//
// Both are single-port 32-bit RAMs. The core's port always wins (fetch on the
// program RAM, the pipeline on the scratchpad), then the host's write engine,
// then its read engine, so a host write and read of one word in one cycle
// see the write first. The core's read data is held in a register of its own
// because host reads in later cycles move the RAM output. Each RAM and its
// hold register sit behind a clock gate that opens in a select cycle and the
// cycle after it.
module rqc_host_mem (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        test_mode,
    // Program fetch
    input  wire                        prog_rd_en,
    input  wire [`RQC_PROG_ADDR_W-1:0] prog_rd_addr,
    output wire [                31:0] prog_rd_data,
    // Pipeline scratchpad port
    input  wire                        spad_req,
    input  wire                        spad_we,
    input  wire [`RQC_SPAD_ADDR_W-1:0] spad_addr,
    input  wire [                31:0] spad_wdata,
    output wire [                31:0] spad_rdata,
    // Host write engine
    input  wire                        wr_req,
    input  wire                        wr_spad,
    input  wire                        wr_we,
    input  wire [`RQC_PROG_ADDR_W-1:0] wr_addr,
    input  wire [                31:0] wr_wdata,
    output wire                        wr_gnt,
    // Host read engine
    input  wire                        rd_req,
    input  wire                        rd_spad,
    input  wire [`RQC_PROG_ADDR_W-1:0] rd_addr,
    output wire                        rd_gnt,
    // Host read data, the cycle after a granted read
    output wire [                31:0] host_prog_rdata,
    output wire [                31:0] host_spad_rdata
);

  // Arbitration
  wire wr_prog_gnt = wr_req && !wr_spad && !prog_rd_en;
  wire wr_spad_gnt = wr_req && wr_spad && !spad_req;
  wire rd_prog_gnt = rd_req && !rd_spad && !prog_rd_en && !(wr_req && !wr_spad);
  wire rd_spad_gnt = rd_req && rd_spad && !spad_req && !(wr_req && wr_spad);

  assign wr_gnt = wr_prog_gnt || wr_spad_gnt;
  assign rd_gnt = rd_prog_gnt || rd_spad_gnt;

  // Program RAM
  reg                         prog_cs;
  reg                         prog_we;
  reg  [`RQC_PROG_ADDR_W-1:0] prog_addr;
  wire [                31:0] prog_ram_rdata;

  always @(*) begin
    prog_cs   = prog_rd_en || wr_prog_gnt || rd_prog_gnt;
    prog_we   = 1'b0;
    prog_addr = rd_addr;
    if (prog_rd_en) begin
      prog_addr = prog_rd_addr;
    end else if (wr_prog_gnt) begin
      prog_we   = wr_we;
      prog_addr = wr_addr;
    end
  end

  wire prog_clk;

  rqc_ram_clock_gate u_prog_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .cs       (prog_cs),
      .gclk     (prog_clk)
  );

  rqc_ram_sp #(
      .DEPTH(`RQC_PROG_DEPTH),
      .WIDTH(32)
  ) u_prog_ram (
      .clk  (prog_clk),
      .cs   (prog_cs),
      .we   (prog_we),
      .addr (prog_addr),
      .wdata(wr_wdata),
      .rdata(prog_ram_rdata)
  );

  // Scratchpad RAM
  reg                         spad_cs;
  reg                         spad_ram_we;
  reg  [`RQC_SPAD_ADDR_W-1:0] spad_ram_addr;
  reg  [                31:0] spad_ram_wdata;
  wire [                31:0] spad_ram_rdata;

  always @(*) begin
    spad_cs        = spad_req || wr_spad_gnt || rd_spad_gnt;
    spad_ram_we    = 1'b0;
    spad_ram_addr  = rd_addr[`RQC_SPAD_ADDR_W-1:0];
    spad_ram_wdata = wr_wdata;
    if (spad_req) begin
      spad_ram_we    = spad_we;
      spad_ram_addr  = spad_addr;
      spad_ram_wdata = spad_wdata;
    end else if (wr_spad_gnt) begin
      spad_ram_we   = wr_we;
      spad_ram_addr = wr_addr[`RQC_SPAD_ADDR_W-1:0];
    end
  end

  wire spad_clk;

  rqc_ram_clock_gate u_spad_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .cs       (spad_cs),
      .gclk     (spad_clk)
  );

  rqc_ram_sp #(
      .DEPTH(`RQC_SPAD_DEPTH),
      .WIDTH(32)
  ) u_spad_ram (
      .clk  (spad_clk),
      .cs   (spad_cs),
      .we   (spad_ram_we),
      .addr (spad_ram_addr),
      .wdata(spad_ram_wdata),
      .rdata(spad_ram_rdata)
  );

  // Core-side read hold
  reg        fetch_d1_reg;
  reg        spad_rd_d1_reg;
  reg [31:0] fetch_hold_reg;
  reg [31:0] spad_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_d1_reg   <= 1'b0;
      spad_rd_d1_reg <= 1'b0;
    end else begin
      fetch_d1_reg   <= prog_rd_en;
      spad_rd_d1_reg <= spad_req && !spad_we;
    end
  end

  always @(posedge prog_clk) begin
    if (fetch_d1_reg) begin
      fetch_hold_reg <= prog_ram_rdata;
    end
  end

  always @(posedge spad_clk) begin
    if (spad_rd_d1_reg) begin
      spad_hold_reg <= spad_ram_rdata;
    end
  end

  assign prog_rd_data    = fetch_d1_reg ? prog_ram_rdata : fetch_hold_reg;
  assign spad_rdata      = spad_rd_d1_reg ? spad_ram_rdata : spad_hold_reg;
  assign host_prog_rdata = prog_ram_rdata;
  assign host_spad_rdata = spad_ram_rdata;

endmodule
