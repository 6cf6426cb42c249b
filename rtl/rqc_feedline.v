`include "rqc_defs.vh"

// One feedline of up to eight acquisition tones on its own lane clock.
// Windows that run go to their tone and report in W + 9. Muted ones (late or
// too close) only wait in a small queue per tone until their end and behind
// every older window of the tone. The record of a window is built by its
// lowest running tone, or by its lowest tone when it runs on none, so a muted
// tone that waits behind an older window never holds the record. We keep the
// latest report cycle of every window seen so far and let a shot marker out
// one cycle after the reports of all windows that entered before it. The
// record flags go to results a cycle ahead of the report they belong to.
module rqc_feedline #(
    parameter integer TONES = `RQC_RO_TONES,
    parameter integer SEL_BASE = 80,
    parameter integer MUTED_DEPTH = 4,
    parameter integer MARKER_DEPTH = 4
) (
    input  wire                               clk,
    input  wire                               core_rst_n,
    input  wire                               test_mode,
    input  wire [            `RQC_TIME_W-1:0] timebase,
    input  wire [         4*2*`RQC_ADC_W-1:0] adc,
    input  wire [               TONES*32-1:0] acc,
    input  wire [               TONES*32-1:0] freq,
    // windows and markers
    input  wire [                  TONES-1:0] win_valid,
    input  wire [                TONES*2-1:0] win_pos,
    input  wire [   TONES*`RQC_WIN_LEN_W-1:0] win_len,
    input  wire [TONES*`RQC_WIN_WSTART_W-1:0] win_wstart,
    input  wire [                  TONES-1:0] win_late,
    input  wire [                  TONES-1:0] win_gap,
    input  wire [                  TONES-1:0] win_first,
    input  wire [                TONES*8-1:0] win_mask,
    input  wire [                  TONES-1:0] win_credit,
    input  wire [                  TONES-1:0] win_shot,
    input  wire [      TONES*`RQC_TIME_W-1:0] win_time,
    input  wire [TONES*`RQC_WIN_CYCLES_W-1:0] win_delay,
    input  wire                               marker_valid,
    // calibration
    input  wire [      TONES*`RQC_DISC_W-1:0] disc_cos,
    input  wire [      TONES*`RQC_DISC_W-1:0] disc_sin,
    input  wire [  TONES*`RQC_DISC_THR_W-1:0] disc_thr,
    input  wire [                  TONES-1:0] disc_mode,
    input  wire [      TONES*`RQC_DISC_W-1:0] disc2_cos,
    input  wire [      TONES*`RQC_DISC_W-1:0] disc2_sin,
    input  wire [  TONES*`RQC_DISC_THR_W-1:0] disc2_thr,
    // lane memory bus
    input  wire                               lmem_req,
    input  wire                               lmem_we,
    input  wire [        `RQC_LMEM_SEL_W-1:0] lmem_sel,
    input  wire [       `RQC_LMEM_ADDR_W-1:0] lmem_addr,
    input  wire [       `RQC_LMEM_DATA_W-1:0] lmem_wdata,
    output reg  [       `RQC_LMEM_DATA_W-1:0] lmem_rdata,
    // results
    output reg  [                  TONES-1:0] res_valid,
    output reg  [                  TONES-1:0] res_bit,
    output reg  [                  TONES-1:0] res_leaked,
    output reg  [                  TONES-1:0] res_late,
    output reg  [                  TONES-1:0] res_gap,
    output reg  [   TONES*`RQC_ACQ_ACC_W-1:0] res_i,
    output reg  [   TONES*`RQC_ACQ_ACC_W-1:0] res_q,
    output reg  [      TONES*`RQC_TIME_W-1:0] res_time,
    output reg  [                  TONES-1:0] res_record_next,
    output reg  [                  TONES-1:0] res_record_gap_next,
    output reg  [                TONES*8-1:0] res_mask,
    output reg  [                  TONES-1:0] res_credit,
    output reg  [                  TONES-1:0] res_shot,
    output reg                                res_marker,
    output reg                                res_marker_shot,
    output reg                                busy
);

  localparam integer LEN_W = `RQC_WIN_LEN_W;
  localparam integer WSTART_W = `RQC_WIN_WSTART_W;
  localparam integer CYCLES_W = `RQC_WIN_CYCLES_W;
  localparam integer ACC_W = `RQC_ACQ_ACC_W;
  localparam integer TIME_W = `RQC_TIME_W;
  localparam integer DISC_W = `RQC_DISC_W;
  localparam integer THR_W = `RQC_DISC_THR_W;
  localparam integer WORD_W = `RQC_LMEM_DATA_W;
  localparam integer SEL_W = `RQC_LMEM_SEL_W;
  localparam integer COUNT_W = CYCLES_W;
  localparam integer MARKER_PTR_W = $clog2(MARKER_DEPTH);
  localparam [MARKER_PTR_W:0] MARKER_FULL = MARKER_DEPTH[MARKER_PTR_W:0];
  localparam integer TREE_LEAVES = 1 << $clog2(TONES);

  // A window captured in E loads its result in E + 16 + J, where J is the
  // index of its last ADC cycle counted from the first. The report time is
  // taken from the timebase of the cycle before, so it steps back one cycle
  // less to reach the window's first ADC cycle.
  localparam [COUNT_W-1:0] REPORT_LEAD = 15;
  localparam [COUNT_W-1:0] HORIZON_LEAD = REPORT_LEAD - 1;
  localparam [CYCLES_W-1:0] RESULT_BACK = 7;

  integer t;
  integer s;
  genvar g;

  // Window decode
  reg [CYCLES_W-1:0] cycles[0:TONES-1];
  reg [1:0] last_pos[0:TONES-1];
  reg [TONES-1:0] muted;

  always @(*) begin : decode
    reg [LEN_W-1:0] length_m1;
    reg [  LEN_W:0] end_offset;
    for (t = 0; t < TONES; t = t + 1) begin
      length_m1 = win_len[LEN_W*t+:LEN_W];
      if (length_m1 < `RQC_WIN_LEN_MIN) begin
        length_m1 = `RQC_WIN_LEN_MIN;
      end
      end_offset = {1'b0, length_m1} + {{(LEN_W - 1) {1'b0}}, win_pos[2*t+:2]};
      cycles[t] = end_offset[LEN_W:2];
      last_pos[t] = end_offset[1:0];
      muted[t] = win_late[t] || win_gap[t];
    end
  end

  // Record tone of each window. Every tone of a window arrives in one cycle,
  // so its mask picks the window's running tones and gap flags out of this
  // cycle's inputs. A muted tone's bit is always zero and its flags are known
  // here, so the running tones' reports in W + 9 hold all the record needs.
  reg [TONES-1:0] record_tone;
  reg [TONES-1:0] record_gap;

  always @(*) begin : record_decode
    reg [TONES-1:0] window_tones;
    reg [TONES-1:0] window_running;
    reg [TONES-1:0] below;
    for (t = 0; t < TONES; t = t + 1) begin
      window_tones = win_mask[8*t+:TONES] & win_valid;
      window_running = window_tones & ~muted;
      below = {TONES{1'b1}} >> (TONES - t);
      record_tone[t] = muted[t] ? win_first[t] && window_running == {TONES{1'b0}} :
          (window_running & below) == {TONES{1'b0}};
      record_gap[t] = |(window_tones & win_gap);
    end
  end

  // Tones
  wire [TONES-1:0] tone_load;
  wire [TONES-1:0] tone_bit;
  wire [TONES-1:0] tone_leaked;
  wire [ACC_W-1:0] tone_i[0:TONES-1];
  wire [ACC_W-1:0] tone_q[0:TONES-1];
  wire [TONES-1:0] tone_record;
  wire [TONES-1:0] tone_record_gap;
  wire [7:0] tone_mask[0:TONES-1];
  wire [TONES-1:0] tone_credit;
  wire [TONES-1:0] tone_shot;
  wire [CYCLES_W-1:0] tone_cycles[0:TONES-1];
  wire [1:0] tone_pos[0:TONES-1];
  wire [TONES-1:0] tone_busy;
  wire [WORD_W-1:0] tone_rdata[0:TONES-1];

  generate
    for (g = 0; g < TONES; g = g + 1) begin : g_tone
      wire host_req = lmem_req && lmem_sel == SEL_BASE[SEL_W-1:0] + g[SEL_W-1:0];

      rqc_acq_tone u_tone (
          .clk              (clk),
          .core_rst_n       (core_rst_n),
          .start            (win_valid[g] && !muted[g]),
          .win_pos          (win_pos[2*g+:2]),
          .win_last_pos     (last_pos[g]),
          .win_cycles       (cycles[g]),
          .win_wstart       (win_wstart[WSTART_W*g+:WSTART_W]),
          .win_record       (record_tone[g]),
          .win_record_gap   (record_gap[g]),
          .win_mask         (win_mask[8*g+:8]),
          .win_credit       (win_credit[g]),
          .win_shot         (win_shot[g]),
          .acc              (acc[32*g+:32]),
          .freq             (freq[32*g+:32]),
          .adc              (adc),
          .three_state      (disc_mode[g]),
          .rot_cos          (disc_cos[DISC_W*g+:DISC_W]),
          .rot_sin          (disc_sin[DISC_W*g+:DISC_W]),
          .threshold        (disc_thr[THR_W*g+:THR_W]),
          .rot2_cos         (disc2_cos[DISC_W*g+:DISC_W]),
          .rot2_sin         (disc2_sin[DISC_W*g+:DISC_W]),
          .threshold2       (disc2_thr[THR_W*g+:THR_W]),
          .host_req         (host_req),
          .host_we          (lmem_we),
          .host_addr        (lmem_addr),
          .host_wdata       (lmem_wdata),
          .host_rdata       (tone_rdata[g]),
          .result_load      (tone_load[g]),
          .result_bit       (tone_bit[g]),
          .result_leaked    (tone_leaked[g]),
          .result_i         (tone_i[g]),
          .result_q         (tone_q[g]),
          .result_record    (tone_record[g]),
          .result_record_gap(tone_record_gap[g]),
          .result_mask      (tone_mask[g]),
          .result_credit    (tone_credit[g]),
          .result_shot      (tone_shot[g]),
          .result_cycles    (tone_cycles[g]),
          .result_pos       (tone_pos[g]),
          .busy             (tone_busy[g])
      );
    end
  endgenerate

  // Host read data, two cycles after the request
  reg [WORD_W-1:0] host_rdata;

  always @(*) begin
    host_rdata = {WORD_W{1'b0}};
    for (t = 0; t < TONES; t = t + 1) begin
      host_rdata = host_rdata | tone_rdata[t];
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      lmem_rdata <= {WORD_W{1'b0}};
    end else begin
      lmem_rdata <= host_rdata;
    end
  end

  // Muted windows
  // They take no samples and wait in a small queue per tone until their own
  // end, counted from the cycle they arrive in, and until every older running
  // window of the tone has reported. Only the oldest reports, so a tone's
  // results leave in window order however late a window came.
  localparam integer MUTED_PTR_W = $clog2(MUTED_DEPTH);
  localparam integer AHEAD_W = 3;
  localparam [MUTED_PTR_W:0] MUTED_FULL = MUTED_DEPTH[MUTED_PTR_W:0];

  reg [MUTED_PTR_W-1:0] muted_head[0:TONES-1];
  reg [MUTED_PTR_W:0] muted_used[0:TONES-1];
  reg [COUNT_W-1:0] muted_count[0:TONES-1][0:MUTED_DEPTH-1];
  reg muted_zero[0:TONES-1][0:MUTED_DEPTH-1];
  reg [AHEAD_W-1:0] muted_ahead[0:TONES-1][0:MUTED_DEPTH-1];

  // Payload fields of a muted slot
  localparam integer PAYLOAD_SHOT = TIME_W;
  localparam integer PAYLOAD_CREDIT = TIME_W + 1;
  localparam integer PAYLOAD_MASK = TIME_W + 2;
  localparam integer PAYLOAD_RECORD_GAP = TIME_W + 10;
  localparam integer PAYLOAD_RECORD = TIME_W + 11;
  localparam integer PAYLOAD_GAP = TIME_W + 12;
  localparam integer PAYLOAD_LATE = TIME_W + 13;
  localparam integer PAYLOAD_W = TIME_W + 14;

  reg [PAYLOAD_W-1:0] muted_payload[0:TONES*MUTED_DEPTH-1];
  reg [AHEAD_W-1:0] running[0:TONES-1];

  // Cycles from arrival to the report decision, one cycle before the result
  // would have loaded had the window run
  reg [COUNT_W-1:0] muted_wait[0:TONES-1];

  always @(*) begin : muted_wait_calc
    reg [COUNT_W-1:0] lead;
    for (t = 0; t < TONES; t = t + 1) begin
      lead = REPORT_LEAD + cycles[t];
      muted_wait[t] = (lead > win_delay[CYCLES_W*t+:CYCLES_W]) ?
          lead - win_delay[CYCLES_W*t+:CYCLES_W] : {COUNT_W{1'b0}};
    end
  end

  // A muted window that arrives late reports sooner than its length says
  reg [CYCLES_W-1:0] muted_span[0:TONES-1];

  always @(*) begin
    for (t = 0; t < TONES; t = t + 1) begin
      muted_span[t] = (muted_wait[t] > REPORT_LEAD) ? muted_wait[t] - REPORT_LEAD : {CYCLES_W{1'b0}};
    end
  end

  reg [TONES-1:0] muted_take;
  reg [TONES-1:0] muted_clear;
  reg [TONES-1:0] muted_report;
  reg [TONES-1:0] muted_overflow;
  reg [MUTED_PTR_W-1:0] muted_tail[0:TONES-1];
  reg muted_due_any;

  always @(*) begin : muted_choice
    reg [MUTED_PTR_W-1:0] head;
    muted_due_any = 1'b0;
    for (t = 0; t < TONES; t = t + 1) begin
      head = muted_head[t];
      muted_tail[t] = muted_head[t] + muted_used[t][MUTED_PTR_W-1:0];
      muted_take[t] = win_valid[t] && muted[t] && muted_used[t] != MUTED_FULL;
      muted_overflow[t] = win_valid[t] && muted[t] && muted_used[t] == MUTED_FULL;
      muted_clear[t] = muted_used[t] != 0 && muted_ahead[t][head] == {AHEAD_W{1'b0}};
      muted_report[t] = muted_clear[t] && muted_zero[t][head];
      for (s = 0; s < MUTED_DEPTH; s = s + 1) begin
        if (s[MUTED_PTR_W:0] < muted_used[t] && muted_zero[t][muted_head[t]+s[MUTED_PTR_W-1:0]]) begin
          muted_due_any = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < TONES; t = t + 1) begin
      if (!core_rst_n) begin
        muted_head[t] <= {MUTED_PTR_W{1'b0}};
        muted_used[t] <= {(MUTED_PTR_W + 1) {1'b0}};
        running[t]    <= {AHEAD_W{1'b0}};
      end else begin
        if (muted_report[t]) begin
          muted_head[t] <= muted_head[t] + {{(MUTED_PTR_W - 1) {1'b0}}, 1'b1};
        end
        muted_used[t] <= muted_used[t] + {{MUTED_PTR_W{1'b0}}, muted_take[t]} -
            {{MUTED_PTR_W{1'b0}}, muted_report[t]};
        running[t] <= running[t] + {{(AHEAD_W - 1) {1'b0}}, win_valid[t] && !muted[t]} -
            {{(AHEAD_W - 1) {1'b0}}, tone_load[t]};
      end
    end
  end

  // Slot contents, counted down and read only while valid. A registered flag
  // marks a zero count, so the report choice does not wait for the compare.
  always @(posedge clk) begin
    for (t = 0; t < TONES; t = t + 1) begin
      for (s = 0; s < MUTED_DEPTH; s = s + 1) begin
        if (muted_take[t] && muted_tail[t] == s[MUTED_PTR_W-1:0]) begin
          muted_count[t][s] <= muted_wait[t];
          muted_zero[t][s]  <= muted_wait[t] == {COUNT_W{1'b0}};
          muted_ahead[t][s] <= running[t] - {{(AHEAD_W - 1) {1'b0}}, tone_load[t]};
        end else begin
          if (muted_count[t][s] != {COUNT_W{1'b0}}) begin
            muted_count[t][s] <= muted_count[t][s] - {{(COUNT_W - 1) {1'b0}}, 1'b1};
            muted_zero[t][s]  <= muted_count[t][s] == {{(COUNT_W - 1) {1'b0}}, 1'b1};
          end
          if (tone_load[t] && muted_ahead[t][s] != {AHEAD_W{1'b0}}) begin
            muted_ahead[t][s] <= muted_ahead[t][s] - {{(AHEAD_W - 1) {1'b0}}, 1'b1};
          end
        end
      end
    end
  end

  // Slot payload, written only as a slot takes a window. It holds still for
  // the whole wait, so it sits behind a gate that opens only in a cycle with
  // a muted arrival on some tone.
  wire muted_store_en = |(win_valid & muted);
  wire muted_store_clk;

  rqc_clock_gate u_muted_gate (
      .clk    (clk),
      .en     (muted_store_en),
      .test_en(test_mode),
      .gclk   (muted_store_clk)
  );

  always @(posedge muted_store_clk) begin
    for (t = 0; t < TONES; t = t + 1) begin
      for (s = 0; s < MUTED_DEPTH; s = s + 1) begin
        if (muted_take[t] && muted_tail[t] == s[MUTED_PTR_W-1:0]) begin
          muted_payload[MUTED_DEPTH*t+s] <= {
            win_late[t],
            win_gap[t],
            record_tone[t],
            record_gap[t],
            win_mask[8*t+:8],
            win_credit[t],
            win_shot[t],
            win_time[TIME_W*t+:TIME_W]
          };
        end
      end
    end
  end

  reg [PAYLOAD_W-1:0] muted_head_payload[0:TONES-1];

  always @(*) begin
    for (t = 0; t < TONES; t = t + 1) begin
      muted_head_payload[t] =
          muted_payload[$unsigned(MUTED_DEPTH*t)+{{(32-MUTED_PTR_W) {1'b0}}, muted_head[t]}];
    end
  end

  // Result registers
  // The timebase is registered first because it arrives late in the cycle.
  // The lane clock runs from a window's capture to its report, so the register
  // always holds the previous cycle's value when a running window's result
  // loads, and that result loads at its own end.
  reg [TIME_W-3:0] timebase_reg;
  reg [TIME_W-1:0] report_time  [0:TONES-1];

  always @(posedge clk) begin
    timebase_reg <= timebase[TIME_W-1:2];
  end

  always @(*) begin
    for (t = 0; t < TONES; t = t + 1) begin
      report_time[t] = {
        timebase_reg - {{(TIME_W - 2 - CYCLES_W) {1'b0}}, tone_cycles[t] + RESULT_BACK}, tone_pos[t]
      };
    end
  end

  // State 2 is only ever reported by a running tone, and the line is clear
  // in every other cycle
  always @(posedge clk) begin
    if (!core_rst_n) begin
      res_valid  <= {TONES{1'b0}};
      res_leaked <= {TONES{1'b0}};
    end else begin
      res_valid  <= tone_load | muted_report;
      res_leaked <= tone_load & tone_leaked;
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < TONES; t = t + 1) begin
      if (tone_load[t]) begin
        res_bit[t]                 <= tone_bit[t];
        res_late[t]                <= 1'b0;
        res_gap[t]                 <= 1'b0;
        res_i[ACC_W*t+:ACC_W]      <= tone_i[t];
        res_q[ACC_W*t+:ACC_W]      <= tone_q[t];
        res_time[TIME_W*t+:TIME_W] <= report_time[t];
        res_mask[8*t+:8]           <= tone_mask[t];
        res_credit[t]              <= tone_credit[t];
        res_shot[t]                <= tone_shot[t];
      end else if (muted_report[t]) begin
        res_bit[t]                 <= 1'b0;
        res_late[t]                <= muted_head_payload[t][PAYLOAD_LATE];
        res_gap[t]                 <= muted_head_payload[t][PAYLOAD_GAP];
        res_i[ACC_W*t+:ACC_W]      <= {ACC_W{1'b0}};
        res_q[ACC_W*t+:ACC_W]      <= {ACC_W{1'b0}};
        res_time[TIME_W*t+:TIME_W] <= muted_head_payload[t][TIME_W-1:0];
        res_mask[8*t+:8]           <= muted_head_payload[t][PAYLOAD_MASK+:8];
        res_credit[t]              <= muted_head_payload[t][PAYLOAD_CREDIT];
        res_shot[t]                <= muted_head_payload[t][PAYLOAD_SHOT];
      end
    end
  end

  // Record flags of the reports of the next cycle, zero for a tone that does
  // not report then. Results registers them at its own boundary, so they
  // reach its record build from a register in the report cycle.
  always @(*) begin
    for (t = 0; t < TONES; t = t + 1) begin
      res_record_next[t] = (tone_load[t] && tone_record[t]) ||
          (muted_report[t] && muted_head_payload[t][PAYLOAD_RECORD]);
      res_record_gap_next[t] = (tone_load[t] && tone_record_gap[t]) ||
          (muted_report[t] && muted_head_payload[t][PAYLOAD_RECORD_GAP]);
    end
  end

  // Report horizon, taken two cycles after capture. Windows and markers are
  // registered as they arrive and the longest window is found in the next
  // cycle, because the window fields reach us late in the capture cycle.
  reg [TONES-1:0] capture_valid;
  reg [CYCLES_W-1:0] capture_cycles[0:TONES-1];
  reg capture_marker;
  reg new_window;
  reg [CYCLES_W-1:0] new_cycles;
  reg marker_in;
  reg [COUNT_W-1:0] horizon;
  reg [CYCLES_W-1:0] longest_cycles;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      capture_valid  <= {TONES{1'b0}};
      capture_marker <= 1'b0;
    end else begin
      capture_valid  <= win_valid;
      capture_marker <= marker_valid;
    end
    for (t = 0; t < TONES; t = t + 1) begin
      if (win_valid[t]) begin
        capture_cycles[t] <= muted[t] ? muted_span[t] : cycles[t];
      end
    end
  end

  // Longest window of the cycle, as a balanced tree of pairwise maxima
  reg [CYCLES_W-1:0] longest_tree[0:2*TREE_LEAVES-2];

  always @(*) begin
    for (t = 0; t < TREE_LEAVES; t = t + 1) begin
      longest_tree[TREE_LEAVES-1+t] = (t < TONES && capture_valid[t%TONES]) ?
          capture_cycles[t%TONES] : {CYCLES_W{1'b0}};
    end
    for (t = TREE_LEAVES - 2; t >= 0; t = t - 1) begin
      longest_tree[t] = (longest_tree[2*t+1] > longest_tree[2*t+2]) ?
          longest_tree[2*t+1] : longest_tree[2*t+2];
    end
    longest_cycles = longest_tree[0];
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      new_window <= 1'b0;
      marker_in  <= 1'b0;
    end else begin
      new_window <= |capture_valid;
      marker_in  <= capture_marker;
    end
    if (|capture_valid) begin
      new_cycles <= longest_cycles;
    end
  end

  wire [COUNT_W-1:0] new_horizon = new_window ? HORIZON_LEAD + new_cycles : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] horizon_now = (new_horizon > horizon) ? new_horizon : horizon;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      horizon <= {COUNT_W{1'b0}};
    end else if (horizon_now != {COUNT_W{1'b0}}) begin
      horizon <= horizon_now - {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Pending markers, grouped by release cycle
  reg [COUNT_W-1:0] group_count[0:MARKER_DEPTH-1];
  reg [COUNT_W-1:0] group_markers[0:MARKER_DEPTH-1];
  reg [MARKER_PTR_W-1:0] group_head;
  reg [MARKER_PTR_W:0] group_used;

  reg [COUNT_W-1:0] group_count_next[0:MARKER_DEPTH-1];
  reg [COUNT_W-1:0] group_markers_next[0:MARKER_DEPTH-1];
  reg [MARKER_PTR_W-1:0] group_head_next;
  reg [MARKER_PTR_W:0] group_used_next;
  reg marker_fire;

  always @(*) begin : groups
    reg [MARKER_PTR_W-1:0] youngest;
    for (s = 0; s < MARKER_DEPTH; s = s + 1) begin
      group_markers_next[s] = group_markers[s];
      if (group_count[s] != {COUNT_W{1'b0}}) begin
        group_count_next[s] = group_count[s] - {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else begin
        group_count_next[s] = group_count[s];
      end
    end
    group_head_next = group_head;
    group_used_next = group_used;

    // Release one marker of the oldest group once its reports are out
    marker_fire = group_used != 0 && group_count[group_head] == {COUNT_W{1'b0}} && !muted_due_any;
    if (marker_fire) begin
      group_markers_next[group_head] = group_markers[group_head] - {{(COUNT_W - 1) {1'b0}}, 1'b1};
      if (group_markers[group_head] == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
        group_head_next = group_head + {{(MARKER_PTR_W - 1) {1'b0}}, 1'b1};
        group_used_next = group_used - {{MARKER_PTR_W{1'b0}}, 1'b1};
      end
    end

    // A new marker joins the youngest group when both release together, and
    // also when every group is in use, which only makes it later.
    youngest = group_head_next + group_used_next[MARKER_PTR_W-1:0] -
        {{(MARKER_PTR_W - 1) {1'b0}}, 1'b1};
    if (marker_in) begin
      if (group_used_next != 0 &&
          (group_count_next[youngest] == horizon_now || group_used_next == MARKER_FULL)) begin
        group_count_next[youngest] = horizon_now;
        group_markers_next[youngest] = group_markers_next[youngest] +
            {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else begin
        youngest = youngest + {{(MARKER_PTR_W - 1) {1'b0}}, 1'b1};
        group_count_next[youngest] = horizon_now;
        group_markers_next[youngest] = {{(COUNT_W - 1) {1'b0}}, 1'b1};
        group_used_next = group_used_next + {{MARKER_PTR_W{1'b0}}, 1'b1};
      end
    end
  end

  // Parity of the shot the next marker closes
  reg open_shot;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      group_head      <= {MARKER_PTR_W{1'b0}};
      group_used      <= {(MARKER_PTR_W + 1) {1'b0}};
      res_marker      <= 1'b0;
      res_marker_shot <= 1'b0;
      open_shot       <= 1'b0;
    end else begin
      group_head <= group_head_next;
      group_used <= group_used_next;
      res_marker <= marker_fire;
      if (marker_fire) begin
        res_marker_shot <= open_shot;
        open_shot       <= ~open_shot;
      end
    end
    for (s = 0; s < MARKER_DEPTH; s = s + 1) begin
      group_count[s]   <= group_count_next[s];
      group_markers[s] <= group_markers_next[s];
    end
  end

  // Busy, so the lane clock runs through the cycle after the last change
  reg muted_any;

  always @(*) begin
    muted_any = 1'b0;
    for (t = 0; t < TONES; t = t + 1) begin
      muted_any = muted_any || muted_used[t] != 0;
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      busy <= 1'b0;
    end else begin
      busy <= |tone_busy || muted_any || group_used != 0 || horizon != {COUNT_W{1'b0}} ||
          |capture_valid || capture_marker || new_window || marker_in || |res_valid || res_marker || |win_valid || marker_valid ||
          |muted_overflow;
    end
  end

endmodule
