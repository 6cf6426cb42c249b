`include "rqc_defs.vh"

// Proof harness for commit atomicity in the calibration bank. Two filter
// channels are enough to show that one channel's tail never holds up a
// commit that leaves it alone.
module rqc_commit_formal #(
    parameter int FILTER_CHANNELS = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rb_cal_req,
    input logic                       rb_we,
    input logic [`RQC_AXI_ADDR_W-1:0] rb_addr,
    input logic [               63:0] rb_wdata,
    input logic [                7:0] rb_wstrb,
    input logic                       commit_pending,
    input logic                       core_running,
    input logic                       issue_at_shot,
    input logic                       timeline_drained,
    input logic                       op_rd_en,
    input logic [                7:0] op_rd_addr,
    input logic [                7:0] entry_pick,
    input logic [FILTER_CHANNELS-1:0] filter_settling
);

  localparam int COPY_CYCLES = `RQC_OP_DEPTH + 1;
  localparam int INDEX_W = 9;
  localparam int ACTIVE_W = `RQC_NUM_TONES * 48 + `RQC_NUM_FLUX * 32 + `RQC_NUM_QUBITS * 129;
  localparam int SECTIONS = `RQC_FILTER_SECTIONS;
  localparam int FILTER_W = FILTER_CHANNELS * (1 + `RQC_FILTER_TAPS * 16 + SECTIONS
      + SECTIONS * 8 * `RQC_FILTER_A_W + SECTIONS * 4 * `RQC_FILTER_B_W + `RQC_FILTER_TAP_SUM_W);

  logic                                                  rb_cal_ack;
  logic                                                  copy_busy;
  logic                                                  commit_done_pulse;
  logic [                            `RQC_VERSION_W-1:0] version;

  // Outputs outside the proof
  // verilator lint_off UNUSEDSIGNAL
  logic [                                          63:0] rb_cal_rdata;
  logic [                           `RQC_OP_ENTRY_W-1:0] op_rd_data;
  // verilator lint_on UNUSEDSIGNAL

  logic [                         `RQC_NUM_TONES*32-1:0] tone_freq;
  logic                                                  tone_freq_load;
  logic [                         `RQC_NUM_TONES*16-1:0] tone_amp;
  logic [                          `RQC_NUM_FLUX*16-1:0] flux_scale;
  logic [                          `RQC_NUM_FLUX*16-1:0] flux_offset;
  logic [                        `RQC_NUM_QUBITS*16-1:0] disc_cos;
  logic [                        `RQC_NUM_QUBITS*16-1:0] disc_sin;
  logic [                        `RQC_NUM_QUBITS*32-1:0] disc_thr;
  logic [                           `RQC_NUM_QUBITS-1:0] disc_mode;
  logic [                        `RQC_NUM_QUBITS*16-1:0] disc2_cos;
  logic [                        `RQC_NUM_QUBITS*16-1:0] disc2_sin;
  logic [                        `RQC_NUM_QUBITS*32-1:0] disc2_thr;
  logic [                           FILTER_CHANNELS-1:0] filter_enable;
  logic [       FILTER_CHANNELS*`RQC_FILTER_TAPS*16-1:0] filter_taps;
  logic [                  FILTER_CHANNELS*SECTIONS-1:0] filter_on;
  logic [FILTER_CHANNELS*SECTIONS*8*`RQC_FILTER_A_W-1:0] filter_coef_a;
  logic [FILTER_CHANNELS*SECTIONS*4*`RQC_FILTER_B_W-1:0] filter_coef_b;
  logic [                           FILTER_CHANNELS-1:0] filter_load;
  logic [     FILTER_CHANNELS*`RQC_FILTER_TAP_SUM_W-1:0] filter_tap_sum;

  rqc_calib_bank #(
      .FILTER_CHANNELS(FILTER_CHANNELS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_mode        (1'b0),
      .rb_cal_req       (rb_cal_req),
      .rb_we            (rb_we),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_wstrb         (rb_wstrb),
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
  logic was_running_reg;

  initial begin
    started_reg     = 1'b0;
    was_running_reg = 1'b0;
  end

  always @(posedge clk) begin
    started_reg     <= 1'b1;
    was_running_reg <= started_reg && rst_n;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Register bus: one access outstanding, fields stable until the acknowledge
  logic                       outstanding_reg;
  logic                       request_we_reg;
  logic [`RQC_AXI_ADDR_W-1:0] request_addr_reg;
  logic [               63:0] request_wdata_reg;
  logic [                7:0] request_wstrb_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
    end else if (rb_cal_req) begin
      outstanding_reg <= 1'b1;
    end else if (rb_cal_ack) begin
      outstanding_reg <= 1'b0;
    end
    if (rb_cal_req) begin
      request_we_reg    <= rb_we;
      request_addr_reg  <= rb_addr;
      request_wdata_reg <= rb_wdata;
      request_wstrb_reg <= rb_wstrb;
    end
  end

  wire waiting = outstanding_reg && !rb_cal_ack;

  always_comb begin
    assume (!rb_cal_req || !waiting);
    if (waiting) begin
      assume (rb_we == request_we_reg && rb_addr == request_addr_reg);
      assume (rb_wdata == request_wdata_reg && rb_wstrb == request_wstrb_reg);
    end
  end

  // One opcode-table entry, chosen freely and held
  logic [7:0] entry_reg;

  always_ff @(posedge clk) begin
    entry_reg <= entry_pick;
  end

  always_comb begin
    if (started_reg) assume (entry_pick == entry_reg);
  end

  // Filter writes, decoded here from the bus: a write performed in this
  // cycle to channel c's FILTER, TAPS or SECTION rows, and to a SECTION row
  wire filter_write = dut.u_filter.wr_en;
  wire [10:0] offset = rb_addr[10:0];
  wire [10:0] filter_offset = offset - 11'h200;
  wire in_filter = offset >= 11'h200 && offset < 11'h600 && filter_offset[5:3] != 3'd7;
  wire section_write = filter_write && in_filter && filter_offset[5:3] >= 3'd3
      && 32'(filter_offset[9:6]) < FILTER_CHANNELS;
  logic [FILTER_CHANNELS-1:0] dirty_set;

  always_comb begin
    for (int c = 0; c < FILTER_CHANNELS; c++) begin
      dirty_set[c] = filter_write && in_filter && filter_offset[9:6] == 4'(c);
    end
  end

  wire [FILTER_CHANNELS-1:0] dirty_now = dut.u_filter.dirty_reg | dirty_set;
  wire filter_hold = dut.u_filter.deriving || section_write || |(dirty_now & filter_settling);

  // Active values and the start rule
  // The frequencies are taken from the active registers, because the
  // frequency output runs a cycle ahead of them.
  wire [`RQC_NUM_TONES*32-1:0] freq_active = dut.u_regs.tone_freq_active;
  wire [ACTIVE_W-1:0] active_values = {
    freq_active,
    tone_amp,
    flux_scale,
    flux_offset,
    disc_cos,
    disc_sin,
    disc_thr,
    disc_mode,
    disc2_cos,
    disc2_sin,
    disc2_thr
  };
  wire [FILTER_W-1:0] filter_values = {
    filter_enable, filter_taps, filter_on, filter_coef_a, filter_coef_b, filter_tap_sum
  };
  wire start_rule = commit_pending && timeline_drained && (!core_running || issue_at_shot)
      && !filter_hold;

  // Previous cycle
  logic [ACTIVE_W-1:0] active_prev_reg;
  logic [`RQC_NUM_TONES*32-1:0] freq_prev_reg;
  logic [FILTER_W-1:0] filter_prev_reg;
  logic [FILTER_CHANNELS-1:0] dirty_prev_reg;
  logic [FILTER_CHANNELS-1:0] dirty_start_reg;
  logic [`RQC_VERSION_W-1:0] version_prev_reg;
  logic busy_prev_reg;
  logic done_prev_reg;
  logic start_rule_prev_reg;
  logic [INDEX_W-1:0] busy_count_reg;

  always_ff @(posedge clk) begin
    active_prev_reg <= active_values;
    freq_prev_reg   <= tone_freq;
    filter_prev_reg <= filter_values;
    dirty_prev_reg  <= dirty_now;
    if (copy_busy && !busy_prev_reg) begin
      dirty_start_reg <= dirty_prev_reg;
    end
    version_prev_reg    <= version;
    busy_prev_reg       <= copy_busy;
    done_prev_reg       <= commit_done_pulse;
    start_rule_prev_reg <= start_rule;
    if (!rst_n || !copy_busy) begin
      busy_count_reg <= '0;
    end else begin
      busy_count_reg <= busy_count_reg + 1'b1;
    end
  end

  // Copy cycle: 1 in the first copy_busy cycle, 257 in the last
  wire [INDEX_W-1:0] copy_index = copy_busy ? busy_count_reg + 1'b1 : '0;
  wire checking = was_running_reg && rst_n;

  // Active and shadow storage
  wire active_write = dut.u_table.u_active_ram.cs && dut.u_table.u_active_ram.we;
  wire [7:0] active_addr = dut.u_table.u_active_ram.addr;
  wire shadow_write = dut.u_table.u_shadow_ram.cs && dut.u_table.u_shadow_ram.we;
  wire [`RQC_OP_ENTRY_W-1:0] active_entry = dut.u_table.u_active_ram.g_flops.mem[entry_reg];
  wire [`RQC_OP_ENTRY_W-1:0] shadow_entry = dut.u_table.u_shadow_ram.g_flops.mem[entry_reg];

  // Version, copy window and start rule
  always_ff @(posedge clk) begin
    if (checking) begin
      a_version_at_done : assert (version == version_prev_reg || commit_done_pulse);
      a_version_step : assert (!commit_done_pulse || version == version_prev_reg + 1'b1);
      a_done_ends_copy : assert (commit_done_pulse == (busy_prev_reg && !copy_busy));
      a_copy_length : assert (copy_index <= INDEX_W'(COPY_CYCLES));
      a_copy_full : assert (!commit_done_pulse || busy_count_reg == INDEX_W'(COPY_CYCLES));
      a_start_allowed :
      assert (!(copy_busy && !busy_prev_reg) || (start_rule_prev_reg && !done_prev_reg));
      a_start_taken :
      assert (!(start_rule_prev_reg && !busy_prev_reg && !done_prev_reg) || copy_busy);
    end
  end

  // The active copy changes only inside the copy, and the shadow copy holds
  always_ff @(posedge clk) begin
    if (checking) begin
      a_registers_at_copy : assert (active_values == active_prev_reg || copy_index == INDEX_W'(2));
      a_frequency_ahead : assert (freq_active == freq_prev_reg);
      a_frequency_load : assert (tone_freq_load == (copy_index == INDEX_W'(1)));
      a_table_in_copy : assert (active_write == (copy_index >= INDEX_W'(2)));
      a_table_order : assert (!active_write || active_addr == 8'(copy_index - INDEX_W'(2)));
      a_shadow_table_held : assert (!(shadow_write && copy_busy));
      a_shadow_registers_held : assert (!(dut.u_regs.wr_en && copy_busy));
    end
  end

  // Filters: the copy takes a finished derivation, the dirty channels clear
  // in the start cycle and each of them gets one load pulse, in S + 2
  always_ff @(posedge clk) begin
    if (checking) begin
      a_filter_at_copy : assert (filter_values == filter_prev_reg || copy_index == INDEX_W'(2));
      a_derived_before_copy :
      assert (!(copy_busy && (dut.u_filter.deriving || dut.u_filter.derive_write)));
      a_dirty_cleared : assert (!copy_busy || dut.u_filter.dirty_reg == '0);
      a_load_at_copy : assert (filter_load == (copy_index == INDEX_W'(2) ? dirty_start_reg : '0));
      a_load_stage :
      assert (dut.u_filter.load_reg == (copy_index == INDEX_W'(1) ? dirty_prev_reg : '0));
      c_load : cover (|filter_load);
      c_other_settling : cover (copy_busy && !busy_prev_reg && |filter_settling);
    end
  end

  // The new version is the shadow copy
  wire entry_copied = copy_index >= INDEX_W'(entry_reg) + INDEX_W'(3) || commit_done_pulse;

  always_ff @(posedge clk) begin
    if (checking) begin
      a_entry_copied : assert (!entry_copied || active_entry == shadow_entry);
    end
  end

  // Copy sequencer state behind the checks, asserted so induction can use it
  wire                       reading = dut.u_table.reading_reg;
  wire                       writing = dut.u_table.writing_reg;
  wire [                7:0] read_ptr = dut.u_table.rd_ptr_reg;
  wire [                7:0] write_ptr = dut.u_table.wr_ptr_reg;
  wire [`RQC_OP_ENTRY_W-1:0] shadow_read = dut.u_table.u_shadow_ram.g_flops.rdata_reg;

  always_ff @(posedge clk) begin
    if (checking) begin
      a_count_restart : assert (busy_prev_reg || busy_count_reg == '0);
      a_reading : assert (reading == (copy_busy && copy_index <= INDEX_W'(`RQC_OP_DEPTH)));
      a_read_ptr : assert (!reading || read_ptr == 8'(copy_index - 1'b1));
      a_writing : assert (writing == (copy_index >= INDEX_W'(2)));
      a_write_ptr : assert (!writing || write_ptr == 8'(copy_index - INDEX_W'(2)));
      a_done_reg : assert (dut.done_pulse_reg == (busy_prev_reg && !copy_busy));
      a_shadow_read :
      assert (!writing || shadow_read == dut.u_table.u_shadow_ram.g_flops.mem[write_ptr]);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (checking) begin
      c_start : cover (copy_busy && !busy_prev_reg);
      c_write_held : cover (copy_busy && dut.pending_reg && rb_we);
      c_done : cover (commit_done_pulse);
    end
  end

endmodule
