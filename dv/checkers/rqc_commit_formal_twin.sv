// Concurrent twins of the commit proof's properties on the calibration bank
module rqc_commit_formal_twin #(
    parameter int FILTER_CHANNELS = 16,
    parameter int FILTER_W = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rb_cal_req,
    input logic                       rb_cal_ack,
    input logic                       rb_we,
    input logic [               19:0] rb_addr,
    input logic [               63:0] rb_wdata,
    input logic [                7:0] rb_wstrb,
    input logic                       commit_pending,
    input logic                       core_running,
    input logic                       issue_at_shot,
    input logic                       timeline_drained,
    input logic                       copy_busy,
    input logic                       commit_done_pulse,
    input logic [               15:0] version,
    input logic [             4111:0] active_values,
    input logic [             1023:0] tone_freq,
    input logic [             1023:0] tone_freq_active,
    input logic                       tone_freq_load,
    input logic                       active_write,
    input logic [                7:0] active_addr,
    input logic                       shadow_write,
    input logic                       entry_check,
    input logic                       entry_match,
    input logic                       filter_write,
    input logic                       deriving,
    input logic                       derive_write,
    input logic [FILTER_CHANNELS-1:0] dirty,
    input logic [FILTER_CHANNELS-1:0] filter_settling,
    input logic [       FILTER_W-1:0] filter_values,
    input logic [FILTER_CHANNELS-1:0] filter_load
);

  localparam int COPY_CYCLES = 257;
  localparam int ENTRIES = 256;

  // Checks start with the first reset, since state before it is random
  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  // Filter writes decoded from the bus, as in the proof
  wire [10:0] offset = rb_addr[10:0];
  wire [10:0] filter_offset = offset - 11'h200;
  wire in_filter = offset >= 11'h200 && offset < 11'h600 && filter_offset[5:3] != 3'd7
      && 32'(filter_offset[9:6]) < FILTER_CHANNELS;
  wire section_write = filter_write && in_filter && filter_offset[5:3] >= 3'd3;
  logic [FILTER_CHANNELS-1:0] dirty_set;

  always_comb begin
    for (int c = 0; c < FILTER_CHANNELS; c++) begin
      dirty_set[c] = filter_write && in_filter && filter_offset[9:6] == 4'(c);
    end
  end

  wire [FILTER_CHANNELS-1:0] dirty_now = dirty | dirty_set;
  wire filter_hold = deriving || section_write || |(dirty_now & filter_settling);

  // Previous cycle, and the copy cycle: 1 in the first copy_busy cycle, 257
  // in the last
  wire start_rule = commit_pending && timeline_drained && (!core_running || issue_at_shot)
      && !filter_hold;

  logic running_before;
  logic [15:0] version_before;
  logic [4111:0] active_before;
  logic [1023:0] freq_before;
  logic [FILTER_W-1:0] filter_before;
  logic [FILTER_CHANNELS-1:0] dirty_before;
  logic [FILTER_CHANNELS-1:0] dirty_at_start;
  logic busy_before;
  logic done_before;
  logic start_before;
  logic [8:0] copy_count;

  always @(posedge clk) begin
    running_before <= rst_n;
    version_before <= version;
    active_before  <= active_values;
    freq_before    <= tone_freq;
    filter_before  <= filter_values;
    dirty_before   <= dirty_now;
    busy_before    <= copy_busy;
    done_before    <= commit_done_pulse;
    start_before   <= start_rule;
    if (!rst_n || !copy_busy) begin
      copy_count <= '0;
    end else begin
      copy_count <= copy_count + 1'b1;
    end
  end

  wire [8:0] copy_index = copy_busy ? copy_count + 1'b1 : '0;
  wire       copy_start = running_before && copy_busy && !busy_before;

  always @(posedge clk) begin
    if (copy_start) begin
      dirty_at_start <= dirty_before;
    end
  end

  // Register bus: one access outstanding, fields stable until the acknowledge
  logic        outstanding;
  logic [92:0] request_fields;

  wire  [92:0] fields = {rb_we, rb_addr, rb_wdata, rb_wstrb};

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (rb_cal_req) begin
      outstanding <= 1'b1;
    end else if (rb_cal_ack) begin
      outstanding <= 1'b0;
    end
    if (rb_cal_req) begin
      request_fields <= fields;
    end
  end

  wire waiting = outstanding && !rb_cal_ack;

  // Environment the proof assumes
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) rb_cal_req |-> !waiting)
  else $error("second register bus request before the acknowledge");

  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) waiting |-> fields == request_fields)
  else $error("register bus fields changed before the acknowledge");

  // Version and copy window
  a_version_at_done :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      running_before && version != version_before |-> commit_done_pulse)
  else $error("version changed outside commit_done_pulse");

  a_version_step :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      running_before && commit_done_pulse |-> version == version_before + 1'b1)
  else $error("version did not step by one");

  a_done_ends_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      running_before |-> commit_done_pulse == (busy_before && !copy_busy))
  else $error("commit_done_pulse not at the end of the copy");

  a_copy_window :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      copy_start |-> copy_busy [* COPY_CYCLES] ##1 !copy_busy)
  else $error("copy_busy not high for exactly %0d cycles", COPY_CYCLES);

  // Start rule
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      copy_start |-> start_before && !done_before)
  else $error("copy started outside the start rule");

  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      start_rule && !copy_busy && !commit_done_pulse |=> copy_busy)
  else $error("start rule met but no copy started");

  // The active copy changes only inside the copy
  a_registers_at_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      running_before && active_values != active_before |-> copy_index == 9'd2)
  else $error("active registers changed outside the copy's first cycle");

  // The frequency output leads the active registers by one cycle
  a_frequency_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      running_before |-> tone_freq_active == freq_before)
  else $error("active frequencies differ from the frequency output of the cycle before");

  a_frequency_load :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      tone_freq_load == (copy_index == 9'd1))
  else $error("tone_freq_load outside the copy's first cycle");

  a_table_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      copy_start |=> active_write [* ENTRIES] ##1 !active_write)
  else $error("active table not written in the last %0d copy cycles", ENTRIES);

  a_table_order :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      active_write |-> copy_index >= 9'd2 && active_addr == 8'(copy_index - 9'd2))
  else $error("active entry %0d written out of order", active_addr);

  a_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) copy_busy |-> !shadow_write)
  else $error("shadow copy written during the copy");

  // Filters: the copy takes a finished derivation, the dirty channels clear
  // in the start cycle and each of them gets one load pulse, in S + 2
  a_filter_at_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      running_before && filter_values != filter_before |-> copy_index == 9'd2)
  else $error("active filter settings changed outside the copy's first cycle");

  a_derived_before_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) copy_busy |-> !deriving && !derive_write)
  else $error("derivation running during the copy");

  a_dirty_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) copy_busy |-> dirty == '0)
  else $error("dirty channels left set by the copy");

  a_load_at_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      copy_start |=> filter_load == dirty_at_start)
  else $error("filter_load in S + 2 is not the channels dirty at the start");

  a_load_only_at_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      filter_load != '0 |-> copy_index == 9'd2)
  else $error("filter_load outside S + 2");

  // The new version is the shadow copy
  a_entry_copied :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
      entry_check && active_write |-> entry_match)
  else $error("active entry %0d differs from the shadow entry", active_addr);

endmodule

bind rqc_calib_bank rqc_commit_formal_twin #(
    .FILTER_CHANNELS(FILTER_CHANNELS),
    .FILTER_W($bits(
        {filter_enable, filter_taps, filter_on, filter_coef_a, filter_coef_b, filter_tap_sum}
    ))
) u_commit_formal_twin (
    .clk(clk),
    .rst_n(rst_n),
    .rb_cal_req(rb_cal_req),
    .rb_cal_ack(rb_cal_ack),
    .rb_we(rb_we),
    .rb_addr(rb_addr),
    .rb_wdata(rb_wdata),
    .rb_wstrb(rb_wstrb),
    .commit_pending(commit_pending),
    .core_running(core_running),
    .issue_at_shot(issue_at_shot),
    .timeline_drained(timeline_drained),
    .copy_busy(copy_busy),
    .commit_done_pulse(commit_done_pulse),
    .version(version),
    .active_values({
      u_regs.tone_freq_active,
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
    }),
    .tone_freq(tone_freq),
    .tone_freq_active(u_regs.tone_freq_active),
    .tone_freq_load(tone_freq_load),
    .active_write(u_table.u_active_ram.cs && u_table.u_active_ram.we),
    .active_addr(u_table.u_active_ram.addr),
    .shadow_write(u_regs.wr_en || (u_table.u_shadow_ram.cs && u_table.u_shadow_ram.we)),
`ifdef RQC_RAM_MACROS
    .entry_check(1'b0),
    .entry_match(1'b0),
`else
    .entry_check(1'b1),
    .entry_match(u_table.u_active_ram.wdata == u_table.u_shadow_ram.g_flops.mem[u_table.wr_ptr_reg]),
`endif
    .filter_write(u_filter.wr_en),
    .deriving(u_filter.deriving),
    .derive_write(u_filter.derive_write),
    .dirty(u_filter.dirty_reg),
    .filter_settling(filter_settling),
    .filter_values({
      filter_enable, filter_taps, filter_on, filter_coef_a, filter_coef_b, filter_tap_sum
    }),
    .filter_load(filter_load)
);
