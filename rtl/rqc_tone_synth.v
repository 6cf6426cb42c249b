`include "rqc_defs.vh"

// One tone-synthesis line of TONES tones, TONE_BASE being the global number
// of its tone 0. Phase accumulators run on the ungated clock; everything from
// the envelope read to the DAC register runs on the lane clock, eight cycles
// from the event to the first sample at the port. Each tone has its own
// player and phase path, and the mixer sums the tones into the DAC word. The
// calibration bank shows a new frequency a cycle before it is active, and the
// timeline shows the SYNC clear a cycle early, and we register both here.
module rqc_tone_synth #(
    parameter TONES     = 4,
    parameter TONE_BASE = 0
) (
    input  wire                clk,
    input  wire                lane_clk,
    input  wire                rst_n,
    input  wire                core_rst_n,
    input  wire                test_mode,
    input  wire                sync_clear_next,
    // events
    input  wire [   TONES-1:0] tone_pulse_valid,
    input  wire [ TONES*2-1:0] tone_pulse_pos,
    input  wire [TONES*11-1:0] tone_pulse_start,
    input  wire [TONES*12-1:0] tone_pulse_len,
    input  wire [TONES*16-1:0] tone_pulse_amp,
    input  wire [TONES*12-1:0] tone_pulse_flat,
    input  wire [   TONES-1:0] tone_phase_valid,
    input  wire [TONES*64-1:0] tone_phase_inc,
    // calibration
    input  wire [TONES*32-1:0] tone_freq,
    input  wire                tone_freq_load,
    input  wire [TONES*16-1:0] tone_amp,
    // lane memory bus
    input  wire                lmem_req,
    input  wire                lmem_we,
    input  wire [         6:0] lmem_sel,
    input  wire [         7:0] lmem_addr,
    input  wire [       127:0] lmem_wdata,
    output reg  [       127:0] lmem_rdata,
    // out
    output wire [       127:0] dac_data,
    output reg                 busy,
    output wire [TONES*32-1:0] acc_out,
    output reg                 cut_pulse,
    output reg  [         4:0] cut_tone,
    output wire                sat_pulse
);

  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer U_W = `RQC_ENV_SCALED_W;
  localparam integer TRIG_W = `RQC_TRIG_W;

  wire [                 TONES-1:0] tone_active;
  wire [                 TONES-1:0] tone_cut;
  wire [             TONES*128-1:0] tone_host_rdata;
  wire [   TONES*POSITIONS*U_W-1:0] scaled_i;
  wire [   TONES*POSITIONS*U_W-1:0] scaled_q;
  wire [       TONES*POSITIONS-1:0] scaled_valid;
  wire [TONES*POSITIONS*TRIG_W-1:0] sin;
  wire [TONES*POSITIONS*TRIG_W-1:0] cos;
  wire                              mix_active;

  // Active frequencies
  // Like the calibration bank's own copy, this one is reset by rst_n alone
  // and keeps its value through a core reset.
  wire                              freq_en = tone_freq_load | ~rst_n;
  wire                              freq_clk;
  reg  [              TONES*32-1:0] freq_reg;

  rqc_clock_gate u_freq_gate (
      .clk    (clk),
      .en     (freq_en),
      .test_en(test_mode),
      .gclk   (freq_clk)
  );

  always @(posedge freq_clk) begin
    if (!rst_n) begin
      freq_reg <= {TONES * 32{1'b0}};
    end else if (tone_freq_load) begin
      freq_reg <= tone_freq;
    end
  end

  // SYNC clear of the accumulators, on the ungated clock
  reg sync_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_clear_reg <= 1'b0;
    end else begin
      sync_clear_reg <= sync_clear_next;
    end
  end

  genvar tone;
  generate
    for (tone = 0; tone < TONES; tone = tone + 1) begin : g_tone
      wire [POSITIONS-1:0] sample_live;
      wire                 phase_enable;

      rqc_phase_acc u_acc (
          .clk             (clk),
          .rst_n           (rst_n),
          .sync_clear_pulse(sync_clear_reg),
          .freq            (freq_reg[tone*32+:32]),
          .acc             (acc_out[tone*32+:32])
      );

      rqc_tone_player #(
          .TONE(TONE_BASE + tone)
      ) u_player (
          .lane_clk    (lane_clk),
          .rst_n       (rst_n),
          .core_rst_n  (core_rst_n),
          .pulse_valid (tone_pulse_valid[tone]),
          .pulse_pos   (tone_pulse_pos[tone*2+:2]),
          .pulse_start (tone_pulse_start[tone*11+:11]),
          .pulse_len   (tone_pulse_len[tone*12+:12]),
          .pulse_amp   (tone_pulse_amp[tone*16+:16]),
          .pulse_flat  (tone_pulse_flat[tone*12+:12]),
          .cal_amp     (tone_amp[tone*16+:16]),
          .lmem_req    (lmem_req),
          .lmem_we     (lmem_we),
          .lmem_sel    (lmem_sel),
          .lmem_addr   (lmem_addr),
          .lmem_wdata  (lmem_wdata),
          .host_rdata  (tone_host_rdata[tone*128+:128]),
          .sample_live (sample_live),
          .phase_enable(phase_enable),
          .scaled_i    (scaled_i[tone*POSITIONS*U_W+:POSITIONS*U_W]),
          .scaled_q    (scaled_q[tone*POSITIONS*U_W+:POSITIONS*U_W]),
          .scaled_valid(scaled_valid[tone*POSITIONS+:POSITIONS]),
          .active      (tone_active[tone]),
          .cut_pulse   (tone_cut[tone])
      );

      rqc_tone_phase u_phase (
          .lane_clk    (lane_clk),
          .core_rst_n  (core_rst_n),
          .phase_valid (tone_phase_valid[tone]),
          .phase_inc   (tone_phase_inc[tone*64+:64]),
          .acc         (acc_out[tone*32+:32]),
          .freq        (freq_reg[tone*32+:32]),
          .sample_live (sample_live),
          .phase_enable(phase_enable),
          .sin         (sin[tone*POSITIONS*TRIG_W+:POSITIONS*TRIG_W]),
          .cos         (cos[tone*POSITIONS*TRIG_W+:POSITIONS*TRIG_W])
      );
    end
  endgenerate

  rqc_tone_mix #(
      .TONES(TONES)
  ) u_mix (
      .lane_clk    (lane_clk),
      .core_rst_n  (core_rst_n),
      .scaled_i    (scaled_i),
      .scaled_q    (scaled_q),
      .scaled_valid(scaled_valid),
      .sin         (sin),
      .cos         (cos),
      .dac_data    (dac_data),
      .sat_pulse   (sat_pulse),
      .active      (mix_active)
  );

  // Host read data, two cycles after the request
  reg     [127:0] host_rdata_any;
  integer         source;

  always @(*) begin
    host_rdata_any = 128'd0;
    for (source = 0; source < TONES; source = source + 1) begin
      host_rdata_any = host_rdata_any | tone_host_rdata[source*128+:128];
    end
  end

  always @(posedge lane_clk) begin
    if (!rst_n) begin
      lmem_rdata <= 128'd0;
    end else begin
      lmem_rdata <= host_rdata_any;
    end
  end

  // Cut report, lowest tone first
  wire    [4:0] base_tone = TONE_BASE[4:0];
  reg     [4:0] cut_first;
  integer       scan;

  always @(*) begin
    cut_first = 5'd0;
    for (scan = TONES - 1; scan >= 0; scan = scan - 1) begin
      if (tone_cut[scan]) begin
        cut_first = base_tone + scan[4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      cut_pulse <= 1'b0;
      cut_tone  <= 5'd0;
      busy      <= 1'b0;
    end else begin
      cut_pulse <= |tone_cut;
      cut_tone  <= cut_first;
      busy      <= (|tone_active) || mix_active;
    end
  end

endmodule
