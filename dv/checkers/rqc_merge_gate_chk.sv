// Assertions on the clock gates of the phase and pulse merge stages

module rqc_phase_merge_gate_chk #(
    parameter int TONES = 4
) (
    input logic                clk,
    input logic                core_rst_n,
    input logic                present_en,
    input logic [   TONES-1:0] any,
    input logic [TONES*64-1:0] sum,
    input logic [   TONES-1:0] phase_valid,
    input logic [TONES*64-1:0] phase_inc
);

  a_present_load :
  assert property (@(posedge clk) disable iff (!core_rst_n) any != '0 |-> present_en)
  else $error("phase merge: update decided with the present gate shut");

  a_present_reset :
  assert property (@(posedge clk) !core_rst_n |-> present_en)
  else $error("phase merge: present gate shut in reset");

  // A shut gate only skips loads that would not change the registers
  a_present_held :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !present_en |-> any == phase_valid && sum == phase_inc)
  else $error("phase merge: gate shut on a change of the present stage");

endmodule

bind rqc_phase_merge rqc_phase_merge_gate_chk #(
    .TONES(TONES)
) u_gate_chk (
    .clk        (clk),
    .core_rst_n (core_rst_n),
    .present_en (present_en),
    .any        (any),
    .sum        (sum),
    .phase_valid(phase_valid),
    .phase_inc  (phase_inc)
);

// Fields presented by the pulse merge
module rqc_pulse_merge_gate_chk #(
    parameter int TONES = 4
) (
    input logic                clk,
    input logic                core_rst_n,
    input logic [ TONES*2-1:0] pos,
    input logic [TONES*11-1:0] start,
    input logic [TONES*12-1:0] len,
    input logic [TONES*16-1:0] amp,
    input logic [TONES*12-1:0] flat,
    input logic [   TONES-1:0] pulse_valid,
    input logic [ TONES*2-1:0] pulse_pos,
    input logic [TONES*11-1:0] pulse_start,
    input logic [TONES*12-1:0] pulse_len,
    input logic [TONES*16-1:0] pulse_amp,
    input logic [TONES*12-1:0] pulse_flat
);

  localparam int FIELD_W = 53;

  // Presented fields of each tone against those decided in the cycle before
  for (genvar t = 0; t < TONES; t++) begin : g_tone
    wire [FIELD_W-1:0] presented = {
      pulse_pos[t*2+:2],
      pulse_start[t*11+:11],
      pulse_len[t*12+:12],
      pulse_amp[t*16+:16],
      pulse_flat[t*12+:12]
    };
    wire [FIELD_W-1:0] decided = {
      pos[t*2+:2], start[t*11+:11], len[t*12+:12], amp[t*16+:16], flat[t*12+:12]
    };

    logic [FIELD_W-1:0] decided_reg;

    always @(posedge clk) begin
      decided_reg <= decided;
    end

    a_fields_current :
    assert property (@(posedge clk) disable iff (!core_rst_n)
        pulse_valid[t] |-> presented == decided_reg)
    else $error("pulse merge: tone %0d presented with stale fields", t);
  end

endmodule

bind rqc_pulse_merge rqc_pulse_merge_gate_chk #(
    .TONES(TONES)
) u_gate_chk (
    .clk        (clk),
    .core_rst_n (core_rst_n),
    .pos        (pos),
    .start      (start),
    .len        (len),
    .amp        (amp),
    .flat       (flat),
    .pulse_valid(pulse_valid),
    .pulse_pos  (pulse_pos),
    .pulse_start(pulse_start),
    .pulse_len  (pulse_len),
    .pulse_amp  (pulse_amp),
    .pulse_flat (pulse_flat)
);
