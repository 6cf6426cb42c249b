// Cover points of the classical pipeline
`include "rqc_defs.vh"
module rqc_classical_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       core_rst_n,
    input logic [1:0] core_state,
    input logic       stop_pulse,
    input logic       halt_pulse,
    input logic [3:0] halt_cause,
    input logic       m_qi_valid,
    input logic       m_qi_ready,
    input logic       issue_idle,
    input logic       load_use,
    input logic       ex_valid,
    input logic       ex_branch,
    input logic       ex_redirect,
    input logic       ex_fmr,
    input logic       fmr_ready,
    input logic       ex_commit,
    input logic       ex_loop,
    input logic       loop_nonzero
);

  wire live = rst_n && core_rst_n;

  cp_classical_load_use :
  cover property (@(posedge clk) live && load_use);

  cp_classical_branch_taken :
  cover property (@(posedge clk) live && ex_redirect && ex_branch);

  cp_classical_fifo_full :
  cover property (@(posedge clk) live && m_qi_valid && !m_qi_ready);

  cp_classical_fmr_issue_wait :
  cover property (@(posedge clk) live && ex_valid && ex_fmr && (m_qi_valid || !issue_idle));

  cp_classical_fmr_result_wait :
  cover property (@(posedge clk) live && ex_valid && ex_fmr && !m_qi_valid && issue_idle &&
      !fmr_ready);

  cp_classical_loop_zero :
  cover property (@(posedge clk) live && ex_commit && ex_loop && !loop_nonzero);

  cp_classical_illegal :
  cover property (@(posedge clk) live && halt_pulse && halt_cause == `RQC_HALT_ILLEGAL);

  cp_classical_spad_fault :
  cover property (@(posedge clk) live && halt_pulse && halt_cause == `RQC_HALT_SPAD);

  cp_classical_stop :
  cover property (@(posedge clk) live && stop_pulse && core_state == `RQC_CORE_RUNNING);

endmodule

bind rqc_classical rqc_classical_cover u_classical_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .core_rst_n  (core_rst_n),
    .core_state  (core_state),
    .stop_pulse  (stop_pulse),
    .halt_pulse  (halt_pulse),
    .halt_cause  (halt_cause),
    .m_qi_valid  (m_qi_valid),
    .m_qi_ready  (m_qi_ready),
    .issue_idle  (issue_idle),
    .load_use    (load_use),
    .ex_valid    (ex_valid_reg),
    .ex_branch   (ex_branch_reg),
    .ex_redirect (ex_redirect),
    .ex_fmr      (ex_fmr_reg),
    .fmr_ready   (fmr_ready),
    .ex_commit   (ex_commit),
    .ex_loop     (ex_loop_reg),
    .loop_nonzero(loop_nonzero)
);
