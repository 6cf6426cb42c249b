// Hardware loop counters, one read and one write port
module rqc_loop_counters #(
    parameter WIDTH = 32,
    parameter COUNT = 4
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire [$clog2(COUNT)-1:0] rd_index,
    output wire [        WIDTH-1:0] rd_value,
    input  wire                     wr_en,
    input  wire [$clog2(COUNT)-1:0] wr_index,
    input  wire [        WIDTH-1:0] wr_value
);

  reg [WIDTH-1:0] count_reg[0:COUNT-1];
  integer i;

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < COUNT; i = i + 1) begin
        count_reg[i] <= {WIDTH{1'b0}};
      end
    end else if (wr_en) begin
      count_reg[wr_index] <= wr_value;
    end
  end

  assign rd_value = count_reg[rd_index];

endmodule
