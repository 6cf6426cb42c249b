// Issue FIFO between the classical pipeline and quantum issue
//
// Entries sit in a one-read one-write RAM and the oldest is read ahead into
// the RAM's output register, which is the head we present. Full and empty are
// registered from the next-state count, so s_ready and empty are exact in the
// cycle after every push or pop. The RAM's clock is gated while nothing is
// offered and nothing is stored.
module rqc_issue_fifo #(
    parameter DEPTH = 16,
    parameter WIDTH = 35
) (
    input wire clk,
    input wire rst,
    input wire test_mode,

    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             s_ready,

    output wire             m_valid,
    output wire [WIDTH-1:0] m_data,
    input  wire             m_pop,

    output wire                         empty,
    output wire [$clog2(DEPTH + 1)-1:0] level
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W:0] FULL_COUNT = DEPTH;

  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] stored_reg;  // entries in the RAM, not yet read out
  reg head_valid_reg;
  reg full_reg;
  reg empty_reg;

  wire push = s_valid && !full_reg;
  wire pop = m_pop && head_valid_reg;
  wire read = (stored_reg != {COUNT_W{1'b0}}) && (!head_valid_reg || pop);

  wire [COUNT_W-1:0] stored_next = stored_reg + {{(COUNT_W - 1) {1'b0}}, push}
      - {{(COUNT_W - 1) {1'b0}}, read};
  wire head_valid_next = read || (head_valid_reg && !pop);
  wire [COUNT_W:0] total_next = {1'b0, stored_next} + {{COUNT_W{1'b0}}, head_valid_next};

  // A push needs s_valid and a read needs a stored entry, and the read
  // register loads in the read cycle, so a shut gate skips no change
  wire ram_en = s_valid | (stored_reg != {COUNT_W{1'b0}}) | rst;
  wire ram_clk;

  rqc_clock_gate u_ram_gate (
      .clk    (clk),
      .en     (ram_en),
      .test_en(test_mode),
      .gclk   (ram_clk)
  );

  rqc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (ram_clk),
      .rd_en  (read),
      .rd_addr(rd_ptr_reg),
      .rd_data(m_data),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      stored_reg <= {COUNT_W{1'b0}};
      head_valid_reg <= 1'b0;
      full_reg <= 1'b0;
      empty_reg <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      stored_reg <= stored_next;
      head_valid_reg <= head_valid_next;
      full_reg <= (total_next == FULL_COUNT);
      empty_reg <= (total_next == {(COUNT_W + 1) {1'b0}});
    end
  end

  assign s_ready = !full_reg;
  assign m_valid = head_valid_reg;
  assign empty   = empty_reg;
  assign level   = stored_reg + {{(COUNT_W - 1) {1'b0}}, head_valid_reg};

endmodule
