// Classical pipeline feeding quantum issue, for end-to-end issue tests
`include "rqc_defs.vh"

module rqc_cp_issue_tb (
    input wire clk,
    input wire rst_n,
    input wire core_rst_n,

    input  wire        run_pulse,
    input  wire        stop_pulse,
    input  wire [13:0] start_pc,
    output wire [ 1:0] core_state,
    output wire        halt_pulse,

    output wire        prog_rd_en,
    output wire [13:0] prog_rd_addr,
    input  wire [31:0] prog_rd_data,

    output wire        spad_req,
    output wire        spad_we,
    output wire [ 9:0] spad_addr,
    output wire [31:0] spad_wdata,
    input  wire [31:0] spad_rdata,

    output wire         op_rd_en,
    output wire [  7:0] op_rd_addr,
    input  wire [255:0] op_rd_data,

    output wire [`RQC_NUM_LANES-1:0] m_q_valid,
    output wire [`RQC_NUM_LANES*128-1:0] m_q_entry,
    input wire [`RQC_NUM_LANES-1:0] m_q_ready,
    input wire [`RQC_NUM_LANES-1:0] m_q_spare,
    input wire [`RQC_NUM_LANES-1:0] m_q_release,

    input  wire [ 47:0] timebase,
    input  wire [255:0] result_reg,
    output wire [127:0] issued_count,
    output wire [ 47:0] cursor_start,
    output wire         issue_idle
);

  wire qi_valid;
  wire [2:0] qi_kind;
  wire [31:0] qi_data;
  wire qi_ready;
  wire [13:0] halt_pc;
  wire [3:0] halt_cause;
  wire [15:0] core_err_set;
  wire [15:0] issue_err_set;
  wire err_info_pulse;
  wire [12:0] err_info;
  wire issue_at_shot;
  wire [1:0] credit_take;

  rqc_classical u_classical (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_rst_n  (core_rst_n),
      .test_mode   (1'b0),
      .run_pulse   (run_pulse),
      .stop_pulse  (stop_pulse),
      .start_pc    (start_pc),
      .core_state  (core_state),
      .halt_pc     (halt_pc),
      .halt_cause  (halt_cause),
      .halt_pulse  (halt_pulse),
      .err_set     (core_err_set),
      .prog_rd_en  (prog_rd_en),
      .prog_rd_addr(prog_rd_addr),
      .prog_rd_data(prog_rd_data),
      .spad_req    (spad_req),
      .spad_we     (spad_we),
      .spad_addr   (spad_addr),
      .spad_wdata  (spad_wdata),
      .spad_rdata  (spad_rdata),
      .m_qi_valid  (qi_valid),
      .m_qi_kind   (qi_kind),
      .m_qi_data   (qi_data),
      .m_qi_ready  (qi_ready),
      .issue_idle  (issue_idle),
      .issued_count(issued_count),
      .result_reg  (result_reg)
  );

  rqc_quantum_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_rst_n    (core_rst_n),
      .test_mode     (1'b0),
      .s_qi_valid    (qi_valid),
      .s_qi_kind     (qi_kind),
      .s_qi_data     (qi_data),
      .s_qi_ready    (qi_ready),
      .op_rd_en      (op_rd_en),
      .op_rd_addr    (op_rd_addr),
      .op_rd_data    (op_rd_data),
      .m_q_valid     (m_q_valid),
      .m_q_entry     (m_q_entry),
      .m_q_ready     (m_q_ready),
      .m_q_spare     (m_q_spare),
      .m_q_release   (m_q_release),
      .run_pulse     (run_pulse),
      .timebase      (timebase),
      .copy_busy     (1'b0),
      .commit_pending(1'b0),
      .credits_free  (6'd32),
      .record_reserve(6'd0),
      .issue_idle    (issue_idle),
      .issue_at_shot (issue_at_shot),
      .issued_count  (issued_count),
      .cursor_start  (cursor_start),
      .credit_take   (credit_take),
      .err_set       (issue_err_set),
      .err_info_pulse(err_info_pulse),
      .err_info      (err_info)
  );

endmodule
