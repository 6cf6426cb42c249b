`include "rqc_defs.vh"

// The flux unit: CHANNELS real channels, each on its own lane clock.
// Every channel plays its envelope with its active scale and offset, holds
// its output between pulses and ends in its predistortion filter. This level
// only splits the buses and gathers host read data, busy flags and events.
module rqc_flux #(
    parameter CHANNELS = 16,
    parameter TAPS     = `RQC_FILTER_TAPS,
    parameter SECTIONS = `RQC_FILTER_SECTIONS
) (
    input  wire                              clk,
    input  wire [              CHANNELS-1:0] lane_clk,
    input  wire                              rst_n,
    input  wire                              test_mode,
    input  wire                              core_rst_n,
    // events
    input  wire [              CHANNELS-1:0] flux_pulse_valid,
    input  wire [            CHANNELS*2-1:0] flux_pulse_pos,
    input  wire [           CHANNELS*11-1:0] flux_pulse_start,
    input  wire [           CHANNELS*12-1:0] flux_pulse_len,
    input  wire [           CHANNELS*16-1:0] flux_pulse_amp,
    input  wire [           CHANNELS*12-1:0] flux_pulse_flat,
    // calibration
    input  wire [           CHANNELS*16-1:0] flux_scale,
    input  wire [           CHANNELS*16-1:0] flux_offset,
    input  wire [              CHANNELS-1:0] filter_enable,
    input  wire [      CHANNELS*TAPS*16-1:0] filter_taps,
    input  wire [           CHANNELS*19-1:0] filter_tap_sum,
    input  wire [     CHANNELS*SECTIONS-1:0] filter_on,
    input  wire [CHANNELS*SECTIONS*8*32-1:0] filter_coef_a,
    input  wire [CHANNELS*SECTIONS*4*25-1:0] filter_coef_b,
    input  wire [              CHANNELS-1:0] filter_load,
    // lane memory bus
    input  wire                              lmem_req,
    input  wire                              lmem_we,
    input  wire [                       6:0] lmem_sel,
    input  wire [                       7:0] lmem_addr,
    input  wire [                     127:0] lmem_wdata,
    output reg  [                     127:0] lmem_rdata,
    // out
    output wire [           CHANNELS*64-1:0] dac_flux_data,
    output reg  [              CHANNELS-1:0] busy,
    output reg                               cut_pulse,
    output reg  [                       3:0] cut_channel,
    output wire [              CHANNELS-1:0] sat_pulse,
    output reg  [              CHANNELS-1:0] filter_settling
);

  wire [    CHANNELS-1:0] channel_active;
  wire [    CHANNELS-1:0] channel_cut;
  wire [CHANNELS*128-1:0] channel_rdata;
  wire [    CHANNELS-1:0] channel_reading;
  wire [    CHANNELS-1:0] channel_settling;

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      rqc_flux_channel #(
          .CHANNEL (channel),
          .TAPS    (TAPS),
          .SECTIONS(SECTIONS)
      ) u_channel (
          .lane_clk      (lane_clk[channel]),
          .rst_n         (rst_n),
          .core_rst_n    (core_rst_n),
          .test_mode     (test_mode),
          .pulse_valid   (flux_pulse_valid[channel]),
          .pulse_pos     (flux_pulse_pos[channel*2+:2]),
          .pulse_start   (flux_pulse_start[channel*11+:11]),
          .pulse_len     (flux_pulse_len[channel*12+:12]),
          .pulse_amp     (flux_pulse_amp[channel*16+:16]),
          .pulse_flat    (flux_pulse_flat[channel*12+:12]),
          .scale         (flux_scale[channel*16+:16]),
          .offset        (flux_offset[channel*16+:16]),
          .filter_enable (filter_enable[channel]),
          .filter_taps   (filter_taps[channel*TAPS*16+:TAPS*16]),
          .filter_tap_sum(filter_tap_sum[channel*19+:19]),
          .filter_on     (filter_on[channel*SECTIONS+:SECTIONS]),
          .filter_coef_a (filter_coef_a[channel*SECTIONS*8*32+:SECTIONS*8*32]),
          .filter_coef_b (filter_coef_b[channel*SECTIONS*4*25+:SECTIONS*4*25]),
          .filter_load   (filter_load[channel]),
          .lmem_req      (lmem_req),
          .lmem_we       (lmem_we),
          .lmem_sel      (lmem_sel),
          .lmem_addr     (lmem_addr),
          .lmem_wdata    (lmem_wdata),
          .host_rdata    (channel_rdata[channel*128+:128]),
          .host_reading  (channel_reading[channel]),
          .dac_data      (dac_flux_data[channel*64+:64]),
          .sat_pulse     (sat_pulse[channel]),
          .active        (channel_active[channel]),
          .settling      (channel_settling[channel]),
          .cut_pulse     (channel_cut[channel])
      );
    end
  endgenerate

  // Host read data, two cycles after the request
  reg     [127:0] rdata_any;
  integer         source;

  always @(*) begin
    rdata_any = 128'd0;
    for (source = 0; source < CHANNELS; source = source + 1) begin
      rdata_any = rdata_any | channel_rdata[source*128+:128];
    end
  end

  // A channel's read data is zero unless it is answering a read, so the word
  // can change only while a channel answers or the word still holds a read
  wire rdata_en = (|channel_reading) || (|lmem_rdata) || !rst_n;
  wire rdata_clk;

  rqc_clock_gate u_rdata_gate (
      .clk    (clk),
      .en     (rdata_en),
      .test_en(test_mode),
      .gclk   (rdata_clk)
  );

  always @(posedge rdata_clk) begin
    if (!rst_n) begin
      lmem_rdata <= 128'd0;
    end else begin
      lmem_rdata <= rdata_any;
    end
  end

  // Cut report, lowest channel first
  reg     [3:0] cut_first;
  integer       scan;

  always @(*) begin
    cut_first = 4'd0;
    for (scan = CHANNELS - 1; scan >= 0; scan = scan - 1) begin
      if (channel_cut[scan]) begin
        cut_first = scan[3:0];
      end
    end
  end

  // Busy covers the pulse pipeline alone, and settling the filter tails
  always @(posedge clk) begin
    if (!core_rst_n) begin
      cut_pulse       <= 1'b0;
      cut_channel     <= 4'd0;
      busy            <= {CHANNELS{1'b0}};
      filter_settling <= {CHANNELS{1'b0}};
    end else begin
      cut_pulse       <= |channel_cut;
      cut_channel     <= cut_first;
      busy            <= channel_active;
      filter_settling <= channel_settling;
    end
  end

endmodule
