// Instruction decoder for the classical pipeline
//
// We decode one word in ID into the controls that EX needs. Words inside a
// bundle are operation words and are never decoded by their major opcode, so
// the caller tells us with in_bundle.
`include "rqc_defs.vh"

module rqc_decode (
    input wire [`RQC_INSN_W-1:0] insn,
    input wire                   in_bundle,

    // Register use
    output reg        uses_rs1,
    output reg  [4:0] rs1,
    output reg        uses_rs2,
    output reg  [4:0] rs2,
    output reg        writes_rd,
    output wire [4:0] rd,

    // Operands and ALU
    output reg [31:0] imm,
    output reg        b_is_imm,
    output reg [ 3:0] alu_op,
    output reg [ 1:0] result_sel,

    // Memory
    output reg is_load,
    output reg is_store,

    // Control flow
    output reg         is_branch,
    output wire [ 2:0] branch_cond,
    output reg         is_jal,
    output reg         is_jalr,
    output reg  [13:0] target_offset,

    // Loop counters
    output reg       is_lset,
    output reg       is_lsetr,
    output reg       is_loop,
    output reg [1:0] loop_index,

    // Quantum and system
    output reg        is_fmr,
    output wire [3:0] fmr_qubit,
    output reg        is_quantum,
    output reg  [2:0] qi_kind,
    output reg  [1:0] qi_source,
    output reg        is_bundle_header,
    output wire [2:0] bundle_words,
    output reg        is_halt,
    output reg        illegal
);

  localparam RESULT_ALU = 2'd0;
  localparam RESULT_LINK = 2'd1;
  localparam RESULT_LOOP = 2'd2;
  localparam RESULT_FMR = 2'd3;

  localparam QI_SOURCE_IMM = 2'd0;
  localparam QI_SOURCE_REG = 2'd1;
  localparam QI_SOURCE_REG_LOW = 2'd2;

  wire [ 5:0] major = insn[`RQC_I_MAJOR];
  wire [15:0] imm16 = insn[`RQC_I_IMM16];
  wire [31:0] imm_sext = {{16{imm16[15]}}, imm16};
  wire [31:0] imm_zext = {16'd0, imm16};
  wire [ 3:0] funct = insn[`RQC_I_FUNCT];

  assign rd = insn[`RQC_I_RD];
  assign branch_cond = major[2:0];
  assign fmr_qubit = insn[3:0];
  assign bundle_words = {1'b0, insn[`RQC_QB_NOPS]} + 3'd1;

  always @(*) begin
    uses_rs1 = 1'b0;
    rs1 = insn[`RQC_I_RS1];
    uses_rs2 = 1'b0;
    rs2 = insn[`RQC_I_RS2];
    writes_rd = 1'b0;
    imm = imm_sext;
    b_is_imm = 1'b1;
    alu_op = `RQC_ALU_ADD;
    result_sel = RESULT_ALU;
    is_load = 1'b0;
    is_store = 1'b0;
    is_branch = 1'b0;
    is_jal = 1'b0;
    is_jalr = 1'b0;
    target_offset = imm16[13:0];
    is_lset = 1'b0;
    is_lsetr = 1'b0;
    is_loop = 1'b0;
    loop_index = insn[22:21];
    is_fmr = 1'b0;
    is_quantum = 1'b0;
    qi_kind = `RQC_IF_KIND_OP;
    qi_source = QI_SOURCE_IMM;
    is_bundle_header = 1'b0;
    is_halt = 1'b0;
    illegal = 1'b0;

    if (in_bundle) begin
      // Operation word, passed to issue whole
      is_quantum = 1'b1;
      qi_kind = `RQC_IF_KIND_OP;
      imm = insn;
    end else begin
      case (major)
        `RQC_MAJ_ALU: begin
          uses_rs1 = 1'b1;
          uses_rs2 = 1'b1;
          writes_rd = 1'b1;
          b_is_imm = 1'b0;
          alu_op = funct;
          illegal = (insn[10:4] != 7'd0) || (funct > `RQC_ALU_SRA);
        end
        `RQC_MAJ_ADDI, `RQC_MAJ_SLTI: begin
          uses_rs1 = 1'b1;
          writes_rd = 1'b1;
          alu_op = (major == `RQC_MAJ_ADDI) ? `RQC_ALU_ADD : `RQC_ALU_SLT;
        end
        `RQC_MAJ_SLTIU: begin
          uses_rs1 = 1'b1;
          writes_rd = 1'b1;
          alu_op = `RQC_ALU_SLTU;
        end
        `RQC_MAJ_ANDI, `RQC_MAJ_ORI, `RQC_MAJ_XORI: begin
          uses_rs1 = 1'b1;
          writes_rd = 1'b1;
          imm = imm_zext;
          alu_op = (major == `RQC_MAJ_ANDI) ?
          `RQC_ALU_AND
          : (major == `RQC_MAJ_ORI) ? `RQC_ALU_OR : `RQC_ALU_XOR;
        end
        `RQC_MAJ_SLLI, `RQC_MAJ_SRLI, `RQC_MAJ_SRAI: begin
          uses_rs1 = 1'b1;
          writes_rd = 1'b1;
          imm = {27'd0, insn[4:0]};
          alu_op = (major == `RQC_MAJ_SLLI) ?
          `RQC_ALU_SLL
          : (major == `RQC_MAJ_SRLI) ? `RQC_ALU_SRL : `RQC_ALU_SRA;
          illegal = (insn[15:5] != 11'd0);
        end
        `RQC_MAJ_LUI: begin
          // rs1 is zero by encoding, so rd = r0 + (imm16 << 16)
          uses_rs1 = 1'b1;
          writes_rd = 1'b1;
          imm = {imm16, 16'd0};
          illegal = (insn[`RQC_I_RS1] != 5'd0);
        end
        `RQC_MAJ_LW: begin
          uses_rs1  = 1'b1;
          writes_rd = 1'b1;
          is_load   = 1'b1;
        end
        `RQC_MAJ_SW: begin
          uses_rs1 = 1'b1;
          uses_rs2 = 1'b1;
          rs2 = insn[`RQC_I_RD];
          is_store = 1'b1;
        end
        `RQC_MAJ_BEQ, `RQC_MAJ_BNE, `RQC_MAJ_BLT, `RQC_MAJ_BGE, `RQC_MAJ_BLTU, `RQC_MAJ_BGEU: begin
          uses_rs1 = 1'b1;
          rs1 = insn[`RQC_I_RD];
          uses_rs2 = 1'b1;
          rs2 = insn[`RQC_I_RS1];
          is_branch = 1'b1;
        end
        `RQC_MAJ_JAL: begin
          writes_rd = 1'b1;
          is_jal = 1'b1;
          result_sel = RESULT_LINK;
          target_offset = insn[13:0];
        end
        `RQC_MAJ_JALR: begin
          uses_rs1 = 1'b1;
          writes_rd = 1'b1;
          is_jalr = 1'b1;
          result_sel = RESULT_LINK;
        end
        `RQC_MAJ_LSET: begin
          is_lset = 1'b1;
          imm = imm_zext;
        end
        `RQC_MAJ_LSETR: begin
          uses_rs1 = 1'b1;
          is_lsetr = 1'b1;
        end
        `RQC_MAJ_LOOP: begin
          is_loop = 1'b1;
        end
        `RQC_MAJ_LGET: begin
          writes_rd  = 1'b1;
          loop_index = insn[17:16];
          result_sel = RESULT_LOOP;
        end
        `RQC_MAJ_FMR: begin
          writes_rd = 1'b1;
          is_fmr = 1'b1;
          result_sel = RESULT_FMR;
        end
        `RQC_MAJ_QBUNDLE: begin
          is_quantum = 1'b1;
          is_bundle_header = 1'b1;
          qi_kind = `RQC_IF_KIND_ADVANCE;
          imm = {8'd0, insn[`RQC_QB_WAIT]};
        end
        `RQC_MAJ_QWAITR: begin
          uses_rs1 = 1'b1;
          is_quantum = 1'b1;
          qi_kind = `RQC_IF_KIND_ADVANCE;
          qi_source = QI_SOURCE_REG;
        end
        `RQC_MAJ_QMASK, `RQC_MAJ_QMASKR: begin
          is_quantum = 1'b1;
          qi_kind = `RQC_IF_KIND_MASK;
          imm = {13'd0, insn[23:21], imm16};
          if (major == `RQC_MAJ_QMASKR) begin
            uses_rs1  = 1'b1;
            qi_source = QI_SOURCE_REG_LOW;
          end
        end
        `RQC_MAJ_QSHOT: begin
          is_quantum = 1'b1;
          qi_kind = `RQC_IF_KIND_SHOT;
          imm = 32'd0;
        end
        `RQC_MAJ_HALT: begin
          is_quantum = 1'b1;
          is_halt = 1'b1;
          qi_kind = `RQC_IF_KIND_HALT;
          imm = 32'd0;
        end
        default: begin
          illegal = 1'b1;
        end
      endcase
    end
  end

endmodule
