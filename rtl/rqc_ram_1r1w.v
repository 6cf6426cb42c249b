// One-read one-write RAM wrapper
//
// Arrays are kept in flops and may hold at most 4,096 bits. A read and a
// write of one address in one cycle return the old data. Read data appears
// the cycle after a read and is held until the next read.
module rqc_ram_1r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 128
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_MAX_BITS = 4096;

  generate
    if (BITS > FLOP_MAX_BITS) begin : g_unmapped

      // No two-port macro is mapped, so elaboration stops here
      rqc_ram_1r1w_size_not_mapped u_unmapped ();

    end else begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end
  endgenerate

endmodule
