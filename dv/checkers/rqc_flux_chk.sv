// Assertions on the flux channel, bound into every instance

module rqc_flux_channel_chk (
    input logic        lane_clk,
    input logic        core_rst_n,
    input logic        ram_cs,
    input logic        ram_we,
    input logic [ 7:0] ram_addr,
    input logic        host_hit,
    input logic [ 3:0] queue_valid_reg,
    input logic        issue,
    input logic        old_read,
    input logic        accept,
    input logic        new_second,
    input logic        play_active_reg,
    input logic [ 3:0] due_live,
    input logic [31:0] due_word,
    input logic [ 3:0] env_live_reg,
    input logic [63:0] env_reg,
    input logic [63:0] gain_reg,
    input logic        active
);

  localparam int DEPTH = 6;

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

  // The read queue never overflows
  a_queue_room :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n) ($countones(
      queue_valid_reg
  ) - int'(issue) + int'(old_read) + int'(accept) + int'(new_second)) <= 4)
  else $error("flux channel: read queue overflow");

  // Every sample the select stage takes comes from one of the kept reads
  for (genvar k = 0; k < 4; k++) begin : g_position
    a_word_held :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n) due_live[k] |-> word_held(
        due_word[k*8+:8], seen, seen_valid
    ))
    else $error("flux channel: select position %0d lost its envelope word", k);

    a_idle_operands :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n)
        !env_live_reg[k] |-> (env_reg[k*16+:16] == 0 && gain_reg[k*16+:16] == 0))
    else $error("flux channel: idle position %0d has non-zero multiplier operands", k);
  end

  // The host only reaches the RAM while nothing plays
  a_host_idle :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n)
      host_hit |-> (!play_active_reg && queue_valid_reg == 4'b0))
  else $error("flux channel: host access while a pulse plays");

  // Reads only for queued words or the host
  a_read_needed :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n)
      ram_cs |-> (host_hit || queue_valid_reg[0]))
  else $error("flux channel: chip select without a request");

  // Nothing is left in flight once the channel reports idle
  a_idle_empty :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n)
      !active |-> (queue_valid_reg == 4'b0 && env_live_reg == 4'b0 && !play_active_reg))
  else $error("flux channel: idle with work in flight");

endmodule

bind rqc_flux_channel rqc_flux_channel_chk u_chk (
    .lane_clk       (lane_clk),
    .core_rst_n     (core_rst_n),
    .ram_cs         (ram_cs),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr),
    .host_hit       (host_hit),
    .queue_valid_reg(queue_valid_reg),
    .issue          (issue),
    .old_read       (old_read),
    .accept         (accept),
    .new_second     (new_second),
    .play_active_reg(play_active_reg),
    .due_live       (due_live),
    .due_word       (due_word),
    .env_live_reg   (env_live_reg),
    .env_reg        (env_reg),
    .gain_reg       (gain_reg),
    .active         (active)
);
