// Two tone-synthesis lines on one stimulus, one on a gated lane clock

module rqc_tone_synth_tb #(
    parameter TONES     = 4,
    parameter TONE_BASE = 0
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                core_rst_n,
    input  wire                sync_clear_next,
    input  wire                gate_en,
    input  wire [   TONES-1:0] tone_pulse_valid,
    input  wire [ TONES*2-1:0] tone_pulse_pos,
    input  wire [TONES*11-1:0] tone_pulse_start,
    input  wire [TONES*12-1:0] tone_pulse_len,
    input  wire [TONES*16-1:0] tone_pulse_amp,
    input  wire [TONES*12-1:0] tone_pulse_flat,
    input  wire [   TONES-1:0] tone_phase_valid,
    input  wire [TONES*64-1:0] tone_phase_inc,
    input  wire [TONES*32-1:0] tone_freq,
    input  wire                tone_freq_load,
    input  wire [TONES*16-1:0] tone_amp,
    input  wire                lmem_req,
    input  wire                lmem_we,
    input  wire [         6:0] lmem_sel,
    input  wire [         7:0] lmem_addr,
    input  wire [       127:0] lmem_wdata,
    output wire                lane_clk,
    output wire [       127:0] lmem_rdata,
    output wire [       127:0] dac_data,
    output wire                busy,
    output wire [TONES*32-1:0] acc_out,
    output wire                cut_pulse,
    output wire [         4:0] cut_tone,
    output wire                sat_pulse,
    output wire [       127:0] free_lmem_rdata,
    output wire [       127:0] free_dac_data,
    output wire                free_busy,
    output wire [TONES*32-1:0] free_acc_out,
    output wire                free_cut_pulse,
    output wire [         4:0] free_cut_tone,
    output wire                free_sat_pulse
);

  // Lane clock as the power manager forms it
  wire lane_en = gate_en | busy | ~rst_n | ~core_rst_n;

  rqc_clock_gate gate (
      .clk    (clk),
      .en     (lane_en),
      .test_en(1'b0),
      .gclk   (lane_clk)
  );

  rqc_tone_synth #(
      .TONES    (TONES),
      .TONE_BASE(TONE_BASE)
  ) gated (
      .clk             (clk),
      .lane_clk        (lane_clk),
      .rst_n           (rst_n),
      .core_rst_n      (core_rst_n),
      .test_mode       (1'b0),
      .sync_clear_next (sync_clear_next),
      .tone_pulse_valid(tone_pulse_valid),
      .tone_pulse_pos  (tone_pulse_pos),
      .tone_pulse_start(tone_pulse_start),
      .tone_pulse_len  (tone_pulse_len),
      .tone_pulse_amp  (tone_pulse_amp),
      .tone_pulse_flat (tone_pulse_flat),
      .tone_phase_valid(tone_phase_valid),
      .tone_phase_inc  (tone_phase_inc),
      .tone_freq       (tone_freq),
      .tone_freq_load  (tone_freq_load),
      .tone_amp        (tone_amp),
      .lmem_req        (lmem_req),
      .lmem_we         (lmem_we),
      .lmem_sel        (lmem_sel),
      .lmem_addr       (lmem_addr),
      .lmem_wdata      (lmem_wdata),
      .lmem_rdata      (lmem_rdata),
      .dac_data        (dac_data),
      .busy            (busy),
      .acc_out         (acc_out),
      .cut_pulse       (cut_pulse),
      .cut_tone        (cut_tone),
      .sat_pulse       (sat_pulse)
  );

  rqc_tone_synth #(
      .TONES    (TONES),
      .TONE_BASE(TONE_BASE)
  ) free (
      .clk             (clk),
      .lane_clk        (clk),
      .rst_n           (rst_n),
      .core_rst_n      (core_rst_n),
      .test_mode       (1'b0),
      .sync_clear_next (sync_clear_next),
      .tone_pulse_valid(tone_pulse_valid),
      .tone_pulse_pos  (tone_pulse_pos),
      .tone_pulse_start(tone_pulse_start),
      .tone_pulse_len  (tone_pulse_len),
      .tone_pulse_amp  (tone_pulse_amp),
      .tone_pulse_flat (tone_pulse_flat),
      .tone_phase_valid(tone_phase_valid),
      .tone_phase_inc  (tone_phase_inc),
      .tone_freq       (tone_freq),
      .tone_freq_load  (tone_freq_load),
      .tone_amp        (tone_amp),
      .lmem_req        (lmem_req),
      .lmem_we         (lmem_we),
      .lmem_sel        (lmem_sel),
      .lmem_addr       (lmem_addr),
      .lmem_wdata      (lmem_wdata),
      .lmem_rdata      (free_lmem_rdata),
      .dac_data        (free_dac_data),
      .busy            (free_busy),
      .acc_out         (free_acc_out),
      .cut_pulse       (free_cut_pulse),
      .cut_tone        (free_cut_tone),
      .sat_pulse       (free_sat_pulse)
  );

endmodule
