// SRAM macro as the gating proofs see it: read data may be anything in any
// cycle
//
// The wrapper takes the macro output only in the cycle after a read, and the
// proofs check that the macro is selected only with its gate open, so they
// need nothing more of the macro.
module rqc_sram_macro_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 128,
    parameter NAME  = "sram"
) (
    // verilator lint_off UNUSEDSIGNAL
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    // verilator lint_on UNUSEDSIGNAL
    output wire [        WIDTH-1:0] rd_out
);

  (* anyseq *) wire [WIDTH-1:0] any_word;

  assign rd_out = any_word;

endmodule
