`include "rqc_defs.vh"

// Shot states, excited and leaked counts and the snapshot boundary.
// Each feedline keeps the last state of every tone in its open shot, and in
// the shot after it for reports that come ahead of the closing marker. At the
// marker it queues the open shot's states, together with that shot's reports
// of the marker's own cycle. Once both feedlines have a shot we pair them,
// count excited and leaked qubits and form the histogram bin over two cycles.
// A snapshot request picks a boundary shot, tells the IQ sums when the shot
// before it closes, and sends a token down the histogram pipeline right
// behind the last shot before it.
module rqc_shot_stats #(
    parameter integer QUBITS       = `RQC_NUM_QUBITS,
    parameter integer STATS_QUBITS = `RQC_NUM_QUBITS,
    parameter integer TONES        = `RQC_RO_TONES,
    parameter integer COUNT_W      = `RQC_STATS_COUNT_W,
    parameter integer BIN_W        = `RQC_HIST_BIN_W,
    parameter integer LAG_DEPTH    = `RQC_STATS_LAG_DEPTH,
    parameter integer SEL_W        = 4 * `RQC_HIST_MAX_QUBITS
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      core_rst_n,
    input  wire                      test_mode,
    // readout
    input  wire [        QUBITS-1:0] res_valid,
    input  wire [        QUBITS-1:0] res_bit,
    input  wire [        QUBITS-1:0] res_leaked,
    input  wire [        QUBITS-1:0] res_ahead,
    input  wire [               1:0] res_marker,
    input  wire [     2*COUNT_W-1:0] line_shots,
    // core stopped or halted and the block drained
    input  wire                      core_idle,
    // configuration and requests
    input  wire [         SEL_W-1:0] hist_sel,
    input  wire [               3:0] hist_count,
    input  wire                      hist_ternary,
    input  wire                      snap_take,
    input  wire                      snap_clear,
    // IQ sums
    output wire [               1:0] fold_own,
    output wire [               1:0] fold_held,
    output wire [               1:0] hold,
    output wire [               1:0] shot_lost,
    output wire                      capture,
    output reg                       settle,
    // histogram
    output wire                      hist_valid,
    output wire                      hist_token,
    output reg  [         BIN_W-1:0] hist_bin,
    output wire                      hist_copy,
    input  wire                      hist_ready,
    input  wire                      token_done,
    output reg                       sweep_start,
    output wire                      frozen_copy,
    input  wire                      sweep_busy,
    input  wire                      sweep_done,
    // snapshot
    output reg                       snap_ready,
    output wire                      snap_busy,
    output reg  [       COUNT_W-1:0] snap_end,
    output reg  [       COUNT_W-1:0] snap_counted,
    output reg  [       COUNT_W-1:0] snap_lost,
    output wire [QUBITS*COUNT_W-1:0] snap_excited,
    output wire [QUBITS*COUNT_W-1:0] snap_leaked
);

  localparam integer LINES = 2;
  localparam [2:0] SNAP_IDLE = 3'd0;
  localparam [2:0] SNAP_SWEEP = 3'd1;
  localparam [2:0] SNAP_CLEARING = 3'd2;
  localparam [2:0] SNAP_ARM = 3'd3;
  localparam [2:0] SNAP_WAIT = 3'd4;
  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam integer STATES_W = 2 * QUBITS;
  localparam integer LINE_STATES_W = 2 * TONES;

  integer q;
  integer k;
  genvar g;

  // Open shot of each feedline and the shot after it, with the state of
  // qubit q in bits [2q+1:2q]. Reports of the open shot in a marker's cycle
  // go with the shot it closes, and the next shot's states become the open
  // ones.
  reg  [STATES_W-1:0] open_states_reg;
  reg  [STATES_W-1:0] next_states_reg;
  reg  [STATES_W-1:0] shot_states;
  reg  [STATES_W-1:0] next_states;
  reg  [   LINES-1:0] open_any_reg;
  reg  [   LINES-1:0] next_any_reg;
  wire [  QUBITS-1:0] open_valid = res_valid & ~res_ahead;
  wire [  QUBITS-1:0] next_valid = res_valid & res_ahead;
  wire [   LINES-1:0] open_seen;
  wire [   LINES-1:0] next_seen;

  always @(*) begin
    for (q = 0; q < QUBITS; q = q + 1) begin
      shot_states[2*q+:2] = open_valid[q] ? {res_leaked[q], res_bit[q]} : open_states_reg[2*q+:2];
      next_states[2*q+:2] = next_valid[q] ? {res_leaked[q], res_bit[q]} : next_states_reg[2*q+:2];
    end
  end

  assign open_seen[0] = open_any_reg[0] || |open_valid[0+:TONES];
  assign open_seen[1] = open_any_reg[1] || |open_valid[TONES+:TONES];
  assign next_seen[0] = next_any_reg[0] || |next_valid[0+:TONES];
  assign next_seen[1] = next_any_reg[1] || |next_valid[TONES+:TONES];

  // The states, and the states queued at a marker, only move with a report
  // or a marker
  reg  [STATES_W-1:0] push_states_reg;

  wire                open_en = |res_valid || |res_marker || !core_rst_n || !rst_n;
  wire                open_clk;

  rqc_clock_gate u_open_gate (
      .clk    (clk),
      .en     (open_en),
      .test_en(test_mode),
      .gclk   (open_clk)
  );

  always @(posedge open_clk) begin
    for (q = 0; q < QUBITS; q = q + 1) begin
      if (!core_rst_n) begin
        open_states_reg[2*q+:2] <= 2'd0;
        next_states_reg[2*q+:2] <= 2'd0;
      end else if (res_marker[q/TONES]) begin
        open_states_reg[2*q+:2] <= next_states[2*q+:2];
        next_states_reg[2*q+:2] <= 2'd0;
      end else begin
        open_states_reg[2*q+:2] <= shot_states[2*q+:2];
        next_states_reg[2*q+:2] <= next_states[2*q+:2];
      end
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      open_any_reg <= {LINES{1'b0}};
      next_any_reg <= {LINES{1'b0}};
    end else begin
      open_any_reg <= (res_marker & next_seen) | (~res_marker & open_seen);
      next_any_reg <= ~res_marker & next_seen;
    end
  end

  // Shots waiting for pairing. A marker's shot goes into its queue one cycle
  // later, from registers, so core_rst_n and the markers only reach a flop.
  // A core reset drops the shots that only one feedline has closed, the same
  // as the shot counts do. We trim the queues from the second cycle of the
  // reset on, after the last push from before it has landed, because the
  // trim is two 32-bit subtractions. Pairing goes on in the first cycle of
  // a core reset, because closed shots are kept, and pauses while we trim.
  reg [LINES-1:0] push_reg;
  reg trim_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_reg <= {LINES{1'b0}};
      trim_reg <= 1'b0;
    end else begin
      push_reg <= core_rst_n ? res_marker : {LINES{1'b0}};
      trim_reg <= !core_rst_n;
    end
  end

  always @(posedge open_clk) begin
    for (q = 0; q < QUBITS; q = q + 1) begin
      if (res_marker[q/TONES]) begin
        push_states_reg[2*q+:2] <= shot_states[2*q+:2];
      end
    end
  end

  wire pair_open = !trim_reg;

  wire [LINES-1:0] head_valid;
  wire [LINES-1:0] head_lost;
  wire [STATES_W-1:0] head_states;
  wire [COUNT_W-1:0] total[0:LINES-1];
  wire [COUNT_W-1:0] total_kept = (total[0] < total[1]) ? total[0] : total[1];
  wire pair_pop;

  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_line
      rqc_shot_fifo #(
          .DEPTH  (LAG_DEPTH),
          .WIDTH  (LINE_STATES_W),
          .COUNT_W(COUNT_W)
      ) u_fifo (
          .clk           (clk),
          .rst_n         (rst_n),
          .core_rst_n    (core_rst_n),
          .test_mode     (test_mode),
          .push          (push_reg[g]),
          .push_states   (push_states_reg[LINE_STATES_W*g+:LINE_STATES_W]),
          .push_lost     (shot_lost[g]),
          .pop           (pair_pop),
          .truncate      (trim_reg),
          .truncate_total(total_kept),
          .head_valid    (head_valid[g]),
          .head_lost     (head_lost[g]),
          .head_states   (head_states[LINE_STATES_W*g+:LINE_STATES_W]),
          .total         (total[g])
      );
    end
  endgenerate

  // Snapshot requests
  reg [2:0] state_reg;
  reg lead_marker_reg;
  reg discard_reg;
  reg token_pending_reg;
  reg [LINES-1:0] captured_reg;
  reg [COUNT_W-1:0] target_reg;
  reg [COUNT_W-1:0] last_reg;
  reg [COUNT_W-1:0] popped_reg;
  reg live_copy_reg;

  wire [COUNT_W-1:0] line0 = line_shots[0+:COUNT_W];
  wire [COUNT_W-1:0] line1 = line_shots[COUNT_W+:COUNT_W];

  // Leading feedline, with this cycle's markers
  wire line0_ahead = line1 < line0;
  wire lines_equal = line0 == line1;
  wire [COUNT_W-1:0] line_max = line0_ahead ? line0 : line1;
  wire lead_marker = core_rst_n && (lines_equal ? |res_marker : line0_ahead ? res_marker[0] : res_marker[1]);

  // What each marker does to the IQ sums. A marker whose shot the other
  // feedline has passed, or passes in the same cycle, folds its own bank into
  // the closed sums and, if the other feedline got there first, the bank that
  // feedline holds for the shot as well. Any other marker holds its bank back
  // until the shot closes, so a core reset never has to take a shot out.
  wire line1_ahead = !line0_ahead && !lines_equal;
  wire [LINES-1:0] marker_live = core_rst_n ? res_marker : {LINES{1'b0}};

  assign fold_own[0]  = marker_live[0] && (line1_ahead || (lines_equal && marker_live[1]));
  assign fold_own[1]  = marker_live[1] && (line0_ahead || (lines_equal && marker_live[0]));
  assign fold_held[0] = marker_live[1] && line0_ahead;
  assign fold_held[1] = marker_live[0] && line1_ahead;
  assign hold         = marker_live & ~fold_own;

  // When both feedlines sit right after the same marker with nothing reported
  // since, this cycle included, that marker is the boundary and we capture at
  // once. Otherwise the boundary is the second marker after the leading
  // feedline's count, which leaves a cycle to form it from registers before
  // any feedline can reach it.
  wire quiet = lines_equal && open_any_reg == {LINES{1'b0}} && next_any_reg == {LINES{1'b0}} &&
      res_valid == {QUBITS{1'b0}};
  wire arm = state_reg == SNAP_CLEARING && sweep_done;
  wire [COUNT_W-1:0] lead_1 = last_reg + ONE;
  wire [COUNT_W-1:0] lead_2 = last_reg + {{(COUNT_W - 2) {1'b0}}, 2'd2};
  wire [COUNT_W-1:0] lead_3 = last_reg + {{(COUNT_W - 2) {1'b0}}, 2'd3};

  // Each feedline notes when it passes the boundary marker, and the IQ sums
  // capture once both have, which is when the last shot before it closes.
  wire [LINES-1:0] passing;
  wire [LINES-1:0] passed = captured_reg | passing;

  assign passing[0] = state_reg == SNAP_WAIT && !captured_reg[0] && core_rst_n && res_marker[0] &&
      line0 == last_reg;
  assign passing[1] = state_reg == SNAP_WAIT && !captured_reg[1] && core_rst_n && res_marker[1] &&
      line1 == last_reg;
  assign capture = (arm && quiet) || (passing != {LINES{1'b0}} && passed == {LINES{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= SNAP_IDLE;
      discard_reg <= 1'b0;
      sweep_start <= 1'b0;
      snap_ready  <= 1'b0;
    end else begin
      sweep_start <= 1'b0;
      case (state_reg)
        SNAP_IDLE: begin
          if (snap_take || snap_clear) begin
            state_reg   <= SNAP_SWEEP;
            discard_reg <= snap_clear;
            snap_ready  <= 1'b0;
          end
        end
        SNAP_SWEEP: begin
          if (!sweep_busy) begin
            state_reg   <= SNAP_CLEARING;
            sweep_start <= 1'b1;
          end
        end
        SNAP_CLEARING: begin
          if (sweep_done) begin
            state_reg <= quiet ? SNAP_WAIT : SNAP_ARM;
          end
        end
        SNAP_ARM: begin
          state_reg <= SNAP_WAIT;
        end
        default: begin
          if (token_done) begin
            state_reg  <= SNAP_IDLE;
            snap_ready <= !discard_reg;
          end
        end
      endcase
    end
  end

  // A drained block with the core stopped closes no further shot, so a
  // waiting boundary moves back to the last marker both feedlines passed. The
  // IQ sums then take the windows since that marker out of the snapshot.
  wire settle_due = state_reg == SNAP_WAIT && token_pending_reg && core_idle && core_rst_n &&
      lines_equal && captured_reg == {LINES{1'b0}} && target_reg != line0;

  always @(posedge clk) begin
    if (!rst_n) begin
      settle <= 1'b0;
    end else begin
      settle <= settle_due;
    end
  end

  // Boundary, in two steps unless quiet. These registers only load while a
  // request is in progress.
  wire boundary_en = state_reg != SNAP_IDLE || !core_rst_n || !rst_n;
  wire boundary_clk;

  rqc_clock_gate u_boundary_gate (
      .clk    (clk),
      .en     (boundary_en),
      .test_en(test_mode),
      .gclk   (boundary_clk)
  );

  always @(posedge boundary_clk) begin
    if (settle_due) begin
      target_reg <= line0;
    end else if (arm) begin
      target_reg      <= line0;
      last_reg        <= line_max;
      lead_marker_reg <= lead_marker;
    end else if (state_reg == SNAP_ARM) begin
      target_reg <= lead_marker_reg ? lead_3 : lead_2;
      last_reg   <= lead_marker_reg ? lead_2 : lead_1;
    end
  end

  // A core reset drops the boundary marker of a feedline that alone has
  // passed it, so that feedline must pass it again in the rerun.
  wire reset_first = rst_n && !core_rst_n && !trim_reg;
  wire [LINES-1:0] reset_captured;

  assign reset_captured[0] = reset_first && state_reg == SNAP_WAIT && captured_reg == 2'b01;
  assign reset_captured[1] = reset_first && state_reg == SNAP_WAIT && captured_reg == 2'b10;

  always @(posedge clk) begin
    if (!rst_n) begin
      captured_reg <= {LINES{1'b0}};
    end else if (arm) begin
      captured_reg <= {LINES{quiet}};
    end else if (settle_due) begin
      captured_reg <= {LINES{1'b1}};
    end else begin
      captured_reg <= passed & ~reset_captured;
    end
  end

  assign snap_busy   = state_reg != SNAP_IDLE;
  assign frozen_copy = !live_copy_reg;

  // Pairing. The token goes in once every shot before the boundary has been
  // paired, and ahead of the first shot after it.
  reg  s_valid_reg;
  reg  s_token_reg;
  reg  s_lost_reg;

  wire token_due = token_pending_reg && popped_reg == target_reg;
  wire s_drop = !s_token_reg && s_lost_reg;
  wire s_go = s_valid_reg && (s_drop || hist_ready);
  wire s_free = !s_valid_reg || s_go;
  wire load_token = pair_open && s_free && token_due;
  wire load_shot = pair_open && s_free && !token_due && head_valid == {LINES{1'b1}};

  assign pair_pop = load_shot;

  always @(posedge clk) begin
    if (!rst_n) begin
      token_pending_reg <= 1'b0;
    end else if ((arm && quiet) || state_reg == SNAP_ARM) begin
      token_pending_reg <= 1'b1;
    end else if (load_token) begin
      token_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid_reg <= 1'b0;
    end else if (s_free) begin
      s_valid_reg <= load_token || load_shot;
    end
  end

  always @(posedge clk) begin
    if (load_token || load_shot) begin
      s_token_reg <= load_token;
    end
    if (load_shot) begin
      s_lost_reg <= head_lost != {LINES{1'b0}};
    end
  end

  // Histogram bin, first cycle. The bin pipeline starts as a shot is paired,
  // so HIST_CFG is taken whole once per shot, here. In binary mode bit k is
  // the state-1 bit of the k-th chosen qubit. In ternary mode the six digits
  // are summed in pairs, d0 + 3 d1, d2 + 3 d3 and d4 + 3 d5, and a COUNT
  // above 6 acts as 6.
  localparam integer DIGITS = `RQC_HIST_TERNARY_MAX_QUBITS;
  localparam integer PAIR_W = 4;
  localparam integer PARTIAL_W = PAIR_W * DIGITS / 2;

  reg [2*DIGITS-1:0] digits;
  reg [   BIN_W-1:0] binary_bin;
  reg [PARTIAL_W-1:0] pairs;

  always @(*) begin
    binary_bin = {BIN_W{1'b0}};
    for (k = 0; k < BIN_W; k = k + 1) begin
      if (hist_count > k[3:0]) begin
        binary_bin[k] = head_states[{hist_sel[4*k+:4], 1'b0}];
      end
    end
    for (k = 0; k < DIGITS; k = k + 1) begin
      digits[2*k+:2] = hist_count > k[3:0] ? head_states[{hist_sel[4*k+:4], 1'b0}+:2] : 2'd0;
    end
    for (k = 0; k < DIGITS / 2; k = k + 1) begin
      pairs[PAIR_W*k+:PAIR_W] = {2'b00, digits[4*k+:2]} + {1'b0, digits[4*k+2+:2], 1'b0} +
          {2'b00, digits[4*k+2+:2]};
    end
  end

  // Stage S: the shot's states, its mode and the first half of its bin
  reg [STATES_W-1:0] s_states_reg;
  reg s_ternary_reg;
  reg [PARTIAL_W-1:0] s_partial_reg;

  // Histogram bin, second cycle: p0 + 9 p1 + 81 p2, at most 728
  wire [PAIR_W-1:0] pair0 = s_partial_reg[0+:PAIR_W];
  wire [PAIR_W-1:0] pair1 = s_partial_reg[PAIR_W+:PAIR_W];
  wire [PAIR_W-1:0] pair2 = s_partial_reg[2*PAIR_W+:PAIR_W];
  wire [9:0] ternary_bin = {6'd0, pair0} + {3'd0, pair1, 3'd0} + {6'd0, pair1} + {pair2, 6'd0} +
      {2'd0, pair2, 4'd0} + {6'd0, pair2};

  always @(*) begin
    hist_bin = s_ternary_reg ? ternary_bin[BIN_W-1:0] : s_partial_reg[BIN_W-1:0];
  end

  assign hist_valid = s_valid_reg && !s_drop;
  assign hist_token = s_token_reg;
  assign hist_copy  = live_copy_reg;

  // Counts of the live interval, moved to the snapshot by the token. The live
  // counts, popped_reg and stage S's data only change with a shot in S or a
  // pair to pop, and the snapshot words only with the token in S, so each
  // set has its gate. The leaked counts have a gate of their own, which
  // opens only for a shot with a leaked qubit or the token, so that they
  // hold still while every tone runs in two-state mode.
  localparam integer EXCITED_W = STATS_QUBITS * COUNT_W;

  wire token_go = s_go && s_token_reg;
  wire shot_go = s_go && !s_token_reg && !s_lost_reg;
  wire lost_go = s_go && s_drop;
  reg  s_leaked_any;

  always @(*) begin
    s_leaked_any = 1'b0;
    for (q = 0; q < STATS_QUBITS; q = q + 1) begin
      s_leaked_any = s_leaked_any || s_states_reg[2*q+1];
    end
  end

  reg [COUNT_W-1:0] live_counted_reg;
  reg [COUNT_W-1:0] live_lost_reg;
  reg [EXCITED_W-1:0] live_excited_reg;
  reg [EXCITED_W-1:0] live_leaked_reg;
  reg [EXCITED_W-1:0] snap_excited_reg;
  reg [EXCITED_W-1:0] snap_leaked_reg;

  wire live_en = s_valid_reg || head_valid == {LINES{1'b1}} || !core_rst_n || !rst_n;
  wire leaked_en = (s_valid_reg && (s_token_reg || (!s_lost_reg && s_leaked_any))) || !core_rst_n ||
      !rst_n;
  wire snap_en = (s_valid_reg && s_token_reg) || !core_rst_n || !rst_n;
  wire live_clk;
  wire leaked_clk;
  wire snap_clk;

  rqc_clock_gate u_live_gate (
      .clk    (clk),
      .en     (live_en),
      .test_en(test_mode),
      .gclk   (live_clk)
  );

  rqc_clock_gate u_leaked_gate (
      .clk    (clk),
      .en     (leaked_en),
      .test_en(test_mode),
      .gclk   (leaked_clk)
  );

  rqc_clock_gate u_snap_gate (
      .clk    (clk),
      .en     (snap_en),
      .test_en(test_mode),
      .gclk   (snap_clk)
  );

  always @(posedge live_clk) begin
    if (load_shot) begin
      s_states_reg  <= head_states;
      s_ternary_reg <= hist_ternary;
      s_partial_reg <= hist_ternary ? pairs : {{(PARTIAL_W - BIN_W) {1'b0}}, binary_bin};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_copy_reg <= 1'b0;
    end else if (token_go) begin
      live_copy_reg <= !live_copy_reg;
    end
  end

  always @(posedge live_clk) begin
    if (!rst_n) begin
      popped_reg       <= {COUNT_W{1'b0}};
      live_counted_reg <= {COUNT_W{1'b0}};
      live_lost_reg    <= {COUNT_W{1'b0}};
      live_excited_reg <= {EXCITED_W{1'b0}};
    end else begin
      if (pair_pop) begin
        popped_reg <= popped_reg + ONE;
      end
      if (token_go) begin
        live_counted_reg <= {COUNT_W{1'b0}};
        live_lost_reg    <= {COUNT_W{1'b0}};
        live_excited_reg <= {EXCITED_W{1'b0}};
      end else begin
        if (shot_go) begin
          live_counted_reg <= live_counted_reg + ONE;
        end
        if (lost_go) begin
          live_lost_reg <= live_lost_reg + ONE;
        end
        for (q = 0; q < STATS_QUBITS; q = q + 1) begin
          if (shot_go && s_states_reg[2*q]) begin
            live_excited_reg[COUNT_W*q+:COUNT_W] <= live_excited_reg[COUNT_W*q+:COUNT_W] + ONE;
          end
        end
      end
    end
  end

  always @(posedge leaked_clk) begin
    if (!rst_n || token_go) begin
      live_leaked_reg <= {EXCITED_W{1'b0}};
    end else begin
      for (q = 0; q < STATS_QUBITS; q = q + 1) begin
        if (shot_go && s_states_reg[2*q+1]) begin
          live_leaked_reg[COUNT_W*q+:COUNT_W] <= live_leaked_reg[COUNT_W*q+:COUNT_W] + ONE;
        end
      end
    end
  end

  always @(posedge snap_clk) begin
    if (!rst_n) begin
      snap_end         <= {COUNT_W{1'b0}};
      snap_counted     <= {COUNT_W{1'b0}};
      snap_lost        <= {COUNT_W{1'b0}};
      snap_excited_reg <= {EXCITED_W{1'b0}};
      snap_leaked_reg  <= {EXCITED_W{1'b0}};
    end else if (token_go) begin
      snap_end         <= target_reg;
      snap_counted     <= live_counted_reg;
      snap_lost        <= live_lost_reg;
      snap_excited_reg <= live_excited_reg;
      snap_leaked_reg  <= live_leaked_reg;
    end
  end

  // Excited and leaked counts read zero for the qubits without statistics
  generate
    if (STATS_QUBITS < QUBITS) begin : g_unused
      assign snap_excited = {{((QUBITS - STATS_QUBITS) * COUNT_W) {1'b0}}, snap_excited_reg};
      assign snap_leaked  = {{((QUBITS - STATS_QUBITS) * COUNT_W) {1'b0}}, snap_leaked_reg};
    end else begin : g_all
      assign snap_excited = snap_excited_reg;
      assign snap_leaked  = snap_leaked_reg;
    end
  endgenerate

endmodule
