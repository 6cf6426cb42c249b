`include "rqc_defs.vh"

// One flux channel's filter settings, shadow and active
module rqc_calib_filter_channel #(
    parameter SUM_TAPS = `RQC_FILTER_TAPS
) (
    input  wire                                                                    clk,
    input  wire                                                                    rst_n,
    input  wire                                                                    test_mode,
    // Host write to this channel, with the merged section value
    input  wire                                                                    write,
    input  wire [                                                             2:0] row,
    input  wire [                                                            63:0] wr_data,
    input  wire [                                                            63:0] byte_mask,
    input  wire [                       `RQC_FILTER_POLE_W+`RQC_FILTER_GAIN_W-1:0] section_new,
    // Derivation results for one of this channel's sections
    input  wire                                                                    derive,
    input  wire [                                                             1:0] derive_section,
    input  wire [                                                             6:0] a_write,
    input  wire [                                                             3:0] b_write,
    input  wire [                                             `RQC_FILTER_A_W-1:0] a_result,
    input  wire [                                             `RQC_FILTER_B_W-1:0] b_result,
    // Commit copy
    input  wire                                                                    copy,
    // Both copies of the registers
    output wire                                                                    shadow_enable,
    output wire [                          `RQC_FILTER_TAPS*`RQC_FILTER_TAP_W-1:0] shadow_taps,
    output wire [`RQC_FILTER_SECTIONS*(`RQC_FILTER_POLE_W+`RQC_FILTER_GAIN_W)-1:0] shadow_sections,
    output wire                                                                    active_enable,
    output wire [                          `RQC_FILTER_TAPS*`RQC_FILTER_TAP_W-1:0] active_taps,
    output wire [`RQC_FILTER_SECTIONS*(`RQC_FILTER_POLE_W+`RQC_FILTER_GAIN_W)-1:0] active_sections,
    // Active coefficients
    output wire [                                        `RQC_FILTER_SECTIONS-1:0] filter_on,
    output wire [                      `RQC_FILTER_SECTIONS*8*`RQC_FILTER_A_W-1:0] filter_coef_a,
    output wire [                      `RQC_FILTER_SECTIONS*4*`RQC_FILTER_B_W-1:0] filter_coef_b,
    output wire [                                       `RQC_FILTER_TAP_SUM_W-1:0] filter_tap_sum
);

  localparam SECTIONS = `RQC_FILTER_SECTIONS;
  localparam TAPS_W = `RQC_FILTER_TAPS * `RQC_FILTER_TAP_W;
  localparam POLE_W = `RQC_FILTER_POLE_W;
  localparam GAIN_W = `RQC_FILTER_GAIN_W;
  localparam A_W = `RQC_FILTER_A_W;
  localparam B_W = `RQC_FILTER_B_W;
  localparam SECTION_W = POLE_W + GAIN_W;
  localparam DERIVED_W = `RQC_FILTER_SECTION_STORE_W - SECTION_W;
  localparam [POLE_W-1:0] POLE_MAX = `RQC_CAL_SECTION_POLE_MAX;
  localparam [2:0] ROW_FILTER = 3'd0;
  localparam [2:0] ROW_TAPS_LO = 3'd1;
  localparam [2:0] ROW_TAPS_HI = 3'd2;
  localparam [2:0] ROW_SECTION0 = 3'd3;
  localparam SUM_W = `RQC_FILTER_TAP_SUM_W;
  localparam TAP_W = `RQC_FILTER_TAP_W;

  // Section selects
  wire [SECTIONS-1:0] section_write;
  wire [SECTIONS-1:0] section_derive;

  genvar k;
  generate
    for (k = 0; k < SECTIONS; k = k + 1) begin : g_select
      assign section_write[k]  = write && (row == ROW_SECTION0 + k);
      assign section_derive[k] = derive && (derive_section == k);
    end
  endgenerate

  // Clock gates
  wire shadow_en = write | derive | ~rst_n;
  wire active_en = copy | ~rst_n;
  wire shadow_clk;
  wire active_clk;

  rqc_clock_gate u_shadow_gate (
      .clk    (clk),
      .en     (shadow_en),
      .test_en(test_mode),
      .gclk   (shadow_clk)
  );

  rqc_clock_gate u_active_gate (
      .clk    (clk),
      .en     (active_en),
      .test_en(test_mode),
      .gclk   (active_clk)
  );

  // Shadow copy
  // Each section keeps its pole and gain, and in the derived store A_2 to
  // A_8 followed by B_1 to B_4.
  reg                              enable_shadow_reg;
  reg     [            TAPS_W-1:0] taps_shadow_reg;
  reg     [SECTIONS*SECTION_W-1:0] sections_shadow_reg;
  reg     [SECTIONS*DERIVED_W-1:0] derived_shadow_reg;
  integer                          s;
  integer                          m;

  always @(posedge shadow_clk) begin
    if (!rst_n) begin
      enable_shadow_reg   <= 1'b0;
      taps_shadow_reg     <= {TAPS_W{1'b0}};
      sections_shadow_reg <= {(SECTIONS * SECTION_W) {1'b0}};
      derived_shadow_reg  <= {(SECTIONS * DERIVED_W) {1'b0}};
    end else begin
      if (write && row == ROW_FILTER && byte_mask[0]) begin
        enable_shadow_reg <= wr_data[`RQC_CAL_FILTER_EN];
      end
      if (write && row == ROW_TAPS_LO) begin
        taps_shadow_reg[63:0] <= (taps_shadow_reg[63:0] & ~byte_mask) | (wr_data & byte_mask);
      end
      if (write && row == ROW_TAPS_HI) begin
        taps_shadow_reg[127:64] <= (taps_shadow_reg[127:64] & ~byte_mask) | (wr_data & byte_mask);
      end
      for (s = 0; s < SECTIONS; s = s + 1) begin
        if (section_write[s]) begin
          sections_shadow_reg[s*SECTION_W+:SECTION_W] <= section_new;
        end
        for (m = 0; m < 7; m = m + 1) begin
          if (section_derive[s] && a_write[m]) begin
            derived_shadow_reg[s*DERIVED_W+m*A_W+:A_W] <= a_result;
          end
        end
        for (m = 0; m < 4; m = m + 1) begin
          if (section_derive[s] && b_write[m]) begin
            derived_shadow_reg[s*DERIVED_W+7*A_W+m*B_W+:B_W] <= b_result;
          end
        end
      end
    end
  end

  // Tap sum
  // The settled value needs the sum of the taps that the filter is built
  // with, so a reduced filter sums only its own SUM_TAPS taps.
  reg [SUM_W-1:0] tap_sum;
  integer j;

  always @(*) begin
    tap_sum = {SUM_W{1'b0}};
    for (j = 0; j < SUM_TAPS; j = j + 1) begin
      tap_sum = tap_sum + {{(SUM_W - TAP_W) {taps_shadow_reg[j*TAP_W+TAP_W-1]}},
                           taps_shadow_reg[j*TAP_W+:TAP_W]};
    end
  end

  // Active copy
  reg                          enable_active_reg;
  reg [            TAPS_W-1:0] taps_active_reg;
  reg [SECTIONS*SECTION_W-1:0] sections_active_reg;
  reg [SECTIONS*DERIVED_W-1:0] derived_active_reg;
  reg [             SUM_W-1:0] tap_sum_active_reg;

  always @(posedge active_clk) begin
    if (!rst_n) begin
      enable_active_reg   <= 1'b0;
      taps_active_reg     <= {TAPS_W{1'b0}};
      sections_active_reg <= {(SECTIONS * SECTION_W) {1'b0}};
      derived_active_reg  <= {(SECTIONS * DERIVED_W) {1'b0}};
      tap_sum_active_reg  <= {SUM_W{1'b0}};
    end else if (copy) begin
      enable_active_reg   <= enable_shadow_reg;
      taps_active_reg     <= taps_shadow_reg;
      sections_active_reg <= sections_shadow_reg;
      derived_active_reg  <= derived_shadow_reg;
      tap_sum_active_reg  <= tap_sum;
    end
  end

  // Coefficients
  // A_1 is the clamped pole itself, so it is formed here rather than stored.
  generate
    for (k = 0; k < SECTIONS; k = k + 1) begin : g_section
      wire [SECTION_W-1:0] section = sections_active_reg[k*SECTION_W+:SECTION_W];
      wire [DERIVED_W-1:0] derived = derived_active_reg[k*DERIVED_W+:DERIVED_W];
      wire [POLE_W-1:0] pole = section[POLE_W-1:0];
      wire [POLE_W-1:0] pole_clamped = (pole > POLE_MAX) ? POLE_MAX : pole;

      assign filter_on[k] = |section[SECTION_W-1:POLE_W];
      assign filter_coef_a[k*8*A_W+:8*A_W] = {
        derived[7*A_W-1:0], pole_clamped, {(A_W - POLE_W) {1'b0}}
      };
      assign filter_coef_b[k*4*B_W+:4*B_W] = derived[DERIVED_W-1:7*A_W];
    end
  endgenerate

  assign shadow_enable   = enable_shadow_reg;
  assign shadow_taps     = taps_shadow_reg;
  assign shadow_sections = sections_shadow_reg;
  assign active_enable   = enable_active_reg;
  assign active_taps     = taps_active_reg;
  assign active_sections = sections_active_reg;
  assign filter_tap_sum  = tap_sum_active_reg;

endmodule
