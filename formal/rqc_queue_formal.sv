`include "rqc_defs.vh"

// Proof harness for one event queue: order, no loss and release timing
module rqc_queue_formal (
    input logic                    clk,
    input logic                    core_rst_n,
    input logic                    test_mode,
    input logic                    sync_clear,
    input logic                    s_valid,
    input logic [`RQC_ENTRY_W-1:0] s_entry,
    input logic [ `RQC_TIME_W-3:0] now_cycle,
    input logic [ `RQC_TIME_W-3:0] now_next,
    input logic                    arm_room,
    input logic                    tag_pick
);

  localparam int DEPTH = `RQC_QUEUE_DEPTH;
  localparam int COUNT_W = $clog2(DEPTH) + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int AGE_W = 3;

  logic                    s_ready;
  logic                    s_spare;
  logic                    rel_valid;
  logic [`RQC_ENTRY_W-1:0] rel_entry;

  // Outputs outside the proof, and the late flag outside its release task
  // verilator lint_off UNUSEDSIGNAL
  logic                    rel_late;
  logic [             3:0] rel_wait;
  logic                    idle_next;
  // verilator lint_on UNUSEDSIGNAL

  rqc_event_queue dut (
      .clk       (clk),
      .core_rst_n(core_rst_n),
      .test_mode (test_mode),
      .sync_clear(sync_clear),
      .s_valid   (s_valid),
      .s_entry   (s_entry),
      .s_ready   (s_ready),
      .s_spare   (s_spare),
      .now_next  (now_next),
      .now_high  (now_cycle[`RQC_TIME_W-3:`RQC_FORGET_LSB-2]),
      .arm_room  (arm_room),
      .rel_valid (rel_valid),
      .rel_entry (rel_entry),
      .rel_wait  (rel_wait),
      .rel_late  (rel_late),
      .idle_next (idle_next)
  );

  // Start in reset
  logic started_reg;
  logic after_reset_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg     <= 1'b1;
    after_reset_reg <= !core_rst_n;
  end

  always_comb begin
    if (!started_reg) assume (!core_rst_n);
  end

  // The time follows the timebase's next value of the cycle before, except
  // after a reset cycle
  logic [`RQC_TIME_W-3:0] now_next_reg;

  always_ff @(posedge clk) begin
    now_next_reg <= now_next;
  end

  always_comb begin
    if (started_reg && !after_reset_reg) assume (now_cycle == now_next_reg);
  end

  wire checking = started_reg && core_rst_n;

  // Scoreboard count of entries written and not yet released
  logic [COUNT_W-1:0] held_reg;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      held_reg <= '0;
    end else begin
      held_reg <= held_reg + COUNT_W'(s_valid) - COUNT_W'(rel_valid);
    end
  end

  // Issue writes only into a ready queue
  always_comb begin
    if (core_rst_n) assume (!s_valid || s_ready);
  end

  // Ready as issue works it out a cycle early, from our ready, spare and
  // release and its own write
  logic ready_ahead_reg;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      ready_ahead_reg <= 1'b0;
    end else begin
      ready_ahead_reg <= rel_valid || s_spare || (s_ready && !s_valid);
    end
  end

  // One tagged entry, chosen freely, with the count of entries ahead of it
  logic                    tag_valid_reg;
  logic [`RQC_ENTRY_W-1:0] tag_entry_reg;
  logic [     COUNT_W-1:0] tag_ahead_reg;
  logic [       AGE_W-1:0] tag_age_reg;

  wire                     tag_write = s_valid && tag_pick && !tag_valid_reg;
  wire                     tag_out = tag_valid_reg && rel_valid && tag_ahead_reg == '0;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      tag_valid_reg <= 1'b0;
    end else if (tag_write) begin
      tag_valid_reg <= 1'b1;
      tag_entry_reg <= s_entry;
      tag_ahead_reg <= held_reg - COUNT_W'(rel_valid);
      tag_age_reg   <= AGE_W'(1);
    end else if (tag_valid_reg) begin
      if (tag_out) begin
        tag_valid_reg <= 1'b0;
      end else if (rel_valid) begin
        tag_ahead_reg <= tag_ahead_reg - 1'b1;
      end
      if (tag_age_reg != '1) begin
        tag_age_reg <= tag_age_reg + 1'b1;
      end
    end
  end

  // Order and no loss
  always_ff @(posedge clk) begin
    if (checking) begin
      a_no_spurious_release : assert (!rel_valid || held_reg != '0);
      a_release_room : assert (!rel_valid || arm_room);
      a_depth : assert (held_reg <= COUNT_W'(DEPTH));
      a_ready_below_full : assert (after_reset_reg || s_ready == (held_reg < COUNT_W'(DEPTH)));
      a_spare : assert (s_spare == (held_reg < COUNT_W'(DEPTH - 1)));
      a_ready_ahead : assert (s_ready == ready_ahead_reg);
      a_tag_held : assert (!tag_valid_reg || tag_ahead_reg < held_reg);
      a_tag_in_order : assert (!tag_out || rel_entry == tag_entry_reg);
    end
  end

  // Reachability of the interesting cases
  logic rel_prev_reg;

  always_ff @(posedge clk) begin
    rel_prev_reg <= rel_valid && core_rst_n;
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      c_fill : cover (s_valid && held_reg == COUNT_W'(DEPTH - 1));
      c_release_full : cover (tag_out && held_reg == COUNT_W'(DEPTH));
      c_back_to_back : cover (rel_valid && rel_prev_reg && tag_out);
    end
  end

  // Storage state behind the scoreboard, asserted so induction can use it
  wire [COUNT_W-1:0] stages = COUNT_W'(dut.fetch_valid_reg) + COUNT_W'(dut.head_valid_reg);
  wire [  PTR_W-1:0] tag_slot = dut.rd_ptr_reg + PTR_W'(tag_ahead_reg - stages);

  always_ff @(posedge clk) begin
    if (checking) begin
      a_occupancy : assert (dut.occupancy_reg == held_reg);
      a_ram_count : assert (dut.ram_count_reg + stages == held_reg);
      a_ram_count_range : assert (dut.ram_count_reg <= COUNT_W'(DEPTH));
      a_pointers : assert (dut.wr_ptr_reg - dut.rd_ptr_reg == dut.ram_count_reg[PTR_W-1:0]);
      a_ready_reg : assert (dut.ready_reg == (!after_reset_reg && held_reg != COUNT_W'(DEPTH)));
      a_now_copy : assert (stages == '0 || dut.now_cycle_reg == now_cycle);
      if (tag_valid_reg) begin
        if (tag_ahead_reg < COUNT_W'(dut.head_valid_reg)) begin
          a_tag_head : assert (dut.head_entry_reg == tag_entry_reg);
        end else if (tag_ahead_reg < stages) begin
          a_tag_fetch : assert (dut.u_ram.g_flops.rd_data_reg == tag_entry_reg);
        end else begin
          a_tag_ram : assert (dut.u_ram.g_flops.mem[tag_slot] == tag_entry_reg);
        end
      end
    end
  end

`ifdef RQC_FORMAL_RELEASE

  localparam int CYCLE_W = `RQC_TIME_W - 2;
  localparam int TIME_LSB = `RQC_PAYLOAD_W;
  localparam logic signed [CYCLE_W-1:0] RELEASE_LEAD = `RQC_RELEASE_LEAD;
  localparam logic signed [CYCLE_W-1:0] MIN_LEAD = `RQC_MIN_LEAD;
  localparam logic signed [CYCLE_W-1:0] LAST_DELTA = 31;
  localparam int WRITE_LATENCY = 3;

  // Time steps one cycle a cycle and jumps only at an honoured SYNC, which
  // needs an empty queue
  logic [CYCLE_W-1:0] now_prev_reg;

  always_ff @(posedge clk) begin
    now_prev_reg <= now_cycle;
  end

  always_comb begin
    if (started_reg && core_rst_n && !after_reset_reg && !sync_clear) begin
      assume (now_cycle == now_prev_reg + 1'b1);
    end
    if (sync_clear) assume (held_reg == '0 && !s_valid);
  end

  // Distance of an entry's cycle from now, signed
  function automatic logic signed [CYCLE_W-1:0] lead(logic [CYCLE_W-1:0] cycle);
    return $signed(cycle - now_cycle);
  endfunction

  // A remembered time is left far behind while the timebase's bits 47:32
  // run 2 to 2^15 - 1 ahead of its own, modulo 2^16
  localparam int HIGH_W = `RQC_TIME_W - `RQC_FORGET_LSB;

  function automatic logic far_behind(logic [`RQC_TIME_W-1:0] remembered);
    logic [HIGH_W-1:0] age;
    age = now_cycle[CYCLE_W-1:CYCLE_W-HIGH_W] - remembered[`RQC_TIME_W-1:`RQC_FORGET_LSB];
    return age >= HIGH_W'(2) && age < HIGH_W'(1 << (HIGH_W - 1));
  endfunction

  // Time of the last release, forgotten at a reset or SYNC and once the
  // timebase has left it far behind, and the time last forgotten that way
  logic [`RQC_TIME_W-1:0] last_time_reg;
  logic                   last_valid_reg;
  logic [`RQC_TIME_W-1:0] lost_time_reg;
  logic                   lost_valid_reg;

  wire                    last_forget = last_valid_reg && far_behind(last_time_reg);

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      last_time_reg  <= '0;
      last_valid_reg <= 1'b0;
    end else if (rel_valid) begin
      last_time_reg  <= rel_entry[`RQC_ENTRY_W-1:TIME_LSB];
      last_valid_reg <= 1'b1;
    end else if (sync_clear) begin
      last_time_reg  <= '0;
      last_valid_reg <= 1'b0;
    end else if (last_forget) begin
      last_valid_reg <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!core_rst_n || rel_valid || sync_clear) begin
      lost_valid_reg <= 1'b0;
    end else if (last_forget) begin
      lost_time_reg  <= last_time_reg;
      lost_valid_reg <= 1'b1;
    end
  end

  // Times compare modulo 2^48
  function automatic logic earlier(logic [`RQC_TIME_W-1:0] time_a,
                                   logic [`RQC_TIME_W-1:0] time_b);
    logic [`RQC_TIME_W-1:0] distance;
    distance = time_a - time_b;
    return distance[`RQC_TIME_W-1];
  endfunction

  wire rel_marker = rel_entry[`RQC_EV_TYPE] == `RQC_EV_MARKER;
  wire signed [CYCLE_W-1:0] rel_lead = lead(rel_entry[`RQC_ENTRY_W-1:TIME_LSB+2]);
  wire rel_past = rel_lead < MIN_LEAD;
  wire [`RQC_TIME_W-1:0] rel_time = rel_entry[`RQC_ENTRY_W-1:TIME_LSB];
  wire rel_early = last_valid_reg && earlier(rel_time, last_time_reg);
  wire signed [CYCLE_W-1:0] tag_lead = lead(tag_entry_reg[`RQC_ENTRY_W-1:TIME_LSB+2]);
  wire tag_due = tag_valid_reg && tag_ahead_reg == '0 && tag_age_reg >= AGE_W'(WRITE_LATENCY)
      && tag_lead <= RELEASE_LEAD;

  // Head timing state behind the release checks
  wire [`RQC_TIME_W-1:0] head_time = dut.head_entry_reg[`RQC_ENTRY_W-1:TIME_LSB];
  wire signed [CYCLE_W-1:0] head_lead = lead(head_time[`RQC_TIME_W-1:2]);
  wire [4:0] head_delta = head_lead < 0 ? 5'd0 : head_lead > LAST_DELTA ? 5'd31 : head_lead[4:0];

  always_ff @(posedge clk) begin
    if (checking) begin
      a_release_window : assert (!rel_valid || rel_lead <= RELEASE_LEAD);
      a_due_released : assert (!(tag_due && arm_room) || rel_valid);
      a_late_rule : assert (!rel_valid || rel_late == (!rel_marker && (rel_past || rel_early)));
      c_late_by_time : cover (rel_valid && rel_late && !rel_early && !rel_marker);
      c_late_by_order : cover (rel_valid && rel_late && !rel_past);
      c_due_at_lead : cover (rel_valid && rel_lead == RELEASE_LEAD && tag_out);
      a_last_time : assert (dut.prev_time_reg == last_time_reg);
      a_last_valid : assert (dut.prev_valid_reg == last_valid_reg);
      c_order_across_wrap : cover (rel_valid && last_valid_reg && rel_time < last_time_reg
          && !rel_early && !rel_late);
      c_late_across_wrap : cover (rel_valid && last_valid_reg && rel_time > last_time_reg
          && rel_early && !rel_past && rel_late);
      c_forget : cover (last_forget && !rel_valid && !sync_clear);
      c_on_time_after_forget :
      cover (rel_valid && lost_valid_reg && earlier(
          rel_time, lost_time_reg
      ) && !rel_past && !rel_late);
      if (dut.head_valid_reg) begin
        a_head_delta : assert (dut.head_delta == head_delta);
        a_head_near : assert (dut.head_near == (head_lead <= RELEASE_LEAD));
        a_head_order : assert (dut.head_order_late_reg ==
            (last_valid_reg && earlier(head_time, last_time_reg)));
      end
    end
  end

`endif

endmodule
