// Sine and cosine of a 32-bit phase, three cycles from phase to output.
// We look up the quarter-wave table at the index and at its mirror, add the
// first-order slope correction for the fraction, then fold the quadrant in.
// Every stage advances only in cycles with en high, so a caller holds en for
// the three cycles of a result and the registers stay quiet otherwise.
module rqc_sincos (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] phase,
    output reg  [17:0] sin,
    output reg  [17:0] cos
);

  localparam integer INDEX_W = 10;
  localparam integer FRAC_W = 16;
  localparam integer MAG_W = 17;
  localparam integer SLOPE_W = 12;
  localparam integer TRIG_W = 18;
  localparam integer PRODUCT_W = SLOPE_W + FRAC_W;
  localparam integer SHIFT = 20;
  localparam [PRODUCT_W-1:0] HALF = 1 << (SHIFT - 1);
  localparam [INDEX_W:0] QUARTER = 1 << INDEX_W;

  // Table lookups
  wire [INDEX_W-1:0] index = phase[29:20];
  wire [  INDEX_W:0] mirror = QUARTER - {1'b0, index};
  wire [  MAG_W-1:0] rom_sine;
  wire [SLOPE_W-1:0] rom_slope;
  wire [  MAG_W-1:0] rom_mirror_sine;
  wire [SLOPE_W-1:0] rom_mirror_slope;

  rqc_sincos_rom u_rom (
      .index({1'b0, index}),
      .sine (rom_sine),
      .slope(rom_slope)
  );

  rqc_sincos_rom u_rom_mirror (
      .index(mirror),
      .sine (rom_mirror_sine),
      .slope(rom_mirror_slope)
  );

  reg [  MAG_W-1:0] sine_base_reg;
  reg [  MAG_W-1:0] cosine_base_reg;
  reg [SLOPE_W-1:0] sine_slope_reg;
  reg [SLOPE_W-1:0] cosine_slope_reg;
  reg [ FRAC_W-1:0] frac_reg;
  reg [        1:0] quadrant_reg;

  always @(posedge clk) begin
    if (en) begin
      sine_base_reg    <= rom_sine;
      cosine_base_reg  <= rom_mirror_sine;
      sine_slope_reg   <= rom_mirror_slope;
      cosine_slope_reg <= rom_slope;
      frac_reg         <= phase[19:4];
      quadrant_reg     <= phase[31:30];
    end
  end

  // Slope correction
  wire [PRODUCT_W-1:0] frac_wide = {{(PRODUCT_W - FRAC_W) {1'b0}}, frac_reg};
  wire [PRODUCT_W-1:0] sine_product =
      {{(PRODUCT_W - SLOPE_W) {1'b0}}, sine_slope_reg} * frac_wide + HALF;
  wire [PRODUCT_W-1:0] cosine_product =
      {{(PRODUCT_W - SLOPE_W) {1'b0}}, cosine_slope_reg} * frac_wide + HALF;
  wire [PRODUCT_W-SHIFT-1:0] sine_step = sine_product[PRODUCT_W-1:SHIFT];
  wire [PRODUCT_W-SHIFT-1:0] cosine_step = cosine_product[PRODUCT_W-1:SHIFT];

  // The table keeps both sums inside 0 to 2^17-1, so no carry out is lost.
  reg [MAG_W-1:0] sine_mag_reg;
  reg [MAG_W-1:0] cosine_mag_reg;
  reg [1:0] quadrant_mag_reg;

  always @(posedge clk) begin
    if (en) begin
      sine_mag_reg     <= sine_base_reg + {{(MAG_W - PRODUCT_W + SHIFT) {1'b0}}, sine_step};
      cosine_mag_reg   <= cosine_base_reg - {{(MAG_W - PRODUCT_W + SHIFT) {1'b0}}, cosine_step};
      quadrant_mag_reg <= quadrant_reg;
    end
  end

  // Quadrant fold
  wire [TRIG_W-1:0] sine_pos = {1'b0, sine_mag_reg};
  wire [TRIG_W-1:0] cosine_pos = {1'b0, cosine_mag_reg};
  wire [TRIG_W-1:0] sine_neg = -sine_pos;
  wire [TRIG_W-1:0] cosine_neg = -cosine_pos;

  always @(posedge clk) begin
    if (en) begin
      case (quadrant_mag_reg)
        2'd0: begin
          sin <= sine_pos;
          cos <= cosine_pos;
        end
        2'd1: begin
          sin <= cosine_pos;
          cos <= sine_neg;
        end
        2'd2: begin
          sin <= sine_neg;
          cos <= cosine_neg;
        end
        default: begin
          sin <= cosine_neg;
          cos <= sine_pos;
        end
      endcase
    end
  end

endmodule
