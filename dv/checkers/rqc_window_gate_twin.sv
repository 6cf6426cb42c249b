`include "rqc_defs.vh"

// Gate twin for the window release and window merge stages of the timeline:
// the gate opens for every load, and nothing behind it changes while it is
// shut

module rqc_window_gate_twin #(
    parameter int STATE_W = 1
) (
    input logic               clk,
    input logic               core_rst_n,
    input logic               test_mode,
    input logic               load,
    input logic               en,
    input logic               gclk,
    input logic [STATE_W-1:0] state
);

  logic seen_reset;
  logic checking;
  logic pass_before;

  rqc_gated_clock_chk u_edges (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .gclk      (gclk),
      .pass      (en | test_mode),
      .seen_reset(seen_reset),
      .passed    (pass_before),
      .checking  (checking)
  );

  a_window_gate_load :
  assert property (@(posedge clk) disable iff (!seen_reset) load |-> en)
  else $error("window stage load with its gate shut");

  a_window_gate_held :
  assert property (@(posedge clk) disable iff (!checking) !pass_before |-> $stable(state))
  else $error("window stage changed behind a shut gate");

endmodule

bind rqc_window_release rqc_window_gate_twin #(
    .STATE_W(8 * 48 + 9)
) u_window_gate_twin (
    .clk(clk),
    .core_rst_n(core_rst_n),
    .test_mode(test_mode),
    .load(raise != '0 || is_marker || !core_rst_n || sync_clear),
    .en(limit_en),
    .gclk(limit_clk),
    .state({
      limit_valid_reg,
      limit_reg[7],
      limit_reg[6],
      limit_reg[5],
      limit_reg[4],
      limit_reg[3],
      limit_reg[2],
      limit_reg[1],
      limit_reg[0],
      shot_reg
    })
);

// Forgotten gap limits of the window release
module rqc_window_limit_chk (
    input logic                     clk,
    input logic                     core_rst_n,
    input logic                     sync_clear,
    input logic [             15:0] now_high,
    input logic                     rel_valid,
    input logic [              1:0] rel_type,
    input logic [`RQC_RO_TONES-1:0] rel_tones,
    input logic [             47:0] limit_reg      [`RQC_RO_TONES],
    input logic [`RQC_RO_TONES-1:0] limit_valid_reg,
    input logic                     limit_en
);

  // A tone's limit is forgotten once the timebase's bits 47:32 run 2 to
  // 2^15 - 1 ahead of its own. The gate must open for that, and from the
  // next cycle on the tone has no earlier window unless a window of its own
  // was released in that cycle.
  for (genvar t = 0; t < `RQC_RO_TONES; t++) begin : g_tone
    wire [15:0] age = now_high - limit_reg[t][47:32];
    wire far_behind = limit_valid_reg[t] && age >= 16'd2 && age < 16'h8000;
    wire own_window = rel_valid && rel_type == `RQC_EV_WINDOW && rel_tones[t];

    a_limit_forget :
    assert property (@(posedge clk) disable iff (!core_rst_n) far_behind |-> limit_en)
    else $error("window release: tone %0d forgets its limit with the gate shut", t);

    a_limit_forgotten :
    assert property (@(posedge clk) disable iff (!core_rst_n)
        far_behind && !own_window && !sync_clear |=> !limit_valid_reg[t])
    else $error("window release: tone %0d kept a limit the timebase left far behind", t);
  end

endmodule

bind rqc_window_release rqc_window_limit_chk u_window_limit_chk (
    .clk            (clk),
    .core_rst_n     (core_rst_n),
    .sync_clear     (sync_clear),
    .now_high       (now_high),
    .rel_valid      (rel_valid),
    .rel_type       (rel_type),
    .rel_tones      (rel_tones),
    .limit_reg      (limit_reg),
    .limit_valid_reg(limit_valid_reg),
    .limit_en       (limit_en)
);

bind rqc_window_merge rqc_window_gate_twin #(
    .STATE_W(TONES * 95 + 3)
) u_window_gate_twin (
    .clk(clk),
    .core_rst_n(core_rst_n),
    .test_mode(test_mode),
    .load(valid != '0),
    .en(fields_en),
    .gclk(fields_clk),
    .state({
      win_pos,
      win_len,
      win_wstart,
      win_late,
      win_first,
      win_mask,
      win_credit,
      win_shot,
      win_time,
      win_delay,
      late_tone
    })
);

// Fields presented by the window merge
module rqc_window_fields_chk #(
    parameter int TONES = 8
) (
    input logic                               clk,
    input logic                               core_rst_n,
    input logic [                TONES*2-1:0] pos,
    input logic [               TONES*12-1:0] len,
    input logic [               TONES*10-1:0] wstart,
    input logic [                  TONES-1:0] late,
    input logic [                  TONES-1:0] first,
    input logic [                TONES*8-1:0] mask,
    input logic [                  TONES-1:0] credit,
    input logic [                  TONES-1:0] shot,
    input logic [  TONES*(`RQC_TIME_W-2)-1:0] cycle,
    input logic [TONES*`RQC_WIN_CYCLES_W-1:0] delay,
    input logic [                  TONES-1:0] win_valid,
    input logic [                TONES*2-1:0] win_pos,
    input logic [               TONES*12-1:0] win_len,
    input logic [               TONES*10-1:0] win_wstart,
    input logic [                  TONES-1:0] win_late,
    input logic [                  TONES-1:0] win_first,
    input logic [                TONES*8-1:0] win_mask,
    input logic [                  TONES-1:0] win_credit,
    input logic [                  TONES-1:0] win_shot,
    input logic [      TONES*`RQC_TIME_W-1:0] win_time,
    input logic [TONES*`RQC_WIN_CYCLES_W-1:0] win_delay
);

  localparam int TIME_W = `RQC_TIME_W;
  localparam int CYCLE_W = `RQC_TIME_W - 2;
  localparam int DELAY_W = `RQC_WIN_CYCLES_W;
  localparam int FIELD_W = 2 + 12 + 10 + 1 + 1 + 8 + 1 + 1 + TIME_W + DELAY_W;

  // Presented fields of each tone against those decided in the cycle before
  for (genvar t = 0; t < TONES; t++) begin : g_tone
    wire [FIELD_W-1:0] presented = {
      win_pos[t*2+:2],
      win_len[t*12+:12],
      win_wstart[t*10+:10],
      win_late[t],
      win_first[t],
      win_mask[t*8+:8],
      win_credit[t],
      win_shot[t],
      win_time[t*TIME_W+:TIME_W],
      win_delay[t*DELAY_W+:DELAY_W]
    };
    wire [FIELD_W-1:0] decided = {
      pos[t*2+:2],
      len[t*12+:12],
      wstart[t*10+:10],
      late[t],
      first[t],
      mask[t*8+:8],
      credit[t],
      shot[t],
      cycle[t*CYCLE_W+:CYCLE_W],
      pos[t*2+:2],
      delay[t*DELAY_W+:DELAY_W]
    };

    logic [FIELD_W-1:0] decided_reg;

    always @(posedge clk) begin
      decided_reg <= decided;
    end

    a_window_current :
    assert property (@(posedge clk) disable iff (!core_rst_n)
        win_valid[t] |-> presented == decided_reg)
    else $error("window merge: tone %0d presented with stale fields", t);
  end

endmodule

bind rqc_window_merge rqc_window_fields_chk #(
    .TONES(TONES)
) u_window_fields_chk (
    .clk       (clk),
    .core_rst_n(core_rst_n),
    .pos       (pos),
    .len       (len),
    .wstart    (wstart),
    .late      (late),
    .first     (first),
    .mask      (mask),
    .credit    (credit),
    .shot      (shot),
    .cycle     (cycle),
    .delay     (delay),
    .win_valid (win_valid),
    .win_pos   (win_pos),
    .win_len   (win_len),
    .win_wstart(win_wstart),
    .win_late  (win_late),
    .win_first (win_first),
    .win_mask  (win_mask),
    .win_credit(win_credit),
    .win_shot  (win_shot),
    .win_time  (win_time),
    .win_delay (win_delay)
);
