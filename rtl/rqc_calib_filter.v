`include "rqc_defs.vh"

// Flux filter calibration: shadow and active settings, derived coefficients
// and dirty bits
//
// The host writes each channel's FILTER, TAPS_LO, TAPS_HI and SECTION rows in
// the shadow copy, and a SECTION write also starts the derivation, which fills
// that section's derived store over the next 11 cycles. Every filter write
// marks its channel dirty. The copy strobe moves the shadow settings and the
// derived store into the active copy in one cycle, and the channels that were
// dirty at the copy start get a load pulse in the cycle after that.
module rqc_calib_filter #(
    parameter CHANNELS = `RQC_NUM_FLUX,
    parameter SUM_TAPS = `RQC_FILTER_TAPS
) (
    input  wire                                                       clk,
    input  wire                                                       rst_n,
    input  wire                                                       test_mode,
    // Host access, offset in 64-bit words within the window
    input  wire                                                       wr_en,
    input  wire [                                                7:0] index,
    input  wire [                                               63:0] wr_data,
    input  wire [                                                7:0] wr_strb,
    input  wire                                                       rd_active,
    output reg  [                                               63:0] rd_data,
    // Commit
    input  wire                                                       copy_start,
    input  wire                                                       copy,
    output wire                                                       deriving,
    output wire                                                       commit_hold,
    // Flux unit
    input  wire [                                       CHANNELS-1:0] filter_settling,
    output wire [                                       CHANNELS-1:0] filter_enable,
    output wire [                   CHANNELS*`RQC_FILTER_TAPS*16-1:0] filter_taps,
    output wire [                  CHANNELS*`RQC_FILTER_SECTIONS-1:0] filter_on,
    output wire [CHANNELS*`RQC_FILTER_SECTIONS*8*`RQC_FILTER_A_W-1:0] filter_coef_a,
    output wire [CHANNELS*`RQC_FILTER_SECTIONS*4*`RQC_FILTER_B_W-1:0] filter_coef_b,
    output wire [                                       CHANNELS-1:0] filter_load,
    output wire [                 CHANNELS*`RQC_FILTER_TAP_SUM_W-1:0] filter_tap_sum
);

  localparam SECTIONS = `RQC_FILTER_SECTIONS;
  localparam TAPS_W = `RQC_FILTER_TAPS * `RQC_FILTER_TAP_W;
  localparam POLE_W = `RQC_FILTER_POLE_W;
  localparam GAIN_W = `RQC_FILTER_GAIN_W;
  localparam A_W = `RQC_FILTER_A_W;
  localparam B_W = `RQC_FILTER_B_W;
  localparam SECTION_W = POLE_W + GAIN_W;
  localparam TARGET_W = 6;
  localparam [4:0] CHANNEL_COUNT = CHANNELS;

  // Rows
  // Channel c owns words 64 + 8c to 70 + 8c: FILTER, TAPS_LO, TAPS_HI and the
  // four SECTION rows. Word 71 + 8c is reserved.
  localparam [10:0] FILTER_OFFSET = `RQC_CAL_FILTER;
  localparam [10:0] DIRTY_OFFSET = `RQC_CAL_FILTER_DIRTY;
  localparam [10:0] SETTLING_OFFSET = `RQC_CAL_FILTER_SETTLING;
  localparam [2:0] ROW_FILTER = 3'd0;
  localparam [2:0] ROW_TAPS_LO = 3'd1;
  localparam [2:0] ROW_TAPS_HI = 3'd2;
  localparam [2:0] ROW_SECTION0 = 3'd3;
  localparam [2:0] ROW_RESERVED = 3'd7;

  wire [7:0] row_offset = index - FILTER_OFFSET[10:3];
  wire [3:0] row_channel = row_offset[6:3];
  wire [2:0] row = row_offset[2:0];
  wire [1:0] row_section = row[1:0] - ROW_SECTION0[1:0];
  wire [TARGET_W-1:0] row_target = {row_channel, row_section};
  wire channel_present = ({1'b0, row_channel} < CHANNEL_COUNT);
  wire filter_row = !row_offset[7] && channel_present && (row != ROW_RESERVED);
  wire section_row = filter_row && (row >= ROW_SECTION0);
  wire write_filter = wr_en && filter_row;
  wire derive_start = wr_en && section_row;

  // Byte strobes
  wire [63:0] byte_mask;

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_mask
      assign byte_mask[8*g+:8] = {8{wr_strb[g]}};
    end
  endgenerate

  // Both copies, gathered for read back
  wire [CHANNELS-1:0] shadow_enable;
  wire [CHANNELS-1:0] active_enable;
  wire [TAPS_W-1:0] shadow_taps[0:CHANNELS-1];
  wire [TAPS_W-1:0] active_taps[0:CHANNELS-1];
  wire [SECTION_W-1:0] shadow_sections[0:CHANNELS*SECTIONS-1];
  wire [SECTION_W-1:0] active_sections[0:CHANNELS*SECTIONS-1];

  // Section write
  // The section is merged once, from the shadow word, and the same value goes
  // to the register and the derivation.
  wire [SECTION_W-1:0] section_old = shadow_sections[row_target];
  wire [SECTION_W-1:0] section_mask = {
    byte_mask[`RQC_CAL_SECTION_GAIN], byte_mask[`RQC_CAL_SECTION_POLE]
  };
  wire [SECTION_W-1:0] section_data = {
    wr_data[`RQC_CAL_SECTION_GAIN], wr_data[`RQC_CAL_SECTION_POLE]
  };
  wire [SECTION_W-1:0] section_new = (section_old & ~section_mask) | (section_data & section_mask);

  // Derivation
  wire [TARGET_W-1:0] derive_target;
  wire [6:0] a_write;
  wire [3:0] b_write;
  wire [A_W-1:0] a_result;
  wire [B_W-1:0] b_result;
  wire derive_write = |a_write || |b_write;

  rqc_calib_derive #(
      .TARGET_W(TARGET_W)
  ) u_derive (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_mode   (test_mode),
      .start       (derive_start),
      .start_target(row_target),
      .start_pole  (section_new[POLE_W-1:0]),
      .start_gain  (section_new[SECTION_W-1:POLE_W]),
      .busy        (deriving),
      .target      (derive_target),
      .a_write     (a_write),
      .b_write     (b_write),
      .a_result    (a_result),
      .b_result    (b_result)
  );

  // Channels
  genvar c;
  genvar k;
  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_channel
      wire [TAPS_W-1:0] shadow_taps_channel;
      wire [TAPS_W-1:0] active_taps_channel;
      wire [SECTIONS*SECTION_W-1:0] shadow_sections_channel;
      wire [SECTIONS*SECTION_W-1:0] active_sections_channel;

      rqc_calib_filter_channel #(
          .SUM_TAPS(SUM_TAPS)
      ) u_channel (
          .clk            (clk),
          .rst_n          (rst_n),
          .test_mode      (test_mode),
          .write          (write_filter && (row_channel == c)),
          .row            (row),
          .wr_data        (wr_data),
          .byte_mask      (byte_mask),
          .section_new    (section_new),
          .derive         (derive_write && (derive_target[TARGET_W-1:2] == c)),
          .derive_section (derive_target[1:0]),
          .a_write        (a_write),
          .b_write        (b_write),
          .a_result       (a_result),
          .b_result       (b_result),
          .copy           (copy),
          .shadow_enable  (shadow_enable[c]),
          .shadow_taps    (shadow_taps_channel),
          .shadow_sections(shadow_sections_channel),
          .active_enable  (active_enable[c]),
          .active_taps    (active_taps_channel),
          .active_sections(active_sections_channel),
          .filter_on      (filter_on[c*SECTIONS+:SECTIONS]),
          .filter_coef_a  (filter_coef_a[c*SECTIONS*8*A_W+:SECTIONS*8*A_W]),
          .filter_coef_b  (filter_coef_b[c*SECTIONS*4*B_W+:SECTIONS*4*B_W]),
          .filter_tap_sum (filter_tap_sum[c*`RQC_FILTER_TAP_SUM_W+:`RQC_FILTER_TAP_SUM_W])
      );

      assign shadow_taps[c] = shadow_taps_channel;
      assign active_taps[c] = active_taps_channel;
      assign filter_enable[c] = active_enable[c];
      assign filter_taps[c*TAPS_W+:TAPS_W] = active_taps_channel;

      for (k = 0; k < SECTIONS; k = k + 1) begin : g_section
        assign shadow_sections[c*SECTIONS+k] = shadow_sections_channel[k*SECTION_W+:SECTION_W];
        assign active_sections[c*SECTIONS+k] = active_sections_channel[k*SECTION_W+:SECTION_W];
      end
    end
  endgenerate

  // Dirty channels and the load pulse
  // A write in the start cycle itself is part of the copy, so it counts as
  // dirty for the settle check, the load and the clear.
  reg  [CHANNELS-1:0] dirty_reg;
  reg  [CHANNELS-1:0] load_reg;
  reg  [CHANNELS-1:0] load_pulse_reg;
  wire [CHANNELS-1:0] dirty_set;

  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_dirty
      assign dirty_set[c] = write_filter && (row_channel == c);
    end
  endgenerate

  wire [CHANNELS-1:0] dirty_now = dirty_reg | dirty_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      dirty_reg      <= {CHANNELS{1'b0}};
      load_reg       <= {CHANNELS{1'b0}};
      load_pulse_reg <= {CHANNELS{1'b0}};
    end else begin
      dirty_reg      <= copy_start ? {CHANNELS{1'b0}} : dirty_now;
      load_reg       <= copy_start ? dirty_now : {CHANNELS{1'b0}};
      load_pulse_reg <= load_reg;
    end
  end

  assign filter_load = load_pulse_reg;
  assign commit_hold = deriving | derive_start | |(dirty_now & filter_settling);

  // Read back
  wire [SECTION_W-1:0] section_read = rd_active ? active_sections[row_target] : section_old;
  wire [TAPS_W-1:0] taps_read = rd_active ? active_taps[row_channel] : shadow_taps[row_channel];

  always @(*) begin
    rd_data = 64'd0;
    if (filter_row) begin
      case (row)
        ROW_FILTER: begin
          rd_data[`RQC_CAL_FILTER_EN] = rd_active ? active_enable[row_channel]
              : shadow_enable[row_channel];
        end
        ROW_TAPS_LO: rd_data = taps_read[63:0];
        ROW_TAPS_HI: rd_data = taps_read[127:64];
        default: begin
          rd_data[`RQC_CAL_SECTION_POLE] = section_read[POLE_W-1:0];
          rd_data[`RQC_CAL_SECTION_GAIN] = section_read[SECTION_W-1:POLE_W];
        end
      endcase
    end else if (!rd_active && index == DIRTY_OFFSET[10:3]) begin
      rd_data[CHANNELS-1:0] = dirty_reg;
    end else if (!rd_active && index == SETTLING_OFFSET[10:3]) begin
      rd_data[CHANNELS-1:0] = filter_settling;
    end
  end

endmodule
