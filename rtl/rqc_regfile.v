// General registers, two reads and one write, r0 reads zero
module rqc_regfile #(
    parameter WIDTH = 32,
    parameter COUNT = 32
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire [$clog2(COUNT)-1:0] rd_addr_a,
    output wire [        WIDTH-1:0] rd_data_a,
    input  wire [$clog2(COUNT)-1:0] rd_addr_b,
    output wire [        WIDTH-1:0] rd_data_b,
    input  wire                     wr_en,
    input  wire [$clog2(COUNT)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  reg [WIDTH-1:0] regs_reg[1:COUNT-1];
  integer i;

  always @(posedge clk) begin
    if (rst) begin
      for (i = 1; i < COUNT; i = i + 1) begin
        regs_reg[i] <= {WIDTH{1'b0}};
      end
    end else if (wr_en && wr_addr != 0) begin
      regs_reg[wr_addr] <= wr_data;
    end
  end

  // Read table with r0 as a constant
  wire [WIDTH-1:0] read_table[0:COUNT-1];
  genvar g;

  assign read_table[0] = {WIDTH{1'b0}};
  generate
    for (g = 1; g < COUNT; g = g + 1) begin : g_read
      assign read_table[g] = regs_reg[g];
    end
  endgenerate

  assign rd_data_a = read_table[rd_addr_a];
  assign rd_data_b = read_table[rd_addr_b];

endmodule
