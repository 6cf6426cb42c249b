`include "rqc_defs.vh"

// Window present stage of one feedline, with the window gap rule
//
// The arm stage lets at most one window per tone leave in a cycle, so we only
// spread each window over its tones and register it for cycle C - 8. Each
// tone counts down how many samples past the base of the checked cycle the
// next window must wait, and a window that starts earlier is muted with its
// gap flag. Every window that runs, muted or not, restarts the count.
module rqc_window_merge #(
    parameter TONES = 8
) (
    input  wire                                        clk,
    input  wire                                        core_rst_n,
    input  wire [  `RQC_ARM_DEPTH*`RQC_TL_CLASS_W-1:0] grp_class,
    input  wire [            `RQC_ARM_DEPTH*TONES-1:0] grp_pass,
    input  wire [                `RQC_ARM_DEPTH*2-1:0] grp_pos,
    input  wire [`RQC_ARM_DEPTH*`RQC_TL_PAYLOAD_W-1:0] grp_payload,
    output reg  [                           TONES-1:0] win_valid,
    output reg  [                         TONES*2-1:0] win_pos,
    output reg  [                        TONES*12-1:0] win_len,
    output reg  [                        TONES*10-1:0] win_wstart,
    output reg  [                           TONES-1:0] win_late,
    output reg  [                           TONES-1:0] win_gap,
    output reg  [                           TONES-1:0] win_first,
    output reg  [                         TONES*8-1:0] win_mask,
    output reg  [                           TONES-1:0] win_credit,
    output reg                                         marker_valid,
    output reg                                         gap_pulse,
    output reg  [                                 2:0] gap_tone
);

  localparam SLOTS = `RQC_ARM_DEPTH;
  localparam CLASS_W = `RQC_TL_CLASS_W;
  localparam PAYLOAD_W = `RQC_TL_PAYLOAD_W;
  localparam REMAIN_W = 13;
  localparam [REMAIN_W-1:0] STEP = `RQC_SAMPLES;
  localparam [11:0] LEN_MIN = `RQC_WIN_LEN_MIN;

  // A window at position p of len + 1 samples frees its tones at
  // p + len + 1 + 16 samples from the base of its cycle, which is
  // p + len + 13 from the base of the next one.
  localparam [REMAIN_W-1:0] RESTART_BIAS = 1 + `RQC_WINDOW_GAP - `RQC_SAMPLES;

  // Spread the group's windows over their tones
  reg [TONES-1:0] valid;
  reg [TONES*2-1:0] pos;
  reg [TONES*12-1:0] len;
  reg [TONES*10-1:0] wstart;
  reg [TONES-1:0] late;
  reg [TONES-1:0] first;
  reg [TONES*8-1:0] mask;
  reg [TONES-1:0] credit;
  reg marker;
  reg [CLASS_W-1:0] entry_class;
  reg [TONES-1:0] tones;
  reg [PAYLOAD_W-1:0] payload;
  reg [11:0] length;
  reg is_window;
  integer t;
  integer s;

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
    first  = {TONES{1'b0}};
    mask   = {TONES * 8{1'b0}};
    credit = {TONES{1'b0}};
    marker = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      entry_class = grp_class[s*CLASS_W+:CLASS_W];
      tones       = grp_pass[s*TONES+:TONES];
      payload     = grp_payload[s*PAYLOAD_W+:PAYLOAD_W];
      is_window   = (entry_class == `RQC_TL_CLASS_WINDOW) | (entry_class == `RQC_TL_CLASS_LATE_WIN);
      length      = payload[`RQC_EV_WIN_LEN] < LEN_MIN ? LEN_MIN : payload[`RQC_EV_WIN_LEN];
      marker      = marker | (entry_class == `RQC_TL_CLASS_MARKER);
      for (t = 0; t < TONES; t = t + 1) begin
        if (is_window && tones[t]) begin
          valid[t]         = 1'b1;
          pos[t*2+:2]      = grp_pos[s*2+:2];
          len[t*12+:12]    = length;
          wstart[t*10+:10] = payload[`RQC_EV_WIN_WSTART];
          late[t]          = entry_class == `RQC_TL_CLASS_LATE_WIN;
          first[t]         = (tones & below(t)) == {TONES{1'b0}};
          mask[t*8+:8]     = tones;
          credit[t]        = payload[`RQC_EV_WIN_CREDIT];
        end
      end
    end
  end

  // Gap rule
  reg  [REMAIN_W-1:0] remain_reg [0:TONES-1];
  reg  [REMAIN_W-1:0] remain_next[0:TONES-1];
  reg  [   TONES-1:0] gap;
  always @(*) begin
    for (t = 0; t < TONES; t = t + 1) begin
      gap[t] = valid[t] & ({{(REMAIN_W - 2) {1'b0}}, pos[t*2+:2]} < remain_reg[t]);
      if (valid[t]) begin
        remain_next[t] = {{(REMAIN_W - 2) {1'b0}}, pos[t*2+:2]} +
                         {1'b0, len[t*12+:12]} + RESTART_BIAS;
      end else if (remain_reg[t] > STEP) begin
        remain_next[t] = remain_reg[t] - STEP;
      end else begin
        remain_next[t] = {REMAIN_W{1'b0}};
      end
    end
  end

  // First gap-muted tone, for the error info
  reg [2:0] first_gap;
  always @(*) begin
    first_gap = 3'd0;
    for (t = TONES - 1; t >= 0; t = t - 1) begin
      if (gap[t]) begin
        first_gap = t[2:0];
      end
    end
  end

  integer k;
  always @(posedge clk) begin
    if (!core_rst_n) begin
      for (k = 0; k < TONES; k = k + 1) begin
        remain_reg[k] <= {REMAIN_W{1'b0}};
      end
      win_valid    <= {TONES{1'b0}};
      win_gap      <= {TONES{1'b0}};
      marker_valid <= 1'b0;
      gap_pulse    <= 1'b0;
      gap_tone     <= 3'd0;
    end else begin
      for (k = 0; k < TONES; k = k + 1) begin
        remain_reg[k] <= remain_next[k];
      end
      win_valid    <= valid;
      win_gap      <= gap;
      marker_valid <= marker;
      gap_pulse    <= |gap;
      gap_tone     <= first_gap;
    end
  end

  // Window fields are data, read only with their valid bit
  always @(posedge clk) begin
    if (|valid) begin
      win_pos    <= pos;
      win_len    <= len;
      win_wstart <= wstart;
      win_late   <= late;
      win_first  <= first;
      win_mask   <= mask;
      win_credit <= credit;
    end
  end

endmodule
