`include "rqc_defs.vh"

// Window gap rule and shot parity of one acquisition queue, at release
//
// The queue releases in line order, so this is where we judge each window
// against the queued times and lengths of every earlier window of its tones
// and where a shot marker flips the feedline's shot parity. Both go into the
// arm-stage copy of the window together with its queued cycle. A tone's limit
// that the timebase has left far behind is forgotten.
module rqc_window_release (
    input  wire                             clk,
    input  wire                             core_rst_n,
    input  wire                             test_mode,
    input  wire                             sync_clear,
    input  wire [`RQC_TIME_W-`RQC_FORGET_LSB-1:0] now_high,
    input  wire                             rel_valid,
    input  wire [                      1:0] rel_type,
    input  wire [        `RQC_RO_TONES-1:0] rel_tones,
    input  wire [          `RQC_TIME_W-1:0] rel_time,
    input  wire [     `RQC_EV_WIN_CREDIT:0] rel_window,
    output wire [`RQC_TL_ACQ_PAYLOAD_W-1:0] rel_store
);

  localparam TONES = `RQC_RO_TONES;
  localparam TIME_W = `RQC_TIME_W;
  localparam [11:0] LEN_MIN = `RQC_WIN_LEN_MIN;
  localparam [TIME_W-1:0] GAP = `RQC_WINDOW_GAP;
  localparam HIGH_LSB = `RQC_FORGET_LSB;
  localparam AGE_W = TIME_W - HIGH_LSB;

  wire [11:0] rel_len = rel_window[`RQC_EV_WIN_LEN];
  wire is_window = rel_valid && rel_type == `RQC_EV_WINDOW;
  wire is_marker = rel_valid && rel_type == `RQC_EV_MARKER;

  // First free sample of each tone
  // The limit only moves later, so a short window inside a long one never lets
  // a later window run while the long one still reads its weights. Times are
  // compared modulo 2^48 by the sign of their difference, and a tone whose
  // valid flag is clear has no earlier window.
  wire [11:0] length_m1 = rel_len < LEN_MIN ? LEN_MIN : rel_len;
  wire [TIME_W-1:0] window_limit = rel_time + {{(TIME_W - 12) {1'b0}}, length_m1} + GAP + 1'b1;

  // The limits and the parity change only on a release, a reset, a SYNC or
  // when a limit is forgotten, so they run on a gated clock.
  reg [TONES-1:0] forget;
  wire limit_en = rel_valid || !core_rst_n || sync_clear || (forget != {TONES{1'b0}});
  wire limit_clk;

  rqc_clock_gate u_limit_gate (
      .clk    (clk),
      .en     (limit_en),
      .test_en(test_mode),
      .gclk   (limit_clk)
  );

  reg [TIME_W-1:0] limit_reg[0:TONES-1];
  reg [TONES-1:0] limit_valid_reg;
  reg [TONES-1:0] gap;
  reg [TONES-1:0] raise;
  integer t;

  // Forgetting limits left far behind
  // With the timebase's upper 16 bits two or more ahead of a limit's, modulo
  // 2^16, no window on time can start before the limit, so we clear its flag
  // long before the signed compare would turn round.
  always @(*) begin : forget_calc
    reg [AGE_W-1:0] age;
    for (t = 0; t < TONES; t = t + 1) begin
      age = now_high - limit_reg[t][TIME_W-1:HIGH_LSB];
      forget[t] = limit_valid_reg[t] && !age[AGE_W-1] && (|age[AGE_W-2:1]);
    end
  end

  always @(*) begin
    for (t = 0; t < TONES; t = t + 1) begin
      gap[t] = rel_tones[t] && limit_valid_reg[t] && $signed(rel_time - limit_reg[t]) < 0;
      raise[t] = is_window && rel_tones[t] &&
          (!limit_valid_reg[t] || $signed(limit_reg[t] - window_limit) < 0);
    end
  end

  always @(posedge limit_clk) begin
    for (t = 0; t < TONES; t = t + 1) begin
      if (!core_rst_n || sync_clear) begin
        limit_reg[t] <= {TIME_W{1'b0}};
        limit_valid_reg[t] <= 1'b0;
      end else if (raise[t]) begin
        limit_reg[t] <= window_limit;
        limit_valid_reg[t] <= 1'b1;
      end else if (forget[t]) begin
        limit_valid_reg[t] <= 1'b0;
      end
    end
  end

  // Shot parity, flipped by every released marker
  reg shot_reg;

  always @(posedge limit_clk) begin
    if (!core_rst_n) begin
      shot_reg <= 1'b0;
    end else if (is_marker) begin
      shot_reg <= ~shot_reg;
    end
  end

  assign rel_store = {rel_time[TIME_W-1:2], shot_reg, gap, rel_window};

endmodule
