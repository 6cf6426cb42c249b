// Assertions on quantum issue
`include "rqc_defs.vh"

module rqc_issue_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      core_rst_n,
    input wire                      s_qi_valid,
    input wire [               2:0] s_qi_kind,
    input wire [              31:0] s_qi_data,
    input wire                      s_qi_ready,
    input wire [`RQC_NUM_LANES-1:0] m_q_valid,
    input wire [`RQC_NUM_LANES-1:0] m_q_ready,
    input wire [`RQC_NUM_LANES-1:0] queue_ready,
    input wire [`RQC_NUM_LANES-1:0] step_lanes,
    input wire                      op_rd_en,
    input wire                      run_pulse,
    input wire                      run_load,
    input wire                      run_hold,
    input wire                      head_stale,
    input wire                      head_pop,
    input wire                      stale_shot,
    input wire                      shot_release,
    input wire [              63:0] rebase,
    input wire                      copy_busy,
    input wire                      issue_at_shot,
    input wire                      issue_idle,
    input wire [               1:0] credit_take,
    input wire [   `RQC_TIME_W-1:0] timebase,
    input wire [   `RQC_TIME_W-1:0] cursor,
    input wire [   `RQC_TIME_W-1:0] cursor_start,
    input wire [               5:0] fifo_stored,
    input wire                      fifo_head_valid,
    input wire                      lookup_busy,
    input wire [    `RQC_ERR_W-1:0] err_set
);

  wire in_reset = !rst_n || !core_rst_n;
  localparam [`RQC_ERR_W-1:0] ISSUE_ERRORS = (1 << `RQC_ERR_DUP_QUBIT) |
      (1 << `RQC_ERR_RECORD_DROP);

  // Properties that look back one edge also need that edge out of reset,
  // because a reset low for exactly one edge leaves the cleared value to be
  // compared with the value from before the reset.

  // Issue FIFO handshake
  assert property (@(posedge clk) disable iff (in_reset)
      !in_reset && s_qi_valid && !s_qi_ready |=> s_qi_valid && $stable(
      s_qi_kind
  ) && $stable(
      s_qi_data
  ))
  else $error("issue FIFO producer changed an entry before it was taken");

  assert property (@(posedge clk) disable iff (in_reset)
      fifo_stored + fifo_head_valid <= `RQC_ISSUE_FIFO_DEPTH)
  else $error("issue FIFO holds more than its depth");

  assert property (@(posedge clk) disable iff (in_reset)
      !s_qi_ready |-> fifo_stored + fifo_head_valid == `RQC_ISSUE_FIFO_DEPTH)
  else $error("issue FIFO refuses an entry while it has room");

  // Queue writes: only to ready queues, and a step goes out whole
  assert property (@(posedge clk) disable iff (in_reset) (m_q_valid & ~m_q_ready) == 0)
  else $error("write to a queue that is not ready");

  assert property (@(posedge clk) disable iff (in_reset) m_q_valid != 0 |-> m_q_valid == step_lanes)
  else $error("a step was written in part");

  // Our copy of the queues' ready matches theirs from the second cycle after
  // a reset, the first in which a queue can take a write
  logic after_reset;

  always_ff @(posedge clk) after_reset <= in_reset;

  assert property (@(posedge clk) disable iff (in_reset) !after_reset |-> queue_ready == m_q_ready)
  else $error("ready copy %h against the queues' ready %h", queue_ready, m_q_ready);

  // Timebase, cursor and CURSOR_START
  // Times are taken modulo 2^48, as the specification takes them, so the
  // rules hold however a SYNC moves the timebase, back included. A cursor
  // whose bits 47:32 lie 3 to 2^15 - 1 below the timebase's is pulled up to
  // two below, keeping its low 32 bits. A RUN loads CURSOR_START in that
  // form if it was that far behind in any cycle of the hold up to the load.
  localparam int TW = `RQC_TIME_W;
  localparam int HIGH_LSB = `RQC_FORGET_LSB;
  localparam int HIGH_W = TW - HIGH_LSB;
  localparam [TW-1:0] REBASE_SAMPLES = 4 * `RQC_REBASE_LEAD;

  function automatic logic left_behind(input logic [TW-1:0] time_value, input logic [TW-1:0] now);
    logic [HIGH_W-1:0] age;
    age = now[TW-1:HIGH_LSB] - time_value[TW-1:HIGH_LSB];
    return age >= 3 && !age[HIGH_W-1];
  endfunction

  function automatic logic [TW-1:0] pulled_form(input logic [TW-1:0] time_value,
                                                input logic [TW-1:0] now);
    return {now[TW-1:HIGH_LSB] - HIGH_W'(2), time_value[HIGH_LSB-1:0]};
  endfunction

  function automatic logic earlier(input logic [TW-1:0] time_a, input logic [TW-1:0] time_b);
    logic [TW-1:0] distance;
    distance = time_a - time_b;
    return distance[TW-1];
  endfunction

  logic          tracking;
  logic          start_tracking;
  logic          load_before;
  logic          boundary_before;
  logic          run_before;
  logic          start_far_held;
  logic [TW-1:0] timebase_before;
  logic [TW-1:0] cursor_before;
  logic [TW-1:0] start_before;
  logic [TW-1:0] cursor_expected;
  logic [TW-1:0] start_expected;
  logic [TW-1:0] target;
  logic [TW-1:0] base;
  logic [TW-1:0] wait_step;
  logic          boundary_moves;

  always_comb begin
    if (!start_tracking) begin
      start_expected = cursor_start;
    end else if (run_before) begin
      start_expected = timebase_before + REBASE_SAMPLES;
    end else begin
      start_expected = start_before;
    end

    // A boundary leaves the cursor at the later of itself and the timebase
    // of the boundary cycle plus 192. Otherwise the cursor moves only by the
    // pull and a wait of under 2^32 samples.
    target = timebase_before + REBASE_SAMPLES;
    boundary_moves = boundary_before && earlier(cursor_before, target);
    base = left_behind(cursor_before, timebase_before) ?
        pulled_form(cursor_before, timebase_before) : cursor_before;
    wait_step = cursor - base;
    if (!tracking) begin
      cursor_expected = cursor;
    end else if (load_before) begin
      cursor_expected = start_far_held ? pulled_form(start_before, timebase_before) : start_before;
    end else if (boundary_moves) begin
      cursor_expected = target;
    end else begin
      cursor_expected = base + wait_step;
    end
  end

  always @(posedge clk) begin
    tracking         <= !in_reset;
    start_tracking   <= rst_n;
    load_before      <= run_load;
    boundary_before  <= shot_release;
    run_before       <= run_pulse;
    timebase_before  <= timebase;
    cursor_before    <= cursor_expected;
    start_before     <= start_expected;

    // The hold's own cycles, the load cycle included
    if (in_reset || run_pulse) begin
      start_far_held <= 1'b0;
    end else if (run_hold && left_behind(start_expected, timebase)) begin
      start_far_held <= 1'b1;
    end
  end

  a_cursor_start :
  assert property (@(posedge clk) disable iff (!rst_n) cursor_start == start_expected)
  else $error("CURSOR_START %h, expected %h", $sampled(cursor_start), $sampled(start_expected));

  a_cursor_moves :
  assert property (@(posedge clk) disable iff (in_reset) cursor == cursor_expected)
  else $error("cursor %h, expected %h", $sampled(cursor), $sampled(cursor_expected));

  a_cursor_wait :
  assert property (@(posedge clk) disable iff (in_reset)
      tracking && !load_before && !boundary_moves |-> wait_step < 48'h1_0000_0000)
  else $error("cursor moved from %h to %h", $sampled(base), $sampled(cursor));

  // Entries of a new run wait for the RUN cursor
  assert property (@(posedge clk) disable iff (in_reset) run_hold && head_pop |-> head_stale)
  else $error("entry of the new run taken before its cursor was loaded");

  // REBASE counts only the run's own boundaries
  assert property (@(posedge clk) disable iff (in_reset)
      !in_reset && shot_release && stale_shot && !run_pulse |=> $stable(
      rebase
  ))
  else $error("REBASE changed at a boundary of the previous program");

  assert property (@(posedge clk) disable iff (in_reset)
      !in_reset && shot_release && !stale_shot && !run_pulse |=> rebase[63:48] == $past(
      rebase[63:48]
  ) + 16'd1)
  else $error("REBASE count did not step at a boundary");

  // Nothing is looked up or written while the commit copy runs
  assert property (@(posedge clk) disable iff (in_reset) copy_busy |-> m_q_valid == 0 && !op_rd_en)
  else $error("expansion while the commit copy runs");

  // A copy may only start with no operation looked up and not yet written
  assert property (@(posedge clk) disable iff (in_reset)
      $past(!in_reset) && $rose(copy_busy) |-> !lookup_busy)
  else $error("commit copy started under a looked-up operation");

  assert property (@(posedge clk) disable iff (in_reset)
      issue_at_shot |-> m_q_valid == 0 && !op_rd_en && !issue_idle)
  else $error("expansion while stalled at a shot boundary");

  // Credits go with window writes
  assert property (@(posedge clk) disable iff (in_reset)
      credit_take[0] |-> m_q_valid[`RQC_LANE_ACQ0])
  else $error("credit taken without a feedline 0 window");

  assert property (@(posedge clk) disable iff (in_reset)
      credit_take[1] |-> m_q_valid[`RQC_LANE_ACQ0+1])
  else $error("credit taken without a feedline 1 window");

  assert property (@(posedge clk) disable iff (in_reset) (err_set & ~ISSUE_ERRORS) == 0)
  else $error("quantum issue raised a foreign error bit");

endmodule

bind rqc_quantum_issue rqc_issue_chk u_issue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_rst_n     (core_rst_n),
    .s_qi_valid     (s_qi_valid),
    .s_qi_kind      (s_qi_kind),
    .s_qi_data      (s_qi_data),
    .s_qi_ready     (s_qi_ready),
    .m_q_valid      (m_q_valid),
    .m_q_ready      (m_q_ready),
    .queue_ready    (u_expand.queue_ready_reg),
    .step_lanes     (u_expand.s3_lanes_reg),
    .op_rd_en       (op_rd_en),
    .run_pulse      (run_pulse),
    .run_load       (run_load),
    .run_hold       (run_hold_reg),
    .head_stale     (head_stale),
    .head_pop       (head_pop),
    .stale_shot     (stale_shot_reg),
    .shot_release   (shot_release),
    .rebase         (rebase),
    .copy_busy      (copy_busy),
    .issue_at_shot  (issue_at_shot),
    .issue_idle     (issue_idle),
    .credit_take    (credit_take),
    .timebase       (timebase),
    .cursor         (cursor_reg),
    .cursor_start   (cursor_start),
    .fifo_stored    ({1'b0, u_fifo.stored_reg}),
    .fifo_head_valid(u_fifo.head_valid_reg),
    .lookup_busy    (s1_valid_reg || u_expand.busy),
    .err_set        (err_set)
);
