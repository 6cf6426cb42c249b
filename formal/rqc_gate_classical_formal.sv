`include "rqc_defs.vh"

// Proof harness for the classical pipeline's clock gates: register file, loop
// counters and the stage data registers
module rqc_gate_classical_formal (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  core_rst_n,
    input logic                                  test_mode,
    input logic                                  run_pulse,
    input logic                                  stop_pulse,
    input logic [                          13:0] start_pc,
    input logic [                          31:0] prog_rd_data,
    input logic [                          31:0] spad_rdata,
    input logic                                  m_qi_ready,
    input logic                                  issue_idle,
    input logic [`RQC_NUM_QUBITS*`RQC_SEQ_W-1:0] issued_count,
    input logic [        `RQC_NUM_QUBITS*16-1:0] result_reg
);

  // Unit under proof
  // verilator lint_off UNUSEDSIGNAL
  logic [ 1:0] core_state;
  logic [13:0] halt_pc;
  logic [ 3:0] halt_cause;
  logic        halt_pulse;
  logic [15:0] err_set;
  logic        prog_rd_en;
  logic [13:0] prog_rd_addr;
  logic        spad_req;
  logic        spad_we;
  logic [ 9:0] spad_addr;
  logic [31:0] spad_wdata;
  logic        m_qi_valid;
  logic [ 2:0] m_qi_kind;
  logic [31:0] m_qi_data;
  // verilator lint_on UNUSEDSIGNAL

  rqc_classical dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_rst_n  (core_rst_n),
      .test_mode   (test_mode),
      .run_pulse   (run_pulse),
      .stop_pulse  (stop_pulse),
      .start_pc    (start_pc),
      .core_state  (core_state),
      .halt_pc     (halt_pc),
      .halt_cause  (halt_cause),
      .halt_pulse  (halt_pulse),
      .err_set     (err_set),
      .prog_rd_en  (prog_rd_en),
      .prog_rd_addr(prog_rd_addr),
      .prog_rd_data(prog_rd_data),
      .spad_req    (spad_req),
      .spad_we     (spad_we),
      .spad_addr   (spad_addr),
      .spad_wdata  (spad_wdata),
      .spad_rdata  (spad_rdata),
      .m_qi_valid  (m_qi_valid),
      .m_qi_kind   (m_qi_kind),
      .m_qi_data   (m_qi_data),
      .m_qi_ready  (m_qi_ready),
      .issue_idle  (issue_idle),
      .issued_count(issued_count),
      .result_reg  (result_reg)
  );

  // Start in both resets
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n && !core_rst_n);
  end

  // Everything behind each gate
  // The clock-gate cell of this proof passes every edge, so a register whose
  // gate was shut must come out of that edge unchanged by itself.
  wire [31*32-1:0] regs;
  wire [ 4*32-1:0] loops;

  for (genvar k = 1; k < 32; k++) begin : g_regs
    assign regs[32*(k-1)+:32] = dut.u_regfile.regs_reg[k];
  end

  for (genvar k = 0; k < 4; k++) begin : g_loops
    assign loops[32*k+:32] = dut.u_loop_counters.count_reg[k];
  end

  wire [172:0] ex_data = {
    dut.ex_pc_reg,
    dut.ex_target_reg,
    dut.ex_a_reg,
    dut.ex_b_reg,
    dut.ex_imm_reg,
    dut.ex_rs1_reg,
    dut.ex_rs2_reg,
    dut.ex_rd_reg,
    dut.ex_alu_op_reg,
    dut.ex_fmr_qubit_reg,
    dut.ex_cond_reg,
    dut.ex_qi_kind_reg,
    dut.ex_loop_index_reg,
    dut.ex_qi_source_reg,
    dut.ex_result_sel_reg,
    dut.ex_b_is_imm_reg,
    dut.ex_branch_reg,
    dut.ex_fmr_reg,
    dut.ex_halt_reg,
    dut.ex_illegal_reg,
    dut.ex_jal_reg,
    dut.ex_jalr_reg,
    dut.ex_load_reg,
    dut.ex_loop_reg,
    dut.ex_lset_reg,
    dut.ex_lsetr_reg,
    dut.ex_quantum_reg,
    dut.ex_store_reg,
    dut.ex_we_reg
  };

  wire [153:0] late_data = {
    dut.mem_rd_reg,
    dut.mem_result_reg,
    dut.mem_load_reg,
    dut.mem_store_reg,
    dut.mem_addr_reg,
    dut.mem_wdata_reg,
    dut.wb_rd_reg,
    dut.wb_result_reg,
    dut.wb_load_reg,
    dut.m_qi_kind_reg,
    dut.m_qi_data_reg
  };

  logic [3:0] pass_reg;
  logic [31*32-1:0] regs_reg;
  logic [4*32-1:0] loops_reg;
  logic [172:0] ex_data_reg;
  logic [153:0] late_data_reg;

  always @(posedge clk) begin
    pass_reg <= {dut.regfile_en, dut.loop_en, dut.ex_en, dut.late_en} | {4{test_mode}};
    regs_reg <= regs;
    loops_reg <= loops;
    ex_data_reg <= ex_data;
    late_data_reg <= late_data;
  end

  // Properties
  always @(posedge clk) begin
    if (started_reg) begin
      a_regfile_write : assert (!dut.wb_writes || dut.regfile_en);
      a_loop_write : assert (!dut.loop_write || dut.loop_en);
      a_ex_load : assert (!dut.id_advance || dut.ex_en);
      a_late_load : assert (!(dut.ex_commit || dut.mem_valid_reg) || dut.late_en);
      a_reset : assert ((rst_n && core_rst_n) || (dut.regfile_en && dut.loop_en));

      a_regfile_held : assert (pass_reg[3] || regs == regs_reg);
      a_loop_held : assert (pass_reg[2] || loops == loops_reg);
      a_ex_held : assert (pass_reg[1] || ex_data == ex_data_reg);
      a_late_held : assert (pass_reg[0] || late_data == late_data_reg);

      c_stall_shut :
      cover (rst_n && core_rst_n && !test_mode && dut.ex_hold && dut.id_valid_reg && !dut.ex_en);
      c_halted_shut :
      cover (rst_n && core_rst_n && !test_mode && dut.state_reg == `RQC_CORE_HALTED && !dut.late_en);
    end
  end

endmodule
