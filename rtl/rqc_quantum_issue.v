// Quantum issue: issue FIFO, dispatch, opcode lookup and expansion
//
// We take the classical pipeline's entries in order, keep the mask registers,
// the timeline cursor and the issued-measurement counts, and look each
// operation up in the opcode table while the previous one is still being
// expanded. A shot boundary writes its markers, then waits for record credits
// and any pending commit before it re-bases the cursor. Entries of the previous
// program still in issue at a RUN play on that program's cursor and leave REBASE
// alone, and the RUN cursor is loaded once they are gone.
`include "rqc_defs.vh"

module rqc_quantum_issue (
    input wire clk,
    input wire rst_n,
    input wire core_rst_n,
    input wire test_mode,

    // Issue FIFO
    input  wire        s_qi_valid,
    input  wire [ 2:0] s_qi_kind,
    input  wire [31:0] s_qi_data,
    output wire        s_qi_ready,

    // Opcode read
    output wire                       op_rd_en,
    output wire [                7:0] op_rd_addr,
    input  wire [`RQC_OP_ENTRY_W-1:0] op_rd_data,

    // Queues
    output wire [             `RQC_NUM_LANES-1:0] m_q_valid,
    output wire [`RQC_NUM_LANES*`RQC_ENTRY_W-1:0] m_q_entry,
    input  wire [             `RQC_NUM_LANES-1:0] m_q_ready,
    input  wire [             `RQC_NUM_LANES-1:0] m_q_spare,
    input  wire [             `RQC_NUM_LANES-1:0] m_q_release,

    // Control
    input  wire                                  run_pulse,
    input  wire [               `RQC_TIME_W-1:0] timebase,
    input  wire                                  copy_busy,
    input  wire                                  commit_pending,
    input  wire [                           5:0] credits_free,
    input  wire [                           5:0] record_reserve,
    output wire                                  issue_idle,
    output wire                                  issue_at_shot,
    output wire [`RQC_NUM_QUBITS*`RQC_SEQ_W-1:0] issued_count,
    output wire [               `RQC_TIME_W-1:0] cursor_start,
    output wire [                          63:0] rebase,
    output wire [                           1:0] credit_take,

    // Events
    output wire [`RQC_ERR_W-1:0] err_set,
    output wire                  err_info_pulse,
    output wire [          12:0] err_info
);

  localparam NQ = `RQC_NUM_QUBITS;
  localparam SW = `RQC_SEQ_W;
  localparam TW = `RQC_TIME_W;
  localparam FIFO_W = 35;
  localparam LEVEL_W = $clog2(`RQC_ISSUE_FIFO_DEPTH + 1);
  localparam STALE_W = $clog2(`RQC_ISSUE_FIFO_DEPTH + 2);
  localparam MASK_REGS = 8;

  // RUN uses the timebase of its own cycle. The shot re-base compares against
  // a registered copy taken one cycle earlier, so it adds one cycle's samples.
  localparam [TW-1:0] REBASE_SAMPLES = 4 * `RQC_REBASE_LEAD;
  localparam [TW-1:0] REBASE_SAMPLES_LATE = 4 * `RQC_REBASE_LEAD + `RQC_SAMPLES;

  localparam [1:0] SHOT_IDLE = 2'd0;
  localparam [1:0] SHOT_DRAIN = 2'd1;
  localparam [1:0] SHOT_WAIT = 2'd2;

  wire rst = !rst_n || !core_rst_n;

  // ---------------------------------------------------------------- FIFO

  wire head_valid;
  wire [FIFO_W-1:0] head;
  wire head_pop;
  wire fifo_empty;
  wire [LEVEL_W-1:0] fifo_level;

  rqc_issue_fifo #(
      .DEPTH(`RQC_ISSUE_FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_fifo (
      .clk      (clk),
      .rst      (rst),
      .test_mode(test_mode),
      .s_valid  (s_qi_valid),
      .s_data   ({s_qi_kind, s_qi_data}),
      .s_ready  (s_qi_ready),
      .m_valid  (head_valid),
      .m_data   (head),
      .m_pop    (head_pop),
      .empty    (fifo_empty),
      .level    (fifo_level)
  );

  wire [2:0] head_kind = head[34:32];
  wire [31:0] head_data = head[31:0];

  // ---------------------------------------------------------------- State

  reg [15:0] mask_reg[0:MASK_REGS-1];
  reg [TW-1:0] cursor_reg;
  reg [TW-1:0] cursor_start_reg;
  reg [TW-1:0] rebase_time_reg;
  reg [TW-1:0] rebase_cursor_reg;
  reg [15:0] rebase_count_reg;
  reg [NQ-1:0] bundle_used_reg;
  reg [1:0] shot_state_reg;
  reg [STALE_W-1:0] stale_count_reg;
  reg stale_shot_reg;
  reg run_hold_reg;
  reg [NQ*SW-1:0] count_reg;

  reg s1_valid_reg;
  reg s1_marker_reg;
  reg s1_fresh_reg;
  reg [NQ-1:0] s1_mask_reg;
  reg [TW-1:0] s1_time_reg;
  reg [6:0] s1_cond_reg;

  reg [`RQC_ERR_W-1:0] err_set_reg;
  reg err_info_pulse_reg;
  reg [12:0] err_info_reg;

  // ---------------------------------------------------------------- Dispatch

  wire is_advance = (head_kind == `RQC_IF_KIND_ADVANCE);
  wire is_op = (head_kind == `RQC_IF_KIND_OP);
  wire is_mask = (head_kind == `RQC_IF_KIND_MASK);
  wire is_shot = (head_kind == `RQC_IF_KIND_SHOT);

  wire [NQ-1:0] op_mask = head_data[`RQC_QO_MIMM] ? head_data[`RQC_QO_MASK]
      : mask_reg[head_data[`RQC_QO_MREG]];
  wire [NQ-1:0] shared = op_mask & bundle_used_reg;
  wire duplicate = (shared != {NQ{1'b0}});
  wire op_empty = (op_mask == {NQ{1'b0}});

  wire s1_advance;
  wire s1_free = !s1_valid_reg || s1_advance;
  wire head_stale = run_pulse || (stale_count_reg != {STALE_W{1'b0}});
  wire dispatch_open = head_valid && (shot_state_reg == SHOT_IDLE) && (head_stale || !run_hold_reg);

  wire op_go = dispatch_open && is_op && !duplicate && !op_empty && s1_free && !copy_busy;
  wire op_drop = dispatch_open && is_op && duplicate;
  wire op_skip = dispatch_open && is_op && op_empty;
  wire shot_go = dispatch_open && is_shot && s1_free && !copy_busy;
  wire advance_go = dispatch_open && is_advance;
  wire mask_go = dispatch_open && is_mask;
  wire other_go = dispatch_open && !is_advance && !is_op && !is_mask && !is_shot;

  assign head_pop   = op_go || op_drop || op_skip || shot_go || advance_go || mask_go || other_go;
  assign op_rd_en   = op_go;
  assign op_rd_addr = head_data[`RQC_QO_OPCODE];

  // Lowest shared qubit for the error report
  reg [3:0] shared_qubit;
  integer q;

  always @(*) begin
    shared_qubit = 4'd0;
    for (q = NQ - 1; q >= 0; q = q - 1) begin
      if (shared[q]) begin
        shared_qubit = q[3:0];
      end
    end
  end

  // Mask registers and issued counts
  // Both change only with a mask write or an operation in the lookup stage,
  // so their clock is gated by that, a registered superset of the count step.
  wire state_en = mask_go | s1_valid_reg | rst;
  wire state_clk;

  rqc_clock_gate u_state_gate (
      .clk    (clk),
      .en     (state_en),
      .test_en(test_mode),
      .gclk   (state_clk)
  );

  integer m;

  always @(posedge state_clk) begin
    if (rst) begin
      for (m = 0; m < MASK_REGS; m = m + 1) begin
        mask_reg[m] <= 16'd0;
      end
    end else if (mask_go) begin
      mask_reg[head_data[18:16]] <= head_data[15:0];
    end
  end

  // Qubits already used in the current bundle
  always @(posedge clk) begin
    if (rst || advance_go) begin
      bundle_used_reg <= {NQ{1'b0}};
    end else if (op_go) begin
      bundle_used_reg <= bundle_used_reg | op_mask;
    end
  end

  // ---------------------------------------------------------------- Previous program

  // Entries offered before the RUN cycle are counted down as they leave the
  // FIFO, including one that the pipeline still holds because the FIFO is full
  reg offer_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      offer_wait_reg <= 1'b0;
    end else begin
      offer_wait_reg <= s_qi_valid && !s_qi_ready;
    end
  end

  wire [STALE_W-1:0] stale_at_run = fifo_level + {{(STALE_W - 1) {1'b0}}, offer_wait_reg}
      - {{(STALE_W - 1) {1'b0}}, head_pop};

  always @(posedge clk) begin
    if (rst) begin
      stale_count_reg <= {STALE_W{1'b0}};
    end else if (run_pulse) begin
      stale_count_reg <= stale_at_run;
    end else if (head_pop && head_stale) begin
      stale_count_reg <= stale_count_reg - {{(STALE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // A boundary held at the RUN, or taken from an old entry, is not counted
  always @(posedge clk) begin
    if (rst) begin
      stale_shot_reg <= 1'b0;
    end else if (shot_go) begin
      stale_shot_reg <= head_stale;
    end else if (run_pulse && (shot_state_reg != SHOT_IDLE)) begin
      stale_shot_reg <= 1'b1;
    end
  end

  // The RUN cursor waits until no old entry or boundary is left
  wire run_load = run_hold_reg && !run_pulse && (stale_count_reg == {STALE_W{1'b0}}) &&
      (shot_state_reg == SHOT_IDLE);

  always @(posedge clk) begin
    if (rst) begin
      run_hold_reg <= 1'b0;
    end else if (run_pulse) begin
      run_hold_reg <= 1'b1;
    end else if (run_load) begin
      run_hold_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- Shot boundary

  wire expand_busy;
  wire pipe_empty = !s1_valid_reg && !expand_busy;
  // A reserve above the record FIFO's 32 credits acts as 32
  localparam [5:0] RESERVE_MAX = `RQC_RECORD_DEPTH;
  wire [5:0] reserve_limit = (record_reserve > RESERVE_MAX) ? RESERVE_MAX : record_reserve;
  wire shot_release = (shot_state_reg == SHOT_WAIT) && (credits_free >= reserve_limit) &&
      !commit_pending && !copy_busy;

  always @(posedge clk) begin
    if (rst) begin
      shot_state_reg <= SHOT_IDLE;
    end else begin
      case (shot_state_reg)
        SHOT_IDLE: begin
          if (shot_go) begin
            shot_state_reg <= SHOT_DRAIN;
          end
        end
        SHOT_DRAIN: begin
          if (pipe_empty) begin
            shot_state_reg <= SHOT_WAIT;
          end
        end
        SHOT_WAIT: begin
          if (shot_release) begin
            shot_state_reg <= SHOT_IDLE;
          end
        end
        default: shot_state_reg <= SHOT_IDLE;
      endcase
    end
  end

  // The re-base target only matters at a boundary, so we hold it otherwise
  always @(posedge clk) begin
    if (shot_state_reg != SHOT_IDLE) begin
      rebase_time_reg <= timebase + REBASE_SAMPLES_LATE;
    end
  end

  // ---------------------------------------------------------------- Cursor

  wire [TW-1:0] run_cursor = timebase + REBASE_SAMPLES;

  // The cursor is behind the re-base target when their difference, taken as
  // a signed 48-bit number, is negative
  wire shot_moves = $signed(cursor_reg - rebase_time_reg) < 0;
  wire [TW-1:0] shot_cursor = shot_moves ? rebase_time_reg : cursor_reg;

  // Cursor left far behind
  // A program that falls behind, or spins in a classical loop, can leave the
  // cursor any distance behind, and past 2^47 samples the signed compares put
  // it ahead. So while the timebase's upper 16 bits run 3 to 2^15 - 1 ahead of
  // the cursor's, we set those to the timebase's minus two. The cursor stays
  // over 2^32 samples behind, so its events are still late, and a wait of the
  // cycle adds on top. A RUN held behind old entries loads CURSOR_START in
  // the same form once that has been left far behind.
  localparam HIGH_LSB = `RQC_FORGET_LSB;
  localparam AGE_W = TW - HIGH_LSB;
  localparam [AGE_W-1:0] BEHIND_KEPT = 2;

  wire [AGE_W-1:0] now_high = timebase[TW-1:HIGH_LSB];
  wire [AGE_W-1:0] kept_high = now_high - BEHIND_KEPT;
  wire [AGE_W-1:0] cursor_age = now_high - cursor_reg[TW-1:HIGH_LSB];
  wire [AGE_W-1:0] start_age = now_high - cursor_start_reg[TW-1:HIGH_LSB];
  wire cursor_far = !cursor_age[AGE_W-1] && (cursor_age > BEHIND_KEPT);
  wire start_far = !start_age[AGE_W-1] && (start_age > BEHIND_KEPT);
  reg start_behind_reg;

  wire [TW-1:0] cursor_base = cursor_far ? {kept_high, cursor_reg[HIGH_LSB-1:0]} : cursor_reg;
  wire [TW-1:0] cursor_wait = advance_go ? {{(TW - 32) {1'b0}}, head_data} : {TW{1'b0}};
  wire [TW-1:0] run_start = (start_far || start_behind_reg) ?
      {kept_high, cursor_start_reg[HIGH_LSB-1:0]} : cursor_start_reg;

  always @(posedge clk) begin
    if (rst) begin
      cursor_reg <= {TW{1'b0}};
    end else if (run_load) begin
      cursor_reg <= run_start;
    end else if (shot_release && shot_moves) begin
      cursor_reg <= rebase_time_reg;
    end else if (advance_go || cursor_far) begin
      cursor_reg <= cursor_base + cursor_wait;
    end
  end

  // A held RUN's start, once left far behind, stays so until the next RUN
  always @(posedge clk) begin
    if (rst || run_pulse) begin
      start_behind_reg <= 1'b0;
    end else if (run_hold_reg && start_far) begin
      start_behind_reg <= 1'b1;
    end
  end

  // CURSOR_START and REBASE for the host, reset by rst_n alone like the CSRs
  always @(posedge clk) begin
    if (!rst_n) begin
      cursor_start_reg  <= {TW{1'b0}};
      rebase_cursor_reg <= {TW{1'b0}};
      rebase_count_reg  <= 16'd0;
    end else if (run_pulse) begin
      cursor_start_reg  <= run_cursor;
      rebase_cursor_reg <= run_cursor;
      rebase_count_reg  <= 16'd0;
    end else if (shot_release && !stale_shot_reg) begin
      rebase_cursor_reg <= shot_cursor;
      rebase_count_reg  <= rebase_count_reg + 16'd1;
    end
  end

  // ---------------------------------------------------------------- Lookup stage

  wire [4:0] rd_enables = op_rd_data[4:0];
  wire [1:0] rd_cond_set = op_rd_data[`RQC_OP_COND_SET];
  wire [15:0] rd_xy_phase = op_rd_data[`RQC_OP_XY_PHASE];
  wire [50:0] rd_xy_pulse = {
    op_rd_data[`RQC_OP_XY_FLAT],
    op_rd_data[`RQC_OP_XY_AMP],
    op_rd_data[`RQC_OP_XY_LEN],
    op_rd_data[`RQC_OP_XY_START]
  };
  wire [50:0] rd_flux_pulse = {
    op_rd_data[`RQC_OP_FLUX_FLAT],
    op_rd_data[`RQC_OP_FLUX_AMP],
    op_rd_data[`RQC_OP_FLUX_LEN],
    op_rd_data[`RQC_OP_FLUX_START]
  };
  wire [50:0] rd_ro_pulse = {
    op_rd_data[`RQC_OP_RO_FLAT],
    op_rd_data[`RQC_OP_RO_AMP],
    op_rd_data[`RQC_OP_RO_LEN],
    op_rd_data[`RQC_OP_RO_START]
  };
  wire [11:0] rd_acq_len = op_rd_data[`RQC_OP_ACQ_LEN];
  wire [9:0] rd_acq_wstart = op_rd_data[`RQC_OP_ACQ_WSTART];
  wire [9:0] rd_acq_delay = op_rd_data[`RQC_OP_ACQ_DELAY];

  // The table's read data is only there in the cycle after the read, so we
  // keep a copy when expansion cannot take the operation at once
  reg [4:0] hold_enables_reg;
  reg [1:0] hold_cond_set_reg;
  reg [15:0] hold_xy_phase_reg;
  reg [50:0] hold_xy_pulse_reg;
  reg [50:0] hold_flux_pulse_reg;
  reg [50:0] hold_ro_pulse_reg;
  reg [11:0] hold_acq_len_reg;
  reg [9:0] hold_acq_wstart_reg;
  reg [9:0] hold_acq_delay_reg;

  wire [4:0] s1_enables = s1_fresh_reg ? rd_enables : hold_enables_reg;
  wire [1:0] s1_cond_set = s1_fresh_reg ? rd_cond_set : hold_cond_set_reg;
  wire [15:0] s1_xy_phase = s1_fresh_reg ? rd_xy_phase : hold_xy_phase_reg;
  wire [50:0] s1_xy_pulse = s1_fresh_reg ? rd_xy_pulse : hold_xy_pulse_reg;
  wire [50:0] s1_flux_pulse = s1_fresh_reg ? rd_flux_pulse : hold_flux_pulse_reg;
  wire [50:0] s1_ro_pulse = s1_fresh_reg ? rd_ro_pulse : hold_ro_pulse_reg;
  wire [11:0] s1_acq_len = s1_fresh_reg ? rd_acq_len : hold_acq_len_reg;
  wire [9:0] s1_acq_wstart = s1_fresh_reg ? rd_acq_wstart : hold_acq_wstart_reg;
  wire [9:0] s1_acq_delay = s1_fresh_reg ? rd_acq_delay : hold_acq_delay_reg;

  wire expand_ready;
  assign s1_advance = s1_valid_reg && expand_ready;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_fresh_reg <= 1'b0;
    end else if (op_go || shot_go) begin
      s1_valid_reg <= 1'b1;
      s1_fresh_reg <= op_go;
    end else if (s1_advance) begin
      s1_valid_reg <= 1'b0;
      s1_fresh_reg <= 1'b0;
    end else begin
      s1_fresh_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (op_go || shot_go) begin
      s1_marker_reg <= shot_go;
      s1_mask_reg   <= shot_go ? {NQ{1'b0}} : op_mask;
      s1_time_reg   <= cursor_reg;
      s1_cond_reg   <= (shot_go || !head_data[`RQC_QO_COND_EN]) ? 7'd0 : head_data[6:0];
    end
  end

  wire hold_en = s1_valid_reg && s1_fresh_reg;
  wire hold_clk;

  rqc_clock_gate u_hold_gate (
      .clk    (clk),
      .en     (hold_en),
      .test_en(test_mode),
      .gclk   (hold_clk)
  );

  always @(posedge hold_clk) begin
    if (hold_en && !s1_advance) begin
      hold_enables_reg <= rd_enables;
      hold_cond_set_reg <= rd_cond_set;
      hold_xy_phase_reg <= rd_xy_phase;
      hold_xy_pulse_reg <= rd_xy_pulse;
      hold_flux_pulse_reg <= rd_flux_pulse;
      hold_ro_pulse_reg <= rd_ro_pulse;
      hold_acq_len_reg <= rd_acq_len;
      hold_acq_wstart_reg <= rd_acq_wstart;
      hold_acq_delay_reg <= rd_acq_delay;
    end
  end

  // ---------------------------------------------------------------- Issued counts

  // Counts step when an operation enters expansion, so its own conditions
  // still see the counts from before its measurement
  integer k;
  wire count_step = s1_advance && !s1_marker_reg && s1_enables[`RQC_OP_ACQ_EN];

  always @(posedge state_clk) begin
    if (rst) begin
      count_reg <= {(NQ * SW) {1'b0}};
    end else if (count_step) begin
      for (k = 0; k < NQ; k = k + 1) begin
        count_reg[k*SW+:SW] <= count_reg[k*SW+:SW] + {{(SW - 1) {1'b0}}, s1_mask_reg[k]};
      end
    end
  end

  // ---------------------------------------------------------------- Expansion

  wire record_drop;

  rqc_issue_expand u_expand (
      .clk         (clk),
      .rst         (rst),
      .test_mode   (test_mode),
      .copy_busy   (copy_busy),
      .s_valid     (s1_valid_reg),
      .s_ready     (expand_ready),
      .s_marker    (s1_marker_reg),
      .s_mask      (s1_mask_reg),
      .s_time      (s1_time_reg),
      .s_cond_en   (s1_cond_reg[`RQC_QO_COND_EN]),
      .s_cond_own  (s1_cond_reg[`RQC_QO_COND_OWN]),
      .s_cond_pol  (s1_cond_reg[`RQC_QO_COND_POL]),
      .s_cond_qubit(s1_cond_reg[`RQC_QO_COND_QUBIT]),
      .s_cond_set  (s1_cond_set),
      .s_enables   (s1_enables),
      .s_xy_phase  (s1_xy_phase),
      .s_xy_pulse  (s1_xy_pulse),
      .s_flux_pulse(s1_flux_pulse),
      .s_ro_pulse  (s1_ro_pulse),
      .s_acq_len   (s1_acq_len),
      .s_acq_wstart(s1_acq_wstart),
      .s_acq_delay (s1_acq_delay),
      .s_counts    (count_reg),
      .m_q_valid   (m_q_valid),
      .m_q_entry   (m_q_entry),
      .m_q_ready   (m_q_ready),
      .m_q_spare   (m_q_spare),
      .m_q_release (m_q_release),
      .credits_free(credits_free),
      .credit_take (credit_take),
      .record_drop (record_drop),
      .busy        (expand_busy)
  );

  // ---------------------------------------------------------------- Events

  always @(posedge clk) begin
    if (rst) begin
      err_set_reg <= {`RQC_ERR_W{1'b0}};
      err_info_pulse_reg <= 1'b0;
      err_info_reg <= 13'd0;
    end else begin
      err_set_reg <= {`RQC_ERR_W{1'b0}};
      err_set_reg[`RQC_ERR_DUP_QUBIT] <= op_drop;
      err_set_reg[`RQC_ERR_RECORD_DROP] <= record_drop;
      err_info_pulse_reg <= op_drop;
      if (op_drop) begin
        err_info_reg <= {5'd0, 4'd0, shared_qubit};
      end
    end
  end

  // ---------------------------------------------------------------- Outputs

  assign issue_idle = fifo_empty && pipe_empty && (shot_state_reg == SHOT_IDLE) && !run_hold_reg;
  assign issue_at_shot = (shot_state_reg == SHOT_WAIT);
  assign issued_count = count_reg;
  assign cursor_start = cursor_start_reg;
  assign rebase = {rebase_count_reg, rebase_cursor_reg};
  assign err_set = err_set_reg;
  assign err_info_pulse = err_info_pulse_reg;
  assign err_info = err_info_reg;

endmodule
