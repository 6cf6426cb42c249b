// One step of an own-qubit conditional split on one line
//
// We take the lowest tone still to be written and pick every remaining tone
// whose expected sequence number matches it. Without an own-qubit condition
// the whole remainder goes in one step.
`include "rqc_defs.vh"

module rqc_issue_group #(
    parameter TONES = 4
) (
    input  wire [           TONES-1:0] remaining,
    input  wire                        own,
    input  wire [TONES*`RQC_SEQ_W-1:0] seq,
    output wire [           TONES-1:0] group,
    output reg  [      `RQC_SEQ_W-1:0] group_seq
);

  wire [TONES-1:0] lowest = remaining & (~remaining + 1'b1);
  reg [TONES-1:0] same;
  integer t;

  always @(*) begin
    group_seq = {`RQC_SEQ_W{1'b0}};
    for (t = 0; t < TONES; t = t + 1) begin
      group_seq = group_seq | ({`RQC_SEQ_W{lowest[t]}} & seq[t*`RQC_SEQ_W+:`RQC_SEQ_W]);
    end
    for (t = 0; t < TONES; t = t + 1) begin
      same[t] = (seq[t*`RQC_SEQ_W+:`RQC_SEQ_W] == group_seq);
    end
  end

  assign group = own ? (remaining & same) : remaining;

endmodule
