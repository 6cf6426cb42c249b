// Cover points of tone synthesis
module rqc_tone_synth_cover #(
    parameter int TONES = 4
) (
    input logic                clk,
    input logic                lane_clk,
    input logic                rst_n,
    input logic                core_rst_n,
    input logic [   TONES-1:0] tone_pulse_valid,
    input logic [ TONES*2-1:0] tone_pulse_pos,
    input logic [TONES*12-1:0] tone_pulse_flat,
    input logic [   TONES-1:0] tone_phase_valid,
    input logic [TONES*64-1:0] tone_phase_inc,
    input logic                cut_pulse,
    input logic                sat_pulse
);

  wire              live = rst_n && core_rst_n;

  // Lane clock edges, counted on the lane clock and compared on the free one
  logic [      7:0] lane_edges;
  logic [      7:0] lane_edges_seen;
  logic             lane_ran_before;
  logic [TONES-1:0] pulse_before;

  always_ff @(posedge lane_clk) begin
    if (!rst_n) lane_edges <= '0;
    else lane_edges <= lane_edges + 8'd1;
  end

  wire lane_ran = lane_edges != lane_edges_seen;

  always_ff @(posedge clk) begin
    lane_edges_seen <= lane_edges;
    lane_ran_before <= lane_ran;
    pulse_before    <= tone_pulse_valid;
  end

  // Pulse starts whose own sample also gets a phase update
  logic [TONES-1:0] phase_at_start;
  logic [TONES-1:0] flat_start;

  always_comb begin
    for (int t = 0; t < TONES; t++) begin
      phase_at_start[t] = tone_pulse_valid[t] && tone_phase_valid[t] &&
          tone_phase_inc[t*64+16*tone_pulse_pos[2*t+:2]+:16] != 16'd0;
      flat_start[t] = tone_pulse_valid[t] && !pulse_before[t] && tone_pulse_flat[12*t+:12] != 12'd0;
    end
  end

  cp_tone_phase_first_sample :
  cover property (@(posedge clk) live && phase_at_start != '0);

  cp_tone_cut :
  cover property (@(posedge clk) live && cut_pulse);

  cp_tone_consecutive_drop :
  cover property (@(posedge clk) live && |(tone_pulse_valid & pulse_before));

  cp_tone_flat_top :
  cover property (@(posedge clk) live && flat_start != '0);

  cp_tone_saturation :
  cover property (@(posedge clk) live && sat_pulse);

  // The previous cycle's pulse met the first lane edge after a gated cycle
  cp_tone_start_after_gate :
  cover property (@(posedge clk) live && |pulse_before && lane_ran && !lane_ran_before);

endmodule

bind rqc_tone_synth rqc_tone_synth_cover #(
    .TONES(TONES)
) u_tone_synth_cover (
    .clk             (clk),
    .lane_clk        (lane_clk),
    .rst_n           (rst_n),
    .core_rst_n      (core_rst_n),
    .tone_pulse_valid(tone_pulse_valid),
    .tone_pulse_pos  (tone_pulse_pos),
    .tone_pulse_flat (tone_pulse_flat),
    .tone_phase_valid(tone_phase_valid),
    .tone_phase_inc  (tone_phase_inc),
    .cut_pulse       (cut_pulse),
    .sat_pulse       (sat_pulse)
);
