// Classical pipeline ALU
`include "rqc_defs.vh"

module rqc_alu (
    input  wire [ 3:0] op,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output reg  [31:0] result
);

  wire [31:0] sum = a + b;
  wire [31:0] difference = a - b;
  wire less_signed = ($signed(a) < $signed(b));
  wire less_unsigned = (a < b);
  wire [4:0] shift = b[4:0];

  always @(*) begin
    case (op)
      `RQC_ALU_ADD:  result = sum;
      `RQC_ALU_SUB:  result = difference;
      `RQC_ALU_AND:  result = a & b;
      `RQC_ALU_OR:   result = a | b;
      `RQC_ALU_XOR:  result = a ^ b;
      `RQC_ALU_SLT:  result = {31'd0, less_signed};
      `RQC_ALU_SLTU: result = {31'd0, less_unsigned};
      `RQC_ALU_SLL:  result = a << shift;
      `RQC_ALU_SRL:  result = a >> shift;
      `RQC_ALU_SRA:  result = $unsigned($signed(a) >>> shift);
      default:       result = sum;
    endcase
  end

endmodule
