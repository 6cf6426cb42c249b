// Assertions on the tone player, mixer and line, bound into every instance

module rqc_tone_player_chk (
    input logic        lane_clk,
    input logic        rst_n,
    input logic        core_rst_n,
    input logic [ 1:0] bank_cs,
    input logic [ 1:0] bank_we,
    input logic [ 7:0] bank_addr_0,
    input logic [ 7:0] bank_addr_1,
    input logic [ 1:0] host_hit,
    input logic [ 1:0] std_cs_reg,
    input logic [ 1:0] new_want,
    input logic [ 1:0] prefetch_cs,
    input logic        old_read,
    input logic [ 8:0] old_last_word,
    input logic        play_active_reg,
    input logic [ 3:0] select_live_reg,
    input logic [35:0] select_word_reg,
    input logic [ 3:0] env_live_reg,
    input logic [63:0] env_i_reg,
    input logic [63:0] env_q_reg,
    input logic [63:0] gain_reg,
    input logic [ 3:0] read_live_reg
);

  // Our own record of the last three reads of each bank, packed so that the
  // assertion samples it like any other operand
  logic [23:0] seen_0;
  logic [23:0] seen_1;
  logic [ 2:0] seen_valid_0;
  logic [ 2:0] seen_valid_1;

  always_ff @(posedge lane_clk) begin
    if (!core_rst_n) begin
      seen_valid_0 <= '0;
      seen_valid_1 <= '0;
    end else begin
      if (bank_cs[0] && !bank_we[0]) begin
        seen_0 <= {seen_0[15:0], bank_addr_0};
        seen_valid_0 <= {seen_valid_0[1:0], 1'b1};
      end
      if (bank_cs[1] && !bank_we[1]) begin
        seen_1 <= {seen_1[15:0], bank_addr_1};
        seen_valid_1 <= {seen_valid_1[1:0], 1'b1};
      end
    end
  end

  function automatic logic word_held(input logic [8:0] word, input logic [23:0] seen,
                                     input logic [2:0] valid);
    logic hit;
    hit = 1'b0;
    for (int d = 0; d < 3; d++) hit |= valid[d] && (seen[d*8+:8] == word[8:1]);
    return hit;
  endfunction

  // Every sample the select stage takes comes from one of the last three reads
  for (genvar k = 0; k < 4; k++) begin : g_position
    a_word_held :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n) select_live_reg[k] |-> word_held(
        select_word_reg[k*9+:9],
        select_word_reg[k*9] ? seen_1 : seen_0,
        select_word_reg[k*9] ? seen_valid_1 : seen_valid_0
    ))
    else $error("tone player: select position %0d lost its envelope word", k);

    // Operand isolation of the gain multiplier
    a_idle_operands :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n)
        !env_live_reg[k] |-> (env_i_reg[k*16+:16] == 0 && env_q_reg[k*16+:16] == 0 &&
                              gain_reg[k*16+:16] == 0))
    else $error("tone player: idle position %0d has non-zero multiplier operands", k);
  end

  // A deferred word of a new pulse never meets the running pulse's read
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_no_bank_clash :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n)
        !(new_want[b] && !prefetch_cs[b] && old_read && old_last_word[0] == b[0]))
    else $error("tone player: two reads queued for bank %0d", b);
  end

  // Every bank read other than the host's delivers a word that a live
  // position of the select stage takes. A prefetch is taken two cycles later
  // and a registered read one cycle later, which may be after the pulse has
  // stopped playing, so the check follows the word and not the pulse state.
  function automatic logic word_used(input logic [7:0] addr, input logic bank,
                                     input logic [3:0] live, input logic [35:0] words);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < 4; k++) hit |= live[k] && (words[k*9+:9] == {addr, bank});
    return hit;
  endfunction

  for (genvar b = 0; b < 2; b++) begin : g_use
    logic       read_last;
    logic [7:0] read_last_addr;
    logic       read_due;
    logic [7:0] read_due_addr;

    always_ff @(posedge lane_clk) begin
      if (!core_rst_n) begin
        read_last <= 1'b0;
        read_due  <= 1'b0;
      end else begin
        read_last <= bank_cs[b] && !bank_we[b] && !host_hit[b];
        read_last_addr <= b ? bank_addr_1 : bank_addr_0;
        read_due <= read_last && !word_used(read_last_addr, b[0], select_live_reg, select_word_reg);
        read_due_addr <= read_last_addr;
      end
    end

    a_read_used :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n) read_due |-> word_used(
        read_due_addr, b[0], select_live_reg, select_word_reg
    ))
    else $error("tone player: bank %0d read a word that no position takes", b);

    // The RAM output still holds the word read in the cycle before
    a_no_repeat_read :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n)
        read_last && bank_cs[b] && !bank_we[b] && !host_hit[b] |->
        (b ? bank_addr_1 : bank_addr_0) != read_last_addr)
    else $error("tone player: bank %0d read the word of the cycle before again", b);
  end

  // The host only reaches the banks while nothing plays
  a_host_idle :
  assert property (@(posedge lane_clk) disable iff (!core_rst_n)
      (|host_hit) |-> (!play_active_reg && std_cs_reg == 2'b00 && read_live_reg == 4'b0))
  else $error("tone player: host access while a pulse plays");

endmodule

module rqc_tone_mix_chk #(
    parameter int TONES = 4
) (
    input logic                lane_clk,
    input logic                core_rst_n,
    input logic [ TONES*4-1:0] scaled_valid,
    input logic [TONES*80-1:0] scaled_i,
    input logic [TONES*80-1:0] scaled_q
);

  // The complex multipliers see u of zero on every position that plays
  // nothing
  for (genvar l = 0; l < TONES * 4; l++) begin : g_lane
    a_idle_u_zero :
    assert property (@(posedge lane_clk) disable iff (!core_rst_n)
        !scaled_valid[l] |-> (scaled_i[l*20+:20] == 0 && scaled_q[l*20+:20] == 0))
    else $error("tone mix: idle position %0d has a non-zero scaled envelope", l);
  end

endmodule

module rqc_tone_synth_line_chk (
    input logic         clk,
    input logic         core_rst_n,
    input logic         busy,
    input logic [127:0] dac_data,
    input logic         sat_pulse
);

  // An idle line holds zero on its DAC bus, so it can stay gated
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!core_rst_n) !busy |-> dac_data == 128'd0)
  else $error("tone synthesis: DAC bus not zero while the line is idle");

  a_sat_idle :
  assert property (@(posedge clk) disable iff (!core_rst_n) !busy |-> !sat_pulse)
  else $error("tone synthesis: saturation reported while idle");

endmodule

bind rqc_tone_player rqc_tone_player_chk u_chk (
    .lane_clk       (lane_clk),
    .rst_n          (rst_n),
    .core_rst_n     (core_rst_n),
    .bank_cs        (bank_cs),
    .bank_we        (bank_we),
    .bank_addr_0    (bank_addr[0]),
    .bank_addr_1    (bank_addr[1]),
    .host_hit       (host_hit),
    .std_cs_reg     (std_cs_reg),
    .new_want       (new_want),
    .prefetch_cs    (prefetch_cs),
    .old_read       (old_read),
    .old_last_word  (old_last_word),
    .play_active_reg(play_active_reg),
    .select_live_reg(select_live_reg),
    .select_word_reg(select_word_reg),
    .env_live_reg   (env_live_reg),
    .env_i_reg      (env_i_reg),
    .env_q_reg      (env_q_reg),
    .gain_reg       (gain_reg),
    .read_live_reg  (read_live_reg)
);

bind rqc_tone_synth rqc_tone_synth_line_chk u_chk (
    .clk       (clk),
    .core_rst_n(core_rst_n),
    .busy      (busy),
    .dac_data  (dac_data),
    .sat_pulse (sat_pulse)
);

// Gate of the line's frequency copy
bind rqc_tone_synth rqc_gate_group_chk #(
    .WIDTH(TONES * 32)
) u_freq_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (freq_en),
    .gclk     (freq_clk),
    .request  (tone_freq_load || !rst_n),
    .words    ('{freq_reg})
);

bind rqc_tone_mix rqc_tone_mix_chk #(
    .TONES(TONES)
) u_chk (
    .lane_clk    (lane_clk),
    .core_rst_n  (core_rst_n),
    .scaled_valid(scaled_valid),
    .scaled_i    (scaled_i),
    .scaled_q    (scaled_q)
);
