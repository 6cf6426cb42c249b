// Flux unit on gated lane clocks, and a twin on the free clock
`timescale 1ns / 1ps
`include "rqc_defs.vh"

module rqc_flux_tb #(
    parameter CHANNELS = 16,
    parameter TAPS     = `RQC_FILTER_TAPS,
    parameter SECTIONS = `RQC_FILTER_SECTIONS
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   core_rst_n,
    input  wire [   CHANNELS-1:0] gate_en,
    input  wire [   CHANNELS-1:0] flux_pulse_valid,
    input  wire [ CHANNELS*2-1:0] flux_pulse_pos,
    input  wire [CHANNELS*11-1:0] flux_pulse_start,
    input  wire [CHANNELS*12-1:0] flux_pulse_len,
    input  wire [CHANNELS*16-1:0] flux_pulse_amp,
    input  wire [CHANNELS*12-1:0] flux_pulse_flat,
    input  wire [CHANNELS*16-1:0] flux_scale,
    input  wire [CHANNELS*16-1:0] flux_offset,
    input  wire                   lmem_req,
    input  wire                   lmem_we,
    input  wire [            6:0] lmem_sel,
    input  wire [            7:0] lmem_addr,
    input  wire [          127:0] lmem_wdata,
    output wire [   CHANNELS-1:0] lane_clk,
    output wire [          127:0] lmem_rdata,
    output wire [CHANNELS*64-1:0] dac_flux_data,
    output wire [   CHANNELS-1:0] busy,
    output wire                   cut_pulse,
    output wire [            3:0] cut_channel,
    output wire [   CHANNELS-1:0] sat_pulse,
    output wire [   CHANNELS-1:0] filter_settling,
    output wire [          127:0] free_lmem_rdata,
    output wire [CHANNELS*64-1:0] free_dac_flux_data,
    output wire [   CHANNELS-1:0] free_busy,
    output wire                   free_cut_pulse,
    output wire [            3:0] free_cut_channel,
    output wire [   CHANNELS-1:0] free_sat_pulse,
    output wire [   CHANNELS-1:0] free_filter_settling
);

  // Filter settings, held here so that a test that leaves them alone runs
  // with every filter disabled
  reg [CHANNELS-1:0] filter_enable = {CHANNELS{1'b0}};
  reg [CHANNELS*TAPS*16-1:0] filter_taps = {CHANNELS * TAPS * 16{1'b0}};
  reg [CHANNELS*SECTIONS-1:0] filter_on = {CHANNELS * SECTIONS{1'b0}};
  reg [CHANNELS*SECTIONS*8*32-1:0] filter_coef_a = {CHANNELS * SECTIONS * 8 * 32{1'b0}};
  reg [CHANNELS*SECTIONS*4*25-1:0] filter_coef_b = {CHANNELS * SECTIONS * 4 * 25{1'b0}};
  reg [CHANNELS-1:0] filter_load = {CHANNELS{1'b0}};

  // Tap sums as the calibration bank forms them from the taps
  reg [CHANNELS*19-1:0] filter_tap_sum;
  integer sum_channel;
  integer sum_tap;

  always @(*) begin
    filter_tap_sum = {CHANNELS * 19{1'b0}};
    for (sum_channel = 0; sum_channel < CHANNELS; sum_channel = sum_channel + 1) begin
      for (sum_tap = 0; sum_tap < TAPS; sum_tap = sum_tap + 1) begin
        filter_tap_sum[sum_channel*19+:19] = filter_tap_sum[sum_channel*19+:19] +
            {{3{filter_taps[(sum_channel*TAPS+sum_tap)*16+15]}},
             filter_taps[(sum_channel*TAPS+sum_tap)*16+:16]};
      end
    end
  end

  // Lane clocks as the power manager forms them
  wire [CHANNELS-1:0] lane_en = gate_en | busy | filter_settling | {CHANNELS{~rst_n | ~core_rst_n}};

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_gate
      rqc_clock_gate u_gate (
          .clk    (clk),
          .en     (lane_en[channel]),
          .test_en(1'b0),
          .gclk   (lane_clk[channel])
      );
    end
  endgenerate

  rqc_flux #(
      .CHANNELS(CHANNELS),
      .TAPS    (TAPS),
      .SECTIONS(SECTIONS)
  ) gated (
      .clk             (clk),
      .lane_clk        (lane_clk),
      .rst_n           (rst_n),
      .test_mode       (1'b0),
      .core_rst_n      (core_rst_n),
      .flux_pulse_valid(flux_pulse_valid),
      .flux_pulse_pos  (flux_pulse_pos),
      .flux_pulse_start(flux_pulse_start),
      .flux_pulse_len  (flux_pulse_len),
      .flux_pulse_amp  (flux_pulse_amp),
      .flux_pulse_flat (flux_pulse_flat),
      .flux_scale      (flux_scale),
      .flux_offset     (flux_offset),
      .filter_enable   (filter_enable),
      .filter_taps     (filter_taps),
      .filter_tap_sum  (filter_tap_sum),
      .filter_on       (filter_on),
      .filter_coef_a   (filter_coef_a),
      .filter_coef_b   (filter_coef_b),
      .filter_load     (filter_load),
      .lmem_req        (lmem_req),
      .lmem_we         (lmem_we),
      .lmem_sel        (lmem_sel),
      .lmem_addr       (lmem_addr),
      .lmem_wdata      (lmem_wdata),
      .lmem_rdata      (lmem_rdata),
      .dac_flux_data   (dac_flux_data),
      .busy            (busy),
      .cut_pulse       (cut_pulse),
      .cut_channel     (cut_channel),
      .sat_pulse       (sat_pulse),
      .filter_settling (filter_settling)
  );

  rqc_flux #(
      .CHANNELS(CHANNELS),
      .TAPS    (TAPS),
      .SECTIONS(SECTIONS)
  ) free (
      .clk             (clk),
      .lane_clk        ({CHANNELS{clk}}),
      .rst_n           (rst_n),
      .test_mode       (1'b0),
      .core_rst_n      (core_rst_n),
      .flux_pulse_valid(flux_pulse_valid),
      .flux_pulse_pos  (flux_pulse_pos),
      .flux_pulse_start(flux_pulse_start),
      .flux_pulse_len  (flux_pulse_len),
      .flux_pulse_amp  (flux_pulse_amp),
      .flux_pulse_flat (flux_pulse_flat),
      .flux_scale      (flux_scale),
      .flux_offset     (flux_offset),
      .filter_enable   (filter_enable),
      .filter_taps     (filter_taps),
      .filter_tap_sum  (filter_tap_sum),
      .filter_on       (filter_on),
      .filter_coef_a   (filter_coef_a),
      .filter_coef_b   (filter_coef_b),
      .filter_load     (filter_load),
      .lmem_req        (lmem_req),
      .lmem_we         (lmem_we),
      .lmem_sel        (lmem_sel),
      .lmem_addr       (lmem_addr),
      .lmem_wdata      (lmem_wdata),
      .lmem_rdata      (free_lmem_rdata),
      .dac_flux_data   (free_dac_flux_data),
      .busy            (free_busy),
      .cut_pulse       (free_cut_pulse),
      .cut_channel     (free_cut_channel),
      .sat_pulse       (free_sat_pulse),
      .filter_settling (free_filter_settling)
  );

endmodule
