`include "rqc_defs.vh"

// Record FIFO of 32 records of 128 bits, kept through a core reset.
// The host peeks and pops the head, which we keep read out ahead of use. The
// RAM is read in the cycle after a pop or after a write into an empty FIFO,
// so a host read only picks up the read data register.
module rqc_record_fifo #(
    parameter integer DEPTH = `RQC_RECORD_DEPTH,
    parameter integer WIDTH = `RQC_REC_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       core_rst_n,
    input  wire                       test_mode,
    input  wire                       wr_en,
    input  wire [          WIDTH-1:0] wr_data,
    output wire [          WIDTH-1:0] rd_data,
    input  wire                       pop,
    output reg  [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  reg [PTR_W-1:0] head;
  reg [PTR_W-1:0] tail;
  reg refresh_reg;

  // The records and the read data register only take an edge for a write or
  // a read
  wire records_en = wr_en || refresh_reg || !core_rst_n || !rst_n;
  wire records_clk;

  rqc_clock_gate u_records_gate (
      .clk    (clk),
      .en     (records_en),
      .test_en(test_mode),
      .gclk   (records_clk)
  );

  rqc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_records (
      .clk    (records_clk),
      .rd_en  (refresh_reg),
      .rd_addr(head),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(tail),
      .wr_data(wr_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      head        <= {PTR_W{1'b0}};
      tail        <= {PTR_W{1'b0}};
      count       <= {COUNT_W{1'b0}};
      refresh_reg <= 1'b0;
    end else begin
      if (wr_en) begin
        tail <= tail + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (pop) begin
        head <= head + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      count       <= count + {{(COUNT_W - 1) {1'b0}}, wr_en} - {{(COUNT_W - 1) {1'b0}}, pop};
      refresh_reg <= pop || (wr_en && count == {COUNT_W{1'b0}});
    end
  end

endmodule
