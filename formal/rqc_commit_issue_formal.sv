`include "rqc_defs.vh"

// Proof harness for quantum issue against the commit copy
module rqc_commit_issue_formal (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      core_rst_n,
    input logic                      s_qi_valid,
    input logic [               2:0] s_qi_kind,
    input logic [              31:0] s_qi_data,
    input logic [`RQC_NUM_LANES-1:0] m_q_ready,
    input logic [`RQC_NUM_LANES-1:0] m_q_spare,
    input logic [`RQC_NUM_LANES-1:0] m_q_release,
    input logic                      run_pulse,
    input logic [   `RQC_TIME_W-1:0] timebase,
    input logic                      commit_pending,
    input logic [               5:0] credits_free,
    input logic [               5:0] record_reserve,
    input logic                      core_running,
    input logic                      lanes_quiet,
    input logic                      filter_settling
);

  // Quantum issue
  logic                                   op_rd_en;
  logic [                            7:0] op_rd_addr;
  logic [            `RQC_OP_ENTRY_W-1:0] op_rd_data;
  logic [             `RQC_NUM_LANES-1:0] m_q_valid;
  logic                                   copy_busy;
  logic                                   issue_idle;
  logic                                   issue_at_shot;

  // Outputs outside the proof
  // verilator lint_off UNUSEDSIGNAL
  logic                                   s_qi_ready;
  logic [`RQC_NUM_LANES*`RQC_ENTRY_W-1:0] m_q_entry;
  logic [ `RQC_NUM_QUBITS*`RQC_SEQ_W-1:0] issued_count;
  logic [                `RQC_TIME_W-1:0] cursor_start;
  logic [                            1:0] credit_take;
  logic [                 `RQC_ERR_W-1:0] err_set;
  logic                                   err_info_pulse;
  logic [                           12:0] err_info;
  // verilator lint_on UNUSEDSIGNAL

  rqc_quantum_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_rst_n    (core_rst_n),
      .test_mode     (1'b0),
      .s_qi_valid    (s_qi_valid),
      .s_qi_kind     (s_qi_kind),
      .s_qi_data     (s_qi_data),
      .s_qi_ready    (s_qi_ready),
      .op_rd_en      (op_rd_en),
      .op_rd_addr    (op_rd_addr),
      .op_rd_data    (op_rd_data),
      .m_q_valid     (m_q_valid),
      .m_q_entry     (m_q_entry),
      .m_q_ready     (m_q_ready),
      .m_q_spare     (m_q_spare),
      .m_q_release   (m_q_release),
      .run_pulse     (run_pulse),
      .timebase      (timebase),
      .copy_busy     (copy_busy),
      .commit_pending(commit_pending),
      .credits_free  (credits_free),
      .record_reserve(record_reserve),
      .issue_idle    (issue_idle),
      .issue_at_shot (issue_at_shot),
      .issued_count  (issued_count),
      .cursor_start  (cursor_start),
      .credit_take   (credit_take),
      .err_set       (err_set),
      .err_info_pulse(err_info_pulse),
      .err_info      (err_info)
  );

  // Calibration bank outputs outside the proof
  // verilator lint_off UNUSEDSIGNAL
  logic commit_done_pulse;
  logic rb_cal_ack;
  logic [63:0] rb_cal_rdata;
  logic [`RQC_VERSION_W-1:0] version;
  logic [`RQC_NUM_TONES*32-1:0] tone_freq;
  logic tone_freq_load;
  logic [`RQC_NUM_TONES*16-1:0] tone_amp;
  logic [`RQC_NUM_FLUX*16-1:0] flux_scale;
  logic [`RQC_NUM_FLUX*16-1:0] flux_offset;
  logic [`RQC_NUM_QUBITS*16-1:0] disc_cos;
  logic [`RQC_NUM_QUBITS*16-1:0] disc_sin;
  logic [`RQC_NUM_QUBITS*32-1:0] disc_thr;
  logic [`RQC_NUM_QUBITS-1:0] disc_mode;
  logic [`RQC_NUM_QUBITS*16-1:0] disc2_cos;
  logic [`RQC_NUM_QUBITS*16-1:0] disc2_sin;
  logic [`RQC_NUM_QUBITS*32-1:0] disc2_thr;
  logic filter_enable;
  logic [`RQC_FILTER_TAPS*16-1:0] filter_taps;
  logic [`RQC_FILTER_SECTIONS-1:0] filter_on;
  logic [`RQC_FILTER_SECTIONS*8*`RQC_FILTER_A_W-1:0] filter_coef_a;
  logic [`RQC_FILTER_SECTIONS*4*`RQC_FILTER_B_W-1:0] filter_coef_b;
  logic filter_load;
  logic [`RQC_FILTER_TAP_SUM_W-1:0] filter_tap_sum;
  // verilator lint_on UNUSEDSIGNAL

  // Drained as the top level forms it, with the lanes and results free
  wire timeline_drained = lanes_quiet && (issue_idle || issue_at_shot);

  // The register bus is left idle because it never touches the commit
  // control, and one filter channel stands for all of them
  rqc_calib_bank #(
      .FILTER_CHANNELS(1)
  ) u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_mode        (1'b0),
      .rb_cal_req       (1'b0),
      .rb_we            (1'b0),
      .rb_addr          ('0),
      .rb_wdata         ('0),
      .rb_wstrb         ('0),
      .rb_cal_ack       (rb_cal_ack),
      .rb_cal_rdata     (rb_cal_rdata),
      .commit_pending   (commit_pending),
      .core_running     (core_running),
      .issue_at_shot    (issue_at_shot),
      .timeline_drained (timeline_drained),
      .copy_busy        (copy_busy),
      .commit_done_pulse(commit_done_pulse),
      .version          (version),
      .op_rd_en         (op_rd_en),
      .op_rd_addr       (op_rd_addr),
      .op_rd_data       (op_rd_data),
      .tone_freq        (tone_freq),
      .tone_freq_load   (tone_freq_load),
      .tone_amp         (tone_amp),
      .flux_scale       (flux_scale),
      .flux_offset      (flux_offset),
      .disc_cos         (disc_cos),
      .disc_sin         (disc_sin),
      .disc_thr         (disc_thr),
      .disc_mode        (disc_mode),
      .disc2_cos        (disc2_cos),
      .disc2_sin        (disc2_sin),
      .disc2_thr        (disc2_thr),
      .filter_settling  (filter_settling),
      .filter_enable    (filter_enable),
      .filter_taps      (filter_taps),
      .filter_on        (filter_on),
      .filter_coef_a    (filter_coef_a),
      .filter_coef_b    (filter_coef_b),
      .filter_load      (filter_load),
      .filter_tap_sum   (filter_tap_sum)
  );

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // No lookup, no queue write and nothing in flight in issue during a copy
  wire pipe_empty = !u_issue.s1_valid_reg && !u_issue.expand_busy;
  wire shot_wait = u_issue.shot_state_reg == 2'd2;

  always_ff @(posedge clk) begin
    if (started_reg && rst_n) begin
      a_no_lookup_in_copy : assert (!(op_rd_en && copy_busy));
      a_no_write_in_copy : assert (!(copy_busy && m_q_valid != '0));
      a_empty_in_copy : assert (!copy_busy || pipe_empty);
      a_empty_at_shot : assert (!shot_wait || pipe_empty);
    end
  end

  // Issue's clock gates: the cell passes every edge here, so a register
  // behind a gate that was shut must come out of the edge unchanged by itself
  localparam int FIFO_DEPTH = `RQC_ISSUE_FIFO_DEPTH;

  logic [FIFO_DEPTH*35+34:0] fifo_state;
  logic [8*16+16*`RQC_SEQ_W-1:0] count_state;
  logic [4+2+16+3*51+12+10+10:0] hold_state;

  always_comb begin
    for (int e = 0; e < FIFO_DEPTH; e++) begin
      fifo_state[e*35+:35] = u_issue.u_fifo.u_ram.g_flops.mem[e];
    end
    fifo_state[FIFO_DEPTH*35+:35] = u_issue.u_fifo.u_ram.g_flops.rd_data_reg;
    for (int r = 0; r < 8; r++) begin
      count_state[r*16+:16] = u_issue.mask_reg[r];
    end
    count_state[8*16+:16*`RQC_SEQ_W] = u_issue.count_reg;
    hold_state = {
      u_issue.hold_enables_reg,
      u_issue.hold_cond_set_reg,
      u_issue.hold_xy_phase_reg,
      u_issue.hold_xy_pulse_reg,
      u_issue.hold_flux_pulse_reg,
      u_issue.hold_ro_pulse_reg,
      u_issue.hold_acq_len_reg,
      u_issue.hold_acq_wstart_reg,
      u_issue.hold_acq_delay_reg
    };
  end

  // Expansion stage data, behind the operation and output gates
  logic [1023:0] operation_state;
  logic [1023:0] output_state;

  always_comb begin
    operation_state = {
      u_issue.u_expand.s2_marker_reg,
      u_issue.u_expand.s2_mask_reg,
      u_issue.u_expand.s2_time_reg,
      u_issue.u_expand.s2_win_low_reg,
      u_issue.u_expand.s2_cond_en_reg,
      u_issue.u_expand.s2_cond_own_reg,
      u_issue.u_expand.s2_cond_pol_reg,
      u_issue.u_expand.s2_cond_qubit_reg,
      u_issue.u_expand.s2_cond_set_reg,
      u_issue.u_expand.s2_named_seq_reg,
      u_issue.u_expand.s2_seq_reg,
      u_issue.u_expand.s2_enables_reg,
      u_issue.u_expand.s2_xy_phase_reg,
      u_issue.u_expand.s2_xy_pulse_reg,
      u_issue.u_expand.s2_flux_pulse_reg,
      u_issue.u_expand.s2_ro_pulse_reg,
      u_issue.u_expand.s2_acq_len_reg,
      u_issue.u_expand.s2_acq_wstart_reg,
      u_issue.u_expand.s2_phase_mode_reg,
      u_issue.u_expand.s2_xy_left_reg,
      u_issue.u_expand.s2_feed_left_reg,
      u_issue.u_expand.s2_flux_left_reg,
      u_issue.u_expand.s2_acq_left_reg
    };
    output_state = {
      u_issue.u_expand.s3_lanes_reg,
      u_issue.u_expand.s3_time_reg,
      u_issue.u_expand.s3_acq_time_reg,
      u_issue.u_expand.s3_xy_phase_reg,
      u_issue.u_expand.s3_xy_data_reg,
      u_issue.u_expand.s3_ro_data_reg,
      u_issue.u_expand.s3_flux_data_reg,
      u_issue.u_expand.s3_acq_marker_reg,
      u_issue.u_expand.s3_acq_data_reg,
      u_issue.u_expand.s3_cond_reg,
      u_issue.u_expand.s3_cond_set_reg,
      u_issue.u_expand.s3_xy_tones_reg,
      u_issue.u_expand.s3_feed_tones_reg,
      u_issue.u_expand.s3_acq_tones_reg,
      u_issue.u_expand.s3_xy_seq_reg,
      u_issue.u_expand.s3_feed_seq_reg,
      u_issue.u_expand.s3_flux_seq_reg
    };
  end

  logic fifo_pass_reg;
  logic count_pass_reg;
  logic hold_pass_reg;
  logic operation_pass_reg;
  logic output_pass_reg;
  logic [1023:0] operation_state_reg;
  logic [1023:0] output_state_reg;
  logic [FIFO_DEPTH*35+34:0] fifo_state_reg;
  logic [8*16+16*`RQC_SEQ_W-1:0] count_state_reg;
  logic [4+2+16+3*51+12+10+10:0] hold_state_reg;

  always_ff @(posedge clk) begin
    fifo_pass_reg       <= u_issue.u_fifo.ram_en;
    count_pass_reg      <= u_issue.state_en;
    hold_pass_reg       <= u_issue.hold_en;
    operation_pass_reg  <= u_issue.u_expand.operation_en;
    output_pass_reg     <= u_issue.u_expand.output_en;
    operation_state_reg <= operation_state;
    output_state_reg    <= output_state;
    fifo_state_reg      <= fifo_state;
    count_state_reg     <= count_state;
    hold_state_reg      <= hold_state;
  end

  always_ff @(posedge clk) begin
    if (started_reg) begin
      a_fifo_held : assert (fifo_pass_reg || fifo_state == fifo_state_reg);
      a_count_held : assert (count_pass_reg || count_state == count_state_reg);
      a_hold_held : assert (hold_pass_reg || hold_state == hold_state_reg);
      a_operation_held : assert (operation_pass_reg || operation_state == operation_state_reg);
      a_output_held : assert (output_pass_reg || output_state == output_state_reg);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (started_reg && rst_n) begin
      c_copy_at_shot : cover (copy_busy && issue_at_shot);
      c_lookup_while_pending : cover (op_rd_en && commit_pending);
    end
  end

endmodule
