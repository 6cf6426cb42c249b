// Concurrent twins of the commit proof's properties on quantum issue
module rqc_issue_formal_twin (
    input logic        clk,
    input logic        rst_n,
    input logic        copy_busy,
    input logic        op_rd_en,
    input logic [23:0] m_q_valid,
    input logic        pipe_empty,
    input logic        at_shot
);

  // Nothing is looked up, written or held in expansion during a copy
  a_no_lookup_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) copy_busy |-> !op_rd_en)
  else $error("opcode table read during the copy");

  a_no_write_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) copy_busy |-> m_q_valid == '0)
  else $error("queue written during the copy");

  a_empty_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) copy_busy |-> pipe_empty)
  else $error("operation in flight across the copy");

  a_empty_at_shot :
  assert property (@(posedge clk) disable iff (!rst_n) at_shot |-> pipe_empty)
  else $error("operation in flight at the shot boundary");

endmodule

bind rqc_quantum_issue rqc_issue_formal_twin u_issue_formal_twin (
    .clk       (clk),
    .rst_n     (rst_n),
    .copy_busy (copy_busy),
    .op_rd_en  (op_rd_en),
    .m_q_valid (m_q_valid),
    .pipe_empty(pipe_empty),
    .at_shot   (issue_at_shot)
);
