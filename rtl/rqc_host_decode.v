`include "rqc_defs.vh"

// Host address decode into access kind, register bus target and RAM fields
module rqc_host_decode (
    input  wire [ `RQC_AXI_ADDR_W-1:3] addr,
    output reg  [  `RQC_HP_KIND_W-1:0] kind,
    output reg  [                 1:0] rb_target,
    output wire [ `RQC_LMEM_SEL_W-1:0] lmem_sel,
    output wire [`RQC_LMEM_ADDR_W-1:0] lmem_addr,
    output wire                        lmem_half
);

  wire [7:0] page = addr[19:12];
  wire [3:0] offset_page = addr[11:8];
  wire lane_row = (addr[7:6] != 2'b11);

  // Window decode
  always @(*) begin
    kind      = `RQC_HP_KIND_DECERR;
    rb_target = `RQC_HP_RB_CAL;
    if (page == 8'h00) begin
      kind = `RQC_HP_KIND_CSR;
      if (offset_page == 4'h1 && lane_row) begin
        kind      = `RQC_HP_KIND_REGBUS;
        rb_target = `RQC_HP_RB_TL;
      end else if (offset_page == 4'h2 && lane_row) begin
        kind      = `RQC_HP_KIND_REGBUS;
        rb_target = `RQC_HP_RB_PWR;
      end
    end else if (page == 8'h01 || page == 8'h02 || page == 8'h03) begin
      kind      = `RQC_HP_KIND_REGBUS;
      rb_target = `RQC_HP_RB_CAL;
    end else if (page == 8'h04 || page == 8'h06) begin
      kind      = `RQC_HP_KIND_REGBUS;
      rb_target = `RQC_HP_RB_RES;
    end else if (page == 8'h08) begin
      kind = `RQC_HP_KIND_SPAD;
    end else if (addr[19:16] == 4'h1) begin
      kind = `RQC_HP_KIND_PROG;
    end else if (addr[19:16] == 4'h2 || addr[19:16] == 4'h3 || addr[19:18] == 2'b01) begin
      kind = `RQC_HP_KIND_LMEM;
    end
  end

  // Lane memory select: tone envelopes interleave words over two banks
  assign lmem_sel = (addr[19:18] == 2'b01) ? {1'b0, addr[17:13], addr[4]}
      : (addr[19:16] == 4'h2) ? (`RQC_LMEM_SEL_FLUX + {3'd0, addr[15:12]})
      : (`RQC_LMEM_SEL_WEIGHT + {3'd0, addr[15:12]});
  assign lmem_addr = (addr[19:18] == 2'b01) ? addr[12:5] : addr[11:4];
  assign lmem_half = addr[3];

endmodule
