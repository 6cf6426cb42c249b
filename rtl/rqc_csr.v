`include "rqc_defs.vh"

// Control and status registers of the host port
//
// We keep CTRL, the sticky error and saturation bits, the run settings and the
// captured status words, and turn host writes into the core's control pulses
// and levels. Writes land at the end of the cycle they are presented, and the
// read mux looks at the registers one cycle after the read was issued, so a
// read and a write issued together return the written value.
module rqc_csr (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        test_mode,
    // Host access
    input  wire                        wr_en,
    input  wire [                11:3] wr_addr,
    input  wire [                47:0] wr_data,
    input  wire [                 5:0] wr_strb,
    input  wire [                11:3] rd_addr,
    output reg  [                63:0] rd_data,
    input  wire                        busy_write_pulse,
    output wire                        core_running,
    // Control out
    output wire                        run_pulse,
    output wire                        stop_pulse,
    output wire [`RQC_PROG_ADDR_W-1:0] start_pc,
    output wire                        core_rst_n,
    output wire                        commit_pending,
    output wire                        sync_arm,
    output wire [     `RQC_TIME_W-1:0] epoch,
    output wire                        gate_force,
    output wire [                 5:0] record_reserve,
    output wire                        drained,
    output wire                        late_clear,
    output wire                        irq,
    // Status in
    input  wire [                 1:0] core_state,
    input  wire [`RQC_PROG_ADDR_W-1:0] halt_pc,
    input  wire [                 3:0] halt_cause,
    input  wire                        issue_idle,
    input  wire                        timeline_empty,
    input  wire [  `RQC_NUM_LANES-1:0] lane_busy,
    input  wire                        results_busy,
    input  wire                        copy_busy,
    input  wire                        commit_done_pulse,
    input  wire                        sync_done_pulse,
    input  wire [     `RQC_TIME_W-1:0] timebase,
    input  wire [     `RQC_TIME_W-1:0] cursor_start,
    input  wire [                63:0] rebase,
    input  wire [  `RQC_VERSION_W-1:0] version,
    input  wire [                52:0] late_info,
    // Events in
    input  wire [      `RQC_ERR_W-1:0] err_set_classical,
    input  wire [      `RQC_ERR_W-1:0] err_set_issue,
    input  wire [      `RQC_ERR_W-1:0] err_set_timeline,
    input  wire [                 6:0] cut_set,
    input  wire                        err_info_pulse,
    input  wire [                12:0] err_info,
    input  wire [                21:0] sat_set
);

  localparam SAT_W = 22;

  // Bits each unit can set
  localparam [`RQC_ERR_W-1:0] CLASSICAL_ERR_BITS = (1 << `RQC_ERR_HALT)
      | (1 << `RQC_ERR_ILLEGAL)
      | (1 << `RQC_ERR_SPAD);
  localparam [`RQC_ERR_W-1:0] ISSUE_ERR_BITS = (1 << `RQC_ERR_DUP_QUBIT)
      | (1 << `RQC_ERR_RECORD_DROP);
  localparam [`RQC_ERR_W-1:0] TIMELINE_ERR_BITS = (1 << `RQC_ERR_LATE)
      | (1 << `RQC_ERR_UNRESOLVED)
      | (1 << `RQC_ERR_REPLACED)
      | (1 << `RQC_ERR_WINDOW_GAP)
      | (1 << `RQC_ERR_SYNC_IGNORED);

  // Registers
  reg                         run_pulse_reg;
  reg                         stop_pulse_reg;
  reg                         core_reset_reg;
  reg                         core_rst_n_reg;
  reg                         commit_pending_reg;
  reg                         commit_again_reg;
  reg                         sync_arm_reg;
  reg                         gate_force_reg;
  reg  [`RQC_PROG_ADDR_W-1:0] start_pc_reg;
  reg  [      `RQC_ERR_W-1:0] err_reg;
  reg  [      `RQC_ERR_W-1:0] irq_en_reg;
  reg  [     `RQC_TIME_W-1:0] epoch_reg;
  reg  [           SAT_W-1:0] sat_reg;
  reg  [                 5:0] record_cfg_reg;
  reg  [                 3:0] err_qubit_reg;
  reg  [                 4:0] err_lane_reg;
  reg                         irq_reg;

  // Write decode
  wire [                47:0] byte_mask;
  genvar g;
  generate
    for (g = 0; g < 6; g = g + 1) begin : g_mask
      assign byte_mask[8*g+:8] = {8{wr_strb[g]}};
    end
  endgenerate

  wire [11:0] wr_word = {wr_addr, 3'b000};
  wire wr_ctrl = wr_en && (wr_word == `RQC_CSR_CTRL);
  wire wr_start_pc = wr_en && (wr_word == `RQC_CSR_START_PC);
  wire wr_err = wr_en && (wr_word == `RQC_CSR_ERR);
  wire wr_irq_en = wr_en && (wr_word == `RQC_CSR_IRQ_EN);
  wire wr_epoch = wr_en && (wr_word == `RQC_CSR_EPOCH);
  wire wr_sat = wr_en && (wr_word == `RQC_CSR_SAT);
  wire wr_record_cfg = wr_en && (wr_word == `RQC_CSR_RECORD_CFG);

  wire [47:0] wr_bits = wr_data & byte_mask;

  // CTRL
  wire ctrl_byte0 = wr_ctrl && wr_strb[0];
  wire ctrl_byte1 = wr_ctrl && wr_strb[1];
  wire run_req = ctrl_byte0 && wr_data[`RQC_CTRL_RUN];
  wire stop_req = ctrl_byte0 && wr_data[`RQC_CTRL_STOP];
  wire commit_req = ctrl_byte0 && wr_data[`RQC_CTRL_COMMIT];
  wire sync_arm_req = ctrl_byte0 && wr_data[`RQC_CTRL_SYNC_ARM];
  wire core_reset_next = ctrl_byte0 ? wr_data[`RQC_CTRL_CORE_RESET] : core_reset_reg;

  // The core reads STOPPED from the cycle after CORE_RESET is set, before the
  // registered core reset has reached the pipeline, and RUNNING in the cycle
  // the RUN pulse reaches it, one cycle before its own state follows.
  wire [1:0] state_with_run = run_pulse_reg ? `RQC_CORE_RUNNING : core_state;
  wire [1:0] core_state_view = core_reset_reg ? `RQC_CORE_STOPPED : state_with_run;
  wire running = (core_state_view == `RQC_CORE_RUNNING);
  wire run_pulse_next = run_req && !stop_req && !core_reset_next && !running;

  // The registered drained flag lags the core state by a cycle, so a RUN
  // clears it at once, and a SYNC in the cycle after the RUN is refused
  reg core_running_reg;
  reg drained_reg;
  wire drained_now = drained_reg && !run_pulse_reg && !core_running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_pulse_reg      <= 1'b0;
      stop_pulse_reg     <= 1'b0;
      core_reset_reg     <= 1'b0;
      core_rst_n_reg     <= 1'b0;
      commit_pending_reg <= 1'b0;
      commit_again_reg   <= 1'b0;
      sync_arm_reg       <= 1'b0;
      gate_force_reg     <= 1'b0;
      core_running_reg   <= 1'b0;
    end else begin
      run_pulse_reg <= run_pulse_next;
      stop_pulse_reg <= stop_req && !run_req && running;

      // Registered for the AXI engines' access check. It rises with the RUN
      // pulse, so a program beat right behind the RUN write is refused, drops
      // with a STOP pulse and drops one cycle after a halt.
      core_running_reg <= !core_reset_next && (run_pulse_next || (running && !stop_pulse_reg));

      core_reset_reg <= core_reset_next;
      core_rst_n_reg <= !core_reset_next;
      if (ctrl_byte1) begin
        gate_force_reg <= wr_data[`RQC_CTRL_GATE_FORCE];
      end

      // A COMMIT written while a copy runs asks for one more commit after it
      if (commit_done_pulse) begin
        commit_pending_reg <= commit_again_reg || commit_req;
        commit_again_reg   <= 1'b0;
      end else if (commit_req) begin
        commit_pending_reg <= 1'b1;
        if (copy_busy) begin
          commit_again_reg <= 1'b1;
        end
      end

      if (sync_arm_req) begin
        sync_arm_reg <= 1'b1;
      end else if (sync_done_pulse) begin
        sync_arm_reg <= 1'b0;
      end
    end
  end

  // Settings, behind a clock gate that opens for their writes
  wire settings_en = wr_start_pc | wr_irq_en | wr_epoch | wr_record_cfg | ~rst_n;
  wire settings_clk;

  rqc_clock_gate u_settings_gate (
      .clk    (clk),
      .en     (settings_en),
      .test_en(test_mode),
      .gclk   (settings_clk)
  );

  always @(posedge settings_clk) begin
    if (!rst_n) begin
      start_pc_reg   <= {`RQC_PROG_ADDR_W{1'b0}};
      irq_en_reg     <= {`RQC_ERR_W{1'b0}};
      epoch_reg      <= {`RQC_TIME_W{1'b0}};
      record_cfg_reg <= 6'd0;
    end else begin
      if (wr_start_pc) begin
        start_pc_reg <= (start_pc_reg & ~byte_mask[`RQC_PROG_ADDR_W-1:0])
            | wr_bits[`RQC_PROG_ADDR_W-1:0];
      end
      if (wr_irq_en) begin
        irq_en_reg <= (irq_en_reg & ~byte_mask[`RQC_ERR_W-1:0]) | wr_bits[`RQC_ERR_W-1:0];
      end
      if (wr_epoch) begin
        epoch_reg <= (epoch_reg & ~byte_mask[`RQC_TIME_W-1:0]) | wr_bits[`RQC_TIME_W-1:0];
      end
      if (wr_record_cfg) begin
        record_cfg_reg <= (record_cfg_reg & ~byte_mask[5:0]) | wr_bits[5:0];
      end
    end
  end

  // Sticky bits
  // An event in the cycle of a write-one-to-clear keeps its bit set, so no
  // event is lost to a racing clear. The LATE clear goes to the timeline in
  // the write's cycle, so LATE_INFO takes an event that keeps ERR.LATE set.
  reg  [`RQC_ERR_W-1:0] err_events;
  wire [`RQC_ERR_W-1:0] err_clear = wr_err ? wr_bits[`RQC_ERR_W-1:0] : {`RQC_ERR_W{1'b0}};
  wire [`RQC_ERR_W-1:0] err_held = err_reg & ~err_clear;
  wire [`RQC_ERR_W-1:0] err_next = err_held | err_events;
  wire [     SAT_W-1:0] sat_clear = wr_sat ? wr_bits[SAT_W-1:0] : {SAT_W{1'b0}};
  wire [`RQC_ERR_W-1:0] irq_en_next = wr_irq_en
      ? ((irq_en_reg & ~byte_mask[`RQC_ERR_W-1:0]) | wr_bits[`RQC_ERR_W-1:0]) : irq_en_reg;

  // The units' event bits arrive late from other blocks, so we mask each
  // source down to the bits it can set and merge them here, next to the
  // sticky register, rather than in the top level between the blocks. The
  // timeline's SYNC_DONE bit is the register behind sync_done_pulse, so only
  // the pulse is taken.
  always @(*) begin
    err_events = (err_set_classical & CLASSICAL_ERR_BITS)
        | (err_set_issue & ISSUE_ERR_BITS)
        | (err_set_timeline & TIMELINE_ERR_BITS);
    err_events[`RQC_ERR_CUT]         = |cut_set;
    err_events[`RQC_ERR_SAT]         = |sat_set;
    err_events[`RQC_ERR_BUSY_WRITE]  = busy_write_pulse;
    err_events[`RQC_ERR_COMMIT_DONE] = commit_done_pulse;
    err_events[`RQC_ERR_SYNC_DONE]   = sync_done_pulse;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg       <= {`RQC_ERR_W{1'b0}};
      sat_reg       <= {SAT_W{1'b0}};
      err_qubit_reg <= 4'd0;
      err_lane_reg  <= 5'd0;
      irq_reg       <= 1'b0;
      drained_reg   <= 1'b0;
    end else begin
      err_reg <= err_next;
      sat_reg <= (sat_reg & ~sat_clear) | sat_set;
      if (err_info_pulse) begin
        err_qubit_reg <= err_info[`RQC_ERR_INFO_QUBIT];
        err_lane_reg  <= err_info[`RQC_ERR_INFO_LANE];
      end
      // Late events join the interrupt OR last
      irq_reg     <= |(err_held & irq_en_next) || |(err_events & irq_en_next);
      drained_reg <= !running && issue_idle && timeline_empty && !(|lane_busy) && !results_busy;
    end
  end

  // Read mux
  wire [11:0] rd_word = {rd_addr, 3'b000};

  always @(*) begin
    rd_data = 64'd0;
    case (rd_word)
      `RQC_CSR_ID:           rd_data[31:0] = `RQC_CSR_ID_VALUE;
      `RQC_CSR_CTRL: begin
        rd_data[`RQC_CTRL_CORE_RESET] = core_reset_reg;
        rd_data[`RQC_CTRL_COMMIT]     = commit_pending_reg;
        rd_data[`RQC_CTRL_SYNC_ARM]   = sync_arm_reg;
        rd_data[`RQC_CTRL_GATE_FORCE] = gate_force_reg;
      end
      `RQC_CSR_START_PC:     rd_data[`RQC_START_PC_PC] = start_pc_reg;
      `RQC_CSR_STATUS: begin
        rd_data[`RQC_STAT_CORE]        = core_state_view;
        rd_data[`RQC_STAT_DRAINED]     = drained_now;
        rd_data[`RQC_STAT_COMMIT_PEND] = commit_pending_reg;
        rd_data[`RQC_STAT_SYNC_ARMED]  = sync_arm_reg;
        rd_data[`RQC_STAT_COPY_BUSY]   = copy_busy;
        rd_data[`RQC_STAT_CORE_RESET]  = core_reset_reg;
      end
      `RQC_CSR_ERR:          rd_data[`RQC_ERR_W-1:0] = err_reg;
      `RQC_CSR_IRQ_EN:       rd_data[`RQC_ERR_W-1:0] = irq_en_reg;
      `RQC_CSR_HALT_INFO: begin
        rd_data[`RQC_HALT_INFO_PC]    = halt_pc;
        rd_data[`RQC_HALT_INFO_CAUSE] = halt_cause;
      end
      `RQC_CSR_EPOCH:        rd_data[`RQC_EPOCH_TIME] = epoch_reg;
      `RQC_CSR_TIMEBASE:     rd_data[`RQC_TIMEBASE_TIME] = timebase;
      `RQC_CSR_CURSOR_START: rd_data[`RQC_CURSOR_TIME] = cursor_start;
      `RQC_CSR_REBASE:       rd_data = rebase;
      `RQC_CSR_LATE_INFO: begin
        rd_data[`RQC_LATE_INFO_TIME] = late_info[`RQC_LATE_INFO_TIME];
        rd_data[`RQC_LATE_INFO_LANE] = late_info[`RQC_LATE_INFO_LANE];
      end
      `RQC_CSR_SAT:          rd_data[SAT_W-1:0] = sat_reg;
      `RQC_CSR_RECORD_CFG:   rd_data[`RQC_RECORD_CFG_RESERVE] = record_cfg_reg;
      `RQC_CSR_VERSION:      rd_data[`RQC_VERSION_VALUE] = version;
      `RQC_CSR_ERR_INFO: begin
        rd_data[`RQC_ERR_INFO_QUBIT] = err_qubit_reg;
        rd_data[`RQC_ERR_INFO_LANE]  = err_lane_reg;
      end
      default:               rd_data = 64'd0;
    endcase
  end

  assign core_running   = core_running_reg;
  assign run_pulse      = run_pulse_reg;
  assign stop_pulse     = stop_pulse_reg;
  assign start_pc       = start_pc_reg;
  assign core_rst_n     = core_rst_n_reg & rst_n;
  assign commit_pending = commit_pending_reg;
  assign sync_arm       = sync_arm_reg;
  assign epoch          = epoch_reg;
  assign gate_force     = gate_force_reg;
  assign record_reserve = record_cfg_reg;
  assign drained        = drained_now;
  assign late_clear     = err_clear[`RQC_ERR_LATE];
  assign irq            = irq_reg && rst_n;

endmodule
