`include "rqc_defs.vh"

// Proof harness for the flux unit's read word gate and the envelope path gate
// of one channel, every input but the filter settings free and the lane clock
// running with clk
module rqc_gate_flux_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         core_rst_n,
    input logic         test_mode,
    input logic         pulse_valid,
    input logic [  1:0] pulse_pos,
    input logic [ 10:0] pulse_start,
    input logic [ 11:0] pulse_len,
    input logic [ 15:0] pulse_amp,
    input logic [ 11:0] pulse_flat,
    input logic [ 15:0] scale,
    input logic [ 15:0] offset,
    input logic         lmem_req,
    input logic         lmem_we,
    input logic [  6:0] lmem_sel,
    input logic [  7:0] lmem_addr,
    input logic [127:0] lmem_wdata
);

  logic [127:0] lmem_rdata;

  rqc_flux #(
      .CHANNELS(1)
  ) u_flux (
      .clk             (clk),
      .lane_clk        (clk),
      .rst_n           (rst_n),
      .test_mode       (test_mode),
      .core_rst_n      (core_rst_n),
      .flux_pulse_valid(pulse_valid),
      .flux_pulse_pos  (pulse_pos),
      .flux_pulse_start(pulse_start),
      .flux_pulse_len  (pulse_len),
      .flux_pulse_amp  (pulse_amp),
      .flux_pulse_flat (pulse_flat),
      .flux_scale      (scale),
      .flux_offset     (offset),
      .filter_enable   (1'b0),
      .filter_taps     ('0),
      .filter_tap_sum  ('0),
      .filter_on       ('0),
      .filter_coef_a   ('0),
      .filter_coef_b   ('0),
      .filter_load     (1'b0),
      .lmem_req        (lmem_req),
      .lmem_we         (lmem_we),
      .lmem_sel        (lmem_sel),
      .lmem_addr       (lmem_addr),
      .lmem_wdata      (lmem_wdata),
      .lmem_rdata      (lmem_rdata),
      .dac_flux_data   (),
      .busy            (),
      .cut_pulse       (),
      .cut_channel     (),
      .sat_pulse       (),
      .filter_settling ()
  );

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // The top holds the core reset low with the block reset
  always_comb begin
    if (!rst_n) assume (!core_rst_n);
  end

  // The word behind a gate that was shut must come out of the edge unchanged
  logic         pass_reg;
  logic [127:0] word_reg;

  always_ff @(posedge clk) begin
    pass_reg <= u_flux.rdata_en;
    word_reg <= lmem_rdata;
  end

  always_ff @(posedge clk) begin
    if (started_reg) begin
      a_rdata_held : assert (pass_reg || lmem_rdata == word_reg);
      a_rdata_change : assert (u_flux.rdata_any == lmem_rdata || u_flux.rdata_en);
    end
  end

  // Everything behind the channel's envelope path gate
  // The clock-gate cell of this proof passes every edge, so the path must
  // come out of an edge whose gate was shut unchanged by itself.
  localparam int FRONT_W = 1 + 11 + 14 + 13 + 11 + 13 + 12 + 16 + 3 + 16 + 2 * 8 + 2 + 8 + 3 * 8 +
      2 * 128 + 1 + 4 * (1 + 1 + 1 + 8 + 3) + 4 * (16 + 16 + 1 + 1 + 1 + 3) + 4 * 18 + 17 + 4 + 128;

  wire [FRONT_W-1:0] front = {
    u_flux.g_channel[0].u_channel.play_active_reg,
    u_flux.g_channel[0].u_channel.play_start_reg,
    u_flux.g_channel[0].u_channel.play_base_reg,
    u_flux.g_channel[0].u_channel.play_total_reg,
    u_flux.g_channel[0].u_channel.play_half_reg,
    u_flux.g_channel[0].u_channel.play_hold_end_reg,
    u_flux.g_channel[0].u_channel.play_flat_reg,
    u_flux.g_channel[0].u_channel.play_amp_reg,
    u_flux.g_channel[0].u_channel.recent_reg,
    u_flux.g_channel[0].u_channel.play_gain_reg,
    u_flux.g_channel[0].u_channel.fetch_word_reg[0],
    u_flux.g_channel[0].u_channel.fetch_word_reg[1],
    u_flux.g_channel[0].u_channel.fetch_valid_reg,
    u_flux.g_channel[0].u_channel.scheduled_reg,
    u_flux.g_channel[0].u_channel.tag_reg[0],
    u_flux.g_channel[0].u_channel.tag_reg[1],
    u_flux.g_channel[0].u_channel.tag_reg[2],
    u_flux.g_channel[0].u_channel.hold_word_reg[0],
    u_flux.g_channel[0].u_channel.hold_word_reg[1],
    u_flux.g_channel[0].u_channel.host_read_reg,
    u_flux.g_channel[0].u_channel.plan_live_reg,
    u_flux.g_channel[0].u_channel.plan_new_reg,
    u_flux.g_channel[0].u_channel.plan_late_reg,
    u_flux.g_channel[0].u_channel.plan_word_reg,
    u_flux.g_channel[0].u_channel.plan_sub_reg,
    u_flux.g_channel[0].u_channel.pick_sample_reg,
    u_flux.g_channel[0].u_channel.pick_gain_reg,
    u_flux.g_channel[0].u_channel.pick_live_reg,
    u_flux.g_channel[0].u_channel.pick_new_reg,
    u_flux.g_channel[0].u_channel.pick_late_reg,
    u_flux.g_channel[0].u_channel.pick_sub_reg,
    u_flux.g_channel[0].u_channel.scaled_reg,
    u_flux.g_channel[0].u_channel.scaled_live_reg,
    u_flux.g_channel[0].u_channel.held_reg,
    u_flux.g_channel[0].u_channel.tail_reg,
    u_flux.g_channel[0].u_channel.ram_rdata
  };

  logic front_pass_reg;
  logic [FRONT_W-1:0] front_reg;

  always_ff @(posedge clk) begin
    front_pass_reg <= u_flux.g_channel[0].u_channel.front_en || test_mode;
    front_reg <= front;
  end

  always_ff @(posedge clk) begin
    if (started_reg) begin
      a_front_held : assert (front_pass_reg || front == front_reg);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (started_reg && rst_n) begin
      c_read_word : cover (lmem_rdata != 128'd0);
      c_word_cleared : cover (!u_flux.rdata_en && word_reg != 128'd0);
      c_front_shut : cover (!u_flux.g_channel[0].u_channel.front_en && front_reg != front);
    end
  end

endmodule
