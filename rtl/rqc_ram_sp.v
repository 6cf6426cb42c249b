// Single-port RAM wrapper
//
// Arrays of up to 4,096 bits are kept in flops. Larger arrays are tiled from
// the PDK's one-port SRAM macros when SYNTHESIS or RQC_RAM_MACROS is defined,
// and are a plain array otherwise. Read data appears the cycle after a read
// and is held until the next read, also across writes and idle cycles.
module rqc_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 128
) (
    input  wire                     clk,
    input  wire                     cs,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_MAX_BITS = 4096;

`ifdef SYNTHESIS
  localparam USE_MACROS = 1;
`elsif RQC_RAM_MACROS
  localparam USE_MACROS = 1;
`else
  localparam USE_MACROS = 0;
`endif

  // Macro choice
  localparam KIND_FLOPS = 0;
  localparam KIND_256X256 = 1;
  localparam KIND_256X128 = 2;
  localparam KIND_2048X39 = 3;
  localparam KIND_256X32 = 4;
  localparam KIND_UNMAPPED = 5;

  localparam KIND = (BITS <= FLOP_MAX_BITS) ? KIND_FLOPS
      : (WIDTH % 256 == 0 && DEPTH % 256 == 0) ? KIND_256X256
      : (WIDTH % 128 == 0 && DEPTH % 256 == 0) ? KIND_256X128
      : (WIDTH <= 39 && DEPTH % 2048 == 0) ? KIND_2048X39
      : (WIDTH % 32 == 0 && DEPTH % 256 == 0) ? KIND_256X32
      : KIND_UNMAPPED;

  localparam TILE_DEPTH = (KIND == KIND_2048X39) ? 2048 : 256;
  localparam TILE_WIDTH = (KIND == KIND_256X256) ? 256
      : (KIND == KIND_256X128) ? 128
      : (KIND == KIND_2048X39) ? 39
      : 32;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PADDED_W = COLS * TILE_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  genvar row;
  genvar col;

  generate
    if (KIND == KIND_UNMAPPED) begin : g_unmapped

      // No macro tiling for this size, so elaboration stops here
      rqc_ram_sp_size_not_mapped u_unmapped ();

    end else if (USE_MACROS == 0 || KIND == KIND_FLOPS) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (cs && we) begin
          mem[addr] <= wdata;
        end
        if (cs && !we) begin
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      wire [PADDED_W-1:0] wdata_padded;
      wire [PADDED_W-1:0] tile_rdata[0:ROWS-1];
      wire [ROW_W-1:0] row_select;
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [WIDTH-1:0] read_word;
      reg read_reg;
      reg [WIDTH-1:0] hold_reg;

      // Write data padding
      assign wdata_padded[WIDTH-1:0] = wdata;
      if (PADDED_W > WIDTH) begin : g_pad
        assign wdata_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      // Row decode
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      if (ROWS > 1) begin : g_rows
        reg [ROW_W-1:0] row_reg;

        assign row_select = addr[ADDR_W-1:TILE_ADDR_W];

        always @(posedge clk) begin
          if (cs && !we) begin
            row_reg <= row_select;
          end
        end

        assign read_word = tile_rdata[row_reg][WIDTH-1:0];
      end else begin : g_one_row
        assign row_select = {ROW_W{1'b0}};
        assign read_word  = tile_rdata[0][WIDTH-1:0];
      end

      // Tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_ce = cs && (row_select == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd = wdata_padded[col*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd;

          if (KIND == KIND_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_256X128) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end

          assign tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rd;
        end
      end

      // Read hold
      // The macro output is only valid in the cycle after a read, so we take
      // it straight through then and keep a copy for the cycles that follow.
      always @(posedge clk) begin
        read_reg <= cs && !we;
        if (read_reg) begin
          hold_reg <= read_word;
        end
      end

      assign rdata = read_reg ? read_word : hold_reg;

    end
  endgenerate

endmodule
