// Bound checkers of the readout: window spacing, result timing, host access,
// weight reads, operand isolation, the states reported, the feedline's busy
// and marker bookkeeping and the frequency copy

module rqc_acq_tone_chk (
    input logic         clk,
    input logic         core_rst_n,
    input logic         start,
    input logic [  1:0] win_pos,
    input logic [  1:0] win_last_pos,
    input logic [ 10:0] win_cycles,
    input logic [  9:0] win_wstart,
    input logic         pend_valid,
    input logic         phase_active,
    input logic         read_active,
    input logic         shift_valid,
    input logic         host_req,
    input logic         ram_cs,
    input logic         ram_we,
    input logic [  7:0] ram_addr,
    input logic         kernel_sum_valid,
    input logic [127:0] weights,
    input logic         result_token,
    input logic [  1:0] desc_head,
    input logic [  1:0] desc_tail,
    input logic         busy
);

  default clocking cb @(posedge clk);
  endclocking

  // The window gap rule keeps a running window's start clear of the last one
  a_spacing :
  assert property (disable iff (!core_rst_n) start |-> !pend_valid);
  a_desc_room :
  assert property (disable iff (!core_rst_n) start |-> desc_tail - desc_head != 2'd3);
  a_desc_pop :
  assert property (disable iff (!core_rst_n) result_token |-> desc_tail != desc_head);

  // Host access only while the tone is idle
  a_host_idle :
  assert property (disable iff (!core_rst_n)
      host_req |-> !(pend_valid || phase_active || read_active || shift_valid));

  // The RAM is selected for host accesses and window reads only
  a_ram_cs :
  assert property (disable iff (!core_rst_n) ram_cs |-> host_req || read_active);
  a_ram_we :
  assert property (disable iff (!core_rst_n) ram_we |-> host_req);

  // Idle kernel multipliers see zero weights
  a_weights_idle :
  assert property (disable iff (!core_rst_n) !kernel_sum_valid |-> weights == 0);

  // Busy covers every window from capture to report
  a_busy :
  assert property (disable iff (!core_rst_n)
      (pend_valid || phase_active || read_active || result_token) |-> busy);

  // A window reads each RAM word that holds one of its weights exactly once,
  // in order, and no other. Weights past 1,023 repeat weight 1,023, so the
  // last word in use is that of weight min(m0 + N - 1, 1023).
  typedef struct {
    int next;
    int last;
  } words_t;
  words_t reads[$];

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      reads.delete();
    end else begin
      if (ram_cs && !host_req) begin
        a_read_window :
        assert (reads.size() != 0)
        else $error("weight read with no window");
        if (reads.size() != 0) begin
          a_read_in_use :
          assert (int'(ram_addr) == reads[0].next && reads[0].next <= reads[0].last)
          else $error("weight word %0d read, word %0d expected", ram_addr, reads[0].next);
          reads[0].next = reads[0].next + 1;
        end
      end
      if ($fell(read_active) && reads.size() != 0) begin
        a_read_all :
        assert (reads[0].next == reads[0].last + 1)
        else $error("window read words up to %0d of %0d", reads[0].next - 1, reads[0].last);
        void'(reads.pop_front());
      end
      if (start) begin
        automatic int first_weight = int'(win_wstart);
        automatic int samples = 4 * int'(win_cycles) + int'(win_last_pos) - int'(win_pos) + 1;
        automatic int last_weight = first_weight + samples - 1;
        reads.push_back('{next: first_weight / 4,
                        last: (last_weight > 1023 ? 1023 : last_weight) / 4});
      end
    end
  end

  // A window captured in cycle E reports in E + 16 + J, where J counts its
  // ADC cycles after the first. The lane clock runs throughout, so we count
  // its edges.
  int due[$];

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      due.delete();
    end else begin
      automatic bit reported = 0;
      foreach (due[i]) begin
        due[i] = due[i] - 1;
      end
      if (due.size() != 0 && due[0] == 0) begin
        a_report :
        assert (result_token)
        else $error("window result missing in its report cycle");
        reported = 1;
        void'(due.pop_front());
      end
      a_report_due :
      assert (!result_token || reported)
      else $error("window result out of its report cycle");
      if (start) begin
        due.push_back(16 + int'(win_cycles));
      end
    end
  end

endmodule

module rqc_acq_sample_chk (
    input logic        clk,
    input logic        kernel_sum_valid,
    input logic        kernel_valid,
    input logic        product_valid,
    input logic [17:0] cos_gated,
    input logic [17:0] sin_gated,
    input logic [18:0] sin_negated,
    input logic [17:0] kernel_i_reg,
    input logic [17:0] kernel_q_reg,
    input logic [23:0] adc_gated
);

  default clocking cb @(posedge clk);
  endclocking

  // The sample has no reset, so we start checking once the tokens are known
  logic [1:0] started = 2'b00;

  always_ff @(posedge clk) begin
    started <= {started[0], 1'b1};
  end

  // Idle multipliers see zero operands
  a_kernel_idle :
  assert property (disable iff (!started[1])
      !kernel_valid |=> kernel_i_reg == 0 && kernel_q_reg == 0);
  a_adc_idle :
  assert property (!product_valid |-> adc_gated == 0);
  a_trig_idle :
  assert property (disable iff (!started[1])
      !kernel_sum_valid |-> cos_gated == 0 && sin_gated == 0 && sin_negated == 0);

endmodule

module rqc_discriminator_chk (
    input logic        clk,
    input logic        load,
    input logic        rotate,
    input logic        join_products,
    input logic        three_state,
    input logic        three_state_reg,
    input logic [31:0] i_gated,
    input logic [31:0] q_gated,
    input logic [15:0] cos_gated,
    input logic [15:0] sin_inverted,
    input logic [31:0] i2_gated,
    input logic [31:0] q2_gated,
    input logic [15:0] cos2_gated,
    input logic [15:0] sin2_inverted,
    input logic [15:0] cos2_operand,
    input logic [15:0] sin2_operand,
    input logic [31:0] threshold2_operand,
    input logic [34:0] e1,
    input logic [34:0] e2,
    input logic [35:0] e3,
    input logic        bit_out,
    input logic        leaked_out
);

  default clocking cb @(posedge clk);
  endclocking

  // The state is checked in the cycle after the join, when the tone reports it
  logic decided = 1'b0;

  always_ff @(posedge clk) decided <= join_products;

  // Rotation multipliers see zero operands outside the rotate cycle, and the
  // second line's also in two-state mode
  a_rotate_idle :
  assert property (!rotate |-> i_gated == 0 && q_gated == 0 && cos_gated == 0 && sin_inverted == 0);
  a_rotate2_idle :
  assert property (!(rotate && three_state_reg) |-> i2_gated == 0 && q2_gated == 0 &&
      cos2_gated == 0 && sin2_inverted == 0);

  // The second line's operands change only at a load, and a two-state window
  // loads them as zero
  a_line2_two_state :
  assert property (load |=> three_state_reg || (cos2_operand == 0 && sin2_operand == 0 &&
      threshold2_operand == 0));

  // The mode of a window is the one it loaded with
  logic mode_seen;
  logic mode_valid = 1'b0;

  always_ff @(posedge clk) begin
    if (load) begin
      mode_seen  <= three_state;
      mode_valid <= 1'b1;
    end
  end

  a_mode_loaded :
  assert property (mode_valid |-> three_state_reg == mode_seen);

  // E3 is E1 + E2 in full width, and the state is the largest of the scores
  // 0, E1 and E1 + E2, a tie going to the lower state. It is never 3, and
  // never 2 in two-state mode.
  logic signed [37:0] score1;
  logic signed [37:0] score2;
  logic [1:0] state_expected;

  always_comb begin
    score1 = 38'(signed'(e1));
    score2 = 38'(signed'(e1)) + 38'(signed'(e2));
    if (three_state_reg && score2 > score1 && score2 > 0) state_expected = 2'd2;
    else if (score1 > 0) state_expected = 2'd1;
    else state_expected = 2'd0;
  end

  a_e3_sum :
  assert property (decided && three_state_reg |-> 38'(signed'(e3)) == score2);
  a_one_state :
  assert property (decided |-> !(bit_out && leaked_out));
  a_two_state_no_leak :
  assert property (decided && !three_state_reg |-> !leaked_out);
  a_state :
  assert property (decided |-> {leaked_out, bit_out} == state_expected);

endmodule

module rqc_feedline_chk #(
    parameter int TONES = 8,
    parameter int SEL_BASE = 80
) (
    input logic               clk,
    input logic               core_rst_n,
    input logic [  TONES-1:0] win_valid,
    input logic [  TONES-1:0] win_first,
    input logic [TONES*8-1:0] win_mask,
    input logic [  TONES-1:0] muted,
    input logic [  TONES-1:0] record_tone,
    input logic [  TONES-1:0] muted_overflow,
    input logic [  TONES-1:0] muted_clear,
    input logic [  TONES-1:0] tone_load,
    input logic [  TONES-1:0] muted_report,
    input logic [  TONES-1:0] tone_busy,
    input logic               muted_any,
    input logic [        2:0] group_used,
    input logic [  TONES-1:0] res_valid,
    input logic [  TONES-1:0] res_bit,
    input logic [  TONES-1:0] res_leaked,
    input logic [  TONES-1:0] res_late,
    input logic [  TONES-1:0] res_gap,
    input logic [  TONES-1:0] res_record_next,
    input logic [  TONES-1:0] res_record_gap_next,
    input logic [  TONES-1:0] disc_mode,
    input logic               res_marker,
    input logic               busy,
    input logic               lmem_req,
    input logic               lmem_we,
    input logic [        6:0] lmem_sel,
    input logic [      127:0] lmem_rdata
);

  default clocking cb @(posedge clk);
  endclocking

  wire host_read = lmem_req && !lmem_we && lmem_sel >= SEL_BASE && lmem_sel < SEL_BASE + TONES;

  // A window whose tones all arrive with its mask, its lowest tone marked
  // first, has exactly one record tone, which runs when any tone of the
  // window runs
  for (genvar t = 0; t < TONES; t++) begin : g_record
    wire [TONES-1:0] members = win_mask[8*t+:TONES] & win_valid;
    logic whole;

    always_comb begin
      whole = win_valid[t] && members[t] && (win_mask[8*t+:8] >> TONES) == 0 &&
          members == win_mask[8*t+:TONES];
      for (int u = 0; u < TONES; u++) begin
        if (members[u] && win_mask[8*u+:8] != win_mask[8*t+:8]) whole = 1'b0;
        if (members[u] && win_first[u] != ((members & ((1 << u) - 1)) == 0)) whole = 1'b0;
      end
    end

    a_one_record_tone :
    assert property (disable iff (!core_rst_n) whole |-> $onehot(
        record_tone & members
    ) && ((members & ~muted) == 0 || (record_tone & members & ~muted) != 0));
  end

  // A report holds state 0, 1 or 2, a muted one state 0, and a tone in
  // two-state mode never reports state 2. DISC_MODE changes only at a commit,
  // which waits for the block to drain.
  a_state_reported :
  assert property (disable iff (!core_rst_n) (res_valid & res_bit & res_leaked) == 0);
  a_muted_state :
  assert property (disable iff (!core_rst_n)
      (res_valid & (res_late | res_gap) & (res_bit | res_leaked)) == 0);
  a_two_state_reported :
  assert property (disable iff (!core_rst_n) (res_valid & res_leaked & ~disc_mode) == 0);

  // The record flags go out only a cycle ahead of a report
  a_record_next :
  assert property (disable iff (!core_rst_n)
      ((res_record_next | res_record_gap_next) & ~(tone_load | muted_report)) == 0);

  // Every muted window finds a slot
  a_muted_room :
  assert property (disable iff (!core_rst_n) muted_overflow == 0);

  // A running window never reports while an older muted one of its tone waits
  a_muted_order :
  assert property (disable iff (!core_rst_n) (tone_load & muted_clear) == 0);

  // Busy holds while anything is in flight, so the lane clock never stops a
  // window, a muted slot, a pending marker or a result register. Host reads
  // do not count: the power manager opens the clock for them, and a busy lane
  // would make the block look undrained and refuse the rest of the burst.
  a_busy :
  assert property (disable iff (!core_rst_n) (tone_busy != 0 || muted_any || group_used != 0 ||
      res_valid != 0 || res_marker) |-> busy);

  a_host_read_not_busy :
  assert property (disable iff (!core_rst_n) host_read && tone_busy == 0 && !muted_any &&
      group_used == 0 |=> tone_busy == 0);

  // Weight read data only in the second cycle after a read of this feedline
  a_rdata :
  assert property (disable iff (!core_rst_n) $past(
      core_rst_n
  ) && $past(
      core_rst_n, 2
  ) && lmem_rdata != 0 |-> $past(
      host_read, 2
  ));

endmodule

// The bank shows a frequency a cycle before it is active and changes it only
// with the load strobe, so the copy always holds last cycle's bank value
module rqc_readout_freq_chk #(
    parameter int FREQ_W = 512
) (
    input logic              clk,
    input logic              rst_n,
    input logic [FREQ_W-1:0] ro_freq,
    input logic [FREQ_W-1:0] freq_reg
);

  logic              seen_reset;
  logic              before_valid;
  logic [FREQ_W-1:0] freq_before;

  initial begin
    seen_reset   = 1'b0;
    before_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (before_valid) begin
      a_freq_copy :
      assert (freq_reg == freq_before)
      else $error("frequency copy differs from the bank's value of the cycle before");
    end
    seen_reset   <= seen_reset || !rst_n;
    before_valid <= seen_reset && rst_n;
    freq_before  <= ro_freq;
  end

endmodule

bind rqc_acq_tone rqc_acq_tone_chk u_rqc_acq_tone_chk (
    .clk             (clk),
    .core_rst_n      (core_rst_n),
    .start           (start),
    .win_pos         (win_pos),
    .win_last_pos    (win_last_pos),
    .win_cycles      (win_cycles),
    .win_wstart      (win_wstart),
    .pend_valid      (pend_valid),
    .phase_active    (phase_active),
    .read_active     (read_active),
    .shift_valid     (shift_valid),
    .host_req        (host_req),
    .ram_cs          (ram_cs),
    .ram_we          (ram_we),
    .ram_addr        (ram_addr),
    .kernel_sum_valid(kernel_sum_valid),
    .weights         ({weight_reg[3], weight_reg[2], weight_reg[1], weight_reg[0]}),
    .result_token    (result_token),
    .desc_head       (desc_head),
    .desc_tail       (desc_tail),
    .busy            (busy)
);

bind rqc_acq_sample rqc_acq_sample_chk u_rqc_acq_sample_chk (
    .clk             (clk),
    .kernel_sum_valid(kernel_sum_valid),
    .kernel_valid    (kernel_valid),
    .cos_gated       (cos_gated),
    .sin_gated       (sin_gated),
    .sin_negated     (sin_negated),
    .product_valid   (product_valid),
    .kernel_i_reg    (kernel_i_reg),
    .kernel_q_reg    (kernel_q_reg),
    .adc_gated       (adc_gated)
);

bind rqc_discriminator rqc_discriminator_chk u_rqc_discriminator_chk (
    .clk               (clk),
    .load              (load),
    .rotate            (rotate),
    .join_products     (join_products),
    .three_state       (three_state),
    .three_state_reg   (three_state_reg),
    .i_gated           (g_line[0].i_gated),
    .q_gated           (g_line[0].q_gated),
    .cos_gated         (g_line[0].cos_gated),
    .sin_inverted      (g_line[0].sin_inverted),
    .i2_gated          (g_line[1].i_gated),
    .q2_gated          (g_line[1].q_gated),
    .cos2_gated        (g_line[1].cos_gated),
    .sin2_inverted     (g_line[1].sin_inverted),
    .cos2_operand      (line_cos_reg[31:16]),
    .sin2_operand      (line_sin_reg[31:16]),
    .threshold2_operand(line_threshold_reg[63:32]),
    .e1                (e1),
    .e2                (e2),
    .e3                (e3),
    .bit_out           (bit_out),
    .leaked_out        (leaked_out)
);

bind rqc_feedline rqc_feedline_chk #(
    .TONES   (TONES),
    .SEL_BASE(SEL_BASE)
) u_rqc_feedline_chk (
    .clk                (clk),
    .core_rst_n         (core_rst_n),
    .win_valid          (win_valid),
    .win_first          (win_first),
    .win_mask           (win_mask),
    .muted              (muted),
    .record_tone        (record_tone),
    .muted_overflow     (muted_overflow),
    .muted_clear        (muted_clear),
    .tone_load          (tone_load),
    .muted_report       (muted_report),
    .tone_busy          (tone_busy),
    .muted_any          (muted_any),
    .group_used         (group_used),
    .res_valid          (res_valid),
    .res_bit            (res_bit),
    .res_leaked         (res_leaked),
    .res_late           (res_late),
    .res_gap            (res_gap),
    .res_record_next    (res_record_next),
    .res_record_gap_next(res_record_gap_next),
    .disc_mode          (disc_mode),
    .res_marker         (res_marker),
    .busy               (busy),
    .lmem_req           (lmem_req),
    .lmem_we            (lmem_we),
    .lmem_sel           (lmem_sel),
    .lmem_rdata         (lmem_rdata)
);

bind rqc_readout rqc_readout_freq_chk #(
    .FREQ_W(FREQ_W)
) u_rqc_readout_freq_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .ro_freq (ro_freq),
    .freq_reg(freq_reg)
);
