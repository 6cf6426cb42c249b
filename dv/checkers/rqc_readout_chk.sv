// Bound checkers of the readout: window spacing, result timing, host access,
// operand isolation and the feedline's busy and marker bookkeeping

module rqc_acq_tone_chk (
    input logic        clk,
    input logic        core_rst_n,
    input logic        start,
    input logic [10:0] win_cycles,
    input logic        pend_valid,
    input logic        phase_active,
    input logic        read_active,
    input logic        shift_valid,
    input logic        host_req,
    input logic        result_token,
    input logic [ 1:0] desc_head,
    input logic [ 1:0] desc_tail,
    input logic        busy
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

  // Busy covers every window from capture to report
  a_busy :
  assert property (disable iff (!core_rst_n)
      (pend_valid || phase_active || read_active || result_token) |-> busy);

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
    input logic        kernel_valid,
    input logic        product_valid,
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

endmodule

module rqc_feedline_chk #(
    parameter int TONES = 8,
    parameter int SEL_BASE = 80
) (
    input logic             clk,
    input logic             core_rst_n,
    input logic [TONES-1:0] muted_overflow,
    input logic [TONES-1:0] tone_busy,
    input logic             muted_any,
    input logic [      2:0] group_used,
    input logic [TONES-1:0] res_valid,
    input logic             res_marker,
    input logic             busy,
    input logic             lmem_req,
    input logic             lmem_we,
    input logic [      6:0] lmem_sel,
    input logic [    127:0] lmem_rdata
);

  default clocking cb @(posedge clk);
  endclocking

  wire host_read = lmem_req && !lmem_we && lmem_sel >= SEL_BASE && lmem_sel < SEL_BASE + TONES;

  // Every muted window finds a slot
  a_muted_room :
  assert property (disable iff (!core_rst_n) muted_overflow == 0);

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
  assert property (disable iff (!core_rst_n) lmem_rdata != 0 |-> $past(host_read, 2));

endmodule

bind rqc_acq_tone rqc_acq_tone_chk u_rqc_acq_tone_chk (
    .clk         (clk),
    .core_rst_n  (core_rst_n),
    .start       (start),
    .win_cycles  (win_cycles),
    .pend_valid  (pend_valid),
    .phase_active(phase_active),
    .read_active (read_active),
    .shift_valid (shift_valid),
    .host_req    (host_req),
    .result_token(result_token),
    .desc_head   (desc_head),
    .desc_tail   (desc_tail),
    .busy        (busy)
);

bind rqc_acq_sample rqc_acq_sample_chk u_rqc_acq_sample_chk (
    .clk          (clk),
    .kernel_valid (kernel_valid),
    .product_valid(product_valid),
    .kernel_i_reg (kernel_i_reg),
    .kernel_q_reg (kernel_q_reg),
    .adc_gated    (adc_gated)
);

bind rqc_feedline rqc_feedline_chk #(
    .TONES   (TONES),
    .SEL_BASE(SEL_BASE)
) u_rqc_feedline_chk (
    .clk           (clk),
    .core_rst_n    (core_rst_n),
    .muted_overflow(muted_overflow),
    .tone_busy     (tone_busy),
    .muted_any     (muted_any),
    .group_used    (group_used),
    .res_valid     (res_valid),
    .res_marker    (res_marker),
    .busy          (busy),
    .lmem_req      (lmem_req),
    .lmem_we       (lmem_we),
    .lmem_sel      (lmem_sel),
    .lmem_rdata    (lmem_rdata)
);
