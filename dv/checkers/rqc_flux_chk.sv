// Assertions on the flux channel, bound into every instance

module rqc_flux_channel_chk (
    input logic        lane_clk,
    input logic        core_rst_n,
    input logic        ram_cs,
    input logic        ram_we,
    input logic [ 7:0] ram_addr,
    input logic        host_hit,
    input logic [ 1:0] fetch_valid_reg,
    input logic        issue,
    input logic [ 1:0] push_count,
    input logic        accept,
    input logic        play_active_reg,
    input logic [ 3:0] plan_live_reg,
    input logic [ 3:0] plan_late_reg,
    input logic [31:0] plan_word_reg,
    input logic [ 3:0] pick_live_reg,
    input logic [ 3:0] pick_new_reg,
    input logic [ 3:0] pick_late_reg,
    input logic [63:0] pick_sample_reg,
    input logic [63:0] pick_gain_reg,
    input logic [ 3:0] scaled_live_reg,
    input logic        active
);

  localparam int DEPTH = 3;

  // Our own record of the last reads, packed so that the assertion samples it
  // like any other operand
  logic [DEPTH*8-1:0] seen;
  logic [  DEPTH-1:0] seen_valid;

  always_ff @(posedge lane_clk) begin
    if (!core_rst_n) begin
      seen_valid <= '0;
    end else if (ram_cs && !ram_we) begin
      seen <= {seen[(DEPTH-1)*8-1:0], ram_addr};
      seen_valid <= {seen_valid[DEPTH-2:0], 1'b1};
    end
  end

  function automatic logic word_held(input logic [7:0] word, input logic [DEPTH*8-1:0] recent,
                                     input logic [DEPTH-1:0] valid);
    logic hit;
    hit = 1'b0;
    for (int d = 0; d < DEPTH; d++) hit |= valid[d] && recent[d*8+:8] == word;
    return hit;
  endfunction

  // The fetch queue never overflows
  a_fetch_room :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n) ((accept ? 0 : $countones(
      fetch_valid_reg
  ) - int'(issue)) + int'(push_count)) <= 2)
  else $error("flux channel: fetch queue overflow");

  for (genvar k = 0; k < 4; k++) begin : g_position
    // Every sample the pick stage takes comes from one of the last reads
    a_word_held :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n)
        plan_live_reg[k] && !plan_late_reg[k] |-> word_held(
        plan_word_reg[k*8+:8], seen, seen_valid
    ))
    else $error("flux channel: pick position %0d lost its envelope word", k);

    // A late word is read in the pick cycle, so the scale stage finds it on
    // the RAM output
    a_word_late :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n)
        plan_live_reg[k] && plan_late_reg[k] |->
        (ram_cs && !ram_we && ram_addr == plan_word_reg[k*8+:8]))
    else $error("flux channel: late word of position %0d not read in time", k);

    a_idle_operands :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n)
        !pick_live_reg[k] |-> (pick_sample_reg[k*16+:16] == 0 && pick_gain_reg[k*16+:16] == 0 &&
        !pick_new_reg[k] && !pick_late_reg[k]))
    else $error("flux channel: idle position %0d has non-zero multiplier operands", k);
  end

  // The host only reaches the RAM while nothing plays
  a_host_idle :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n)
      host_hit |-> (!play_active_reg && !accept && fetch_valid_reg == 2'b0))
  else $error("flux channel: host access while a pulse plays");

  // Reads only for a new pulse, fetched words or the host
  a_read_needed :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n)
      ram_cs |-> (host_hit || accept || fetch_valid_reg[0]))
  else $error("flux channel: chip select without a request");

  // Nothing is left in flight once the channel reports idle
  a_idle_empty :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n)
      !active |-> (fetch_valid_reg == 2'b0 && plan_live_reg == 4'b0 && pick_live_reg == 4'b0 &&
      scaled_live_reg == 4'b0 && !play_active_reg))
  else $error("flux channel: idle with work in flight");

endmodule

bind rqc_flux_channel rqc_flux_channel_chk u_chk (
    .lane_clk       (lane_clk),
    .core_rst_n     (core_rst_n),
    .ram_cs         (ram_cs),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr),
    .host_hit       (host_hit),
    .fetch_valid_reg(fetch_valid_reg),
    .issue          (issue),
    .push_count     (push_count),
    .accept         (accept),
    .play_active_reg(play_active_reg),
    .plan_live_reg  (plan_live_reg),
    .plan_late_reg  (plan_late_reg),
    .plan_word_reg  (plan_word_reg),
    .pick_live_reg  (pick_live_reg),
    .pick_new_reg   (pick_new_reg),
    .pick_late_reg  (pick_late_reg),
    .pick_sample_reg(pick_sample_reg),
    .pick_gain_reg  (pick_gain_reg),
    .scaled_live_reg(scaled_live_reg),
    .active         (active)
);
