`include "rqc_defs.vh"

// Results: per-qubit result registers, shot records, record credits and the
// shot statistics. Each reported window writes its qubit's result register at
// the end of the report cycle. The record tone of a window event with a credit
// builds its record in that cycle, records are registered, stage in tone order
// and drain one a cycle into the record FIFO. Closed shots feed the excited
// and leaked counts and the histogram, windows feed the IQ sums, and the host
// reads all of them as one snapshot taken at a shot boundary. Every large
// register group sits behind a clock gate that opens only for the requests
// that change it.
module rqc_results #(
    parameter integer RECORD_DEPTH = `RQC_RECORD_DEPTH,
    parameter integer STAGE_DEPTH  = RECORD_DEPTH,
    parameter integer STATS_QUBITS = `RQC_NUM_QUBITS,
    parameter integer HIST_BINS    = `RQC_HIST_BINS
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      core_rst_n,
    input  wire                                      test_mode,
    // readout
    input  wire [               `RQC_NUM_QUBITS-1:0] res_valid,
    input  wire [               `RQC_NUM_QUBITS-1:0] res_bit,
    input  wire [               `RQC_NUM_QUBITS-1:0] res_leaked,
    input  wire [               `RQC_NUM_QUBITS-1:0] res_late,
    input  wire [               `RQC_NUM_QUBITS-1:0] res_gap,
    input  wire [   `RQC_NUM_QUBITS*`RQC_TIME_W-1:0] res_time,
    input  wire [               `RQC_NUM_QUBITS-1:0] res_record_next,
    input  wire [               `RQC_NUM_QUBITS-1:0] res_record_gap_next,
    input  wire [             `RQC_NUM_QUBITS*8-1:0] res_mask,
    input  wire [               `RQC_NUM_QUBITS-1:0] res_credit,
    input  wire [               `RQC_NUM_QUBITS-1:0] res_shot,
    input  wire [            `RQC_NUM_ACQ_LINES-1:0] res_marker,
    input  wire [            `RQC_NUM_ACQ_LINES-1:0] res_marker_shot,
    input  wire [`RQC_NUM_QUBITS*`RQC_ACQ_ACC_W-1:0] res_i,
    input  wire [`RQC_NUM_QUBITS*`RQC_ACQ_ACC_W-1:0] res_q,
    // calibration and issue
    input  wire [                `RQC_VERSION_W-1:0] version,
    input  wire [            `RQC_NUM_ACQ_LINES-1:0] credit_take,
    // core
    input  wire [                               1:0] core_state,
    input  wire                                      drained,
    // register bus
    input  wire                                      rb_res_req,
    input  wire                                      rb_we,
    input  wire [               `RQC_AXI_ADDR_W-1:0] rb_addr,
    input  wire [                              63:0] rb_wdata,
    input  wire [                               7:0] rb_wstrb,
    output reg                                       rb_res_ack,
    output reg  [                              63:0] rb_res_rdata,
    // status
    output wire [     `RQC_NUM_QUBITS*`RQC_RR_W-1:0] result_reg,
    output reg  [              `RQC_REC_COUNT_W-1:0] credits_free,
    output reg                                       results_busy
);

  localparam integer QUBITS = `RQC_NUM_QUBITS;
  localparam integer LINES = `RQC_NUM_ACQ_LINES;
  localparam integer TONES = `RQC_RO_TONES;
  localparam integer TIME_W = `RQC_TIME_W;
  localparam integer SEQ_W = `RQC_SEQ_W;
  localparam integer RR_W = `RQC_RR_W;
  localparam integer REC_W = `RQC_REC_W;
  localparam integer SHOT_W = `RQC_REC_SHOT_W;
  localparam integer SHOTS_W = `RQC_SHOT_COUNT_W;
  localparam integer COUNT_W = `RQC_REC_COUNT_W;
  localparam integer DEPTH = RECORD_DEPTH;
  localparam integer STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];

  // Staged record: {line, shot, leaked, gap, late, bits, tones, time}
  localparam integer STAGED_W = 1 + SHOT_W + 8 + 1 + 1 + 8 + 8 + TIME_W;

  // Register bus decode
  localparam [`RQC_AXI_ADDR_W-1:0] BASE_RESULTS = `RQC_BASE_RESULTS;
  localparam [7:0] PAGE_RESULTS = BASE_RESULTS[19:12];
  localparam [11:0] OFFSET_RESULT_END = 12'h080;
  localparam [`RQC_AXI_ADDR_W-1:0] BASE_HIST = `RQC_BASE_HIST;
  localparam [7:0] PAGE_HIST = BASE_HIST[19:12];

  // Statistics
  localparam integer STATS_W = `RQC_STATS_COUNT_W;
  localparam integer IQ_W = `RQC_STATS_IQ_SUM_W;
  localparam integer BIN_W = $clog2(HIST_BINS);
  localparam integer HIST_CFG_W = 4 * `RQC_HIST_MAX_QUBITS + 4;

  integer q;
  integer l;

  // Result registers
  reg [SEQ_W-1:0] result_seq[0:QUBITS-1];
  reg [QUBITS-1:0] result_bit;
  reg [QUBITS-1:0] result_leaked;
  reg [QUBITS-1:0] result_late;
  reg [QUBITS-1:0] result_gap;

  wire result_en = |res_valid || !core_rst_n || !rst_n;
  wire result_clk;

  rqc_clock_gate u_result_gate (
      .clk    (clk),
      .en     (result_en),
      .test_en(test_mode),
      .gclk   (result_clk)
  );

  always @(posedge result_clk) begin
    for (q = 0; q < QUBITS; q = q + 1) begin
      if (!core_rst_n) begin
        result_seq[q] <= {SEQ_W{1'b0}};
        result_bit[q] <= 1'b0;
        result_leaked[q] <= 1'b0;
        result_late[q] <= 1'b0;
        result_gap[q] <= 1'b0;
      end else if (res_valid[q]) begin
        result_seq[q] <= result_seq[q] + {{(SEQ_W - 1) {1'b0}}, 1'b1};
        result_bit[q] <= res_bit[q];
        result_leaked[q] <= res_leaked[q];
        result_late[q] <= res_late[q];
        result_gap[q] <= res_gap[q];
      end
    end
  end

  genvar g;

  generate
    for (g = 0; g < QUBITS; g = g + 1) begin : g_result
      assign result_reg[RR_W*g+:RR_W] = {
        result_seq[g], 4'b0000, result_leaked[g], result_gap[g], result_late[g], result_bit[g]
      };
    end
  endgenerate

  // Shots. A shot closes once both feedlines have passed its marker, so the
  // closed count is the smaller line count. The difference stays small, which
  // keeps the comparison right across the wrap. SHOT_COUNT follows the line
  // counts a cycle later, so the markers only reach a 32-bit increment.
  // The counts only move with a marker or a reset, and SHOT_COUNT in the
  // cycle after, so their gate stays open for one cycle after either.
  reg [SHOTS_W-1:0] line_shots[0:LINES-1];
  reg [SHOTS_W-1:0] shot_count;
  reg shots_moved_reg;

  wire [SHOTS_W-1:0] line_difference = line_shots[0] - line_shots[1];
  wire [SHOTS_W-1:0] closed = line_difference[SHOTS_W-1] ? line_shots[0] : line_shots[1];
  wire shots_move = |res_marker || !core_rst_n || !rst_n;
  wire shots_en = shots_move || shots_moved_reg;
  wire shots_clk;

  always @(posedge clk) begin
    if (!rst_n) begin
      shots_moved_reg <= 1'b1;
    end else begin
      shots_moved_reg <= shots_move;
    end
  end

  rqc_clock_gate u_shots_gate (
      .clk    (clk),
      .en     (shots_en),
      .test_en(test_mode),
      .gclk   (shots_clk)
  );

  always @(posedge shots_clk) begin
    if (!rst_n) begin
      line_shots[0] <= {SHOTS_W{1'b0}};
      line_shots[1] <= {SHOTS_W{1'b0}};
      shot_count    <= {SHOTS_W{1'b0}};
    end else begin
      shot_count <= closed;
      if (!core_rst_n) begin
        line_shots[0] <= closed;
        line_shots[1] <= closed;
      end else begin
        line_shots[0] <= line_shots[0] + {{(SHOTS_W - 1) {1'b0}}, res_marker[0]};
        line_shots[1] <= line_shots[1] + {{(SHOTS_W - 1) {1'b0}}, res_marker[1]};
      end
    end
  end

  // Parity of each feedline's open shot. The timeline numbers shots from the
  // last reset of either kind, so this restarts with the core reset as well,
  // while the line counts go on from the closed count. A report whose parity
  // differs belongs to the next shot.
  reg [ LINES-1:0] open_parity_reg;
  reg [QUBITS-1:0] ahead;

  always @(posedge shots_clk) begin
    if (!rst_n || !core_rst_n) begin
      open_parity_reg <= {LINES{1'b0}};
    end else begin
      open_parity_reg <= open_parity_reg ^ res_marker;
    end
  end

  always @(*) begin
    for (q = 0; q < QUBITS; q = q + 1) begin
      ahead[q] = res_shot[q] ^ open_parity_reg[q/TONES];
    end
  end

  // Line counts plus one, for reports of the next shot
  wire [SHOT_W-1:0] next_shot[0:LINES-1];

  assign next_shot[0] = line_shots[0][SHOT_W-1:0] + {{(SHOT_W - 1) {1'b0}}, 1'b1};
  assign next_shot[1] = line_shots[1][SHOT_W-1:0] + {{(SHOT_W - 1) {1'b0}}, 1'b1};

  // Record flags, sent by readout a cycle ahead of their report. Registering
  // them here starts the record build's deep cone at a register of ours.
  reg [QUBITS-1:0] record_reg;
  reg [QUBITS-1:0] record_gap_reg;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      record_reg     <= {QUBITS{1'b0}};
      record_gap_reg <= {QUBITS{1'b0}};
    end else begin
      record_reg     <= res_record_next;
      record_gap_reg <= res_record_gap_next;
    end
  end

  // Record build, one candidate per record tone of a window event. A record
  // tone that ran reports in W + 9 together with every other running tone of
  // its window, and those are the only reports of the cycle with its mask
  // that carry a state. A record tone that was muted has no running tones, so
  // its record has no bits, and its flags hold for the whole window.
  reg [QUBITS-1:0] build_valid;
  reg [QUBITS*STAGED_W-1:0] build_data;

  always @(*) begin : build
    reg [7:0] tones;
    reg [7:0] window;
    reg [7:0] bits;
    reg [7:0] leaked;
    reg [SHOT_W-1:0] shot;
    integer u;
    for (q = 0; q < QUBITS; q = q + 1) begin
      l = q / TONES;
      tones = res_mask[8*q+:8];
      for (u = 0; u < TONES; u = u + 1) begin
        window[u] = tones[u] && res_valid[TONES*l+u] && res_mask[8*(TONES*l+u)+:8] == tones;
      end
      bits   = window & res_bit[TONES*l+:TONES];
      leaked = window & res_leaked[TONES*l+:TONES];
      if (res_late[q] || res_gap[q]) begin
        bits   = 8'd0;
        leaked = 8'd0;
      end
      shot = ahead[q] ? next_shot[l] : line_shots[l][SHOT_W-1:0];
      build_valid[q] = core_rst_n && res_valid[q] && record_reg[q] && res_credit[q];
      build_data[STAGED_W*q+:STAGED_W] = {
        l[0], shot, leaked, record_gap_reg[q], res_late[q], bits, tones, res_time[TIME_W*q+:TIME_W]
      };
    end
  end

  // Records dropped for lack of credit. The drops of a cycle are registered
  // first and counted in the next cycle, so the count stays off the report
  // path.
  localparam integer DROP_COUNT_W = $clog2(QUBITS + 1);

  // The counter sits behind its own gate, which only opens in the cycle after
  // a drop, so its adder sees new operands only then.
  reg [QUBITS-1:0] drop_reg;
  reg drop_any_reg;
  reg [DROP_COUNT_W-1:0] drop_count;
  reg [`RQC_RES_DROPS_W-1:0] record_drops;

  wire [QUBITS-1:0] drops_now = {QUBITS{core_rst_n}} & res_valid & record_reg & ~res_credit;
  wire drops_clk;

  always @(*) begin : drops
    drop_count = {DROP_COUNT_W{1'b0}};
    for (q = 0; q < QUBITS; q = q + 1) begin
      drop_count = drop_count + {{(DROP_COUNT_W - 1) {1'b0}}, drop_reg[q]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg     <= {QUBITS{1'b0}};
      drop_any_reg <= 1'b0;
    end else begin
      drop_reg     <= drops_now;
      drop_any_reg <= |drops_now;
    end
  end

  wire drops_en = drop_any_reg || !core_rst_n || !rst_n;

  rqc_clock_gate u_drops_gate (
      .clk    (clk),
      .en     (drops_en),
      .test_en(test_mode),
      .gclk   (drops_clk)
  );

  always @(posedge drops_clk) begin
    if (!rst_n) begin
      record_drops <= {`RQC_RES_DROPS_W{1'b0}};
    end else begin
      record_drops <= record_drops + {{(`RQC_RES_DROPS_W - DROP_COUNT_W) {1'b0}}, drop_count};
    end
  end

  // Built records are registered before staging, with the rank of each among
  // the records of its feedline and the count per feedline, because placing
  // up to sixteen of them in the ring takes the whole cycle.
  reg [QUBITS*STAGE_COUNT_W-1:0] build_rank;
  reg [LINES*STAGE_COUNT_W-1:0] build_count;
  reg [QUBITS-1:0] build_valid_reg;
  reg [QUBITS*STAGED_W-1:0] build_data_reg;
  reg [QUBITS*STAGE_COUNT_W-1:0] build_rank_reg;
  reg [LINES*STAGE_COUNT_W-1:0] build_count_reg;

  always @(*) begin : rank
    reg [STAGE_COUNT_W-1:0] running;
    for (l = 0; l < LINES; l = l + 1) begin
      running = {STAGE_COUNT_W{1'b0}};
      for (q = TONES * l; q < TONES * (l + 1); q = q + 1) begin
        build_rank[STAGE_COUNT_W*q+:STAGE_COUNT_W] = running;
        running = running + {{(STAGE_COUNT_W - 1) {1'b0}}, build_valid[q]};
      end
      build_count[STAGE_COUNT_W*l+:STAGE_COUNT_W] = running;
    end
  end

  wire build_en = |build_valid || !core_rst_n || !rst_n;
  wire build_clk;

  rqc_clock_gate u_build_gate (
      .clk    (clk),
      .en     (build_en),
      .test_en(test_mode),
      .gclk   (build_clk)
  );

  always @(posedge clk) begin
    if (!core_rst_n) begin
      build_valid_reg <= {QUBITS{1'b0}};
      build_count_reg <= {(LINES * STAGE_COUNT_W) {1'b0}};
    end else begin
      build_valid_reg <= build_valid;
      build_count_reg <= build_count;
    end
  end

  always @(posedge build_clk) begin
    if (build_valid != {QUBITS{1'b0}}) begin
      build_rank_reg <= build_rank;
    end
    for (q = 0; q < QUBITS; q = q + 1) begin
      if (build_valid[q]) begin
        build_data_reg[STAGED_W*q+:STAGED_W] <= build_data[STAGED_W*q+:STAGED_W];
      end
    end
  end

  // Staging
  wire [STAGED_W-1:0] staged_head;
  wire [STAGE_COUNT_W-1:0] staged_count;
  wire [COUNT_W-1:0] held;
  wire fifo_full = held == DEPTH_COUNT;
  wire drain = core_rst_n && staged_count != {STAGE_COUNT_W{1'b0}} && !fifo_full;

  rqc_record_stage #(
      .INPUTS(QUBITS),
      .DEPTH (STAGE_DEPTH),
      .WIDTH (STAGED_W)
  ) u_stage (
      .clk      (clk),
      .clear_n  (rst_n && core_rst_n),
      .test_mode(test_mode),
      .in_valid (build_valid_reg),
      .in_data  (build_data_reg),
      .in_rank  (build_rank_reg),
      .in_count (build_count_reg),
      .pop      (drain),
      .head_data(staged_head),
      .count    (staged_count)
  );

  // Record FIFO
  wire [TIME_W-1:0] staged_time = staged_head[TIME_W-1:0];
  wire [7:0] staged_tones = staged_head[TIME_W+:8];
  wire [7:0] staged_bits = staged_head[TIME_W+8+:8];
  wire staged_late = staged_head[TIME_W+16];
  wire staged_gap = staged_head[TIME_W+17];
  wire [7:0] staged_leaked = staged_head[TIME_W+18+:8];
  wire [SHOT_W-1:0] staged_shot = staged_head[TIME_W+26+:SHOT_W];
  wire staged_line = staged_head[STAGED_W-1];
  wire [REC_W-1:0] record = {
    1'b1,
    staged_shot,
    staged_leaked,
    5'd0,
    staged_line,
    staged_gap,
    staged_late,
    staged_bits,
    staged_tones,
    version,
    staged_time
  };

  wire [REC_W-1:0] head_record;
  reg request_reg;
  reg request_empty;
  reg [RR_W-1:0] request_result;
  wire pop = request_reg && !rb_we && !request_empty && rb_addr[19:12] == PAGE_RESULTS &&
      rb_addr[11:0] == `RQC_RES_RECORD_HI;

  rqc_record_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(REC_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .core_rst_n(core_rst_n),
      .test_mode (test_mode),
      .wr_en     (drain),
      .wr_data   (record),
      .rd_data   (head_record),
      .pop       (pop),
      .count     (held)
  );

  // Credits: free entries less the records still owed to issued windows
  wire [COUNT_W-1:0] takes = {{(COUNT_W - 1) {1'b0}}, credit_take[0]} +
      {{(COUNT_W - 1) {1'b0}}, credit_take[1]};
  wire [COUNT_W-1:0] held_next = held + {{(COUNT_W - 1) {1'b0}}, drain} -
      {{(COUNT_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      credits_free <= DEPTH_COUNT;
    end else if (!core_rst_n) begin
      credits_free <= DEPTH_COUNT - held_next;
    end else begin
      credits_free <= credits_free + {{(COUNT_W - 1) {1'b0}}, pop} - takes;
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      results_busy <= 1'b0;
    end else begin
      results_busy <= |build_valid || |build_valid_reg ||
          staged_count > {{(STAGE_COUNT_W - 1) {1'b0}}, drain};
    end
  end

  // Statistics configuration and snapshot requests, written in the request
  // cycle
  reg [HIST_CFG_W-1:0] hist_cfg_reg;
  reg hist_ternary_reg;

  wire stats_write = rb_res_req && rb_we && rb_addr[19:12] == PAGE_RESULTS;
  wire hist_cfg_write = stats_write && rb_addr[11:0] == `RQC_RES_HIST_CFG;
  wire snapshot_write = stats_write && rb_addr[11:0] == `RQC_RES_SNAPSHOT && rb_wstrb[0];
  wire snap_take = snapshot_write && rb_wdata[`RQC_RES_SNAP_TAKE];
  wire snap_clear = snapshot_write && rb_wdata[`RQC_RES_SNAP_CLEAR];
  wire [HIST_CFG_W-1:0] hist_cfg_merged;
  wire hist_ternary_merged = rb_wstrb[`RQC_RES_HIST_TERNARY/8] ? rb_wdata[`RQC_RES_HIST_TERNARY] :
      hist_ternary_reg;

  genvar b;

  generate
    for (b = 0; b < HIST_CFG_W; b = b + 1) begin : g_strobe
      assign hist_cfg_merged[b] = rb_wstrb[b/8] ? rb_wdata[b] : hist_cfg_reg[b];
    end
  endgenerate

  // Register bus state, HIST_CFG included, changes only in a request cycle or
  // the cycle after
  wire bus_en = rb_res_req || request_reg || !core_rst_n || !rst_n;
  wire bus_clk;

  rqc_clock_gate u_bus_gate (
      .clk    (clk),
      .en     (bus_en),
      .test_en(test_mode),
      .gclk   (bus_clk)
  );

  always @(posedge bus_clk) begin
    if (!rst_n) begin
      hist_cfg_reg     <= {HIST_CFG_W{1'b0}};
      hist_ternary_reg <= 1'b0;
    end else if (hist_cfg_write) begin
      hist_cfg_reg     <= hist_cfg_merged;
      hist_ternary_reg <= hist_ternary_merged;
    end
  end

  // The shot statistics take HIST_CFG with a write of this cycle already in,
  // so the new setting applies from the cycle after the write cycle, as a
  // register write does elsewhere.
  wire [HIST_CFG_W-1:0] hist_cfg_now = hist_cfg_write ? hist_cfg_merged : hist_cfg_reg;
  wire hist_ternary_now = hist_cfg_write ? hist_ternary_merged : hist_ternary_reg;

  // Core stopped or halted with the block drained
  reg core_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      core_idle_reg <= 1'b0;
    end else begin
      core_idle_reg <= drained && core_state != `RQC_CORE_RUNNING;
    end
  end

  // Shot bits, excited counts and the snapshot boundary
  wire [1:0] fold_own;
  wire [1:0] fold_held;
  wire [1:0] hold;
  wire [1:0] shot_lost;
  wire capture;
  wire settle;
  wire hist_valid;
  wire hist_token;
  wire [BIN_W-1:0] hist_bin;
  wire hist_copy;
  wire hist_ready;
  wire token_done;
  wire sweep_start;
  wire frozen_copy;
  wire sweep_busy;
  wire sweep_done;
  wire snap_ready;
  wire snap_busy;
  wire [STATS_W-1:0] snap_end;
  wire [STATS_W-1:0] snap_counted;
  wire [STATS_W-1:0] snap_lost;
  wire [QUBITS*STATS_W-1:0] snap_excited;
  wire [QUBITS*STATS_W-1:0] snap_leaked;

  rqc_shot_stats #(
      .STATS_QUBITS(STATS_QUBITS),
      .BIN_W       (BIN_W)
  ) u_shot_stats (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_rst_n  (core_rst_n),
      .test_mode   (test_mode),
      .res_valid   (res_valid),
      .res_bit     (res_bit),
      .res_leaked  (res_leaked),
      .res_ahead   (ahead),
      .res_marker  (res_marker),
      .line_shots  ({line_shots[1], line_shots[0]}),
      .core_idle   (core_idle_reg),
      .hist_sel    (hist_cfg_now[`RQC_RES_HIST_SEL]),
      .hist_count  (hist_cfg_now[`RQC_RES_HIST_COUNT]),
      .hist_ternary(hist_ternary_now),
      .snap_take   (snap_take),
      .snap_clear  (snap_clear),
      .fold_own    (fold_own),
      .fold_held   (fold_held),
      .hold        (hold),
      .shot_lost   (shot_lost),
      .capture     (capture),
      .settle      (settle),
      .hist_valid  (hist_valid),
      .hist_token  (hist_token),
      .hist_bin    (hist_bin),
      .hist_copy   (hist_copy),
      .hist_ready  (hist_ready),
      .token_done  (token_done),
      .sweep_start (sweep_start),
      .frozen_copy (frozen_copy),
      .sweep_busy  (sweep_busy),
      .sweep_done  (sweep_done),
      .snap_ready  (snap_ready),
      .snap_busy   (snap_busy),
      .snap_end    (snap_end),
      .snap_counted(snap_counted),
      .snap_lost   (snap_lost),
      .snap_excited(snap_excited),
      .snap_leaked (snap_leaked)
  );

  // Histogram, the host reads the frozen copy once the snapshot is ready
  localparam integer HIST_WORDS = HIST_BINS / 2;
  localparam [9:0] HIST_LIMIT = HIST_WORDS[9:0];
  wire hist_in_range = {1'b0, rb_addr[11:3]} < HIST_LIMIT;
  wire hist_read = rb_res_req && !rb_we && rb_addr[19:12] == PAGE_HIST && hist_in_range && snap_ready;
  wire [2*STATS_W-1:0] hist_rdata;

  rqc_histogram #(
      .BINS(HIST_BINS)
  ) u_histogram (
      .clk        (clk),
      .rst_n      (rst_n),
      .core_rst_n (core_rst_n),
      .test_mode  (test_mode),
      .upd_valid  (hist_valid),
      .upd_token  (hist_token),
      .upd_bin    (hist_bin),
      .upd_copy   (hist_copy),
      .upd_ready  (hist_ready),
      .token_done (token_done),
      .sweep_start(sweep_start),
      .sweep_copy (frozen_copy),
      .sweep_busy (sweep_busy),
      .sweep_done (sweep_done),
      .host_read  (hist_read),
      .host_copy  (frozen_copy),
      .host_word  (rb_addr[BIN_W+1:3]),
      .host_rdata (hist_rdata)
  );

  // IQ sums
  wire [QUBITS*IQ_W-1:0] snap_i;
  wire [QUBITS*IQ_W-1:0] snap_q;
  wire [QUBITS*STATS_W-1:0] snap_windows;

  rqc_iq_sums #(
      .STATS_QUBITS(STATS_QUBITS)
  ) u_iq_sums (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_rst_n     (core_rst_n),
      .test_mode      (test_mode),
      .res_valid      (res_valid),
      .res_late       (res_late),
      .res_gap        (res_gap),
      .res_shot       (res_shot),
      .res_i          (res_i),
      .res_q          (res_q),
      .res_marker_shot(res_marker_shot),
      .fold_own       (fold_own),
      .fold_held      (fold_held),
      .hold           (hold),
      .shot_lost      (shot_lost),
      .capture        (capture),
      .settle         (settle),
      .snap_i         (snap_i),
      .snap_q         (snap_q),
      .snap_windows   (snap_windows)
  );

  // Register bus, answered two cycles after the request
  reg hist_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= 1'b0;
    end else begin
      request_reg <= rb_res_req;
    end
  end

  // RESULT and the record words answer with their state in the request
  // cycle, because that is the cycle in which a host read reaches the unit.
  always @(posedge bus_clk) begin
    if (rb_res_req) begin
      request_empty  <= held == {COUNT_W{1'b0}};
      request_result <= result_reg[{rb_addr[6:3], 4'd0}+:RR_W];
      hist_read_reg  <= hist_read;
    end
  end

  // Snapshot words
  wire [63:0] snapshot_rdata;

  rqc_snapshot_read #(
      .QUBITS (QUBITS),
      .COUNT_W(STATS_W),
      .SUM_W  (IQ_W)
  ) u_snapshot_read (
      .offset      (rb_addr[11:0]),
      .snap_ready  (snap_ready),
      .snap_busy   (snap_busy),
      .snap_end    (snap_end),
      .snap_counted(snap_counted),
      .snap_lost   (snap_lost),
      .snap_excited(snap_excited),
      .snap_leaked (snap_leaked),
      .snap_i      (snap_i),
      .snap_q      (snap_q),
      .snap_windows(snap_windows),
      .rdata       (snapshot_rdata)
  );

  reg [63:0] read_data;

  always @(*) begin
    read_data = 64'd0;
    if (rb_addr[19:12] == PAGE_HIST) begin
      read_data = hist_read_reg ? hist_rdata : 64'd0;
    end else if (rb_addr[19:12] == PAGE_RESULTS) begin
      if (rb_addr[11:0] < OFFSET_RESULT_END) begin
        read_data[RR_W-1:0] = request_result;
      end else begin
        case (rb_addr[11:0])
          `RQC_RES_RECORD_LO: read_data = request_empty ? 64'd0 : head_record[63:0];
          `RQC_RES_RECORD_HI: read_data = request_empty ? 64'd0 : head_record[127:64];
          `RQC_RES_RECORD_COUNT: begin
            read_data[`RQC_RES_COUNT_HELD] = held;
            read_data[`RQC_RES_COUNT_FREE] = credits_free;
          end
          `RQC_RES_SHOT_COUNT: read_data[SHOTS_W-1:0] = shot_count;
          `RQC_RES_RECORD_DROPS: read_data[`RQC_RES_DROPS_W-1:0] = record_drops;
          `RQC_RES_HIST_CFG: begin
            read_data[HIST_CFG_W-1:0] = hist_cfg_reg;
            read_data[`RQC_RES_HIST_TERNARY] = hist_ternary_reg;
          end
          default: read_data = snapshot_rdata;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_res_ack <= 1'b0;
    end else begin
      rb_res_ack <= request_reg;
    end
  end

  always @(posedge bus_clk) begin
    if (request_reg) begin
      rb_res_rdata <= rb_we ? 64'd0 : read_data;
    end
  end

endmodule
