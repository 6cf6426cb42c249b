`include "rqc_defs.vh"

// Lane memory bus master with the wide-word holding registers
//
// Envelope and weight RAMs are 128 bits wide with no write mask, so we merge
// host beats into one holding register per window kind (tone envelope, flux
// envelope, weight) and write the whole word when the beat with its high half
// arrives. Reads go out on the same bus one at a time. The data the lanes
// return two cycles after the request is ORed here and registered, so the read
// engine sees it four cycles after the grant. A write beat always wins the
// bus over a read in the same cycle. The holding registers and the bus fields
// sit behind one clock gate that opens for a beat or a read request, and the
// read data register behind one that opens when read data arrives.
module rqc_host_lmem #(
    parameter TONE_LINES = 6
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   test_mode,
    // Write engine
    input  wire                                   wr_valid,
    input  wire [            `RQC_LMEM_SEL_W-1:0] wr_sel,
    input  wire [           `RQC_LMEM_ADDR_W-1:0] wr_addr,
    input  wire                                   wr_half,
    input  wire [                           63:0] wr_data,
    input  wire [                            7:0] wr_strb,
    // Read engine
    input  wire                                   rd_req,
    input  wire [            `RQC_LMEM_SEL_W-1:0] rd_sel,
    input  wire [           `RQC_LMEM_ADDR_W-1:0] rd_addr,
    output wire                                   rd_gnt,
    output wire [           `RQC_LMEM_DATA_W-1:0] rd_data,
    // Lane memory bus
    output wire                                   lmem_req,
    output wire                                   lmem_we,
    output wire [            `RQC_LMEM_SEL_W-1:0] lmem_sel,
    output wire [           `RQC_LMEM_ADDR_W-1:0] lmem_addr,
    output wire [           `RQC_LMEM_DATA_W-1:0] lmem_wdata,
    input  wire [TONE_LINES*`RQC_LMEM_DATA_W-1:0] lmem_rdata_tone,
    input  wire [           `RQC_LMEM_DATA_W-1:0] lmem_rdata_flux,
    input  wire [           `RQC_LMEM_DATA_W-1:0] lmem_rdata_readout
);

  localparam DATA_W = `RQC_LMEM_DATA_W;
  localparam KIND_TONE = 0;
  localparam KIND_FLUX = 1;
  localparam KIND_WEIGHT = 2;

  // Holding registers
  reg [DATA_W-1:0] hold_tone_reg;
  reg [DATA_W-1:0] hold_flux_reg;
  reg [DATA_W-1:0] hold_weight_reg;

  wire [       1:0] wr_kind = (wr_sel < `RQC_LMEM_SEL_FLUX) ? KIND_TONE[1:0]
      : (wr_sel < `RQC_LMEM_SEL_WEIGHT) ? KIND_FLUX[1:0] : KIND_WEIGHT[1:0];
  wire [DATA_W-1:0] hold_word = (wr_kind == KIND_TONE[1:0]) ? hold_tone_reg
      : (wr_kind == KIND_FLUX[1:0]) ? hold_flux_reg : hold_weight_reg;

  reg [DATA_W-1:0] merged_word;
  integer b;

  // Byte merge at the beat's half
  always @(*) begin
    merged_word = hold_word;
    for (b = 0; b < 8; b = b + 1) begin
      if (wr_strb[b]) begin
        merged_word[{wr_half, b[2:0], 3'b000}+:8] = wr_data[8*b+:8];
      end
    end
  end

  wire word_en = wr_valid | rd_req;
  wire word_clk;

  rqc_clock_gate u_word_gate (
      .clk    (clk),
      .en     (word_en),
      .test_en(test_mode),
      .gclk   (word_clk)
  );

  always @(posedge word_clk) begin
    if (wr_valid) begin
      case (wr_kind)
        KIND_TONE[1:0]: hold_tone_reg <= merged_word;
        KIND_FLUX[1:0]: hold_flux_reg <= merged_word;
        default:        hold_weight_reg <= merged_word;
      endcase
    end
  end

  // Bus request
  wire wr_launch = wr_valid && wr_half;
  assign rd_gnt = rd_req && !wr_launch;

  reg                        req_reg;
  reg                        we_reg;
  reg [ `RQC_LMEM_SEL_W-1:0] sel_reg;
  reg [`RQC_LMEM_ADDR_W-1:0] addr_reg;
  reg [          DATA_W-1:0] wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_reg <= 1'b0;
      we_reg  <= 1'b0;
    end else begin
      req_reg <= wr_launch || rd_gnt;
      we_reg  <= wr_launch;
    end
  end

  always @(posedge word_clk) begin
    if (wr_launch) begin
      sel_reg   <= wr_sel;
      addr_reg  <= wr_addr;
      wdata_reg <= merged_word;
    end else if (rd_gnt) begin
      sel_reg  <= rd_sel;
      addr_reg <= rd_addr;
    end
  end

  assign lmem_req   = req_reg;
  assign lmem_we    = we_reg;
  assign lmem_sel   = sel_reg;
  assign lmem_addr  = addr_reg;
  assign lmem_wdata = wdata_reg;

  // Read data from every lane unit
  // The lane outputs come from registers in other units, so we register their
  // OR before any mux. That keeps the long wires from the lanes off the R
  // channel logic.
  reg [DATA_W-1:0] rdata_or;
  integer l;

  always @(*) begin
    rdata_or = lmem_rdata_flux | lmem_rdata_readout;
    for (l = 0; l < TONE_LINES; l = l + 1) begin
      rdata_or = rdata_or | lmem_rdata_tone[DATA_W*l+:DATA_W];
    end
  end

  reg read_sent_reg;
  reg read_due_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_sent_reg <= 1'b0;
      read_due_reg  <= 1'b0;
    end else begin
      read_sent_reg <= req_reg && !we_reg;
      read_due_reg  <= read_sent_reg;
    end
  end

  wire rdata_en = read_due_reg;
  wire rdata_clk;

  rqc_clock_gate u_rdata_gate (
      .clk    (clk),
      .en     (rdata_en),
      .test_en(test_mode),
      .gclk   (rdata_clk)
  );

  reg [DATA_W-1:0] rdata_reg;

  always @(posedge rdata_clk) begin
    if (read_due_reg) begin
      rdata_reg <= rdata_or;
    end
  end

  assign rd_data = rdata_reg;

endmodule
