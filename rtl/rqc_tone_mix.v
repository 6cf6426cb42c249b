`include "rqc_defs.vh"

// Complex multiply of every tone, line sum, rounding and saturation.
// We split each 20 x 18 product at bit 9 of sine and cosine: the first stage
// forms the low and high partial sums, the second joins them into the tone's
// full-precision I and Q. Then the tones are summed with the rounding
// constant, and the last stage shifts, saturates and loads the DAC register.
module rqc_tone_mix #(
    parameter TONES = 4
) (
    input  wire                lane_clk,
    input  wire                core_rst_n,
    input  wire [TONES*80-1:0] scaled_i,
    input  wire [TONES*80-1:0] scaled_q,
    input  wire [ TONES*4-1:0] scaled_valid,
    input  wire [TONES*72-1:0] sin,
    input  wire [TONES*72-1:0] cos,
    output reg  [       127:0] dac_data,
    output reg                 sat_pulse,
    output wire                active
);

  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer LANES = TONES * POSITIONS;
  localparam integer U_W = `RQC_ENV_SCALED_W;
  localparam integer TRIG_W = `RQC_TRIG_W;
  localparam integer SPLIT = 9;
  localparam integer LO_W = U_W + SPLIT + 2;
  localparam integer HI_W = U_W + TRIG_W - SPLIT + 1;
  localparam integer Y_W = U_W + TRIG_W + 1;
  localparam integer SUM_W = Y_W + 3;
  localparam integer ROUND_SHIFT = 21;
  localparam integer DAC_W = `RQC_DAC_W;
  localparam integer SHIFTED_W = SUM_W - ROUND_SHIFT;
  localparam [SUM_W-1:0] ROUND_HALF = {
    {(SUM_W - ROUND_SHIFT) {1'b0}}, 1'b1, {(ROUND_SHIFT - 1) {1'b0}}
  };

  // Partial products
  // Trig operands of idle lanes are forced to zero along with u, so the
  // multipliers hold still while the sine pipes keep stale values.
  reg [TRIG_W-1:0] trig_c;
  reg [TRIG_W-1:0] trig_s;
  reg signed [LO_W-1:0] u_i_lo;
  reg signed [LO_W-1:0] u_q_lo;
  reg signed [LO_W-1:0] c_lo;
  reg signed [LO_W-1:0] s_lo;
  reg signed [HI_W-1:0] u_i_hi;
  reg signed [HI_W-1:0] u_q_hi;
  reg signed [HI_W-1:0] c_hi;
  reg signed [HI_W-1:0] s_hi;
  reg signed [LO_W-1:0] lo_i;
  reg signed [LO_W-1:0] lo_q;
  reg signed [HI_W-1:0] hi_i;
  reg signed [HI_W-1:0] hi_q;
  reg [LANES*LO_W-1:0] part_i_lo_next;
  reg [LANES*LO_W-1:0] part_q_lo_next;
  reg [LANES*HI_W-1:0] part_i_hi_next;
  reg [LANES*HI_W-1:0] part_q_hi_next;
  integer lane;
  integer join_lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      trig_c = scaled_valid[lane] ? cos[lane*TRIG_W+:TRIG_W] : {TRIG_W{1'b0}};
      trig_s = scaled_valid[lane] ? sin[lane*TRIG_W+:TRIG_W] : {TRIG_W{1'b0}};
      u_i_lo = $signed({{(LO_W - U_W) {scaled_i[lane*U_W+U_W-1]}}, scaled_i[lane*U_W+:U_W]});
      u_q_lo = $signed({{(LO_W - U_W) {scaled_q[lane*U_W+U_W-1]}}, scaled_q[lane*U_W+:U_W]});
      u_i_hi = $signed({{(HI_W - U_W) {scaled_i[lane*U_W+U_W-1]}}, scaled_i[lane*U_W+:U_W]});
      u_q_hi = $signed({{(HI_W - U_W) {scaled_q[lane*U_W+U_W-1]}}, scaled_q[lane*U_W+:U_W]});
      c_lo = $signed({{(LO_W - SPLIT) {1'b0}}, trig_c[SPLIT-1:0]});
      s_lo = $signed({{(LO_W - SPLIT) {1'b0}}, trig_s[SPLIT-1:0]});
      c_hi = $signed({{(HI_W - TRIG_W + SPLIT) {trig_c[TRIG_W-1]}}, trig_c[TRIG_W-1:SPLIT]});
      s_hi = $signed({{(HI_W - TRIG_W + SPLIT) {trig_s[TRIG_W-1]}}, trig_s[TRIG_W-1:SPLIT]});
      lo_i = u_i_lo * c_lo - u_q_lo * s_lo;
      lo_q = u_i_lo * s_lo + u_q_lo * c_lo;
      hi_i = u_i_hi * c_hi - u_q_hi * s_hi;
      hi_q = u_i_hi * s_hi + u_q_hi * c_hi;
      part_i_lo_next[lane*LO_W+:LO_W] = $unsigned(lo_i);
      part_q_lo_next[lane*LO_W+:LO_W] = $unsigned(lo_q);
      part_i_hi_next[lane*HI_W+:HI_W] = $unsigned(hi_i);
      part_q_hi_next[lane*HI_W+:HI_W] = $unsigned(hi_q);
    end
  end

  reg [LANES*LO_W-1:0] part_i_lo_reg;
  reg [LANES*LO_W-1:0] part_q_lo_reg;
  reg [LANES*HI_W-1:0] part_i_hi_reg;
  reg [LANES*HI_W-1:0] part_q_hi_reg;
  reg                  part_live_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      part_i_lo_reg <= {LANES * LO_W{1'b0}};
      part_q_lo_reg <= {LANES * LO_W{1'b0}};
      part_i_hi_reg <= {LANES * HI_W{1'b0}};
      part_q_hi_reg <= {LANES * HI_W{1'b0}};
      part_live_reg <= 1'b0;
    end else begin
      part_i_lo_reg <= part_i_lo_next;
      part_q_lo_reg <= part_q_lo_next;
      part_i_hi_reg <= part_i_hi_next;
      part_q_hi_reg <= part_q_hi_next;
      part_live_reg <= |scaled_valid;
    end
  end

  // Tone products at full precision
  reg [Y_W-1:0] tone_i_next_lane;
  reg [Y_W-1:0] tone_q_next_lane;
  reg [LANES*Y_W-1:0] tone_i_next;
  reg [LANES*Y_W-1:0] tone_q_next;

  always @(*) begin
    for (join_lane = 0; join_lane < LANES; join_lane = join_lane + 1) begin
      tone_i_next_lane = {part_i_hi_reg[join_lane*HI_W+:HI_W], {SPLIT{1'b0}}} +
          {{(Y_W - LO_W) {part_i_lo_reg[join_lane*LO_W+LO_W-1]}}, part_i_lo_reg[join_lane*LO_W+:LO_W]};
      tone_q_next_lane = {part_q_hi_reg[join_lane*HI_W+:HI_W], {SPLIT{1'b0}}} +
          {{(Y_W - LO_W) {part_q_lo_reg[join_lane*LO_W+LO_W-1]}}, part_q_lo_reg[join_lane*LO_W+:LO_W]};
      tone_i_next[join_lane*Y_W+:Y_W] = tone_i_next_lane;
      tone_q_next[join_lane*Y_W+:Y_W] = tone_q_next_lane;
    end
  end

  reg [LANES*Y_W-1:0] tone_i_reg;
  reg [LANES*Y_W-1:0] tone_q_reg;
  reg                 tone_live_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      tone_i_reg    <= {LANES * Y_W{1'b0}};
      tone_q_reg    <= {LANES * Y_W{1'b0}};
      tone_live_reg <= 1'b0;
    end else begin
      tone_i_reg    <= tone_i_next;
      tone_q_reg    <= tone_q_next;
      tone_live_reg <= part_live_reg;
    end
  end

  // Line sum with the rounding constant
  // Two's complement sums need no signed type as long as every term is sign
  // extended to the full width first.
  reg [SUM_W-1:0] sum_i;
  reg [SUM_W-1:0] sum_q;
  reg [Y_W-1:0] term_i;
  reg [Y_W-1:0] term_q;
  reg [POSITIONS*SUM_W-1:0] line_i_next;
  reg [POSITIONS*SUM_W-1:0] line_q_next;
  integer tone;
  integer k;
  integer position;

  always @(*) begin
    for (k = 0; k < POSITIONS; k = k + 1) begin
      sum_i = ROUND_HALF;
      sum_q = ROUND_HALF;
      for (tone = 0; tone < TONES; tone = tone + 1) begin
        term_i = tone_i_reg[(tone*POSITIONS+k)*Y_W+:Y_W];
        term_q = tone_q_reg[(tone*POSITIONS+k)*Y_W+:Y_W];
        sum_i  = sum_i + {{(SUM_W - Y_W) {term_i[Y_W-1]}}, term_i};
        sum_q  = sum_q + {{(SUM_W - Y_W) {term_q[Y_W-1]}}, term_q};
      end
      line_i_next[k*SUM_W+:SUM_W] = sum_i;
      line_q_next[k*SUM_W+:SUM_W] = sum_q;
    end
  end

  reg [POSITIONS*SUM_W-1:0] line_i_reg;
  reg [POSITIONS*SUM_W-1:0] line_q_reg;
  reg                       line_live_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      line_i_reg    <= {POSITIONS * SUM_W{1'b0}};
      line_q_reg    <= {POSITIONS * SUM_W{1'b0}};
      line_live_reg <= 1'b0;
    end else begin
      line_i_reg    <= line_i_next;
      line_q_reg    <= line_q_next;
      line_live_reg <= tone_live_reg;
    end
  end

  // Shift, saturate and load the DAC register
  // The shifted sum is in range when its bits above the DAC width all equal
  // the DAC sign bit.
  localparam integer EXCESS_W = SHIFTED_W - DAC_W + 1;
  localparam [DAC_W-1:0] DAC_MAX = {1'b0, {(DAC_W - 1) {1'b1}}};
  localparam [DAC_W-1:0] DAC_MIN = {1'b1, {(DAC_W - 1) {1'b0}}};

  reg [SHIFTED_W-1:0] shifted_i;
  reg [SHIFTED_W-1:0] shifted_q;
  reg [DAC_W-1:0] out_i;
  reg [DAC_W-1:0] out_q;
  reg [127:0] dac_next;
  reg sat_next;

  always @(*) begin
    dac_next = 128'd0;
    sat_next = 1'b0;
    for (position = 0; position < POSITIONS; position = position + 1) begin
      shifted_i = line_i_reg[position*SUM_W+ROUND_SHIFT+:SHIFTED_W];
      shifted_q = line_q_reg[position*SUM_W+ROUND_SHIFT+:SHIFTED_W];
      out_i = shifted_i[DAC_W-1:0];
      out_q = shifted_q[DAC_W-1:0];
      if (shifted_i[SHIFTED_W-1:DAC_W-1] != {EXCESS_W{shifted_i[SHIFTED_W-1]}}) begin
        out_i = shifted_i[SHIFTED_W-1] ? DAC_MIN : DAC_MAX;
        sat_next = 1'b1;
      end
      if (shifted_q[SHIFTED_W-1:DAC_W-1] != {EXCESS_W{shifted_q[SHIFTED_W-1]}}) begin
        out_q = shifted_q[SHIFTED_W-1] ? DAC_MIN : DAC_MAX;
        sat_next = 1'b1;
      end
      dac_next[position*32+:32] = {out_q, out_i};
    end
  end

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      dac_data  <= 128'd0;
      sat_pulse <= 1'b0;
    end else if (line_live_reg) begin
      dac_data  <= dac_next;
      sat_pulse <= sat_next;
    end else begin
      dac_data  <= 128'd0;
      sat_pulse <= 1'b0;
    end
  end

  // True while any register after this edge holds a live sample
  assign active = (|scaled_valid) || part_live_reg || tone_live_reg || line_live_reg;

endmodule
