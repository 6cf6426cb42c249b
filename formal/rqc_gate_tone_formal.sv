`include "rqc_defs.vh"

// Proof harness for the clock gate of a tone-synthesis line's frequency copy
module rqc_gate_tone_formal #(
    parameter int TONES = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                core_rst_n,
    input logic                test_mode,
    input logic                sync_clear_next,
    input logic [   TONES-1:0] tone_pulse_valid,
    input logic [ TONES*2-1:0] tone_pulse_pos,
    input logic [TONES*11-1:0] tone_pulse_start,
    input logic [TONES*12-1:0] tone_pulse_len,
    input logic [TONES*16-1:0] tone_pulse_amp,
    input logic [TONES*12-1:0] tone_pulse_flat,
    input logic [   TONES-1:0] tone_phase_valid,
    input logic [TONES*64-1:0] tone_phase_inc,
    input logic [TONES*32-1:0] tone_freq,
    input logic                tone_freq_load,
    input logic [TONES*16-1:0] tone_amp,
    input logic                lmem_req,
    input logic                lmem_we,
    input logic [         6:0] lmem_sel,
    input logic [         7:0] lmem_addr,
    input logic [       127:0] lmem_wdata
);

  // Unit under proof, with the lane clock on clk
  // verilator lint_off UNUSEDSIGNAL
  logic [       127:0] lmem_rdata;
  logic [       127:0] dac_data;
  logic                busy;
  logic [TONES*32-1:0] acc_out;
  logic                cut_pulse;
  logic [         4:0] cut_tone;
  logic                sat_pulse;
  // verilator lint_on UNUSEDSIGNAL

  rqc_tone_synth #(
      .TONES    (TONES),
      .TONE_BASE(0)
  ) dut (
      .clk             (clk),
      .lane_clk        (clk),
      .rst_n           (rst_n),
      .core_rst_n      (core_rst_n),
      .test_mode       (test_mode),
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

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // The clock-gate cell of this proof passes every edge, so the copy must
  // come out of an edge its gate blocked unchanged by itself
  logic                pass_reg;
  logic [TONES*32-1:0] freq_prev_reg;

  always @(posedge clk) begin
    pass_reg      <= dut.freq_en || test_mode;
    freq_prev_reg <= dut.freq_reg;
  end

  always @(posedge clk) begin
    if (started_reg) begin
      a_load : assert (!tone_freq_load || dut.freq_en);
      a_reset : assert (rst_n || dut.freq_en);
      a_held : assert (pass_reg || dut.freq_reg == freq_prev_reg);
      c_shut : cover (rst_n && !test_mode && !dut.freq_en && freq_prev_reg != '0);
    end
  end

endmodule
