// Order, loss and release assertions for one event queue
module rqc_event_queue_chk #(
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

  localparam int WRITE_LATENCY = 3;
  localparam int RELEASE_LEAD = 20;
  localparam int MIN_LEAD = 12;

  // The time, from the timebase's next value
  logic [45:0] now_cycle;

  always_ff @(posedge clk) now_cycle <= now_next;

  // Entries written and not yet released, with their write cycle
  logic   [127:0] held_entry  [$];
  longint         held_cycle  [$];
  longint         cycle_count;
  logic   [ 47:0] last_time;
  logic           last_valid;

  function automatic longint lead(logic [127:0] entry);
    logic [45:0] distance;
    distance = entry[127:82] - now_cycle;
    return longint'($signed(distance));
  endfunction

  // Times compare modulo 2^48
  function automatic logic earlier(logic [47:0] time_a, logic [47:0] time_b);
    logic [47:0] distance;
    distance = time_a - time_b;
    return distance[47];
  endfunction

  // A remembered time is forgotten once the timebase's bits 47:32 run 2 to
  // 2^15 - 1 ahead of its own, modulo 2^16
  function automatic logic far_behind(logic [47:0] remembered);
    logic [15:0] age;
    age = now_high - remembered[47:32];
    return age >= 16'd2 && age < 16'h8000;
  endfunction

  always @(posedge clk) begin
    if (!core_rst_n) begin
      held_entry.delete();
      held_cycle.delete();
      last_time   <= '0;
      last_valid  <= 1'b0;
      cycle_count <= 0;
    end else begin
      cycle_count <= cycle_count + 1;

      // Ready exactly while fewer than DEPTH entries are held
      a_ready_tracks_depth :
      assert (s_ready == (held_entry.size() < DEPTH) || cycle_count == 0)
      else $error("s_ready %0d with %0d entries held", s_ready, held_entry.size());

      // Spare exactly while two entries or more are free
      a_spare_tracks_depth :
      assert (s_spare == (held_entry.size() < DEPTH - 1))
      else $error("s_spare %0d with %0d entries held", s_spare, held_entry.size());

      if (rel_valid) begin
        a_release_window :
        assert (lead(rel_entry) <= RELEASE_LEAD)
        else $error("head released more than %0d cycles ahead", RELEASE_LEAD);
      end

      // Every release is the oldest entry, unchanged
      if (rel_valid) begin
        a_release_in_order :
        assert (held_entry.size() > 0 && held_entry[0] == rel_entry)
        else $error("queue released an entry out of order or never written");
        a_late_rule :
        assert (rel_late == (rel_entry[79:78] != 2'd3 && (lead(
            rel_entry
        ) < MIN_LEAD || (last_valid && earlier(
            rel_entry[127:80], last_time
        )))))
        else $error("late flag %0d against the late rule", rel_late);
        last_time  <= rel_entry[127:80];
        last_valid <= 1'b1;
      end else if (sync_clear) begin
        last_time  <= '0;
        last_valid <= 1'b0;
      end else if (last_valid && far_behind(last_time)) begin
        last_valid <= 1'b0;
      end
      if (rel_valid) begin
        if (held_entry.size() > 0) begin
          void'(held_entry.pop_front());
          void'(held_cycle.pop_front());
        end
      end

      // A releasable head never waits
      if (held_entry.size() > 0 && cycle_count >= held_cycle[0] + WRITE_LATENCY && lead(
              held_entry[0]
          ) <= RELEASE_LEAD && arm_room) begin
        a_release_when_due :
        assert (rel_valid)
        else $error("due queue head not released");
      end

      if (s_valid) begin
        held_entry.push_back(s_entry);
        held_cycle.push_back(cycle_count);
      end

      a_depth :
      assert (held_entry.size() <= DEPTH)
      else $error("queue holds more than %0d entries", DEPTH);
    end
  end

  // Handshake and release window
  a_write_when_ready :
  assert property (@(posedge clk) disable iff (!core_rst_n) s_valid |-> s_ready)
  else $error("write to a full queue");

  a_release_room :
  assert property (@(posedge clk) disable iff (!core_rst_n) rel_valid |-> arm_room)
  else $error("head released into a full arm stage");

endmodule

bind rqc_event_queue rqc_event_queue_chk #(
    .DEPTH(DEPTH)
) u_event_queue_chk (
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
