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
    .STATE_W(8 * 48 + 1)
) u_window_gate_twin (
    .clk(clk),
    .core_rst_n(core_rst_n),
    .test_mode(test_mode),
    .load(raise != '0 || is_marker || !core_rst_n || sync_clear),
    .en(limit_en),
    .gclk(limit_clk),
    .state({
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

bind rqc_window_merge rqc_window_gate_twin #(
    .STATE_W(TONES * 95)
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
      win_delay
    })
);
