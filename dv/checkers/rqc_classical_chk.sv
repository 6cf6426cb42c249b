// Assertions on the classical pipeline
`include "rqc_defs.vh"

module rqc_classical_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        core_rst_n,
    input wire [ 1:0] core_state,
    input wire        halt_pulse,
    input wire [15:0] err_set,
    input wire        prog_rd_en,
    input wire        spad_req,
    input wire        m_qi_valid,
    input wire [ 2:0] m_qi_kind,
    input wire [31:0] m_qi_data,
    input wire        m_qi_ready,
    input wire        issue_idle,
    input wire        ex_valid_reg,
    input wire        ex_commit,
    input wire        ex_fmr_reg,
    input wire        fmr_ready,
    input wire        mem_valid_reg,
    input wire        mem_load_reg,
    input wire        mem_we_reg,
    input wire [ 4:0] mem_rd_reg,
    input wire        wb_valid_reg,
    input wire        wb_load_reg,
    input wire        wb_we_reg,
    input wire [ 4:0] wb_rd_reg,
    input wire [ 4:0] ex_rs1_index,
    input wire [ 4:0] ex_rs2_index,
    input wire [ 2:0] bundle_left_reg,
    input wire        ex_redirect,
    input wire        ex_halt
);

  wire in_reset = !rst_n || !core_rst_n;
  localparam [15:0] CORE_ERRORS = (16'd1 << `RQC_ERR_HALT) | (16'd1 << `RQC_ERR_ILLEGAL) |
      (16'd1 << `RQC_ERR_SPAD);

  // Issue FIFO handshake: held until taken
  assert property (@(posedge clk) disable iff (in_reset)
      m_qi_valid && !m_qi_ready |=> m_qi_valid && $stable(
      m_qi_kind
  ) && $stable(
      m_qi_data
  ))
  else $error("issue FIFO entry changed or dropped before it was taken");

  assert property (@(posedge clk) disable iff (in_reset)
      m_qi_valid |-> m_qi_kind <= `RQC_IF_KIND_HALT)
  else $error("unknown issue FIFO kind");

  // Core state
  assert property (@(posedge clk) disable iff (in_reset) core_state != 2'd3)
  else $error("illegal core state");

  assert property (@(posedge clk) disable iff (in_reset)
      prog_rd_en |-> core_state == `RQC_CORE_RUNNING)
  else $error("program fetch while the core is not running");

  assert property (@(posedge clk) disable iff (in_reset)
      halt_pulse |-> core_state == `RQC_CORE_HALTED && err_set[`RQC_ERR_HALT])
  else $error("halt pulse without the halted state");

  assert property (@(posedge clk) disable iff (in_reset) (err_set & ~CORE_ERRORS) == 16'd0)
  else $error("classical pipeline raised a foreign error bit");

  // FMR commits only once issue has caught up
  assert property (@(posedge clk) disable iff (in_reset)
      ex_commit && ex_fmr_reg |-> fmr_ready && issue_idle && !m_qi_valid)
  else $error("FMR completed before issue was idle");

  // A load in MEM is never consumed in EX, the interlock holds it back
  assert property (@(posedge clk) disable iff (in_reset)
      ex_valid_reg && mem_valid_reg && mem_load_reg && mem_we_reg |->
      (mem_rd_reg != ex_rs1_index) && (mem_rd_reg != ex_rs2_index))
  else $error("load result used in the cycle after the load");

  assert property (@(posedge clk) disable iff (in_reset)
      ex_valid_reg && wb_valid_reg && wb_load_reg && wb_we_reg |->
      (wb_rd_reg != ex_rs1_index) && (wb_rd_reg != ex_rs2_index))
  else $error("load result used two cycles after the load");

  assert property (@(posedge clk) disable iff (in_reset) bundle_left_reg <= 3'd4)
  else $error("bundle word count out of range");

  assert property (@(posedge clk) disable iff (in_reset) !(ex_redirect && ex_halt))
  else $error("redirect and halt in one cycle");

  // Scratchpad requests come from committed instructions only
  assert property (@(posedge clk) disable iff (in_reset) $past(
      !in_reset
  ) && spad_req |-> $past(
      ex_commit
  ))
  else $error("scratchpad request without a committed access");

endmodule

bind rqc_classical rqc_classical_chk u_classical_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_rst_n     (core_rst_n),
    .core_state     (core_state),
    .halt_pulse     (halt_pulse),
    .err_set        (err_set),
    .prog_rd_en     (prog_rd_en),
    .spad_req       (spad_req),
    .m_qi_valid     (m_qi_valid),
    .m_qi_kind      (m_qi_kind),
    .m_qi_data      (m_qi_data),
    .m_qi_ready     (m_qi_ready),
    .issue_idle     (issue_idle),
    .ex_valid_reg   (ex_valid_reg),
    .ex_commit      (ex_commit),
    .ex_fmr_reg     (ex_fmr_reg),
    .fmr_ready      (fmr_ready),
    .mem_valid_reg  (mem_valid_reg),
    .mem_load_reg   (mem_load_reg),
    .mem_we_reg     (mem_we_reg),
    .mem_rd_reg     (mem_rd_reg),
    .wb_valid_reg   (wb_valid_reg),
    .wb_load_reg    (wb_load_reg),
    .wb_we_reg      (wb_we_reg),
    .wb_rd_reg      (wb_rd_reg),
    .ex_rs1_index   (ex_rs1_reg),
    .ex_rs2_index   (ex_rs2_reg),
    .bundle_left_reg(bundle_left_reg),
    .ex_redirect    (ex_redirect),
    .ex_halt        (ex_halt)
);
