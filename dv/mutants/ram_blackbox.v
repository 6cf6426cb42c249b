// Single-port RAM wrapper as a black box, for equivalence proofs of one unit
(* blackbox *)
module rqc_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 128
) (
    input  wire                     clk,
    input  wire                     cs,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);
endmodule
