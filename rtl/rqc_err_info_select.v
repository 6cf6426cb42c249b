// Error-info source select, one report a cycle by fixed priority
`include "rqc_defs.vh"

module rqc_err_info_select (
    input  wire        timeline_pulse,
    input  wire [12:0] timeline_info,
    input  wire        issue_pulse,
    input  wire [12:0] issue_info,
    input  wire [ 5:0] tone_cut_pulse,
    input  wire [29:0] tone_cut_tone,
    input  wire        flux_cut_pulse,
    input  wire [ 3:0] flux_cut_chan,
    output reg         info_pulse,
    output reg  [12:0] info
);

  localparam TONE_LINES = 6;

  reg     [4:0] cut_tone;
  reg     [4:0] cut_lane;
  reg           cut_any;
  integer       line;

  // Lowest tone line with a cut
  always @(*) begin
    cut_any  = 1'b0;
    cut_tone = 5'd0;
    for (line = TONE_LINES - 1; line >= 0; line = line - 1) begin
      if (tone_cut_pulse[line]) begin
        cut_any  = 1'b1;
        cut_tone = tone_cut_tone[line*5+:5];
      end
    end
    cut_lane = cut_tone[4] ? (5'd`RQC_LANE_RO0 + {4'd0, cut_tone[3]}) : {3'd0, cut_tone[3:2]};
  end

  // Priority
  always @(*) begin
    info_pulse = 1'b1;
    if (timeline_pulse) begin
      info = timeline_info;
    end else if (issue_pulse) begin
      info = issue_info;
    end else if (cut_any) begin
      info = {cut_lane, 4'd0, cut_tone[3:0]};
    end else if (flux_cut_pulse) begin
      info = {5'd`RQC_LANE_FLUX0 + {1'b0, flux_cut_chan}, 4'd0, flux_cut_chan};
    end else begin
      info_pulse = 1'b0;
      info = 13'd0;
    end
  end

endmodule
