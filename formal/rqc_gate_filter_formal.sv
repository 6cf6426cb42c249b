`include "rqc_defs.vh"

// Proof harness for the flux filter's clock gates at TAPS=8 and SECTIONS=1,
// every input free but the settings, which change only as a commit changes
// them, and the lane clock running with clk
module rqc_gate_filter_formal #(
    parameter int TAPS = 8,
    parameter int SECTIONS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    core_rst_n,
    input logic                    test_mode,
    input logic                    enable,
    input logic [        TAPS-1:0] tap_bits,
    input logic [    SECTIONS-1:0] section_on,
    input logic [SECTIONS*8*3-1:0] a_bits,
    input logic [SECTIONS*4*3-1:0] b_bits,
    input logic [            15:0] offset,
    input logic                    load,
    input logic [            63:0] x_next,
    input logic                    x_sat_next,
    input logic [            67:0] w_next
);

  logic [             63:0] dac_data;
  logic                     sat_pulse;
  logic                     settled;

  // Taps of one bit and coefficients of three bits
  // No gate enable reads the settings, and every product is a function of
  // its registered operands and the settings alone, so their values do not
  // change which edges a gate may block. Small values with zero upper bits
  // keep the multipliers within reach of the solver.
  logic [      TAPS*16-1:0] taps;
  logic [             18:0] tap_sum;
  logic [SECTIONS*8*32-1:0] coef_a;
  logic [SECTIONS*4*25-1:0] coef_b;

  always_comb begin
    tap_sum = '0;
    for (int j = 0; j < TAPS; j++) begin
      taps[j*16+:16] = {15'd0, tap_bits[j]};
      tap_sum = tap_sum + {18'd0, tap_bits[j]};
    end
    for (int m = 0; m < SECTIONS * 8; m++) coef_a[m*32+:32] = {29'd0, a_bits[m*3+:3]};
    for (int m = 0; m < SECTIONS * 4; m++) coef_b[m*25+:25] = {22'd0, b_bits[m*3+:3]};
  end

  rqc_flux_filter #(
      .TAPS    (TAPS),
      .SECTIONS(SECTIONS)
  ) u_filter (
      .lane_clk  (clk),
      .rst_n     (rst_n),
      .core_rst_n(core_rst_n),
      .test_mode (test_mode),
      .enable    (enable),
      .taps      (taps),
      .tap_sum   (tap_sum),
      .section_on(section_on),
      .coef_a    (coef_a),
      .coef_b    (coef_b),
      .offset    (offset),
      .load      (load),
      .x_next    (x_next),
      .x_sat_next(x_sat_next),
      .w_next    (w_next),
      .dac_data  (dac_data),
      .sat_pulse (sat_pulse),
      .settled   (settled)
  );

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Settings change only at a commit: while the filter is disabled, in a
  // reset, or in the cycle of a load that enables it
  logic                    enable_reg;
  logic [        TAPS-1:0] taps_reg;
  logic [    SECTIONS-1:0] section_on_reg;
  logic [SECTIONS*8*3-1:0] coef_a_reg;
  logic [SECTIONS*4*3-1:0] coef_b_reg;

  always_ff @(posedge clk) begin
    enable_reg     <= enable;
    taps_reg       <= tap_bits;
    section_on_reg <= section_on;
    coef_a_reg     <= a_bits;
    coef_b_reg     <= b_bits;
  end

  wire may_change = !enable || load || !rst_n || !core_rst_n;

  always_comb begin
    if (started_reg && enable && !enable_reg) assume (load || !rst_n || !core_rst_n);
    if (started_reg && !may_change) begin
      assume (tap_bits == taps_reg);
      assume (section_on == section_on_reg);
      assume (a_bits == coef_a_reg);
      assume (b_bits == coef_b_reg);
    end
  end

  // A register group behind a shut gate must come out of the edge unchanged
  wire reset = !rst_n || !core_rst_n;

  // Parts of the input group: the words, differences and flags, and the FIR
  // products and sums between them
  localparam int HISTORY = (TAPS > 1) ? TAPS - 1 : 1;
  localparam int FILLED = (HISTORY + 3) / 4;
  localparam int FIR_W = 33 + $clog2((TAPS + 1) / 2);
  localparam int INPUT_GROUP_W = 64 + 1 + HISTORY * 16 + 4 * 17 + 4 * ((TAPS + 1) / 2) * 33 +
      2 * 4 * FIR_W + 3 + 2 * 6 + 6;
  localparam int WORDS_W = 64 + 1 + HISTORY * 16 + 4 * 17;
  localparam int FLAGS_W = 3 + 2 * 6 + 6;
  localparam int FIR_GROUP_W = INPUT_GROUP_W - WORDS_W - FLAGS_W;

  // Current values of the groups, as the gates' next-state logic packs them
  `define DELAY_NOW {u_filter.w_reg, u_filter.w_delay_reg[0], u_filter.w_delay_reg[1], \
      u_filter.w_delay_reg[2], u_filter.offset_seen_reg, u_filter.load_sample_reg, \
      u_filter.load_clamped_reg, u_filter.act_delay_reg}
  `define OUTPUT_NOW {u_filter.dac_data, u_filter.sat_pulse, u_filter.hold_reg, \
      u_filter.ran_input_reg, u_filter.ran_any_reg, u_filter.enable_seen_reg, \
      u_filter.active_seen_reg}
  `define IN_NOW {u_filter.g_section[0].u_section.inject_reg, u_filter.g_section[0].u_section.carry_reg, \
      u_filter.g_section[0].u_section.bd_reg}
  `define STATE_NOW {u_filter.g_section[0].u_section.state_reg, u_filter.g_section[0].u_section.high_reg, \
      u_filter.g_section[0].u_section.low_reg, u_filter.g_section[0].u_section.negative_reg, \
      u_filter.g_section[0].u_section.nonzero_reg, u_filter.g_section[0].u_section.term_reg}

  // An enabled filter between loads and resets, with its settings steady
  wire       steady_run = enable && !load && rst_n && core_rst_n;
  wire [5:0] act = u_filter.act_reg;

  always_ff @(posedge clk) begin
    if (started_reg) begin
`ifdef RQC_FORMAL_INPUT
      a_input_held :
      assert (u_filter.input_en || u_filter.input_group_next == u_filter.input_group);
      a_input_reset : assert (!reset || u_filter.input_en);
`endif
`ifdef RQC_FORMAL_WORDS
      a_words_held :
      assert (u_filter.input_en || u_filter.input_group_next[INPUT_GROUP_W-1-:WORDS_W] ==
              u_filter.input_group[INPUT_GROUP_W-1-:WORDS_W]);
      a_flags_held :
      assert (u_filter.input_en || u_filter.input_group_next[FLAGS_W-1:0] ==
              u_filter.input_group[FLAGS_W-1:0]);
      a_input_reset : assert (!reset || u_filter.input_en);
`endif
`ifdef RQC_FORMAL_FIR
      a_fir_held :
      assert (u_filter.input_en || u_filter.input_group_next[FLAGS_W+:FIR_GROUP_W] ==
              u_filter.input_group[FLAGS_W+:FIR_GROUP_W]);

      // Helpers: each stage holds the value of a flat input once the steps
      // that could reach it have left the activity bits
      if (steady_run && !act[0]) a_flat_word : assert (u_filter.x_reg == {4{u_filter.x_last}});
      if (steady_run && act[FILLED:0] == '0)
        a_flat_history : assert (u_filter.history_reg == {HISTORY{u_filter.x_last}});
      if (steady_run && act[FILLED+1:0] == '0)
        a_pairs_ready : assert (u_filter.pair_reg == u_filter.pair_now);
      if (steady_run && act[FILLED+2:0] == '0)
        a_fir_ready : assert (u_filter.fir_reg == u_filter.fir_now);
      if (steady_run && act[FILLED+3:0] == '0)
        a_fir_delay_ready : assert (u_filter.fir_delay_reg == u_filter.fir_reg);
`endif
`ifdef RQC_FORMAL_DELAY
      a_delay_held : assert (u_filter.delay_en || u_filter.delay_group_next == `DELAY_NOW);
      a_delay_reset : assert (!reset || u_filter.delay_en);
`endif
`ifdef RQC_FORMAL_SECTION
      a_in_held :
      assert (u_filter.g_section[0].u_section.in_en || u_filter.g_section[0].u_section.in_group_next == `IN_NOW);
      a_state_held :
      assert (u_filter.g_section[0].u_section.state_en || u_filter.g_section[0].u_section.state_group_next == `STATE_NOW);
      a_section_reset :
      assert (!reset || (u_filter.g_section[0].u_section.in_en && u_filter.g_section[0].u_section.state_en));
`endif
`ifdef RQC_FORMAL_OUTPUT
      a_output_held : assert (u_filter.output_en || u_filter.output_group_next == `OUTPUT_NOW);
      a_output_reset : assert (!reset || u_filter.output_en);
`endif

    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (started_reg && rst_n && core_rst_n) begin
      c_input_shut : cover (enable && !u_filter.input_en && u_filter.x_reg != '0);
      c_state_shut :
      cover (enable && section_on[0] && !u_filter.g_section[0].u_section.state_en &&
                            u_filter.input_en == 1'b0 && u_filter.g_section[0].u_section.bd_reg == '0);
      c_settling : cover (enable && !u_filter.input_en && u_filter.g_section[0].u_section.state_en);
      c_output_shut : cover (!enable && !u_filter.output_en && u_filter.dac_data != '0);
    end
  end

endmodule
