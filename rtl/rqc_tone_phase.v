`include "rqc_defs.vh"

// Frame and per-sample phase of one tone, then sine and cosine.
// In the event cycle we apply the phase increments at their own positions,
// form the phase of every position of the DAC cycle eight cycles ahead from
// the running accumulator, and hand it to one sine/cosine pipe per position.
// The frame only moves on events, so it is the same whether or not the lane
// clock was gated in between.
module rqc_tone_phase (
    input  wire        lane_clk,
    input  wire        core_rst_n,
    input  wire        phase_valid,
    input  wire [63:0] phase_inc,
    input  wire [31:0] acc,
    input  wire [31:0] freq,
    input  wire [ 3:0] sample_live,
    output wire [71:0] sin,
    output wire [71:0] cos
);

  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer TRIG_W = `RQC_TRIG_W;
  localparam integer LOOKAHEAD = `RQC_LANE_LEAD * POSITIONS;

  // Frame at each position
  reg     [            15:0] frame_reg;
  reg     [POSITIONS*16-1:0] frame_at;
  reg     [            15:0] frame_run;
  integer                    k;

  always @(*) begin
    frame_run = frame_reg;
    for (k = 0; k < POSITIONS; k = k + 1) begin
      if (phase_valid) begin
        frame_run = frame_run + phase_inc[k*16+:16];
      end
      frame_at[k*16+:16] = frame_run;
    end
  end

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      frame_reg <= 16'd0;
    end else if (phase_valid) begin
      frame_reg <= frame_run;
    end
  end

  // Phase of each position in the DAC cycle
  // The accumulator advances 4f a cycle, so the DAC cycle's value is acc +
  // 32f. The operands are masked while nothing plays, because acc moves every
  // cycle.
  wire        any_live = |sample_live;
  wire [31:0] acc_masked = any_live ? acc : 32'd0;
  wire [31:0] freq_masked = any_live ? freq : 32'd0;
  wire [31:0] lead = acc_masked + (freq_masked << $clog2(LOOKAHEAD));
  wire [31:0] freq_triple = freq_masked + (freq_masked << 1);

  reg  [31:0] phase_next                                             [0:POSITIONS-1];
  reg  [31:0] step;

  always @(*) begin
    for (k = 0; k < POSITIONS; k = k + 1) begin
      case (k)
        0: step = 32'd0;
        1: step = freq_masked;
        2: step = freq_masked << 1;
        default: step = freq_triple;
      endcase
      phase_next[k] = lead + step + {frame_at[k*16+:16], 16'd0};
    end
  end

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
      reg [31:0] phase_reg;

      always @(posedge lane_clk) begin
        if (sample_live[position]) begin
          phase_reg <= phase_next[position];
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
