`include "rqc_defs.vh"

// Per-tone sums of the window I and Q values and a count of the windows summed,
// so the host can average. Late and gap windows are left out. A window is
// summed into one of two banks by its shot parity, so windows that report
// ahead of their shot's marker stay apart. When a marker passes we move the
// bank of the shot it closes to a fold copy and add that to the closed sums,
// which a capture or settle then moves to the snapshot. The fold copy of each
// feedline's last marker also lets a core reset take a dropped shot back out.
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
    input  wire                      test_mode,
    input  wire [        QUBITS-1:0] res_valid,
    input  wire [        QUBITS-1:0] res_late,
    input  wire [        QUBITS-1:0] res_gap,
    input  wire [        QUBITS-1:0] res_shot,
    input  wire [QUBITS*VALUE_W-1:0] res_i,
    input  wire [QUBITS*VALUE_W-1:0] res_q,
    input  wire [               1:0] res_marker,
    input  wire [               1:0] res_marker_shot,
    input  wire [               1:0] capture,
    input  wire [               1:0] settle,
    input  wire [               1:0] reset_lead,
    input  wire [               1:0] reset_captured,
    output wire [  QUBITS*SUM_W-1:0] snap_i,
    output wire [  QUBITS*SUM_W-1:0] snap_q,
    output wire [QUBITS*COUNT_W-1:0] snap_windows
);

  localparam integer TAKE_DELAY = 4;

  // Line timing. A marker in cycle t moves its bank to the fold copy at the
  // end of t + 2, once the reports of t are in the bank, and the closed sums
  // add the copy at the end of t + 3. A capture or settle takes the closed
  // sums in t + 4, with that fold in.
  reg [1:0] marker_reg;
  reg [1:0] marker_shot_reg;
  reg [1:0] fold_reg;
  reg [1:0] fold_shot_reg;
  reg [1:0] add_reg;
  reg [1:0] take_pipe_reg[0:TAKE_DELAY-1];
  wire [1:0] take = take_pipe_reg[TAKE_DELAY-1];

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      marker_reg <= 2'b00;
      fold_reg   <= 2'b00;
      add_reg    <= 2'b00;
      for (k = 0; k < TAKE_DELAY; k = k + 1) begin
        take_pipe_reg[k] <= 2'b00;
      end
    end else begin
      marker_reg       <= core_rst_n ? res_marker : 2'b00;
      fold_reg         <= marker_reg;
      add_reg          <= fold_reg;
      take_pipe_reg[0] <= capture | settle;
      for (k = 1; k < TAKE_DELAY; k = k + 1) begin
        take_pipe_reg[k] <= take_pipe_reg[k-1];
      end
    end
    marker_shot_reg <= res_marker_shot;
    fold_shot_reg   <= marker_shot_reg;
  end

  // Core reset. The banks hold only shots the reset drops and restart at the
  // end of r + 2, after the last marker from before the reset has moved its
  // bank out. A feedline that had closed a dropped shot takes that shot's
  // fold copy back out of its closed sums in r + 4, once the last fold and
  // take from before the reset are done. If it had already moved the sums to
  // the snapshot for a boundary the reset puts back, the closed sums restart
  // from that snapshot instead. This relies on no marker in r + 1, which the
  // empty timeline after a core reset ensures.
  reg reset_seen_reg;
  reg [1:0] clear_pipe_reg;
  reg [1:0] lead_pipe_reg[0:TAKE_DELAY-1];
  reg [1:0] captured_pipe_reg[0:TAKE_DELAY-1];
  wire reset_first = rst_n && !core_rst_n && !reset_seen_reg;
  wire [1:0] bank_clear = {2{clear_pipe_reg[1]}};
  wire [1:0] fix = lead_pipe_reg[TAKE_DELAY-1];
  wire [1:0] fix_from_snapshot = captured_pipe_reg[TAKE_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b0;
      clear_pipe_reg <= 2'b00;
      for (k = 0; k < TAKE_DELAY; k = k + 1) begin
        lead_pipe_reg[k]     <= 2'b00;
        captured_pipe_reg[k] <= 2'b00;
      end
    end else begin
      reset_seen_reg       <= !core_rst_n;
      clear_pipe_reg       <= {clear_pipe_reg[0], reset_first};
      lead_pipe_reg[0]     <= reset_lead;
      captured_pipe_reg[0] <= reset_captured;
      for (k = 1; k < TAKE_DELAY; k = k + 1) begin
        lead_pipe_reg[k]     <= lead_pipe_reg[k-1];
        captured_pipe_reg[k] <= captured_pipe_reg[k-1];
      end
    end
  end

  genvar g;

  generate
    for (g = 0; g < QUBITS; g = g + 1) begin : g_tone
      if (g < STATS_QUBITS) begin : g_sums
        localparam integer LINE = g / TONES;

        rqc_iq_tone #(
            .VALUE_W(VALUE_W),
            .SUM_W  (SUM_W),
            .COUNT_W(COUNT_W)
        ) u_tone (
            .clk              (clk),
            .rst_n            (rst_n),
            .core_rst_n       (core_rst_n),
            .test_mode        (test_mode),
            .good             (core_rst_n && res_valid[g] && !res_late[g] && !res_gap[g]),
            .shot             (res_shot[g]),
            .value_i          (res_i[VALUE_W*g+:VALUE_W]),
            .value_q          (res_q[VALUE_W*g+:VALUE_W]),
            .fold             (fold_reg[LINE]),
            .fold_shot        (fold_shot_reg[LINE]),
            .add              (add_reg[LINE]),
            .take             (take[LINE]),
            .clear            (bank_clear[LINE]),
            .fix              (fix[LINE]),
            .fix_from_snapshot(fix_from_snapshot[LINE]),
            .snap_i           (snap_i[SUM_W*g+:SUM_W]),
            .snap_q           (snap_q[SUM_W*g+:SUM_W]),
            .snap_windows     (snap_windows[COUNT_W*g+:COUNT_W])
        );
      end else begin : g_none
        assign snap_i[SUM_W*g+:SUM_W] = {SUM_W{1'b0}};
        assign snap_q[SUM_W*g+:SUM_W] = {SUM_W{1'b0}};
        assign snap_windows[COUNT_W*g+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end
  endgenerate

endmodule
