`include "rqc_defs.vh"

// Two 32-bit event counters per lane, read over the register bus
//
// Lane n's pair reads at BASE + 8n, the low counter in [31:0] and the high
// one in [63:32]. The counters are reset by rst_n alone and wrap. Writes are
// acknowledged and ignored. Each lane's pair sits behind its own clock gate,
// which opens for an increment and in reset, and the read data behind one
// that opens for a request.
module rqc_lane_counters #(
    parameter LANES = `RQC_NUM_LANES,
    parameter INC_W = 4,
    parameter [11:0] BASE = 12'h100
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       test_mode,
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

  wire [LANES-1:0] count_en;
  wire [LANES*2*COUNT_W-1:0] count_words;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane

      wire [INC_W-1:0] low_step = low_inc[lane*INC_W+:INC_W];
      wire [INC_W-1:0] high_step = high_inc[lane*INC_W+:INC_W];
      wire count_clk;
      reg [COUNT_W-1:0] low_count_reg;
      reg [COUNT_W-1:0] high_count_reg;

      assign count_en[lane] = |low_step | |high_step | ~rst_n;

      rqc_clock_gate u_gate (
          .clk    (clk),
          .en     (count_en[lane]),
          .test_en(test_mode),
          .gclk   (count_clk)
      );

      always @(posedge count_clk) begin
        if (!rst_n) begin
          low_count_reg  <= {COUNT_W{1'b0}};
          high_count_reg <= {COUNT_W{1'b0}};
        end else begin
          if (|low_step) begin
            low_count_reg <= low_count_reg + {{(COUNT_W - INC_W) {1'b0}}, low_step};
          end
          if (|high_step) begin
            high_count_reg <= high_count_reg + {{(COUNT_W - INC_W) {1'b0}}, high_step};
          end
        end
      end

      assign count_words[lane*2*COUNT_W+:2*COUNT_W] = {high_count_reg, low_count_reg};

    end
  endgenerate

  // Register bus, one cycle to the acknowledge
  wire               in_window = (rb_addr[`RQC_AXI_ADDR_W-1:12] == CSR_BASE[`RQC_AXI_ADDR_W-1:12]) &
                                 (rb_addr[11:8] == BASE[11:8]) & (rb_addr[2:0] == 3'd0);
  wire [INDEX_W-1:0] index = rb_addr[INDEX_W+2:3];

  reg [63:0] read_word;
  integer n;
  always @(*) begin
    read_word = 64'd0;
    for (n = 0; n < LANES; n = n + 1) begin
      if (in_window && index == n[INDEX_W-1:0]) begin
        read_word = count_words[n*2*COUNT_W+:2*COUNT_W];
      end
    end
  end

  wire read_en = rb_req | ~rst_n;
  wire read_clk;

  rqc_clock_gate u_read_gate (
      .clk    (clk),
      .en     (read_en),
      .test_en(test_mode),
      .gclk   (read_clk)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ack <= 1'b0;
    end else begin
      rb_ack <= rb_req;
    end
  end

  always @(posedge read_clk) begin
    if (!rst_n) begin
      rb_rdata <= 64'd0;
    end else if (rb_req) begin
      rb_rdata <= read_word;
    end
  end

endmodule
