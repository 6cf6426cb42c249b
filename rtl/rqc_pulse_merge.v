`include "rqc_defs.vh"

// Pulse merge and present stage of one lane
//
// The group from the arm stage is packed in queue order, so for each tone we
// take the passing pulse with the highest group index and report the others
// as replaced. The winners are registered as the lane's pulse inputs for
// cycle C - 8.
module rqc_pulse_merge #(
    parameter TONES = 4
) (
    input  wire                                        clk,
    input  wire                                        core_rst_n,
    input  wire                                        test_mode,
    input  wire [  `RQC_ARM_DEPTH*`RQC_TL_CLASS_W-1:0] grp_class,
    input  wire [            `RQC_ARM_DEPTH*TONES-1:0] grp_pass,
    input  wire [                `RQC_ARM_DEPTH*2-1:0] grp_pos,
    input  wire [`RQC_ARM_DEPTH*`RQC_TL_PAYLOAD_W-1:0] grp_payload,
    output reg  [                           TONES-1:0] pulse_valid,
    output reg  [                         TONES*2-1:0] pulse_pos,
    output reg  [                        TONES*11-1:0] pulse_start,
    output reg  [                        TONES*12-1:0] pulse_len,
    output reg  [                        TONES*16-1:0] pulse_amp,
    output reg  [                        TONES*12-1:0] pulse_flat,
    output reg                                         replaced_pulse,
    output reg  [                                 2:0] replaced_tone
);

  localparam SLOTS = `RQC_ARM_DEPTH;
  localparam CLASS_W = `RQC_TL_CLASS_W;
  localparam PAYLOAD_W = `RQC_TL_PAYLOAD_W;

  // Last passing pulse per tone
  reg [TONES-1:0] valid;
  reg [TONES-1:0] replaced;
  reg [TONES*2-1:0] pos;
  reg [TONES*11-1:0] start;
  reg [TONES*12-1:0] len;
  reg [TONES*16-1:0] amp;
  reg [TONES*12-1:0] flat;
  reg [PAYLOAD_W-1:0] payload;
  reg candidate;
  integer t;
  integer s;
  always @(*) begin
    valid    = {TONES{1'b0}};
    replaced = {TONES{1'b0}};
    pos      = {TONES * 2{1'b0}};
    start    = {TONES * 11{1'b0}};
    len      = {TONES * 12{1'b0}};
    amp      = {TONES * 16{1'b0}};
    flat     = {TONES * 12{1'b0}};
    for (t = 0; t < TONES; t = t + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        candidate = (grp_class[s*CLASS_W+:CLASS_W] == `RQC_TL_CLASS_PULSE) & grp_pass[s*TONES+t];
        payload   = grp_payload[s*PAYLOAD_W+:PAYLOAD_W];
        if (candidate) begin
          replaced[t]     = valid[t];
          valid[t]        = 1'b1;
          pos[t*2+:2]     = grp_pos[s*2+:2];
          start[t*11+:11] = payload[`RQC_EV_ENV_START];
          len[t*12+:12]   = payload[`RQC_EV_ENV_LEN];
          amp[t*16+:16]   = payload[`RQC_EV_AMP];
          flat[t*12+:12]  = payload[`RQC_EV_FLAT];
        end
      end
    end
  end

  // First replaced tone, for the error info
  reg [2:0] first_replaced;
  always @(*) begin
    first_replaced = 3'd0;
    for (t = TONES - 1; t >= 0; t = t - 1) begin
      if (replaced[t]) begin
        first_replaced = t[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      pulse_valid    <= {TONES{1'b0}};
      replaced_pulse <= 1'b0;
      replaced_tone  <= 3'd0;
    end else begin
      pulse_valid    <= valid;
      replaced_pulse <= |replaced;
      replaced_tone  <= first_replaced;
    end
  end

  // Pulse fields are data, read only with their valid bit, and they load
  // only with a pulse, so their clock is gated by the same condition
  wire fields_en = |valid;
  wire fields_clk;

  rqc_clock_gate u_fields_gate (
      .clk    (clk),
      .en     (fields_en),
      .test_en(test_mode),
      .gclk   (fields_clk)
  );

  always @(posedge fields_clk) begin
    if (fields_en) begin
      pulse_pos   <= pos;
      pulse_start <= start;
      pulse_len   <= len;
      pulse_amp   <= amp;
      pulse_flat  <= flat;
    end
  end

endmodule
