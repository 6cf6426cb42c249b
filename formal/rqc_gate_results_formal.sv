`include "rqc_defs.vh"

// Proof harness for the clock gates of results: no register behind a shut
// gate would have changed on that edge
module rqc_gate_results_formal #(
    parameter int RECORD_DEPTH = 4,
    parameter int STATS_QUBITS = 2,
    parameter int HIST_BINS    = 8
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      core_rst_n,
    input logic                                      test_mode,
    input logic [               `RQC_NUM_QUBITS-1:0] res_valid,
    input logic [               `RQC_NUM_QUBITS-1:0] res_bit,
    input logic [               `RQC_NUM_QUBITS-1:0] res_leaked,
    input logic [               `RQC_NUM_QUBITS-1:0] res_late,
    input logic [               `RQC_NUM_QUBITS-1:0] res_gap,
    input logic [   `RQC_NUM_QUBITS*`RQC_TIME_W-1:0] res_time,
    input logic [               `RQC_NUM_QUBITS-1:0] res_record_next,
    input logic [               `RQC_NUM_QUBITS-1:0] res_record_gap_next,
    input logic [             `RQC_NUM_QUBITS*8-1:0] res_mask,
    input logic [               `RQC_NUM_QUBITS-1:0] res_credit,
    input logic [               `RQC_NUM_QUBITS-1:0] res_shot,
    input logic [            `RQC_NUM_ACQ_LINES-1:0] res_marker,
    input logic [            `RQC_NUM_ACQ_LINES-1:0] res_marker_shot,
    input logic [`RQC_NUM_QUBITS*`RQC_ACQ_ACC_W-1:0] res_i,
    input logic [`RQC_NUM_QUBITS*`RQC_ACQ_ACC_W-1:0] res_q,
    input logic [                `RQC_VERSION_W-1:0] version,
    input logic [            `RQC_NUM_ACQ_LINES-1:0] credit_take,
    input logic [                               1:0] core_state,
    input logic                                      drained,
    input logic                                      rb_res_req,
    input logic                                      rb_we,
    input logic [               `RQC_AXI_ADDR_W-1:0] rb_addr,
    input logic [                              63:0] rb_wdata,
    input logic [                               7:0] rb_wstrb
);

  localparam int DEPTH = RECORD_DEPTH;
  localparam int TONES = STATS_QUBITS;
  localparam int BANK_DEPTH = HIST_BINS / 2;
  localparam int LAG = `RQC_STATS_LAG_DEPTH;
  localparam int STAGED_W = 1 + `RQC_REC_SHOT_W + 8 + 1 + 1 + 8 + 8 + `RQC_TIME_W;
  localparam int HIST_CFG_W = 4 * `RQC_HIST_MAX_QUBITS + 4;

  // Unit under proof, at a small size
  // verilator lint_off UNUSEDSIGNAL
  logic                                 rb_res_ack;
  logic [                         63:0] rb_res_rdata;
  logic [`RQC_NUM_QUBITS*`RQC_RR_W-1:0] result_reg;
  logic [         `RQC_REC_COUNT_W-1:0] credits_free;
  logic                                 results_busy;
  // verilator lint_on UNUSEDSIGNAL

  rqc_results #(
      .RECORD_DEPTH(DEPTH),
      .STATS_QUBITS(TONES),
      .HIST_BINS   (HIST_BINS)
  ) u (
      .clk                (clk),
      .rst_n              (rst_n),
      .core_rst_n         (core_rst_n),
      .test_mode          (test_mode),
      .res_valid          (res_valid),
      .res_bit            (res_bit),
      .res_leaked         (res_leaked),
      .res_late           (res_late),
      .res_gap            (res_gap),
      .res_time           (res_time),
      .res_record_next    (res_record_next),
      .res_record_gap_next(res_record_gap_next),
      .res_mask           (res_mask),
      .res_credit         (res_credit),
      .res_shot           (res_shot),
      .res_marker         (res_marker),
      .res_marker_shot    (res_marker_shot),
      .res_i              (res_i),
      .res_q              (res_q),
      .version            (version),
      .credit_take        (credit_take),
      .core_state         (core_state),
      .drained            (drained),
      .rb_res_req         (rb_res_req),
      .rb_we              (rb_we),
      .rb_addr            (rb_addr),
      .rb_wdata           (rb_wdata),
      .rb_wstrb           (rb_wstrb),
      .rb_res_ack         (rb_res_ack),
      .rb_res_rdata       (rb_res_rdata),
      .result_reg         (result_reg),
      .credits_free       (credits_free),
      .results_busy       (results_busy)
  );

  // Start in both resets; after that every input is free
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n && !core_rst_n);
  end

  // The groups behind each gate. The clock-gate cell of this proof passes
  // every edge, so a group whose gate was shut must come out of that edge
  // unchanged by itself.
  wire [`RQC_NUM_QUBITS*`RQC_RR_W-1:0] result_group = u.result_reg;
  wire [3*`RQC_SHOT_COUNT_W+1:0] shots_group = {
    u.line_shots[1], u.line_shots[0], u.shot_count, u.open_parity_reg
  };
  wire [16*(STAGED_W+3)-1:0] build_group = {u.build_data_reg, u.build_rank_reg};
  wire [`RQC_RES_DROPS_W-1:0] drops_group = u.record_drops;
  wire [HIST_CFG_W+`RQC_RR_W+66:0] bus_group = {
    u.hist_cfg_reg,
    u.hist_ternary_reg,
    u.request_empty,
    u.request_result,
    u.hist_read_reg,
    u.rb_res_rdata
  };
  wire [DEPTH*STAGED_W-1:0] stage_group;
  wire [(DEPTH+1)*`RQC_REC_W-1:0] fifo_group;

  assign fifo_group[DEPTH*`RQC_REC_W+:`RQC_REC_W] = u.u_fifo.u_records.g_flops.rd_data_reg;

  for (genvar k = 0; k < DEPTH; k++) begin : g_record
    assign stage_group[k*STAGED_W+:STAGED_W] = u.u_stage.entry[k];
    assign fifo_group[k*`RQC_REC_W+:`RQC_REC_W] = u.u_fifo.u_records.g_flops.mem[k];
  end

  wire [2*`RQC_STATS_COUNT_W:0] boundary_group = {
    u.u_shot_stats.target_reg, u.u_shot_stats.last_reg, u.u_shot_stats.lead_marker_reg
  };
  wire [3*2*`RQC_NUM_QUBITS-1:0] open_group = {
    u.u_shot_stats.open_states_reg, u.u_shot_stats.next_states_reg, u.u_shot_stats.push_states_reg
  };
  wire [(3+TONES)*`RQC_STATS_COUNT_W+2*`RQC_NUM_QUBITS+12:0] live_group = {
    u.u_shot_stats.popped_reg,
    u.u_shot_stats.live_counted_reg,
    u.u_shot_stats.live_lost_reg,
    u.u_shot_stats.live_excited_reg,
    u.u_shot_stats.s_states_reg,
    u.u_shot_stats.s_ternary_reg,
    u.u_shot_stats.s_partial_reg
  };
  wire [TONES*`RQC_STATS_COUNT_W-1:0] leaked_group = u.u_shot_stats.live_leaked_reg;
  wire [(3+2*TONES)*`RQC_STATS_COUNT_W-1:0] snap_group = {
    u.u_shot_stats.snap_end,
    u.u_shot_stats.snap_counted,
    u.u_shot_stats.snap_lost,
    u.u_shot_stats.snap_excited_reg,
    u.u_shot_stats.snap_leaked_reg
  };
  localparam int LINE_STATES_W = 2 * `RQC_RO_TONES;

  wire [LAG*LINE_STATES_W-1:0] lag_group[2];

  for (genvar line = 0; line < 2; line++) begin : g_lag
    for (genvar k = 0; k < LAG; k++) begin : g_entry
      assign lag_group[line][k*LINE_STATES_W+:LINE_STATES_W] =
          u.u_shot_stats.g_line[line].u_fifo.entry[k];
    end
  end

  wire [127:0] hist_group = {
    u.u_histogram.a_token_reg,
    u.u_histogram.a_bin_reg,
    u.u_histogram.a_copy_reg,
    u.u_histogram.b_token_reg,
    u.u_histogram.b_bin_reg,
    u.u_histogram.b_copy_reg,
    u.u_histogram.b_source_reg,
    u.u_histogram.b_hold_reg,
    u.u_histogram.c_token_reg,
    u.u_histogram.c_bin_reg,
    u.u_histogram.c_copy_reg,
    u.u_histogram.c_sum_reg
  };

  // Histogram banks, in flops at this size
  localparam int BANK_W = (BANK_DEPTH + 1) * `RQC_STATS_COUNT_W;

  wire [4*BANK_W-1:0] ram_group;

  for (genvar b = 0; b < 4; b++) begin : g_ram
    assign ram_group[b*BANK_W+BANK_DEPTH*`RQC_STATS_COUNT_W+:`RQC_STATS_COUNT_W] =
        u.u_histogram.g_bank[b].u_bank.g_flops.rdata_reg;

    for (genvar k = 0; k < BANK_DEPTH; k++) begin : g_word
      assign ram_group[b*BANK_W+k*`RQC_STATS_COUNT_W+:`RQC_STATS_COUNT_W] =
          u.u_histogram.g_bank[b].u_bank.g_flops.mem[k];
    end
  end

  // IQ sums of the tones with statistics
  wire [1023:0] bank_group[TONES];
  wire [255:0] fold_group[TONES];
  wire [255:0] closed_group[TONES];
  wire [255:0] snap_iq_group[TONES];

  for (genvar t = 0; t < TONES; t++) begin : g_iq
    assign bank_group[t] = {
      u.u_iq_sums.g_tone[t].g_sums.u_tone.value_i_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.value_q_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.shot_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.bank_windows_reg[0],
      u.u_iq_sums.g_tone[t].g_sums.u_tone.bank_windows_reg[1],
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[0].u_sum_i.lower_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[0].u_sum_i.upper_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[0].u_sum_i.step_up_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[0].u_sum_i.step_down_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[0].u_sum_q.lower_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[0].u_sum_q.upper_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[0].u_sum_q.step_up_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[0].u_sum_q.step_down_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[1].u_sum_i.lower_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[1].u_sum_i.upper_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[1].u_sum_i.step_up_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[1].u_sum_i.step_down_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[1].u_sum_q.lower_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[1].u_sum_q.upper_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[1].u_sum_q.step_up_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.g_bank[1].u_sum_q.step_down_reg
    };
    assign fold_group[t] = {
      u.u_iq_sums.g_tone[t].g_sums.u_tone.fold_i_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.fold_q_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.fold_windows_reg
    };
    assign closed_group[t] = {
      u.u_iq_sums.g_tone[t].g_sums.u_tone.u_closed_i.lower_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.u_closed_i.upper_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.u_closed_i.step_up_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.u_closed_q.lower_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.u_closed_q.upper_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.u_closed_q.step_up_reg,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.closed_windows_reg
    };
    assign snap_iq_group[t] = {
      u.u_iq_sums.g_tone[t].g_sums.u_tone.snap_i,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.snap_q,
      u.u_iq_sums.g_tone[t].g_sums.u_tone.snap_windows
    };
  end

  // Every gated group
  rqc_gate_held_formal #(
      .WIDTH($bits(result_group))
  ) u_result_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.result_en),
      .resets_n (rst_n && core_rst_n),
      .group    (result_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(shots_group))
  ) u_shots_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.shots_en),
      .resets_n (rst_n && core_rst_n),
      .group    (shots_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(build_group))
  ) u_build_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.build_en),
      .resets_n (rst_n && core_rst_n),
      .group    (build_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(drops_group))
  ) u_drops_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.drops_en),
      .resets_n (rst_n && core_rst_n),
      .group    (drops_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(bus_group))
  ) u_bus_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.bus_en),
      .resets_n (rst_n && core_rst_n),
      .group    (bus_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(stage_group))
  ) u_stage_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_stage.entry_en),
      .resets_n (rst_n && core_rst_n),
      .group    (stage_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(fifo_group))
  ) u_fifo_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_fifo.records_en),
      .resets_n (rst_n && core_rst_n),
      .group    (fifo_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(boundary_group))
  ) u_boundary_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_shot_stats.boundary_en),
      .resets_n (rst_n && core_rst_n),
      .group    (boundary_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(open_group))
  ) u_open_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_shot_stats.open_en),
      .resets_n (rst_n && core_rst_n),
      .group    (open_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(live_group))
  ) u_live_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_shot_stats.live_en),
      .resets_n (rst_n && core_rst_n),
      .group    (live_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(leaked_group))
  ) u_leaked_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_shot_stats.leaked_en),
      .resets_n (rst_n && core_rst_n),
      .group    (leaked_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(snap_group))
  ) u_snap_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_shot_stats.snap_en),
      .resets_n (rst_n && core_rst_n),
      .group    (snap_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(lag_group[0]))
  ) u_lag0_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_shot_stats.g_line[0].u_fifo.entry_en),
      .resets_n (rst_n && core_rst_n),
      .group    (lag_group[0])
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(lag_group[1]))
  ) u_lag1_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_shot_stats.g_line[1].u_fifo.entry_en),
      .resets_n (rst_n && core_rst_n),
      .group    (lag_group[1])
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(hist_group))
  ) u_hist_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_histogram.stage_en),
      .resets_n (rst_n && core_rst_n),
      .group    (hist_group)
  );

  rqc_gate_held_formal #(
      .WIDTH($bits(ram_group))
  ) u_ram_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.u_histogram.ram_en),
      .resets_n (rst_n && core_rst_n),
      .group    (ram_group)
  );

  for (genvar t = 0; t < TONES; t++) begin : g_iq_held
    rqc_gate_held_formal #(
        .WIDTH(1024)
    ) u_bank_held (
        .clk      (clk),
        .checking (started_reg),
        .test_mode(test_mode),
        .en       (u.u_iq_sums.g_tone[t].g_sums.u_tone.bank_en),
        .resets_n (rst_n && core_rst_n),
        .group    (bank_group[t])
    );

    rqc_gate_held_formal #(
        .WIDTH(256)
    ) u_fold_held (
        .clk      (clk),
        .checking (started_reg),
        .test_mode(test_mode),
        .en       (u.u_iq_sums.g_tone[t].g_sums.u_tone.fold_en),
        .resets_n (rst_n && core_rst_n),
        .group    (fold_group[t])
    );

    rqc_gate_held_formal #(
        .WIDTH(256)
    ) u_closed_held (
        .clk      (clk),
        .checking (started_reg),
        .test_mode(test_mode),
        .en       (u.u_iq_sums.g_tone[t].g_sums.u_tone.closed_en),
        .resets_n (rst_n && core_rst_n),
        .group    (closed_group[t])
    );

    rqc_gate_held_formal #(
        .WIDTH(256)
    ) u_snap_held (
        .clk      (clk),
        .checking (started_reg),
        .test_mode(test_mode),
        .en       (u.u_iq_sums.g_tone[t].g_sums.u_tone.snap_en),
        .resets_n (rst_n && core_rst_n),
        .group    (snap_iq_group[t])
    );
  end

  // Lead queue of the IQ sums, one gate per entry
  localparam int LEAD_W = TONES * (2 * `RQC_STATS_IQ_SUM_W + `RQC_STATS_COUNT_W);

  for (genvar k = 0; k < LAG; k++) begin : g_lead_held
    wire [LEAD_W-1:0] lead_group = u.u_iq_sums.u_lead.entry[k];

    rqc_gate_held_formal #(
        .WIDTH(LEAD_W)
    ) u_entry_held (
        .clk      (clk),
        .checking (started_reg),
        .test_mode(test_mode),
        .en       (u.u_iq_sums.u_lead.entry_en[k]),
        .resets_n (rst_n && core_rst_n),
        .group    (lead_group)
    );
  end

  // Helper: SHOT_COUNT already follows the closed count whenever the counts
  // gate may shut
  always @(posedge clk) begin
    if (started_reg) begin
      a_shot_count_settled : assert (u.shots_moved_reg || u.shot_count == u.closed);

      c_idle_shut :
      cover (rst_n && core_rst_n && !test_mode && !u.result_en && !u.shots_en && !u.bus_en &&
             !u.u_iq_sums.g_tone[0].g_sums.u_tone.bank_en && !u.u_shot_stats.live_en);
      c_lead_shut_holding :
      cover (rst_n && core_rst_n && !test_mode && u.u_iq_sums.u_lead.held_reg != '0 &&
             u.u_iq_sums.u_lead.entry_en == '0);
      c_bank_shut_holding :
      cover (rst_n && !test_mode && !u.u_iq_sums.g_tone[0].g_sums.u_tone.bank_en &&
             u.u_iq_sums.g_tone[0].g_sums.u_tone.bank_windows_reg[0] != '0);
    end
  end

endmodule
