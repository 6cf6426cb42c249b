`include "rqc_defs.vh"

// Frame and per-sample phase of one tone, then sine and cosine.
// In the event cycle we form the phase of every position of the DAC cycle
// eight cycles ahead from the running accumulator and the frame, with the
// increments of the cycle applied at their own positions, and hand it to one
// sine/cosine pipe per position. The frame only moves on events, so it is the
// same whether or not the lane clock was gated in between.
module rqc_tone_phase (
    input  wire        lane_clk,
    input  wire        core_rst_n,
    input  wire        phase_valid,
    input  wire [63:0] phase_inc,
    input  wire [31:0] acc,
    input  wire [31:0] freq,
    input  wire [ 3:0] sample_live,
    input  wire        phase_enable,
    output wire [71:0] sin,
    output wire [71:0] cos
);

  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer TRIG_W = `RQC_TRIG_W;
  localparam integer LOOKAHEAD = `RQC_LANE_LEAD * POSITIONS;

  // Increments of the cycle
  wire [POSITIONS*16-1:0] inc = phase_valid ? phase_inc : {POSITIONS * 16{1'b0}};

  // Frame after the cycle
  reg  [            15:0] frame_reg;
  wire [            15:0] frame_end = frame_reg + inc[15:0] + inc[31:16] + inc[47:32] + inc[63:48];

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      frame_reg <= 16'd0;
    end else if (phase_valid) begin
      frame_reg <= frame_end;
    end
  end

  // Accumulator operand
  // The accumulator moves every cycle, so it is held at zero unless a pulse
  // plays or arrives, and the adders then hold still. The frequency only
  // changes at a commit and needs no mask. The DAC cycle's value is acc + 32f.
  wire [31:0] acc_masked = phase_enable ? acc : 32'd0;
  wire [31:0] lead = freq << $clog2(LOOKAHEAD);

  // Sine and cosine, three stages behind the phase register
  reg [POSITIONS-1:0] live_read_reg;
  reg [POSITIONS-1:0] live_select_reg;
  reg [POSITIONS-1:0] live_scale_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      live_read_reg   <= {POSITIONS{1'b0}};
      live_select_reg <= {POSITIONS{1'b0}};
      live_scale_reg  <= {POSITIONS{1'b0}};
    end else begin
      live_read_reg   <= sample_live;
      live_select_reg <= live_read_reg;
      live_scale_reg  <= live_select_reg;
    end
  end

  genvar position;
  generate
    for (position = 0; position < POSITIONS; position = position + 1) begin : g_position

      // Phase of the position, acc + 32f + kf + ((theta + d_0 + .. + d_k) << 16)
      // We write it as one sum so that synthesis builds one carry-save tree
      // with one carry chain, rather than the frame prefix, the lead and the
      // step one after another.
      localparam [1:0] STEP = position;

      wire [31:0] step_one = STEP[0] ? freq : 32'd0;
      wire [31:0] step_two = STEP[1] ? {freq[30:0], 1'b0} : 32'd0;
      wire [15:0] inc_1 = position >= 1 ? inc[31:16] : 16'd0;
      wire [15:0] inc_2 = position >= 2 ? inc[47:32] : 16'd0;
      wire [15:0] inc_3 = position >= 3 ? inc[63:48] : 16'd0;
      wire [31:0] phase_next = acc_masked + lead + step_one + step_two + {frame_reg, 16'd0} +
          {inc[15:0], 16'd0} + {inc_1, 16'd0} + {inc_2, 16'd0} + {inc_3, 16'd0};

      reg [31:0] phase_reg;

      always @(posedge lane_clk) begin
        if (sample_live[position]) begin
          phase_reg <= phase_next;
        end
      end

      rqc_sincos u_sincos (
          .clk  (lane_clk),
          .en   (live_read_reg[position] || live_select_reg[position] ||
                 live_scale_reg[position]),
          .phase(phase_reg),
          .sin  (sin[position*TRIG_W+:TRIG_W]),
          .cos  (cos[position*TRIG_W+:TRIG_W])
      );
    end
  endgenerate

endmodule
