`include "rqc_defs.vh"

// Two 32-bit event counters per lane, read over the register bus
//
// Lane n's pair reads at BASE + 8n, the low counter in [31:0] and the high
// one in [63:32]. The counters are reset by rst_n alone and wrap. Writes are
// acknowledged and ignored.
module rqc_lane_counters #(
    parameter LANES = `RQC_NUM_LANES,
    parameter INC_W = 4,
    parameter [11:0] BASE = 12'h100
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [    LANES*INC_W-1:0] low_inc,
    input  wire [    LANES*INC_W-1:0] high_inc,
    input  wire                       rb_req,
    input  wire [`RQC_AXI_ADDR_W-1:0] rb_addr,
    output reg                        rb_ack,
    output reg  [               63:0] rb_rdata
);

  localparam COUNT_W = 32;
  localparam INDEX_W = 5;
  localparam [`RQC_AXI_ADDR_W-1:0] CSR_BASE = `RQC_BASE_CSR;

  reg [COUNT_W-1:0] low_count_reg[0:LANES-1];
  reg [COUNT_W-1:0] high_count_reg[0:LANES-1];

  integer n;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < LANES; n = n + 1) begin
        low_count_reg[n]  <= {COUNT_W{1'b0}};
        high_count_reg[n] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (n = 0; n < LANES; n = n + 1) begin
        if (|low_inc[n*INC_W+:INC_W]) begin
          low_count_reg[n] <= low_count_reg[n] + {{(COUNT_W - INC_W) {1'b0}}, low_inc[n*INC_W+:INC_W]};
        end
        if (|high_inc[n*INC_W+:INC_W]) begin
          high_count_reg[n] <= high_count_reg[n] + {{(COUNT_W - INC_W) {1'b0}}, high_inc[n*INC_W+:INC_W]};
        end
      end
    end
  end

  // Register bus, one cycle to the acknowledge
  wire               in_window = (rb_addr[`RQC_AXI_ADDR_W-1:12] == CSR_BASE[`RQC_AXI_ADDR_W-1:12]) &
                                 (rb_addr[11:8] == BASE[11:8]) & (rb_addr[2:0] == 3'd0);
  wire [INDEX_W-1:0] index = rb_addr[INDEX_W+2:3];

  reg [63:0] read_word;
  always @(*) begin
    read_word = 64'd0;
    for (n = 0; n < LANES; n = n + 1) begin
      if (in_window && index == n[INDEX_W-1:0]) begin
        read_word = {high_count_reg[n], low_count_reg[n]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_rdata <= 64'd0;
    end else begin
      rb_ack <= rb_req;
      if (rb_req) begin
        rb_rdata <= read_word;
      end
    end
  end

endmodule
