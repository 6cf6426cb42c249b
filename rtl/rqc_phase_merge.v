`include "rqc_defs.vh"

// Phase merge and present stage of one tone line
//
// Every passing phase update applies, so for each tone we sum the increments
// that fall on each of the four sample positions of the cycle. Increments of
// group entries that are not passing phase updates are forced to zero, so the
// adders stay still between events, and the present registers sit behind a
// clock gate that opens only while an update arrives or is presented.
module rqc_phase_merge #(
    parameter TONES = 4
) (
    input  wire                                        clk,
    input  wire                                        core_rst_n,
    input  wire                                        test_mode,
    input  wire [  `RQC_ARM_DEPTH*`RQC_TL_CLASS_W-1:0] grp_class,
    input  wire [            `RQC_ARM_DEPTH*TONES-1:0] grp_pass,
    input  wire [                `RQC_ARM_DEPTH*2-1:0] grp_pos,
    input  wire [`RQC_ARM_DEPTH*`RQC_TL_PAYLOAD_W-1:0] grp_payload,
    output reg  [                           TONES-1:0] phase_valid,
    output reg  [                        TONES*64-1:0] phase_inc
);

  localparam SLOTS = `RQC_ARM_DEPTH;
  localparam CLASS_W = `RQC_TL_CLASS_W;
  localparam PAYLOAD_W = `RQC_TL_PAYLOAD_W;
  localparam POSITIONS = `RQC_SAMPLES;

  // Operands per tone, position and group entry
  reg [TONES-1:0] any;
  reg [15:0] term[0:TONES*POSITIONS-1][0:SLOTS-1];
  reg [PAYLOAD_W-1:0] payload;
  reg update;
  integer t;
  integer p;
  integer s;
  always @(*) begin
    any = {TONES{1'b0}};
    for (t = 0; t < TONES; t = t + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        update  = (grp_class[s*CLASS_W+:CLASS_W] == `RQC_TL_CLASS_PHASE) & grp_pass[s*TONES+t];
        payload = grp_payload[s*PAYLOAD_W+:PAYLOAD_W];
        any[t]  = any[t] | update;
        for (p = 0; p < POSITIONS; p = p + 1) begin
          term[t*POSITIONS+p][s] = (update && grp_pos[s*2+:2] == p[1:0]) ? payload[`RQC_EV_PHASE] :
                                                                           16'd0;
        end
      end
    end
  end

  // Balanced adder tree of eight operands, three adds deep
  reg [TONES*64-1:0] sum;
  reg [15:0] pair[0:3];
  reg [15:0] quad[0:1];
  integer o;
  always @(*) begin
    for (o = 0; o < TONES * POSITIONS; o = o + 1) begin
      for (s = 0; s < 4; s = s + 1) begin
        pair[s] = term[o][2*s] + term[o][2*s+1];
      end
      quad[0] = pair[0] + pair[1];
      quad[1] = pair[2] + pair[3];
      sum[o*16+:16] = quad[0] + quad[1];
    end
  end

  // Present stage clock
  // With no update arriving the sums are zero, and with none presented the
  // registers already hold zero, so a shut gate changes nothing.
  wire present_en = (|any) | (|phase_valid) | ~core_rst_n;
  wire present_clk;

  rqc_clock_gate u_present_gate (
      .clk    (clk),
      .en     (present_en),
      .test_en(test_mode),
      .gclk   (present_clk)
  );

  always @(posedge present_clk) begin
    if (!core_rst_n) begin
      phase_valid <= {TONES{1'b0}};
      phase_inc   <= {TONES * 64{1'b0}};
    end else begin
      phase_valid <= any;
      phase_inc   <= sum;
    end
  end

endmodule
