// Bound checker of the results unit: record FIFO, staging order and credits
`include "rqc_defs.vh"
module rqc_results_chk #(
    parameter int QUBITS = 16,
    parameter int DEPTH = 32,
    parameter int STAGE_DEPTH = 32,
    parameter int STAGED_W = 98,
    parameter int COUNT_W = 6,
    parameter int STAGE_COUNT_W = 6
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       core_rst_n,
    input logic [         QUBITS-1:0] res_valid,
    input logic [         QUBITS-1:0] res_bit,
    input logic [         QUBITS-1:0] res_leaked,
    input logic [         QUBITS-1:0] record_reg,
    input logic [         QUBITS-1:0] record_gap_reg,
    input logic [                1:0] res_marker,
    input logic [                1:0] res_marker_shot,
    input logic [                1:0] open_parity_reg,
    input logic [                1:0] credit_take,
    input logic [         QUBITS-1:0] build_valid,
    input logic [QUBITS*STAGED_W-1:0] build_data,
    input logic [         QUBITS-1:0] build_valid_reg,
    input logic [       STAGED_W-1:0] staged_head,
    input logic [  STAGE_COUNT_W-1:0] staged_count,
    input logic                       drain,
    input logic                       pop,
    input logic [        COUNT_W-1:0] held,
    input logic [        COUNT_W-1:0] credits_free,
    input logic                       rb_res_req,
    input logic                       rb_res_ack,
    input logic [      QUBITS*16-1:0] result_reg,
    input logic                       hist_cfg_write,
    input logic [               44:0] hist_cfg_now,
    input logic [               44:0] hist_cfg_held
);

  default clocking cb @(posedge clk);
  endclocking

  // FIFO bounds
  a_held_bound :
  assert property (disable iff (!rst_n) held <= DEPTH);
  a_no_write_full :
  assert property (disable iff (!rst_n) drain |-> held < DEPTH);
  a_drain_never_waits :
  assert property (disable iff (!core_rst_n) staged_count != 0 |-> held < DEPTH);
  a_pop_nonempty :
  assert property (disable iff (!rst_n) pop |-> held != 0);
  a_stage_bound :
  assert property (disable iff (!core_rst_n) staged_count + $countones(
      build_valid_reg
  ) + $countones(
      build_valid
  ) <= STAGE_DEPTH);

  // A marker closes the open shot of its feedline, whose parity we keep
  a_marker_parity :
  assert property (disable iff (!rst_n || !core_rst_n)
      ((res_marker_shot ^ open_parity_reg) & res_marker) == 2'b00);

  // The timeline is empty from a core reset on, so no marker passes in the
  // cycle after one starts
  a_no_marker_after_core_reset :
  assert property (disable iff (!rst_n) $fell(core_rst_n) |=> res_marker == 2'b00);

  // Issue never takes a credit that is not free
  a_credit_free :
  assert property (disable iff (!core_rst_n) $countones(credit_take) <= credits_free);

  // Register bus answers two cycles after each request
  a_ack_timing :
  assert property (disable iff (!rst_n) rb_res_req |-> ##2 rb_res_ack);
  a_ack_request :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && rb_res_ack |-> $past(
      rb_res_req, 2
  ));

  // A tone reports state 0, 1 or 2, never both state bits, and so does
  // every result register
  a_state_reported :
  assert property (disable iff (!rst_n || !core_rst_n) (res_valid & res_bit & res_leaked) == '0);

  for (genvar q = 0; q < QUBITS; q++) begin : g_state
    a_state_held :
    assert property (disable iff (!rst_n || !core_rst_n)
        !(result_reg[16*q+`RQC_RR_BIT] && result_reg[16*q+`RQC_RR_LEAKED]));
  end

  // The statistics take HIST_CFG whole, as it reads from the next cycle on
  a_hist_cfg_whole :
  assert property (disable iff (!rst_n) !hist_cfg_write |-> hist_cfg_now == hist_cfg_held);
  a_hist_cfg_written :
  assert property (disable iff (!rst_n) hist_cfg_write |=> hist_cfg_held == $past(hist_cfg_now));

  // Readout sends the record flags only in the cycle before a report
  a_record_flags_reported :
  assert property (disable iff (!rst_n || !core_rst_n)
      ((record_reg | record_gap_reg) & ~res_valid) == '0);

  // Result sequence numbers step by one per report
  logic [7:0] expected_seq[QUBITS];

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUBITS; q++) begin
      if (!core_rst_n) begin
        expected_seq[q] <= 8'd0;
      end else begin
        a_seq :
        assert (result_reg[16*q+8+:8] == expected_seq[q])
        else
          $error(
              "RESULT[%0d] sequence %0d, expected %0d", q, result_reg[16*q+8+:8], expected_seq[q]
          );
        expected_seq[q] <= expected_seq[q] + 8'(res_valid[q]);
      end
    end
  end

  // Records leave the staging in the order they were built, tone order
  // within a cycle
  logic [STAGED_W-1:0] expected[$];
  int in_flight;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      expected.delete();
    end else begin
      if (drain) begin
        a_order_known : assert (expected.size() != 0);
        if (expected.size() != 0) begin
          a_order :
          assert (staged_head == expected[0])
          else $error("record out of order: %h, expected %h", staged_head, expected[0]);
          void'(expected.pop_front());
        end
      end
      for (int q = 0; q < QUBITS; q++) begin
        if (build_valid[q]) begin
          expected.push_back(build_data[STAGED_W*q+:STAGED_W]);
        end
      end
    end
  end

  // Credit accounting: every free credit is a FIFO entry not held, staged,
  // built or owed to a window still in flight
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + $countones(credit_take) - $countones(build_valid);
    end
  end

  a_in_flight :
  assert property (disable iff (!core_rst_n) in_flight >= 0);
  a_credits :
  assert property (disable iff (!rst_n || !core_rst_n)
      int'(credits_free) == DEPTH - int'(held) - int'(staged_count) -
          $countones(
      build_valid_reg
  ) - in_flight);

endmodule

bind rqc_results rqc_results_chk #(
    .QUBITS(QUBITS),
    .DEPTH(DEPTH),
    .STAGE_DEPTH(STAGE_DEPTH),
    .STAGED_W(STAGED_W),
    .COUNT_W(COUNT_W),
    .STAGE_COUNT_W(STAGE_COUNT_W)
) u_rqc_results_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_rst_n     (core_rst_n),
    .res_valid      (res_valid),
    .res_bit        (res_bit),
    .res_leaked     (res_leaked),
    .record_reg     (record_reg),
    .record_gap_reg (record_gap_reg),
    .res_marker     (res_marker),
    .res_marker_shot(res_marker_shot),
    .open_parity_reg(open_parity_reg),
    .credit_take    (credit_take),
    .build_valid    (build_valid),
    .build_data     (build_data),
    .build_valid_reg(build_valid_reg),
    .staged_head    (staged_head),
    .staged_count   (staged_count),
    .drain          (drain),
    .pop            (pop),
    .held           (held),
    .credits_free   (credits_free),
    .rb_res_req     (rb_res_req),
    .rb_res_ack     (rb_res_ack),
    .result_reg     (result_reg),
    .hist_cfg_write (hist_cfg_write),
    .hist_cfg_now   ({hist_ternary_now, hist_cfg_now}),
    .hist_cfg_held  ({hist_ternary_reg, hist_cfg_reg})
);
