`include "rqc_defs.vh"

// Per-tone sums of the window I and Q values and a count of the windows summed,
// so the host can average. Late and gap windows are left out. Reports and
// markers are registered first, so the adds start from flops. A capture moves
// a feedline's live sums to its snapshot two cycles later, after the windows
// of the capture cycle have been added, because they belong to the shot its
// marker closes. At every marker we also copy the live sums as they stand at
// the marker. A settle, for a boundary at the last marker of a drained block,
// moves that copy to the snapshot and leaves the windows since the marker
// in the live sums.
module rqc_iq_sums #(
    parameter integer QUBITS       = `RQC_NUM_QUBITS,
    parameter integer STATS_QUBITS = `RQC_NUM_QUBITS,
    parameter integer TONES        = `RQC_RO_TONES,
    parameter integer VALUE_W      = `RQC_ACQ_ACC_W,
    parameter integer SUM_W        = `RQC_STATS_IQ_SUM_W,
    parameter integer COUNT_W      = `RQC_STATS_COUNT_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      core_rst_n,
    input  wire [        QUBITS-1:0] res_valid,
    input  wire [        QUBITS-1:0] res_late,
    input  wire [        QUBITS-1:0] res_gap,
    input  wire [QUBITS*VALUE_W-1:0] res_i,
    input  wire [QUBITS*VALUE_W-1:0] res_q,
    input  wire [               1:0] res_marker,
    input  wire [               1:0] capture,
    input  wire [               1:0] settle,
    output wire [  QUBITS*SUM_W-1:0] snap_i,
    output wire [  QUBITS*SUM_W-1:0] snap_q,
    output wire [QUBITS*COUNT_W-1:0] snap_windows
);

  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // Line timing: the copy and the take come two cycles after the marker or
  // capture, the drop one cycle after the settle
  reg [1:0] marker_reg;
  reg [1:0] copy_reg;
  reg [1:0] capture_reg;
  reg [1:0] take_reg;
  reg [1:0] drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      marker_reg  <= 2'b00;
      copy_reg    <= 2'b00;
      capture_reg <= 2'b00;
      take_reg    <= 2'b00;
      drop_reg    <= 2'b00;
    end else begin
      marker_reg  <= core_rst_n ? res_marker : 2'b00;
      copy_reg    <= marker_reg;
      capture_reg <= capture;
      take_reg    <= capture_reg;
      drop_reg    <= settle;
    end
  end

  genvar g;

  generate
    for (g = 0; g < QUBITS; g = g + 1) begin : g_tone
      if (g < STATS_QUBITS) begin : g_sums
        localparam integer LINE = g / TONES;

        reg good_reg;
        reg [VALUE_W-1:0] value_i_reg;
        reg [VALUE_W-1:0] value_q_reg;
        reg [SUM_W-1:0] mark_i_reg;
        reg [SUM_W-1:0] mark_q_reg;
        reg [SUM_W-1:0] snap_i_reg;
        reg [SUM_W-1:0] snap_q_reg;
        reg [COUNT_W-1:0] live_windows_reg;
        reg [COUNT_W-1:0] mark_windows_reg;
        reg [COUNT_W-1:0] snap_windows_reg;
        wire [SUM_W-1:0] live_i;
        wire [SUM_W-1:0] live_q;

        // Registered report
        wire good = core_rst_n && res_valid[g] && !res_late[g] && !res_gap[g];

        always @(posedge clk) begin
          if (!rst_n) begin
            good_reg <= 1'b0;
          end else begin
            good_reg <= good;
          end
          if (good) begin
            value_i_reg <= res_i[VALUE_W*g+:VALUE_W];
            value_q_reg <= res_q[VALUE_W*g+:VALUE_W];
          end
        end

        // Live sums
        rqc_iq_acc #(
            .VALUE_W(VALUE_W),
            .SUM_W  (SUM_W)
        ) u_sum_i (
            .clk    (clk),
            .rst_n  (rst_n),
            .add    (good_reg),
            .restart(take_reg[LINE]),
            .value  (value_i_reg),
            .drop   (drop_reg[LINE]),
            .other  (mark_i_reg),
            .sum    (live_i)
        );

        rqc_iq_acc #(
            .VALUE_W(VALUE_W),
            .SUM_W  (SUM_W)
        ) u_sum_q (
            .clk    (clk),
            .rst_n  (rst_n),
            .add    (good_reg),
            .restart(take_reg[LINE]),
            .value  (value_q_reg),
            .drop   (drop_reg[LINE]),
            .other  (mark_q_reg),
            .sum    (live_q)
        );

        // Copy at the last marker, and the snapshot
        always @(posedge clk) begin
          if (!rst_n || take_reg[LINE] || drop_reg[LINE]) begin
            mark_i_reg       <= {SUM_W{1'b0}};
            mark_q_reg       <= {SUM_W{1'b0}};
            mark_windows_reg <= {COUNT_W{1'b0}};
          end else if (copy_reg[LINE]) begin
            mark_i_reg       <= live_i;
            mark_q_reg       <= live_q;
            mark_windows_reg <= live_windows_reg;
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            snap_i_reg       <= {SUM_W{1'b0}};
            snap_q_reg       <= {SUM_W{1'b0}};
            snap_windows_reg <= {COUNT_W{1'b0}};
          end else if (take_reg[LINE]) begin
            snap_i_reg       <= live_i;
            snap_q_reg       <= live_q;
            snap_windows_reg <= live_windows_reg;
          end else if (drop_reg[LINE]) begin
            snap_i_reg       <= mark_i_reg;
            snap_q_reg       <= mark_q_reg;
            snap_windows_reg <= mark_windows_reg;
          end
        end

        // Window count
        always @(posedge clk) begin
          if (!rst_n) begin
            live_windows_reg <= {COUNT_W{1'b0}};
          end else if (take_reg[LINE]) begin
            live_windows_reg <= {{(COUNT_W - 1) {1'b0}}, good_reg};
          end else if (drop_reg[LINE]) begin
            live_windows_reg <= live_windows_reg - mark_windows_reg;
          end else if (good_reg) begin
            live_windows_reg <= live_windows_reg + ONE;
          end
        end

        assign snap_i[SUM_W*g+:SUM_W] = snap_i_reg;
        assign snap_q[SUM_W*g+:SUM_W] = snap_q_reg;
        assign snap_windows[COUNT_W*g+:COUNT_W] = snap_windows_reg;
      end else begin : g_none
        assign snap_i[SUM_W*g+:SUM_W] = {SUM_W{1'b0}};
        assign snap_q[SUM_W*g+:SUM_W] = {SUM_W{1'b0}};
        assign snap_windows[COUNT_W*g+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end
  endgenerate

endmodule
