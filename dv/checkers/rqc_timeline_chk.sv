// Timebase, lane-input and status assertions for the timeline
module rqc_timeline_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          core_rst_n,
    input logic [  23:0] s_q_valid,
    input logic [  23:0] s_q_ready,
    input logic [  23:0] s_q_spare,
    input logic [  23:0] s_q_release,
    input logic [  47:0] epoch,
    input logic [  47:0] timebase,
    input logic          sync_clear_pulse,
    input logic          sync_clear_next,
    input logic          sync_done_pulse,
    input logic [  31:0] tone_pulse_valid,
    input logic [  31:0] tone_phase_valid,
    input logic [2047:0] tone_phase_inc,
    input logic [  15:0] flux_pulse_valid,
    input logic [  15:0] win_valid,
    input logic [  15:0] win_first,
    input logic [ 127:0] win_mask,
    input logic [   1:0] marker_valid,
    input logic [  23:0] lane_wake_next,
    input logic [  23:0] lane_wake,
    input logic [  23:0] lane_start,
    input logic          timeline_empty,
    input logic          rb_tl_req,
    input logic          rb_tl_ack,
    input logic [  15:0] err_set,
    input logic          err_info_pulse
);

  localparam int ERR_UNRESOLVED = 4;
  localparam int ERR_REPLACED = 7;
  localparam int ERR_WINDOW_GAP = 12;
  localparam int ERR_SYNC_DONE = 13;

  // What each lane's inputs carry in this cycle
  logic [23:0] carries;
  logic [23:0] starts;
  always_comb begin
    for (int l = 0; l < 4; l++) begin
      carries[l] = |tone_pulse_valid[4*l+:4] | |tone_phase_valid[4*l+:4];
      starts[l]  = |tone_pulse_valid[4*l+:4];
    end
    for (int l = 0; l < 2; l++) begin
      carries[4+l]  = |tone_pulse_valid[16+8*l+:8] | |tone_phase_valid[16+8*l+:8];
      starts[4+l]   = |tone_pulse_valid[16+8*l+:8];
      carries[22+l] = |win_valid[8*l+:8] | marker_valid[l];
      starts[22+l]  = |win_valid[8*l+:8];
    end
    for (int c = 0; c < 16; c++) begin
      carries[6+c] = flux_pulse_valid[c];
      starts[6+c]  = flux_pulse_valid[c];
    end
  end

  // Timebase steps by four unless a SYNC loads the epoch. A testbench that
  // deposits a new timebase, to stand for a long idle, sets time_moved over
  // the edges that see the jump.
  bit time_moved = 1'b0;

  a_timebase_step :
  assert property (@(posedge clk) disable iff (!rst_n || time_moved) !sync_clear_pulse && $past(
      rst_n
  ) |-> timebase == $past(
      timebase
  ) + 48'd4)
  else $error("timebase did not step by four");

  a_sync_load :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && sync_clear_pulse |-> timebase == {$past(
      epoch[47:2]
  ), 2'b00})
  else $error("SYNC did not load the epoch");

  // The tone lines register the accumulator clear from its early copy
  a_sync_clear_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> sync_clear_pulse == $past(
      sync_clear_next
  ))
  else $error("SYNC clear copy out of step");

  // SYNC_DONE leaves on sync_done_pulse alone
  a_sync_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_done_pulse == sync_clear_pulse && !err_set[ERR_SYNC_DONE])
  else $error("SYNC pulses disagree");

  // Wake exactly while the lane inputs carry an event
  a_wake_matches :
  assert property (@(posedge clk) disable iff (!rst_n) lane_wake == carries)
  else $error("lane_wake %h against lane inputs %h", lane_wake, carries);

  a_start_matches :
  assert property (@(posedge clk) disable iff (!rst_n) lane_start == starts)
  else $error("lane_start %h against started pulses and windows %h", lane_start, starts);

  // The next wake and the next ready, worked out a cycle early the way the
  // power manager and issue do it
  logic [23:0] wake_ahead;
  logic [23:0] ready_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n || !core_rst_n) begin
      wake_ahead  <= '0;
      ready_ahead <= '0;
    end else begin
      wake_ahead  <= lane_wake_next;
      ready_ahead <= s_q_release | s_q_spare | (s_q_ready & ~s_q_valid);
    end
  end

  a_wake_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) lane_wake == wake_ahead)
  else $error("lane_wake %h against lane_wake_next of the cycle before %h", lane_wake, wake_ahead);

  a_ready_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) s_q_ready == ready_ahead)
  else $error("s_q_ready %h against the ready worked out a cycle early %h", s_q_ready, ready_ahead);

  // Zero increments where no phase update falls
  for (genvar t = 0; t < 32; t++) begin : g_phase_zero
    a_phase_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      !tone_phase_valid[t] |-> tone_phase_inc[64*t+:64] == '0)
    else $error("increment on tone %0d without phase_valid", t);
  end

  // A window's first tone is in its mask and below every other one
  for (genvar q = 0; q < 16; q++) begin : g_window_first
    a_window_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      win_valid[q] |-> win_mask[8*q+(q%8)] && (win_first[q] == ((win_mask[8*q+:8] & ((8'd1 << (q%8)) - 8'd1)) == 8'd0)))
    else $error("window on readout tone %0d with a wrong mask or first flag", q);
  end

  // Nothing presented once the timeline reports empty
  a_empty_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) timeline_empty |-> lane_wake == '0)
  else $error("lane inputs while the timeline is empty");

  // Handshakes
  a_queue_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) (s_q_valid & ~s_q_ready) == '0)
  else $error("write to a queue that is not ready");

  a_rb_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_tl_req |=> rb_tl_ack)
  else $error("register bus request not acknowledged in one cycle");

  a_rb_no_stray_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && rb_tl_ack |-> $past(
      rb_tl_req
  ))
  else $error("register bus acknowledge without a request");

  a_info_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_info_pulse |-> err_set[ERR_UNRESOLVED] || err_set[ERR_REPLACED] || err_set[ERR_WINDOW_GAP])
  else $error("err_info_pulse without its event");

endmodule

bind rqc_timeline rqc_timeline_chk u_timeline_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_rst_n      (core_rst_n),
    .s_q_valid       (s_q_valid),
    .s_q_ready       (s_q_ready),
    .s_q_spare       (s_q_spare),
    .s_q_release     (s_q_release),
    .epoch           (epoch),
    .timebase        (timebase),
    .sync_clear_pulse(sync_clear_pulse),
    .sync_clear_next (sync_clear_next),
    .sync_done_pulse (sync_done_pulse),
    .tone_pulse_valid(tone_pulse_valid),
    .tone_phase_valid(tone_phase_valid),
    .tone_phase_inc  (tone_phase_inc),
    .flux_pulse_valid(flux_pulse_valid),
    .win_valid       (win_valid),
    .win_first       (win_first),
    .win_mask        (win_mask),
    .marker_valid    (marker_valid),
    .lane_wake_next  (lane_wake_next),
    .lane_wake       (lane_wake),
    .lane_start      (lane_start),
    .timeline_empty  (timeline_empty),
    .rb_tl_req       (rb_tl_req),
    .rb_tl_ack       (rb_tl_ack),
    .err_set         (err_set),
    .err_info_pulse  (err_info_pulse)
);
