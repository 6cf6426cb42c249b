// Classical pipeline: IF, ID, EX, MEM, WB
//
// We fetch from the program RAM through a one-cycle synchronous read, decode
// in ID, and resolve branches, loops, halts and scratchpad address checks in
// EX, which is the commit point. Quantum instructions leave EX into a one-entry
// output register towards the issue FIFO, and FMR waits in EX until issue has
// taken everything before it and the qubit's result has caught up. The
// register file, the loop counters and the stage data sit behind clock gates
// that shut while the core is halted or stalled.
`include "rqc_defs.vh"

module rqc_classical #(
    parameter PC_W = 14,
    parameter SPAD_ADDR_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire core_rst_n,
    input wire test_mode,

    // Control
    input  wire            run_pulse,
    input  wire            stop_pulse,
    input  wire [PC_W-1:0] start_pc,
    output wire [     1:0] core_state,
    output wire [PC_W-1:0] halt_pc,
    output wire [     3:0] halt_cause,
    output wire            halt_pulse,
    output wire [    15:0] err_set,

    // Program fetch
    output wire                   prog_rd_en,
    output wire [       PC_W-1:0] prog_rd_addr,
    input  wire [`RQC_INSN_W-1:0] prog_rd_data,

    // Scratchpad
    output wire                   spad_req,
    output wire                   spad_we,
    output wire [SPAD_ADDR_W-1:0] spad_addr,
    output wire [           31:0] spad_wdata,
    input  wire [           31:0] spad_rdata,

    // Issue FIFO
    output wire        m_qi_valid,
    output wire [ 2:0] m_qi_kind,
    output wire [31:0] m_qi_data,
    input  wire        m_qi_ready,

    // Result fetch
    input wire                                  issue_idle,
    input wire [`RQC_NUM_QUBITS*`RQC_SEQ_W-1:0] issued_count,
    input wire [        `RQC_NUM_QUBITS*16-1:0] result_reg
);

  localparam RESULT_ALU = 2'd0;
  localparam RESULT_LINK = 2'd1;
  localparam RESULT_LOOP = 2'd2;
  localparam RESULT_FMR = 2'd3;

  localparam QI_SOURCE_REG = 2'd1;
  localparam QI_SOURCE_REG_LOW = 2'd2;

  localparam COND_EQ = 3'd0;
  localparam COND_NE = 3'd1;
  localparam COND_LT = 3'd2;
  localparam COND_GE = 3'd3;
  localparam COND_LTU = 3'd4;
  localparam COND_GEU = 3'd5;

  wire rst = !rst_n || !core_rst_n;

  // Core state
  reg [1:0] state_reg;
  wire running = (state_reg == `RQC_CORE_RUNNING);
  wire run_start = run_pulse && !stop_pulse && !running;
  wire stop_now = stop_pulse && !run_pulse && running;

  // Pipeline registers, declared ahead of the hazard logic
  reg [PC_W-1:0] pc_reg;
  reg id_valid_reg;
  reg [PC_W-1:0] id_pc_reg;
  reg [2:0] bundle_left_reg;

  reg ex_valid_reg;
  reg [PC_W-1:0] ex_pc_reg;
  reg [4:0] ex_rs1_reg;
  reg [4:0] ex_rs2_reg;
  reg [31:0] ex_a_reg;
  reg [31:0] ex_b_reg;
  reg [31:0] ex_imm_reg;
  reg ex_b_is_imm_reg;
  reg [3:0] ex_alu_op_reg;
  reg [1:0] ex_result_sel_reg;
  reg [4:0] ex_rd_reg;
  reg ex_we_reg;
  reg ex_load_reg;
  reg ex_store_reg;
  reg ex_branch_reg;
  reg [2:0] ex_cond_reg;
  reg ex_jal_reg;
  reg ex_jalr_reg;
  reg [PC_W-1:0] ex_target_reg;
  reg ex_lset_reg;
  reg ex_lsetr_reg;
  reg ex_loop_reg;
  reg [1:0] ex_loop_index_reg;
  reg ex_fmr_reg;
  reg [3:0] ex_fmr_qubit_reg;
  reg ex_quantum_reg;
  reg [2:0] ex_qi_kind_reg;
  reg [1:0] ex_qi_source_reg;
  reg ex_halt_reg;
  reg ex_illegal_reg;

  reg mem_valid_reg;
  reg mem_we_reg;
  reg [4:0] mem_rd_reg;
  reg [31:0] mem_result_reg;
  reg mem_load_reg;
  reg mem_store_reg;
  reg mem_spad_req_reg;
  reg [SPAD_ADDR_W-1:0] mem_addr_reg;
  reg [31:0] mem_wdata_reg;

  reg wb_valid_reg;
  reg wb_we_reg;
  reg [4:0] wb_rd_reg;
  reg [31:0] wb_result_reg;
  reg wb_load_reg;

  reg m_qi_valid_reg;
  reg [2:0] m_qi_kind_reg;
  reg [31:0] m_qi_data_reg;

  reg [PC_W-1:0] halt_pc_reg;
  reg [3:0] halt_cause_reg;
  reg halt_pulse_reg;
  reg [15:0] err_set_reg;

  // ---------------------------------------------------------------- ID

  wire in_bundle = (bundle_left_reg != 3'd0);

  wire dec_uses_rs1;
  wire [4:0] dec_rs1;
  wire dec_uses_rs2;
  wire [4:0] dec_rs2;
  wire dec_writes_rd;
  wire [4:0] dec_rd;
  wire [31:0] dec_imm;
  wire dec_b_is_imm;
  wire [3:0] dec_alu_op;
  wire [1:0] dec_result_sel;
  wire dec_load;
  wire dec_store;
  wire dec_branch;
  wire [2:0] dec_cond;
  wire dec_jal;
  wire dec_jalr;
  wire [13:0] dec_target_offset;
  wire dec_lset;
  wire dec_lsetr;
  wire dec_loop;
  wire [1:0] dec_loop_index;
  wire dec_fmr;
  wire [3:0] dec_fmr_qubit;
  wire dec_quantum;
  wire [2:0] dec_qi_kind;
  wire [1:0] dec_qi_source;
  wire dec_bundle_header;
  wire [2:0] dec_bundle_words;
  wire dec_halt;
  wire dec_illegal;

  rqc_decode u_decode (
      .insn            (prog_rd_data),
      .in_bundle       (in_bundle),
      .uses_rs1        (dec_uses_rs1),
      .rs1             (dec_rs1),
      .uses_rs2        (dec_uses_rs2),
      .rs2             (dec_rs2),
      .writes_rd       (dec_writes_rd),
      .rd              (dec_rd),
      .imm             (dec_imm),
      .b_is_imm        (dec_b_is_imm),
      .alu_op          (dec_alu_op),
      .result_sel      (dec_result_sel),
      .is_load         (dec_load),
      .is_store        (dec_store),
      .is_branch       (dec_branch),
      .branch_cond     (dec_cond),
      .is_jal          (dec_jal),
      .is_jalr         (dec_jalr),
      .target_offset   (dec_target_offset),
      .is_lset         (dec_lset),
      .is_lsetr        (dec_lsetr),
      .is_loop         (dec_loop),
      .loop_index      (dec_loop_index),
      .is_fmr          (dec_fmr),
      .fmr_qubit       (dec_fmr_qubit),
      .is_quantum      (dec_quantum),
      .qi_kind         (dec_qi_kind),
      .qi_source       (dec_qi_source),
      .is_bundle_header(dec_bundle_header),
      .bundle_words    (dec_bundle_words),
      .is_halt         (dec_halt),
      .illegal         (dec_illegal)
  );

  // Register read with write-back bypass
  wire [31:0] rf_a;
  wire [31:0] rf_b;
  wire wb_writes = wb_valid_reg && wb_we_reg;
  wire [31:0] wb_value = wb_load_reg ? spad_rdata : wb_result_reg;

  wire regfile_en = wb_writes | rst;
  wire regfile_clk;

  rqc_clock_gate u_regfile_gate (
      .clk    (clk),
      .en     (regfile_en),
      .test_en(test_mode),
      .gclk   (regfile_clk)
  );

  rqc_regfile #(
      .WIDTH(32),
      .COUNT(32)
  ) u_regfile (
      .clk      (regfile_clk),
      .rst      (rst),
      .rd_addr_a(dec_rs1),
      .rd_data_a(rf_a),
      .rd_addr_b(dec_rs2),
      .rd_data_b(rf_b),
      .wr_en    (wb_writes),
      .wr_addr  (wb_rd_reg),
      .wr_data  (wb_value)
  );

  wire [31:0] id_a = (wb_writes && wb_rd_reg == dec_rs1) ? wb_value : rf_a;
  wire [31:0] id_b = (wb_writes && wb_rd_reg == dec_rs2) ? wb_value : rf_b;
  wire [PC_W-1:0] id_target = id_pc_reg + dec_target_offset[PC_W-1:0];

  // ---------------------------------------------------------------- EX

  // Operand forwarding from MEM, then WB
  // Load data in WB is never forwarded, because it arrives late from the RAM
  // and would reach the ALU, the branch compare and the address check. The
  // interlock keeps a load two instructions ahead of its use instead.
  wire mem_fwd_a = mem_valid_reg && mem_we_reg && (mem_rd_reg == ex_rs1_reg);
  wire mem_fwd_b = mem_valid_reg && mem_we_reg && (mem_rd_reg == ex_rs2_reg);
  wire wb_fwd_a = wb_writes && !wb_load_reg && (wb_rd_reg == ex_rs1_reg);
  wire wb_fwd_b = wb_writes && !wb_load_reg && (wb_rd_reg == ex_rs2_reg);
  wire [31:0] op_a = mem_fwd_a ? mem_result_reg : wb_fwd_a ? wb_result_reg : ex_a_reg;
  wire [31:0] op_b = mem_fwd_b ? mem_result_reg : wb_fwd_b ? wb_result_reg : ex_b_reg;

  wire [31:0] alu_result;

  rqc_alu u_alu (
      .op    (ex_alu_op_reg),
      .a     (op_a),
      .b     (ex_b_is_imm_reg ? ex_imm_reg : op_b),
      .result(alu_result)
  );

  // Branch condition
  reg  branch_true;
  wire equal = (op_a == op_b);
  wire less = ($signed(op_a) < $signed(op_b));
  wire less_unsigned = (op_a < op_b);

  always @(*) begin
    case (ex_cond_reg)
      COND_EQ:  branch_true = equal;
      COND_NE:  branch_true = !equal;
      COND_LT:  branch_true = less;
      COND_GE:  branch_true = !less;
      COND_LTU: branch_true = less_unsigned;
      COND_GEU: branch_true = !less_unsigned;
      default:  branch_true = 1'b0;
    endcase
  end

  // Loop counters
  wire [31:0] loop_value;
  wire loop_nonzero = (loop_value != 32'd0);
  wire loop_taken = loop_nonzero && (loop_value != 32'd1);

  // Scratchpad address check, the ALU adds base and offset
  wire spad_access = ex_load_reg || ex_store_reg;
  wire spad_bad = spad_access && ((alu_result[31:12] != 20'd0) || (alu_result[1:0] != 2'd0));

  // Result fetch
  wire [7:0] fmr_issued = issued_count[{ex_fmr_qubit_reg, 3'd0}+:`RQC_SEQ_W];
  wire [15:0] fmr_result = result_reg[{ex_fmr_qubit_reg, 4'd0}+:16];
  wire fmr_ready = !m_qi_valid_reg && issue_idle && (fmr_result[`RQC_RR_SEQ] == fmr_issued);

  // EX stall and commit
  wire qi_blocked = m_qi_valid_reg && !m_qi_ready;
  wire ex_hold = ex_valid_reg && ((ex_quantum_reg && qi_blocked) || (ex_fmr_reg && !fmr_ready));
  // A halt does not kill the front in its own cycle, because the address check
  // behind it is the latest signal in EX. The next instruction enters EX and
  // is dropped there, since nothing commits once the core has left RUNNING.
  wire ex_commit = ex_valid_reg && !ex_hold && !stop_now && running;
  wire ex_error = ex_illegal_reg || spad_bad;
  wire ex_halt = ex_commit && (ex_halt_reg || ex_error);
  wire ex_taken = (ex_branch_reg && branch_true) || ex_jal_reg || ex_jalr_reg ||
      (ex_loop_reg && loop_taken);
  wire ex_redirect = ex_commit && ex_taken;
  wire [PC_W-1:0] redirect_pc = ex_jalr_reg ? alu_result[PC_W-1:0] : ex_target_reg;

  wire loop_write = ex_commit && (ex_lset_reg || ex_lsetr_reg || (ex_loop_reg && loop_nonzero));
  wire [31:0] loop_write_value = ex_lset_reg ? ex_imm_reg : ex_lsetr_reg ? op_a : loop_value - 32'd1;

  // The gate opens for any loop instruction in EX, since loop_write waits for
  // the commit decision, which comes too late for a gate enable.
  wire loop_en = (ex_valid_reg & (ex_lset_reg | ex_lsetr_reg | ex_loop_reg)) | rst;
  wire loop_clk;

  rqc_clock_gate u_loop_gate (
      .clk    (clk),
      .en     (loop_en),
      .test_en(test_mode),
      .gclk   (loop_clk)
  );

  rqc_loop_counters #(
      .WIDTH(32),
      .COUNT(4)
  ) u_loop_counters (
      .clk     (loop_clk),
      .rst     (rst),
      .rd_index(ex_loop_index_reg),
      .rd_value(loop_value),
      .wr_en   (loop_write),
      .wr_index(ex_loop_index_reg),
      .wr_value(loop_write_value)
  );

  // EX result
  wire [PC_W-1:0] link_pc = ex_pc_reg + 1'b1;
  reg [31:0] ex_result;

  always @(*) begin
    case (ex_result_sel_reg)
      RESULT_LINK: ex_result = {{(32 - PC_W) {1'b0}}, link_pc};
      RESULT_LOOP: ex_result = loop_value;
      RESULT_FMR:  ex_result = {16'd0, fmr_result};
      RESULT_ALU:  ex_result = alu_result;
      default:     ex_result = alu_result;
    endcase
  end

  // Quantum entry
  wire qi_load = ex_commit && ex_quantum_reg;
  wire [31:0] qi_data = (ex_qi_source_reg == QI_SOURCE_REG) ? op_a
      : (ex_qi_source_reg == QI_SOURCE_REG_LOW) ? {ex_imm_reg[31:16], op_a[15:0]}
      : ex_imm_reg;

  // ---------------------------------------------------------------- Hazards

  // Load interlock, two cycles for a use right after the load and one for a
  // use one instruction later
  wire load_in_ex = ex_valid_reg && ex_load_reg && (ex_rd_reg != 5'd0);
  wire load_in_mem = mem_valid_reg && mem_we_reg && mem_load_reg;
  wire use_of_ex = (dec_uses_rs1 && dec_rs1 == ex_rd_reg) || (dec_uses_rs2 && dec_rs2 == ex_rd_reg);
  wire use_of_mem = (dec_uses_rs1 && dec_rs1 == mem_rd_reg) || (dec_uses_rs2 && dec_rs2 == mem_rd_reg);
  wire load_use = id_valid_reg && ((load_in_ex && use_of_ex) || (load_in_mem && use_of_mem));
  wire id_hold = ex_hold || load_use;
  wire kill_front = ex_redirect || stop_now || !running;
  wire fetch_go = running && !id_hold;
  wire id_advance = id_valid_reg && !id_hold && !kill_front;

  // ---------------------------------------------------------------- IF

  assign prog_rd_en   = fetch_go;
  assign prog_rd_addr = pc_reg;

  always @(posedge clk) begin
    if (rst) begin
      pc_reg <= {PC_W{1'b0}};
    end else if (run_start) begin
      pc_reg <= start_pc;
    end else if (ex_redirect) begin
      pc_reg <= redirect_pc;
    end else if (fetch_go) begin
      pc_reg <= pc_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      id_valid_reg <= 1'b0;
      id_pc_reg <= {PC_W{1'b0}};
    end else begin
      if (kill_front) begin
        id_valid_reg <= 1'b0;
      end else if (!id_hold) begin
        id_valid_reg <= fetch_go;
      end
      if (fetch_go) begin
        id_pc_reg <= pc_reg;
      end
    end
  end

  // Bundle words left after the header in ID
  always @(posedge clk) begin
    if (rst || kill_front) begin
      bundle_left_reg <= 3'd0;
    end else if (id_advance) begin
      if (in_bundle) begin
        bundle_left_reg <= bundle_left_reg - 3'd1;
      end else if (dec_bundle_header) begin
        bundle_left_reg <= dec_bundle_words;
      end
    end
  end

  // ---------------------------------------------------------------- ID to EX

  // Stage data clock gates
  // A stall reloads ex_a and ex_b with the forwarded operands, which differ
  // from the held ones only while MEM or WB still holds a result. The stall
  // decision is the latest term of both enables, and the redirect is kept out.
  wire ex_en = (id_valid_reg & ~ex_hold) | (ex_hold & (mem_valid_reg | wb_valid_reg));
  wire late_en = (ex_valid_reg & ~ex_hold) | mem_valid_reg;
  wire ex_clk;
  wire late_clk;

  rqc_clock_gate u_ex_gate (
      .clk    (clk),
      .en     (ex_en),
      .test_en(test_mode),
      .gclk   (ex_clk)
  );

  rqc_clock_gate u_late_gate (
      .clk    (clk),
      .en     (late_en),
      .test_en(test_mode),
      .gclk   (late_clk)
  );

  always @(posedge clk) begin
    if (rst) begin
      ex_valid_reg <= 1'b0;
    end else if (stop_now || !running) begin
      ex_valid_reg <= 1'b0;
    end else if (!ex_hold) begin
      ex_valid_reg <= id_advance && !load_use;
    end
  end

  always @(posedge ex_clk) begin
    if (ex_hold) begin
      // Keep the operands current while MEM and WB drain under the stall
      ex_a_reg <= op_a;
      ex_b_reg <= op_b;
    end else if (id_advance) begin
      ex_pc_reg <= id_pc_reg;
      ex_rs1_reg <= dec_uses_rs1 ? dec_rs1 : 5'd0;
      ex_rs2_reg <= dec_uses_rs2 ? dec_rs2 : 5'd0;
      ex_a_reg <= dec_uses_rs1 ? id_a : 32'd0;
      ex_b_reg <= dec_uses_rs2 ? id_b : 32'd0;
      ex_imm_reg <= dec_imm;
      ex_b_is_imm_reg <= dec_b_is_imm;
      ex_alu_op_reg <= dec_alu_op;
      ex_result_sel_reg <= dec_result_sel;
      ex_rd_reg <= dec_rd;
      ex_we_reg <= dec_writes_rd && (dec_rd != 5'd0);
      ex_load_reg <= dec_load;
      ex_store_reg <= dec_store;
      ex_branch_reg <= dec_branch;
      ex_cond_reg <= dec_cond;
      ex_jal_reg <= dec_jal;
      ex_jalr_reg <= dec_jalr;
      ex_target_reg <= id_target;
      ex_lset_reg <= dec_lset;
      ex_lsetr_reg <= dec_lsetr;
      ex_loop_reg <= dec_loop;
      ex_loop_index_reg <= dec_loop_index;
      ex_fmr_reg <= dec_fmr;
      ex_fmr_qubit_reg <= dec_fmr_qubit;
      ex_quantum_reg <= dec_quantum;
      ex_qi_kind_reg <= dec_qi_kind;
      ex_qi_source_reg <= dec_qi_source;
      ex_halt_reg <= dec_halt;
      ex_illegal_reg <= dec_illegal;
    end
  end

  // ---------------------------------------------------------------- Core state

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= `RQC_CORE_STOPPED;
      halt_pc_reg <= {PC_W{1'b0}};
      halt_cause_reg <= 4'd0;
      halt_pulse_reg <= 1'b0;
      err_set_reg <= 16'd0;
    end else begin
      halt_pulse_reg <= ex_halt;
      err_set_reg <= 16'd0;
      if (run_start) begin
        state_reg <= `RQC_CORE_RUNNING;
      end else if (stop_now) begin
        state_reg <= `RQC_CORE_STOPPED;
      end else if (ex_halt) begin
        state_reg <= `RQC_CORE_HALTED;
      end
      if (ex_halt) begin
        halt_pc_reg <= ex_pc_reg;
        err_set_reg[`RQC_ERR_HALT] <= 1'b1;
        if (ex_illegal_reg) begin
          halt_cause_reg <= `RQC_HALT_ILLEGAL;
          err_set_reg[`RQC_ERR_ILLEGAL] <= 1'b1;
        end else if (spad_bad) begin
          halt_cause_reg <= `RQC_HALT_SPAD;
          err_set_reg[`RQC_ERR_SPAD] <= 1'b1;
        end else begin
          halt_cause_reg <= `RQC_HALT_INSN;
        end
      end
    end
  end

  // ---------------------------------------------------------------- Issue FIFO output

  always @(posedge clk) begin
    if (rst) begin
      m_qi_valid_reg <= 1'b0;
    end else if (qi_load) begin
      m_qi_valid_reg <= 1'b1;
    end else if (m_qi_ready) begin
      m_qi_valid_reg <= 1'b0;
    end
  end

  always @(posedge late_clk) begin
    if (qi_load) begin
      m_qi_kind_reg <= ex_qi_kind_reg;
      m_qi_data_reg <= qi_data;
    end
  end

  // ---------------------------------------------------------------- MEM

  always @(posedge clk) begin
    if (rst) begin
      mem_valid_reg <= 1'b0;
      mem_we_reg <= 1'b0;
      mem_spad_req_reg <= 1'b0;
    end else begin
      mem_valid_reg <= ex_commit && !ex_error;
      mem_we_reg <= ex_commit && !ex_error && ex_we_reg;
      mem_spad_req_reg <= ex_commit && !ex_error && spad_access;
    end
  end

  always @(posedge late_clk) begin
    if (ex_commit) begin
      mem_rd_reg <= ex_rd_reg;
      mem_result_reg <= ex_result;
      mem_load_reg <= ex_load_reg;
      mem_store_reg <= ex_store_reg;
    end
    if (ex_commit && spad_access) begin
      mem_addr_reg  <= alu_result[SPAD_ADDR_W+1:2];
      mem_wdata_reg <= op_b;
    end
  end

  assign spad_req = mem_spad_req_reg;
  assign spad_we = mem_store_reg;
  assign spad_addr = mem_addr_reg;
  assign spad_wdata = mem_wdata_reg;

  // ---------------------------------------------------------------- WB

  always @(posedge clk) begin
    if (rst) begin
      wb_valid_reg <= 1'b0;
      wb_we_reg <= 1'b0;
    end else begin
      wb_valid_reg <= mem_valid_reg;
      wb_we_reg <= mem_valid_reg && mem_we_reg;
    end
  end

  always @(posedge late_clk) begin
    if (mem_valid_reg) begin
      wb_rd_reg <= mem_rd_reg;
      wb_result_reg <= mem_result_reg;
      wb_load_reg <= mem_load_reg;
    end
  end

  // ---------------------------------------------------------------- Outputs

  assign core_state = state_reg;
  assign halt_pc = halt_pc_reg;
  assign halt_cause = halt_cause_reg;
  assign halt_pulse = halt_pulse_reg;
  assign err_set = err_set_reg;
  assign m_qi_valid = m_qi_valid_reg;
  assign m_qi_kind = m_qi_kind_reg;
  assign m_qi_data = m_qi_data_reg;

endmodule
