`include "rqc_defs.vh"

// AXI burst address walker for one channel
//
// We hold the burst that is being served and step its address one beat at a
// time for FIXED, INCR and WRAP bursts. A new burst may be loaded in the cycle
// its predecessor's last beat steps, so bursts follow each other without a
// bubble. Sizes above the 64-bit bus width are treated as 64 bits.
module rqc_axi_burst #(
    parameter ADDR_W = 20
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              load,
    input  wire [ADDR_W-1:0] load_addr,
    input  wire [       7:0] load_len,
    input  wire [       2:0] load_size,
    input  wire [       1:0] load_burst,
    input  wire              step,
    output wire              active,
    output wire [ADDR_W-1:0] addr,
    output wire [       1:0] size,
    output wire              last
);

  localparam MASK_W = 12;

  reg active_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [7:0] count_reg;
  reg [1:0] size_reg;
  reg [1:0] burst_reg;
  reg [MASK_W-1:0] wrap_mask_reg;

  wire [1:0] load_size_clamped = (load_size > 3'd3) ? 2'd3 : load_size[1:0];
  wire [MASK_W-1:0] load_wrap_mask = (({{(MASK_W - 8) {1'b0}}, load_len} + 1'b1) << load_size_clamped) - 1'b1;

  // Next beat address
  wire [ADDR_W-1:0] beat_bytes = {{(ADDR_W - 4) {1'b0}}, 4'd1 << size_reg};
  wire [ADDR_W-1:0] aligned_addr = addr_reg & ~(beat_bytes - 1'b1);
  wire [ADDR_W-1:0] incr_addr = aligned_addr + beat_bytes;
  wire [ADDR_W-1:0] wrap_mask = {{(ADDR_W - MASK_W) {1'b0}}, wrap_mask_reg};
  wire [ADDR_W-1:0] wrap_addr = (addr_reg & ~wrap_mask) | (incr_addr & wrap_mask);

  reg [ADDR_W-1:0] next_addr;

  always @(*) begin
    case (burst_reg)
      `RQC_AXI_BURST_FIXED: next_addr = addr_reg;
      `RQC_AXI_BURST_WRAP:  next_addr = wrap_addr;
      default:              next_addr = incr_addr;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (load) begin
      active_reg <= 1'b1;
    end else if (step && count_reg == 8'd0) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      addr_reg      <= load_addr;
      count_reg     <= load_len;
      size_reg      <= load_size_clamped;
      burst_reg     <= load_burst;
      wrap_mask_reg <= load_wrap_mask;
    end else if (step) begin
      addr_reg  <= next_addr;
      count_reg <= count_reg - 1'b1;
    end
  end

  assign active = active_reg;
  assign addr   = addr_reg;
  assign size   = size_reg;
  assign last   = (count_reg == 8'd0);

endmodule
