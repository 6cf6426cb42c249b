// Concurrent twins of the queue proof's properties and assumptions
module rqc_queue_formal_twin #(
    parameter int DEPTH = 32
) (
    input logic         clk,
    input logic         core_rst_n,
    input logic         sync_clear,
    input logic         s_valid,
    input logic [127:0] s_entry,
    input logic         s_ready,
    input logic         s_spare,
    input logic [ 45:0] now_next,
    input logic [ 15:0] now_high,
    input logic         arm_room,
    input logic         rel_valid,
    input logic [127:0] rel_entry,
    input logic         rel_late
);

  localparam logic signed [45:0] RELEASE_LEAD = 20;
  localparam logic signed [45:0] MIN_LEAD = 12;
  localparam int WRITE_LATENCY = 3;

  // The time, from the timebase's next value
  logic [45:0] now_cycle;

  always_ff @(posedge clk) now_cycle <= now_next;

  // Entries written and not yet released
  logic [5:0] held;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      held <= '0;
    end else begin
      held <= held + 6'(s_valid) - 6'(rel_valid);
    end
  end

  // Ready as issue works it out a cycle early
  logic ready_ahead;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      ready_ahead <= 1'b0;
    end else begin
      ready_ahead <= rel_valid || s_spare || (s_ready && !s_valid);
    end
  end

  // One tagged entry at a time, picked at random among the writes, with the
  // count of entries ahead of it and its age
  logic         tag_valid;
  logic [127:0] tag_entry;
  logic [  5:0] tag_ahead;
  logic [  2:0] tag_age;
  logic         tag_pick;

  always_ff @(posedge clk) begin
    tag_pick <= ($urandom_range(3) == 0);
  end

  wire tag_write = s_valid && tag_pick && !tag_valid;
  wire tag_out = tag_valid && rel_valid && tag_ahead == '0;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      tag_valid <= 1'b0;
    end else if (tag_write) begin
      tag_valid <= 1'b1;
      tag_entry <= s_entry;
      tag_ahead <= held - 6'(rel_valid);
      tag_age   <= 3'd1;
    end else if (tag_valid) begin
      if (tag_out) begin
        tag_valid <= 1'b0;
      end else if (rel_valid) begin
        tag_ahead <= tag_ahead - 1'b1;
      end
      if (tag_age != '1) begin
        tag_age <= tag_age + 1'b1;
      end
    end
  end

  // Lead of an entry's cycle over now, and the last released time with a flag
  // that is clear while nothing was released since a reset or SYNC, or once
  // the timebase's bits 47:32 run 2 to 2^15 - 1 ahead of its own
  function automatic logic signed [45:0] lead(logic [45:0] cycle);
    return $signed(cycle - now_cycle);
  endfunction

  logic [47:0] last_time;
  logic        last_valid;
  wire  [15:0] last_age = now_high - last_time[47:32];

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      last_time  <= '0;
      last_valid <= 1'b0;
    end else if (rel_valid) begin
      last_time  <= rel_entry[127:80];
      last_valid <= 1'b1;
    end else if (sync_clear) begin
      last_time  <= '0;
      last_valid <= 1'b0;
    end else if (last_age >= 16'd2 && last_age < 16'h8000) begin
      last_valid <= 1'b0;
    end
  end

  // Previous cycle, and the cycles since time last jumped, since the head's
  // distance is formed a cycle ahead
  logic        running_before;
  logic        running_longer;
  logic [45:0] now_before;
  logic [ 1:0] steady;

  always_ff @(posedge clk) begin
    running_before <= core_rst_n;
    running_longer <= running_before;
    now_before     <= now_cycle;
    if (!core_rst_n || sync_clear) begin
      steady <= '0;
    end else if (steady != '1) begin
      steady <= steady + 1'b1;
    end
  end

  wire signed [45:0] tag_lead = lead(tag_entry[127:82]);
  wire signed [45:0] rel_lead = lead(rel_entry[127:82]);
  wire tag_oldest = tag_valid && tag_ahead == '0 && tag_age >= 3'(WRITE_LATENCY);
  wire tag_due = tag_oldest && tag_lead <= RELEASE_LEAD;
  wire rel_marker = rel_entry[79:78] == 2'd3;
  wire rel_past = rel_lead < MIN_LEAD;
  wire [47:0] rel_distance = rel_entry[127:80] - last_time;
  wire rel_early = last_valid && rel_distance[47];

  // Environment the proof assumes
  a_write_when_ready :
  assert property (@(posedge clk) disable iff (!core_rst_n) s_valid |-> s_ready)
  else $error("queue written while not ready");

  // Our time comes from the timebase's next value, which skips the reset
  // value, so it is right from the second cycle after a reset. A testbench
  // that deposits a new timebase sets time_moved over the edges that see it.
  bit time_moved = 1'b0;

  a_time_steps :
  assert property (@(posedge clk) disable iff (!core_rst_n || time_moved)
      running_before && running_longer && !sync_clear |-> now_cycle == now_before + 1'b1)
  else $error("time moved without an honoured SYNC");

  a_sync_when_empty :
  assert property (@(posedge clk) disable iff (!core_rst_n) sync_clear |-> held == '0 && !s_valid)
  else $error("SYNC honoured with entries queued");

  // Order and no loss
  a_no_spurious_release :
  assert property (@(posedge clk) disable iff (!core_rst_n) rel_valid |-> held != '0)
  else $error("release from an empty queue");

  a_release_room :
  assert property (@(posedge clk) disable iff (!core_rst_n) rel_valid |-> arm_room)
  else $error("release into a full arm stage");

  a_depth :
  assert property (@(posedge clk) disable iff (!core_rst_n) held <= 6'(DEPTH))
  else $error("more than %0d entries held", DEPTH);

  a_ready_below_full :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      running_before |-> s_ready == (held < 6'(DEPTH)))
  else $error("s_ready %0d with %0d entries held", s_ready, held);

  a_spare :
  assert property (@(posedge clk) disable iff (!core_rst_n) s_spare == (held < 6'(DEPTH - 1)))
  else $error("s_spare %0d with %0d entries held", s_spare, held);

  a_ready_ahead :
  assert property (@(posedge clk) disable iff (!core_rst_n) s_ready == ready_ahead)
  else $error("s_ready %0d against the ready worked out a cycle early %0d", s_ready, ready_ahead);

  a_tag_held :
  assert property (@(posedge clk) disable iff (!core_rst_n) tag_valid |-> tag_ahead < held)
  else $error("tagged entry lost");

  a_tag_in_order :
  assert property (@(posedge clk) disable iff (!core_rst_n) tag_out |-> rel_entry == tag_entry)
  else $error("entry released out of order or changed");

  // Release timing
  a_release_window :
  assert property (@(posedge clk) disable iff (!core_rst_n) rel_valid |-> rel_lead <= RELEASE_LEAD)
  else $error("release more than %0d cycles early", RELEASE_LEAD);

  a_due_released :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      steady == '1 && tag_due && arm_room |-> rel_valid)
  else $error("due head not released");

  a_late_rule :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      rel_valid |-> rel_late == (!rel_marker && (rel_past || rel_early)))
  else $error("late flag %0d against the late rule", rel_late);

endmodule

bind rqc_event_queue rqc_queue_formal_twin #(
    .DEPTH(DEPTH)
) u_queue_formal_twin (
    .clk       (clk),
    .core_rst_n(core_rst_n),
    .sync_clear(sync_clear),
    .s_valid   (s_valid),
    .s_entry   (s_entry),
    .s_ready   (s_ready),
    .s_spare   (s_spare),
    .now_next  (now_next),
    .now_high  (now_high),
    .arm_room  (arm_room),
    .rel_valid (rel_valid),
    .rel_entry (rel_entry),
    .rel_late  (rel_late)
);
