`include "rqc_defs.vh"

// Predistortion filter of one flux channel: TAPS FIR taps and SECTIONS
// exponential sections in parallel, four samples a cycle, with the block
// arithmetic of the specification. Each section state steps two cycles at a
// time through a two-stage loop, so two interleaved chains share it. A load or
// a core reset fills the history with one word, clears the sections and holds
// the settled value on the bus until the older words have left the pipeline.
module rqc_flux_filter #(
    parameter TAPS = `RQC_FILTER_TAPS,
    parameter SECTIONS = `RQC_FILTER_SECTIONS
) (
    input  wire                     lane_clk,
    input  wire                     rst_n,
    input  wire                     core_rst_n,
    input  wire                     test_mode,
    // active settings
    input  wire                     enable,
    input  wire [      TAPS*16-1:0] taps,
    input  wire [             18:0] tap_sum,
    input  wire [     SECTIONS-1:0] section_on,
    input  wire [SECTIONS*8*32-1:0] coef_a,
    input  wire [SECTIONS*4*25-1:0] coef_b,
    input  wire [             15:0] offset,
    input  wire                     load,
    // channel words of DAC cycle C, in cycle C - 5
    input  wire [             63:0] x_next,
    input  wire                     x_sat_next,
    input  wire [             67:0] w_next,
    // out
    output reg  [             63:0] dac_data,
    output reg                      sat_pulse,
    output wire                     settled
);

  function integer log2_ceil;
    input integer value;
    integer remaining;
    begin
      log2_ceil = 0;
      remaining = value - 1;
      while (remaining > 0) begin
        log2_ceil = log2_ceil + 1;
        remaining = remaining >>> 1;
      end
    end
  endfunction

  // Widths
  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer SAMPLE_W = 16;
  localparam integer WORD_W = POSITIONS * SAMPLE_W;
  localparam integer SCALED_W = 17;
  localparam integer DIFF_W = 17;
  localparam integer HISTORY = (TAPS > 1) ? TAPS - 1 : 1;
  localparam integer WINDOW = POSITIONS + HISTORY;
  localparam integer PAIRS = (TAPS + 1) / 2;
  localparam integer PAIR_W = 33;
  localparam integer FIR_W = PAIR_W + log2_ceil(PAIRS);
  localparam integer SUM_W = FIR_W + log2_ceil(SECTIONS) + 1;
  localparam integer TAP_SUM_W = 19;
  localparam integer SETTLE_W = TAP_SUM_W + SAMPLE_W;
  localparam integer A_W = 32;
  localparam integer B_W = 25;
  localparam integer A_COUNT = 8;
  localparam integer B_COUNT = 4;
  localparam integer STATE_W = 33;
  localparam integer TERM_OUT_W = 32;

  // Pipeline depths
  // After the last word that is not a flat continuation enters x_reg, the
  // history is flat three edges later and the FIR delay three edges after
  // that, so the input gate stays open for six edges. The w delay needs three.
  localparam integer ACT_DEPTH = 6;
  localparam integer DELAY_DEPTH = 3;
  localparam integer FLAG_DEPTH = 6;
  localparam integer HOLD_W = 2;
  localparam [HOLD_W-1:0] HOLD_CYCLES = 2'd3;

  localparam signed [SUM_W-1:0] OUT_HALF = {{(SUM_W - 14) {1'b0}}, 1'b1, 13'd0};
  localparam signed [SETTLE_W-1:0] SETTLE_HALF = {{(SETTLE_W - 14) {1'b0}}, 1'b1, 13'd0};
  localparam [SAMPLE_W-1:0] DAC_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam [SAMPLE_W-1:0] DAC_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Reset, load and mode
  wire core_reset = rst_n && !core_rst_n;
  wire reset_any = !rst_n || !core_rst_n;
  wire load_now = rst_n && enable && load;
  wire refill = core_reset || load_now;
  wire [SECTIONS-1:0] active = enable ? section_on : {SECTIONS{1'b0}};

  reg enable_seen_reg;
  reg [SECTIONS-1:0] active_seen_reg;
  wire [SECTIONS-1:0] active_change = active ^ active_seen_reg;
  wire mode_change = (enable != enable_seen_reg) || (|active_change);

  // Word tests
  reg [WORD_W-1:0] x_reg;
  reg x_sat_reg;
  wire [SAMPLE_W-1:0] x_last = x_reg[WORD_W-1-:SAMPLE_W];
  wire next_flat = (x_next == {POSITIONS{x_next[SAMPLE_W-1:0]}});
  wire next_steady = (x_next == {POSITIONS{x_last}});

  wire input_step = !next_steady || (x_sat_next != x_sat_reg);

  // Matched delay of w
  reg [POSITIONS*SCALED_W-1:0] w_reg;
  reg [POSITIONS*SCALED_W-1:0] w_delay_reg[0:DELAY_DEPTH-1];
  reg [SAMPLE_W-1:0] offset_seen_reg;

  // Word in flight at a load
  // The drained channel holds x = sat16(O + w) in every stage, with the
  // offset of the cycles before the commit. The delay group keeps that word
  // for position 0, because the input stage is held while the filter is
  // disabled and cannot serve an enabling commit.
  reg [SAMPLE_W-1:0] load_sample_reg;
  reg load_clamped_reg;
  wire [SAMPLE_W-1:0] load_sample = load_sample_reg;
  wire load_steady = (x_next == {POSITIONS{load_sample}});

  // Gate enables
  reg [ACT_DEPTH-1:0] act_reg;
  reg [DELAY_DEPTH-1:0] act_delay_reg;
  wire input_en;
  wire delay_en;
  wire [SECTIONS-1:0] section_state_en;
  wire output_en;

  // Input stage, FIR and differences, behind the input gate

  reg [HISTORY*SAMPLE_W-1:0] history_reg;
  reg [POSITIONS*DIFF_W-1:0] diff_reg;
  reg [POSITIONS*PAIRS*PAIR_W-1:0] pair_reg;
  reg [POSITIONS*FIR_W-1:0] fir_reg;
  reg [POSITIONS*FIR_W-1:0] fir_delay_reg;
  reg [2:0] x_sat_delay_reg;
  reg [FLAG_DEPTH-1:0] flat_reg;
  reg [FLAG_DEPTH-1:0] steady_reg;

  wire [WINDOW*SAMPLE_W-1:0] window = {x_reg, history_reg};

  // Differences d_p = x_p - x_(p-1)
  reg [POSITIONS*DIFF_W-1:0] diff_now;
  reg signed [DIFF_W-1:0] sample_now;
  reg signed [DIFF_W-1:0] sample_before;
  integer diff_position;

  always @(*) begin
    for (diff_position = 0; diff_position < POSITIONS; diff_position = diff_position + 1) begin
      sample_now = $signed(
          {
            window[(diff_position+HISTORY)*SAMPLE_W+SAMPLE_W-1],
            window[(diff_position+HISTORY)*SAMPLE_W+:SAMPLE_W]
          }
      );
      sample_before = $signed(
          {
            window[(diff_position+HISTORY-1)*SAMPLE_W+SAMPLE_W-1],
            window[(diff_position+HISTORY-1)*SAMPLE_W+:SAMPLE_W]
          }
      );
      diff_now[diff_position*DIFF_W+:DIFF_W] = $unsigned(sample_now - sample_before);
    end
  end

  // Tap pairs H_j x_(p-j) + H_(j+1) x_(p-j-1)
  reg [POSITIONS*PAIRS*PAIR_W-1:0] pair_now;
  reg signed [PAIR_W-1:0] pair_sum;
  reg signed [PAIR_W-1:0] tap_wide;
  reg signed [PAIR_W-1:0] sample_wide;
  integer pair_position;
  integer pair;
  integer tap;

  always @(*) begin
    for (pair_position = 0; pair_position < POSITIONS; pair_position = pair_position + 1) begin
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        pair_sum = {PAIR_W{1'b0}};
        for (tap = 2 * pair; tap < 2 * pair + 2; tap = tap + 1) begin
          if (tap < TAPS) begin
            tap_wide = $signed(
                {
                  {(PAIR_W - SAMPLE_W) {taps[tap*SAMPLE_W+SAMPLE_W-1]}},
                  taps[tap*SAMPLE_W+:SAMPLE_W]
                }
            );
            sample_wide = $signed(
                {
                  {(PAIR_W - SAMPLE_W) {window[(pair_position-tap+HISTORY)*SAMPLE_W+SAMPLE_W-1]}},
                  window[(pair_position-tap+HISTORY)*SAMPLE_W+:SAMPLE_W]
                }
            );
            pair_sum = pair_sum + tap_wide * sample_wide;
          end
        end
        pair_now[(pair_position*PAIRS+pair)*PAIR_W+:PAIR_W] = $unsigned(pair_sum);
      end
    end
  end

  // FIR sum per position
  reg [POSITIONS*FIR_W-1:0] fir_now;
  reg signed [FIR_W-1:0] fir_sum;
  integer fir_position;
  integer fir_pair;

  always @(*) begin
    for (fir_position = 0; fir_position < POSITIONS; fir_position = fir_position + 1) begin
      fir_sum = {FIR_W{1'b0}};
      for (fir_pair = 0; fir_pair < PAIRS; fir_pair = fir_pair + 1) begin
        fir_sum = fir_sum + $signed({
          {(FIR_W - PAIR_W) {pair_reg[(fir_position*PAIRS+fir_pair)*PAIR_W+PAIR_W-1]}},
          pair_reg[(fir_position*PAIRS+fir_pair)*PAIR_W+:PAIR_W]
        });
      end
      fir_now[fir_position*FIR_W+:FIR_W] = $unsigned(fir_sum);
    end
  end

  // Next input group
  localparam integer INPUT_GROUP_W = WORD_W + 1 + HISTORY * SAMPLE_W + POSITIONS * DIFF_W +
      POSITIONS * PAIRS * PAIR_W + 2 * POSITIONS * FIR_W + 3 + 2 * FLAG_DEPTH + ACT_DEPTH;

  wire [INPUT_GROUP_W-1:0] input_group = {
    x_reg,
    x_sat_reg,
    history_reg,
    diff_reg,
    pair_reg,
    fir_reg,
    fir_delay_reg,
    x_sat_delay_reg,
    flat_reg,
    steady_reg,
    act_reg
  };

  reg [INPUT_GROUP_W-1:0] input_group_next;

  always @(*) begin
    input_group_next = input_group;
    if (!rst_n) begin
      input_group_next = {INPUT_GROUP_W{1'b0}};
      input_group_next[ACT_DEPTH+:2*FLAG_DEPTH] = {2 * FLAG_DEPTH{1'b1}};
    end else if (core_reset) begin
      input_group_next = {
        {POSITIONS{offset}},
        1'b0,
        {HISTORY{offset}},
        {POSITIONS * DIFF_W{1'b0}},
        pair_now,
        fir_now,
        fir_reg,
        x_sat_delay_reg[1:0],
        x_sat_reg,
        {2 * FLAG_DEPTH{1'b1}},
        act_reg[ACT_DEPTH-2:0],
        1'b1
      };
    end else if (load_now) begin
      input_group_next = {
        x_next,
        x_sat_next,
        {HISTORY{load_sample}},
        {POSITIONS * DIFF_W{1'b0}},
        pair_now,
        fir_now,
        fir_reg,
        x_sat_delay_reg[1:0],
        x_sat_reg,
        {(FLAG_DEPTH - 1) {1'b1}},
        next_flat,
        {(FLAG_DEPTH - 1) {1'b1}},
        load_steady,
        act_reg[ACT_DEPTH-2:0],
        1'b1
      };
    end else if (enable) begin
      input_group_next = {
        x_next,
        x_sat_next,
        window[WINDOW*SAMPLE_W-1-:HISTORY*SAMPLE_W],
        diff_now,
        pair_now,
        fir_now,
        fir_reg,
        x_sat_delay_reg[1:0],
        x_sat_reg,
        flat_reg[FLAG_DEPTH-2:0],
        next_flat,
        steady_reg[FLAG_DEPTH-2:0],
        next_steady,
        act_reg[ACT_DEPTH-2:0],
        input_step
      };
    end
  end

  wire input_clk;

  assign input_en = (enable && (input_step || (|act_reg))) || refill || !rst_n;

  rqc_clock_gate u_input_gate (
      .clk    (lane_clk),
      .en     (input_en),
      .test_en(test_mode),
      .gclk   (input_clk)
  );

  always @(posedge input_clk) begin
    {x_reg,
     x_sat_reg,
     history_reg,
     diff_reg,
     pair_reg,
     fir_reg,
     fir_delay_reg,
     x_sat_delay_reg,
     flat_reg,
     steady_reg,
     act_reg} <= input_group_next;
  end

  // Matched delay of w for the disabled filter, behind the delay gate


  wire w_change = (w_next != w_reg) || (offset != offset_seen_reg);
  wire delay_clk;

  localparam integer DELAY_GROUP_W = (DELAY_DEPTH + 1) * POSITIONS * SCALED_W + 2 * SAMPLE_W + 1 +
      DELAY_DEPTH;

  // Load word sat16(O + w) of position 0, ready for the next cycle
  wire [SCALED_W:0] load_level = {{2{offset[SAMPLE_W-1]}}, offset} +
      {w_next[SCALED_W-1], w_next[SCALED_W-1:0]};
  wire load_fits = (load_level[SCALED_W:SAMPLE_W-1] == {(SCALED_W - SAMPLE_W + 2) {load_level[SCALED_W]}});
  wire [SAMPLE_W-1:0] load_word = load_fits ? load_level[SAMPLE_W-1:0] :
      (load_level[SCALED_W] ? DAC_MIN : DAC_MAX);

  reg [DELAY_GROUP_W-1:0] delay_group_next;

  always @(*) begin
    if (!rst_n) begin
      delay_group_next = {DELAY_GROUP_W{1'b0}};
    end else if (core_reset) begin
      delay_group_next = {
        {(DELAY_DEPTH + 1) * POSITIONS * SCALED_W{1'b0}},
        offset,
        offset,
        1'b0,
        act_delay_reg[DELAY_DEPTH-2:0],
        1'b1
      };
    end else begin
      delay_group_next = {
        w_next,
        w_reg,
        w_delay_reg[0],
        w_delay_reg[1],
        offset,
        load_word,
        !load_fits,
        act_delay_reg[DELAY_DEPTH-2:0],
        w_change
      };
    end
  end

  assign delay_en = w_change || (|act_delay_reg) || reset_any;

  rqc_clock_gate u_delay_gate (
      .clk    (lane_clk),
      .en     (delay_en),
      .test_en(test_mode),
      .gclk   (delay_clk)
  );

  always @(posedge delay_clk) begin
    {w_reg,
     w_delay_reg[0],
     w_delay_reg[1],
     w_delay_reg[2],
     offset_seen_reg,
     load_sample_reg,
     load_clamped_reg,
     act_delay_reg} <= delay_group_next;
  end

  // Sections

  reg ran_input_reg;

  wire [SECTIONS*POSITIONS*TERM_OUT_W-1:0] section_terms;
  wire [SECTIONS*STATE_W-1:0] section_states;
  wire [SECTIONS-1:0] section_nonzero;
  reg [SECTIONS-1:0] section_quiet;

  wire section_clear = reset_any || load_now;

  genvar section;
  generate
    for (section = 0; section < SECTIONS; section = section + 1) begin : g_section
      rqc_flux_section u_section (
          .lane_clk     (lane_clk),
          .test_mode    (test_mode),
          .clear        (section_clear),
          .active       (active[section]),
          .active_change(active_change[section]),
          .input_en     (input_en),
          .input_ran    (ran_input_reg),
          .coef_a       (coef_a[section*A_COUNT*A_W+:A_COUNT*A_W]),
          .coef_b       (coef_b[section*B_COUNT*B_W+:B_COUNT*B_W]),
          .diff         (diff_reg),
          .steady       (steady_reg[2] && steady_reg[3]),
          .terms        (section_terms[section*POSITIONS*TERM_OUT_W+:POSITIONS*TERM_OUT_W]),
          .state        (section_states[section*STATE_W+:STATE_W]),
          .nonzero      (section_nonzero[section]),
          .state_en     (section_state_en[section])
      );
    end
  endgenerate

  // Output stage, behind the output gate

  // Filter output y
  reg [WORD_W-1:0] y_word;
  reg y_clamped;
  reg signed [SUM_W-1:0] y_sum;
  reg [SUM_W-15:0] y_level;
  integer out_position;
  integer term_section;
  integer term_index;

  always @(*) begin
    y_clamped = 1'b0;
    for (out_position = 0; out_position < POSITIONS; out_position = out_position + 1) begin
      y_sum = $signed({
        {(SUM_W - FIR_W) {fir_delay_reg[out_position*FIR_W+FIR_W-1]}},
        fir_delay_reg[out_position*FIR_W+:FIR_W]
      }) + OUT_HALF;
      for (term_section = 0; term_section < SECTIONS; term_section = term_section + 1) begin
        term_index = (term_section * POSITIONS + out_position) * TERM_OUT_W;
        y_sum = y_sum + $signed({
          {(SUM_W - TERM_OUT_W) {section_terms[term_index+TERM_OUT_W-1]}},
          section_terms[term_index+:TERM_OUT_W]
        });
      end
      y_level = y_sum[SUM_W-1:14];
      if (y_level[SUM_W-15:SAMPLE_W-1] == {(SUM_W - 14 - SAMPLE_W + 1) {y_level[SUM_W-15]}}) begin
        y_word[out_position*SAMPLE_W+:SAMPLE_W] = y_level[SAMPLE_W-1:0];
      end else begin
        y_word[out_position*SAMPLE_W+:SAMPLE_W] = y_level[SUM_W-15] ? DAC_MIN : DAC_MAX;
        y_clamped = 1'b1;
      end
    end
  end

  // Settled value of a load, sat16((D x + 2^13) >>> 14)
  // D comes from the calibration bank and x from the load word, both
  // registers. A core reset takes the live offset, as release 1.0 did, which
  // leaves the multiply, its rounding and the clamp after the port. The
  // operand is held at zero outside a load, so the multiplier only switches
  // when it is used.
  wire [SAMPLE_W-1:0] settle_x = core_reset ? offset : load_sample;
  wire [SAMPLE_W-1:0] settle_operand = (enable && refill) ? settle_x : {SAMPLE_W{1'b0}};
  wire signed [SETTLE_W-1:0] settle_tap_sum = $signed(
      {{(SETTLE_W - TAP_SUM_W) {tap_sum[TAP_SUM_W-1]}}, tap_sum}
  );
  wire signed [SETTLE_W-1:0] settle_sample = $signed(
      {{(SETTLE_W - SAMPLE_W) {settle_operand[SAMPLE_W-1]}}, settle_operand}
  );
  wire signed [SETTLE_W-1:0] settle_product = settle_tap_sum * settle_sample + SETTLE_HALF;
  wire [SETTLE_W-15:0] settle_level = settle_product[SETTLE_W-1:14];
  wire settle_fits =
      (settle_level[SETTLE_W-15:SAMPLE_W-1] == {(SETTLE_W - 14 - SAMPLE_W + 1) {settle_level[SETTLE_W-15]}});
  wire [SAMPLE_W-1:0] settle_value = settle_fits ? settle_level[SAMPLE_W-1:0] :
      (settle_level[SETTLE_W-15] ? DAC_MIN : DAC_MAX);

  // Disabled output, sat16(O + w) with the live offset
  reg [WORD_W-1:0] bypass_word;
  reg bypass_clamped;
  reg [SCALED_W:0] bypass_level;
  reg [SCALED_W-1:0] bypass_w;
  integer bypass_position;

  always @(*) begin
    bypass_clamped = 1'b0;
    for (
        bypass_position = 0; bypass_position < POSITIONS; bypass_position = bypass_position + 1
    ) begin
      bypass_w = w_delay_reg[DELAY_DEPTH-1][bypass_position*SCALED_W+:SCALED_W];
      bypass_level = {{2{offset[SAMPLE_W-1]}}, offset} + {bypass_w[SCALED_W-1], bypass_w};
      if (bypass_level[SCALED_W:SAMPLE_W-1] == {(SCALED_W - SAMPLE_W + 2) {bypass_level[SCALED_W]}}) begin
        bypass_word[bypass_position*SAMPLE_W+:SAMPLE_W] = bypass_level[SAMPLE_W-1:0];
      end else begin
        bypass_word[bypass_position*SAMPLE_W+:SAMPLE_W] = bypass_level[SCALED_W] ? DAC_MIN : DAC_MAX;
        bypass_clamped = 1'b1;
      end
    end
  end

  // Next output group
  reg [HOLD_W-1:0] hold_reg;
  reg ran_any_reg;

  localparam integer OUTPUT_GROUP_W = WORD_W + 1 + HOLD_W + 2 + 1 + SECTIONS;

  reg [WORD_W-1:0] dac_next;
  reg sat_next;
  reg [HOLD_W-1:0] hold_next;

  always @(*) begin
    dac_next  = dac_data;
    sat_next  = sat_pulse;
    hold_next = (hold_reg != {HOLD_W{1'b0}}) ? hold_reg - 1'b1 : {HOLD_W{1'b0}};
    if (!rst_n) begin
      dac_next  = {WORD_W{1'b0}};
      sat_next  = 1'b0;
      hold_next = {HOLD_W{1'b0}};
    end else if (!enable) begin
      if (core_reset) begin
        dac_next = {POSITIONS{offset}};
        sat_next = 1'b0;
      end else begin
        dac_next = bypass_word;
        sat_next = bypass_clamped;
      end
    end else if (refill) begin
      dac_next  = {POSITIONS{settle_value}};
      sat_next  = !settle_fits || (!core_reset && load_clamped_reg);
      hold_next = HOLD_CYCLES;
    end else if (hold_reg == {HOLD_W{1'b0}}) begin
      dac_next = y_word;
      sat_next = y_clamped || x_sat_delay_reg[2];
    end
    if (core_reset) begin
      hold_next = HOLD_CYCLES;
    end
  end

  wire any_en = input_en || delay_en || (|section_state_en);
  wire [OUTPUT_GROUP_W-1:0] output_group_next = {
    dac_next,
    sat_next,
    hold_next,
    input_en,
    any_en,
    rst_n && enable,
    rst_n ? active : {SECTIONS{1'b0}}
  };
  wire output_clk;

  assign output_en = any_en || ran_any_reg || (hold_reg != {HOLD_W{1'b0}}) || mode_change ||
      reset_any;

  rqc_clock_gate u_output_gate (
      .clk    (lane_clk),
      .en     (output_en),
      .test_en(test_mode),
      .gclk   (output_clk)
  );

  always @(posedge output_clk) begin
    {dac_data, sat_pulse, hold_reg, ran_input_reg, ran_any_reg, enable_seen_reg, active_seen_reg} <=
        output_group_next;
  end

  // Settled flag
  integer quiet_section;

  always @(*) begin
    for (quiet_section = 0; quiet_section < SECTIONS; quiet_section = quiet_section + 1) begin
      section_quiet[quiet_section] = !active[quiet_section] ||
          ((section_states[quiet_section*STATE_W+:STATE_W] == {STATE_W{1'b0}}) &&
           !section_nonzero[quiet_section]);
    end
  end

  // The flag refers to the word on the bus. In cycle C - 1 the flags of x of
  // DAC cycles C - 2 to C sit in stages 5 to 3, and each section holds L[C] in
  // its state register and whether L[C - 1] is zero in its nonzero register.
  reg settled_reg;
  wire settled_next = !rst_n || core_reset || !enable || load_now ||
      (steady_reg[3] && steady_reg[4] && flat_reg[5] && (&section_quiet));

  always @(posedge lane_clk) begin
    settled_reg <= settled_next;
  end

  assign settled = settled_reg;

endmodule
