`include "rqc_defs.vh"

// Proof harness for the clock gates of the timeline's merge stages: the phase
// present registers and the pulse fields of one line
module rqc_gate_merge_formal #(
    parameter int TONES = 8
) (
    input logic                                        clk,
    input logic                                        core_rst_n,
    input logic                                        test_mode,
    input logic [  `RQC_ARM_DEPTH*`RQC_TL_CLASS_W-1:0] grp_class,
    input logic [            `RQC_ARM_DEPTH*TONES-1:0] grp_pass,
    input logic [                `RQC_ARM_DEPTH*2-1:0] grp_pos,
    input logic [`RQC_ARM_DEPTH*`RQC_TL_PAYLOAD_W-1:0] grp_payload
);

  localparam int FIELD_W = 53;

  // Units under proof
  logic [   TONES-1:0] phase_valid;
  logic [TONES*64-1:0] phase_inc;
  // verilator lint_off UNUSEDSIGNAL
  logic [   TONES-1:0] pulse_valid;
  logic                replaced_pulse;
  logic [         2:0] replaced_tone;
  // verilator lint_on UNUSEDSIGNAL
  logic [ TONES*2-1:0] pulse_pos;
  logic [TONES*11-1:0] pulse_start;
  logic [TONES*12-1:0] pulse_len;
  logic [TONES*16-1:0] pulse_amp;
  logic [TONES*12-1:0] pulse_flat;

  rqc_phase_merge #(
      .TONES(TONES)
  ) u_phase (
      .clk        (clk),
      .core_rst_n (core_rst_n),
      .test_mode  (test_mode),
      .grp_class  (grp_class),
      .grp_pass   (grp_pass),
      .grp_pos    (grp_pos),
      .grp_payload(grp_payload),
      .phase_valid(phase_valid),
      .phase_inc  (phase_inc)
  );

  rqc_pulse_merge #(
      .TONES(TONES)
  ) u_pulse (
      .clk           (clk),
      .core_rst_n    (core_rst_n),
      .test_mode     (test_mode),
      .grp_class     (grp_class),
      .grp_pass      (grp_pass),
      .grp_pos       (grp_pos),
      .grp_payload   (grp_payload),
      .pulse_valid   (pulse_valid),
      .pulse_pos     (pulse_pos),
      .pulse_start   (pulse_start),
      .pulse_len     (pulse_len),
      .pulse_amp     (pulse_amp),
      .pulse_flat    (pulse_flat),
      .replaced_pulse(replaced_pulse),
      .replaced_tone (replaced_tone)
  );

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!core_rst_n);
  end

  // Everything behind each gate
  // The clock-gate cell of this proof passes every edge, so a register whose
  // gate was shut must come out of that edge unchanged by itself.
  wire [TONES*65-1:0] present = {phase_valid, phase_inc};
  wire [TONES*FIELD_W-1:0] fields = {pulse_pos, pulse_start, pulse_len, pulse_amp, pulse_flat};

  logic present_pass_reg;
  logic fields_pass_reg;
  logic [TONES*65-1:0] present_reg;
  logic [TONES*FIELD_W-1:0] fields_reg;

  always @(posedge clk) begin
    present_pass_reg <= u_phase.present_en || test_mode;
    fields_pass_reg  <= u_pulse.fields_en || test_mode;
    present_reg      <= present;
    fields_reg       <= fields;
  end

  // Fields of each tone as a register on the free clock would hold them
  // The fields load only under their own enable, so the held check cannot
  // see a narrow enable. A tone presented with its valid bit must instead
  // show the fields decided in the cycle before.
  logic [TONES*FIELD_W-1:0] tone_fields;
  logic [TONES*FIELD_W-1:0] decided_fields;
  logic [TONES*FIELD_W-1:0] decided_fields_reg;

  for (genvar t = 0; t < TONES; t++) begin : g_tone
    assign tone_fields[t*FIELD_W+:FIELD_W] = {
      pulse_pos[t*2+:2],
      pulse_start[t*11+:11],
      pulse_len[t*12+:12],
      pulse_amp[t*16+:16],
      pulse_flat[t*12+:12]
    };
    assign decided_fields[t*FIELD_W+:FIELD_W] = {
      u_pulse.pos[t*2+:2],
      u_pulse.start[t*11+:11],
      u_pulse.len[t*12+:12],
      u_pulse.amp[t*16+:16],
      u_pulse.flat[t*12+:12]
    };

    always @(posedge clk) begin
      if (started_reg) begin
        a_fields_current :
        assert (!pulse_valid[t] ||
                tone_fields[t*FIELD_W+:FIELD_W] == decided_fields_reg[t*FIELD_W+:FIELD_W]);
      end
    end
  end

  always @(posedge clk) begin
    decided_fields_reg <= decided_fields;
  end

  // A phase update was presented in the cycle before
  logic presented_reg;

  always @(posedge clk) begin
    presented_reg <= started_reg && |phase_valid;
  end

  // Properties
  always @(posedge clk) begin
    if (started_reg) begin
      a_present_load : assert (!(|u_phase.any) || u_phase.present_en);
      a_present_reset : assert (core_rst_n || u_phase.present_en);
      a_present_held : assert (present_pass_reg || present == present_reg);
      a_fields_load : assert (!(|u_pulse.valid) || u_pulse.fields_en);
      a_fields_held : assert (fields_pass_reg || fields == fields_reg);

      c_present_shut : cover (core_rst_n && !test_mode && !u_phase.present_en && presented_reg);
      c_fields_shut : cover (core_rst_n && !test_mode && !u_pulse.fields_en && |pulse_valid);
    end
  end

endmodule
