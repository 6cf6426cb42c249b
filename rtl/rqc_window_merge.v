`include "rqc_defs.vh"

// Window present stage of one feedline
//
// The arm stage lets at most one window per tone leave in a cycle, so we only
// spread each window over its tones and register it for cycle C - 8. The gap
// tones, the shot parity and the queued cycle were fixed at release. A window
// that leaves the arm stage after its entry cycle never runs. Unless the gap
// mutes it on every tone it is late on all of them and we report it as a late
// event, and we tell the readout how many cycles after C - 8 it arrives, so
// that it can still report at the window's own end.
module rqc_window_merge #(
    parameter TONES = 8
) (
    input  wire                                            clk,
    input  wire                                            core_rst_n,
    input  wire                                            test_mode,
    input  wire [                         `RQC_TIME_W-3:0] now_cycle,
    input  wire [      `RQC_ARM_DEPTH*`RQC_TL_CLASS_W-1:0] grp_class,
    input  wire [                `RQC_ARM_DEPTH*TONES-1:0] grp_pass,
    input  wire [                    `RQC_ARM_DEPTH*2-1:0] grp_pos,
    input  wire [`RQC_ARM_DEPTH*`RQC_TL_ACQ_PAYLOAD_W-1:0] grp_payload,
    output reg  [                               TONES-1:0] win_valid,
    output reg  [                             TONES*2-1:0] win_pos,
    output reg  [                            TONES*12-1:0] win_len,
    output reg  [                            TONES*10-1:0] win_wstart,
    output reg  [                               TONES-1:0] win_late,
    output reg  [                               TONES-1:0] win_gap,
    output reg  [                               TONES-1:0] win_first,
    output reg  [                             TONES*8-1:0] win_mask,
    output reg  [                               TONES-1:0] win_credit,
    output reg  [                               TONES-1:0] win_shot,
    output reg  [                   TONES*`RQC_TIME_W-1:0] win_time,
    output reg  [             TONES*`RQC_WIN_CYCLES_W-1:0] win_delay,
    output reg                                             marker_valid,
    output reg                                             gap_pulse,
    output reg  [                                     2:0] gap_tone,
    output reg  [                                     3:0] late_count,
    output reg  [                                     2:0] late_tone
);

  localparam SLOTS = `RQC_ARM_DEPTH;
  localparam CLASS_W = `RQC_TL_CLASS_W;
  localparam PAYLOAD_W = `RQC_TL_ACQ_PAYLOAD_W;
  localparam CYCLE_W = `RQC_TIME_W - 2;
  localparam DELAY_W = `RQC_WIN_CYCLES_W;
  localparam [11:0] LEN_MIN = `RQC_WIN_LEN_MIN;

  // The group is registered in C - 9 for a window that left on time
  localparam [CYCLE_W-1:0] ON_TIME_LEAD = `RQC_ENTRY_LEAD - 1;

  // Spread the group's windows over their tones
  reg [TONES-1:0] valid;
  reg [TONES*2-1:0] pos;
  reg [TONES*12-1:0] len;
  reg [TONES*10-1:0] wstart;
  reg [TONES-1:0] late;
  reg [TONES-1:0] held_first;
  reg [TONES-1:0] gap;
  reg [TONES-1:0] first;
  reg [TONES*8-1:0] mask;
  reg [TONES-1:0] credit;
  reg [TONES-1:0] shot;
  reg [TONES*CYCLE_W-1:0] cycle;
  reg marker;
  reg [CLASS_W-1:0] entry_class;
  reg [TONES-1:0] tones;
  reg [TONES-1:0] gap_tones;
  reg [TONES*DELAY_W-1:0] delay;
  reg [PAYLOAD_W-1:0] payload;
  reg [11:0] length;
  reg is_window;
  integer t;
  integer s;
  integer d;

  // Cycles after C - 8 at which each slot's window arrives, saturated. It is
  // worked out per slot, beside the class decode, so that the subtraction is
  // not behind the spread over tones.
  reg [CYCLE_W-1:0] behind;
  reg [SLOTS*DELAY_W-1:0] slot_delay;
  reg [CLASS_W-1:0] slot_class;
  reg [PAYLOAD_W-1:0] slot_payload;
  reg [TONES-1:0] slot_gap;
  reg [TONES-1:0] slot_open;
  reg [SLOTS-1:0] slot_held;
  reg [SLOTS-1:0] slot_late;
  wire [CYCLE_W-1:0] on_time_cycle = now_cycle + ON_TIME_LEAD;

  always @(*) begin
    for (d = 0; d < SLOTS; d = d + 1) begin
      behind = now_cycle + ON_TIME_LEAD - grp_payload[d*PAYLOAD_W+`RQC_TL_WIN_CYCLE_LSB+:CYCLE_W];
      slot_delay[d*DELAY_W+:DELAY_W] = (behind >= {{(CYCLE_W - DELAY_W) {1'b0}}, {DELAY_W{1'b1}}}) ?
          {DELAY_W{1'b1}} : behind[DELAY_W-1:0];

      // A window held past its entry cycle is late unless the gap mutes it
      // on every tone. One late at release was already counted there. The
      // hold is found by an equality compare, which is shorter than the
      // subtraction above.
      slot_class = grp_class[d*CLASS_W+:CLASS_W];
      slot_payload = grp_payload[d*PAYLOAD_W+:PAYLOAD_W];
      slot_gap = slot_payload[`RQC_TL_WIN_GAP];
      slot_open = grp_pass[d*TONES+:TONES] & ~slot_gap;
      slot_held[d] = (slot_class == `RQC_TL_CLASS_WINDOW) &&
          (slot_payload[`RQC_TL_WIN_CYCLE] != on_time_cycle) && (slot_open != {TONES{1'b0}});
      slot_late[d] = (slot_class == `RQC_TL_CLASS_LATE_WIN) || slot_held[d];
    end
  end

  // Held windows of the group, and the oldest one for LATE_INFO
  reg [3:0] held_count;
  reg [SLOTS-1:0] held_oldest;

  always @(*) begin
    held_count  = 4'd0;
    held_oldest = slot_held & ~(slot_held -{{(SLOTS - 1) {1'b0}}, 1'b1});
    for (d = 0; d < SLOTS; d = d + 1) begin
      held_count = held_count + {3'd0, slot_held[d]};
    end
  end

  // Tones below a tone, to find a window's first tone
  function [TONES-1:0] below;
    input integer tone;
    integer bit_index;
    begin
      below = {TONES{1'b0}};
      for (bit_index = 0; bit_index < TONES; bit_index = bit_index + 1) begin
        below[bit_index] = bit_index < tone;
      end
    end
  endfunction

  always @(*) begin
    valid  = {TONES{1'b0}};
    pos    = {TONES * 2{1'b0}};
    len    = {TONES * 12{1'b0}};
    wstart = {TONES * 10{1'b0}};
    late   = {TONES{1'b0}};
    held_first = {TONES{1'b0}};
    gap    = {TONES{1'b0}};
    first  = {TONES{1'b0}};
    mask   = {TONES * 8{1'b0}};
    credit = {TONES{1'b0}};
    shot   = {TONES{1'b0}};
    cycle  = {TONES * CYCLE_W{1'b0}};
    delay  = {TONES * DELAY_W{1'b0}};
    marker = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      entry_class = grp_class[s*CLASS_W+:CLASS_W];
      tones       = grp_pass[s*TONES+:TONES];
      payload     = grp_payload[s*PAYLOAD_W+:PAYLOAD_W];
      gap_tones   = payload[`RQC_TL_WIN_GAP];
      is_window   = (entry_class == `RQC_TL_CLASS_WINDOW) | (entry_class == `RQC_TL_CLASS_LATE_WIN);
      length      = payload[`RQC_EV_WIN_LEN] < LEN_MIN ? LEN_MIN : payload[`RQC_EV_WIN_LEN];
      marker      = marker | (entry_class == `RQC_TL_CLASS_MARKER);
      for (t = 0; t < TONES; t = t + 1) begin
        if (is_window && tones[t]) begin
          valid[t]                  = 1'b1;
          pos[t*2+:2]               = grp_pos[s*2+:2];
          len[t*12+:12]             = length;
          wstart[t*10+:10]          = payload[`RQC_EV_WIN_WSTART];
          late[t]                   = slot_late[s];
          gap[t]                    = gap_tones[t];
          first[t]                  = (tones & below(t)) == {TONES{1'b0}};
          held_first[t]             = held_oldest[s] && first[t];
          mask[t*8+:8]              = tones;
          credit[t]                 = payload[`RQC_EV_WIN_CREDIT];
          shot[t]                   = payload[`RQC_TL_WIN_SHOT];
          cycle[t*CYCLE_W+:CYCLE_W] = payload[`RQC_TL_WIN_CYCLE];
          delay[t*DELAY_W+:DELAY_W] = slot_delay[s*DELAY_W+:DELAY_W];
        end
      end
    end
  end

  // First gap-muted tone, for the error info
  reg [TONES-1:0] gap_valid;
  reg [2:0] first_gap;

  always @(*) begin
    gap_valid = valid & gap;
    first_gap = 3'd0;
    for (t = TONES - 1; t >= 0; t = t - 1) begin
      if (gap_valid[t]) begin
        first_gap = t[2:0];
      end
    end
  end

  // First tone of the oldest held window, whose win_time goes to LATE_INFO
  reg [2:0] first_held;

  always @(*) begin
    first_held = 3'd0;
    for (t = 0; t < TONES; t = t + 1) begin
      if (held_first[t]) begin
        first_held = first_held | t[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      win_valid    <= {TONES{1'b0}};
      win_gap      <= {TONES{1'b0}};
      marker_valid <= 1'b0;
      gap_pulse    <= 1'b0;
      gap_tone     <= 3'd0;
      late_count   <= 4'd0;
    end else begin
      win_valid    <= valid;
      win_gap      <= gap_valid;
      marker_valid <= marker;
      gap_pulse    <= |gap_valid;
      gap_tone     <= first_gap;
      late_count   <= held_count;
    end
  end

  // Window fields are data, read only with their valid bit. They sit behind a
  // gate that opens only for a load, because they would otherwise take the
  // free clock in every idle cycle.
  wire fields_en = |valid;
  wire fields_clk;

  rqc_clock_gate u_fields_gate (
      .clk    (clk),
      .en     (fields_en),
      .test_en(test_mode),
      .gclk   (fields_clk)
  );

  always @(posedge fields_clk) begin
    if (fields_en) begin
      win_pos    <= pos;
      win_len    <= len;
      win_wstart <= wstart;
      win_late   <= late;
      win_first  <= first;
      win_mask   <= mask;
      win_credit <= credit;
      win_shot   <= shot;
      win_delay  <= delay;
      late_tone  <= first_held;
      for (t = 0; t < TONES; t = t + 1) begin
        win_time[t*`RQC_TIME_W+:`RQC_TIME_W] <= {cycle[t*CYCLE_W+:CYCLE_W], pos[t*2+:2]};
      end
    end
  end

endmodule
