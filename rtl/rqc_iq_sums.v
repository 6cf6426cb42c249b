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

  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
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

        reg good_reg;
        reg shot_reg;
        reg [VALUE_W-1:0] value_i_reg;
        reg [VALUE_W-1:0] value_q_reg;
        reg [COUNT_W-1:0] bank_windows_reg[0:1];
        reg [SUM_W-1:0] fold_i_reg;
        reg [SUM_W-1:0] fold_q_reg;
        reg [COUNT_W-1:0] fold_windows_reg;
        reg [COUNT_W-1:0] closed_windows_reg;
        reg [SUM_W-1:0] snap_i_reg;
        reg [SUM_W-1:0] snap_q_reg;
        reg [COUNT_W-1:0] snap_windows_reg;
        wire [SUM_W-1:0] bank_i[0:1];
        wire [SUM_W-1:0] bank_q[0:1];
        wire [SUM_W-1:0] closed_i;
        wire [SUM_W-1:0] closed_q;

        // Registered report
        wire good = core_rst_n && res_valid[g] && !res_late[g] && !res_gap[g];

        always @(posedge clk) begin
          if (!rst_n) begin
            good_reg <= 1'b0;
          end else begin
            good_reg <= good;
          end
          if (good) begin
            shot_reg    <= res_shot[g];
            value_i_reg <= res_i[VALUE_W*g+:VALUE_W];
            value_q_reg <= res_q[VALUE_W*g+:VALUE_W];
          end
        end

        // Banks by shot parity
        genvar p;

        for (p = 0; p < 2; p = p + 1) begin : g_bank
          wire add = good_reg && shot_reg == p;
          wire restart = (fold_reg[LINE] && fold_shot_reg[LINE] == p) || bank_clear[LINE];

          rqc_iq_acc #(
              .VALUE_W(VALUE_W),
              .SUM_W  (SUM_W)
          ) u_sum_i (
              .clk    (clk),
              .rst_n  (rst_n),
              .add    (add),
              .restart(restart),
              .value  (value_i_reg),
              .sum    (bank_i[p])
          );

          rqc_iq_acc #(
              .VALUE_W(VALUE_W),
              .SUM_W  (SUM_W)
          ) u_sum_q (
              .clk    (clk),
              .rst_n  (rst_n),
              .add    (add),
              .restart(restart),
              .value  (value_q_reg),
              .sum    (bank_q[p])
          );

          always @(posedge clk) begin
            if (!rst_n) begin
              bank_windows_reg[p] <= {COUNT_W{1'b0}};
            end else if (restart) begin
              bank_windows_reg[p] <= {{(COUNT_W - 1) {1'b0}}, add};
            end else if (add) begin
              bank_windows_reg[p] <= bank_windows_reg[p] + ONE;
            end
          end
        end

        // Fold copy of the bank a marker closes
        always @(posedge clk) begin
          if (!rst_n) begin
            fold_i_reg       <= {SUM_W{1'b0}};
            fold_q_reg       <= {SUM_W{1'b0}};
            fold_windows_reg <= {COUNT_W{1'b0}};
          end else if (fold_reg[LINE]) begin
            fold_i_reg       <= bank_i[fold_shot_reg[LINE]];
            fold_q_reg       <= bank_q[fold_shot_reg[LINE]];
            fold_windows_reg <= bank_windows_reg[fold_shot_reg[LINE]];
          end
        end

        // Closed sums
        rqc_iq_fold #(
            .SUM_W(SUM_W)
        ) u_closed_i (
            .clk              (clk),
            .rst_n            (rst_n),
            .restart          (take[LINE]),
            .add              (add_reg[LINE]),
            .reduce           (fix[LINE]),
            .reduce_other_base(fix_from_snapshot[LINE]),
            .base             (snap_i_reg),
            .operand          (fold_i_reg),
            .sum              (closed_i)
        );

        rqc_iq_fold #(
            .SUM_W(SUM_W)
        ) u_closed_q (
            .clk              (clk),
            .rst_n            (rst_n),
            .restart          (take[LINE]),
            .add              (add_reg[LINE]),
            .reduce           (fix[LINE]),
            .reduce_other_base(fix_from_snapshot[LINE]),
            .base             (snap_q_reg),
            .operand          (fold_q_reg),
            .sum              (closed_q)
        );

        wire [COUNT_W-1:0] windows_base = fix_from_snapshot[LINE] ? snap_windows_reg : closed_windows_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            closed_windows_reg <= {COUNT_W{1'b0}};
          end else if (take[LINE]) begin
            closed_windows_reg <= add_reg[LINE] ? fold_windows_reg : {COUNT_W{1'b0}};
          end else if (fix[LINE]) begin
            closed_windows_reg <= windows_base - fold_windows_reg;
          end else if (add_reg[LINE]) begin
            closed_windows_reg <= closed_windows_reg + fold_windows_reg;
          end
        end

        // Snapshot
        always @(posedge clk) begin
          if (!rst_n) begin
            snap_i_reg       <= {SUM_W{1'b0}};
            snap_q_reg       <= {SUM_W{1'b0}};
            snap_windows_reg <= {COUNT_W{1'b0}};
          end else if (take[LINE]) begin
            snap_i_reg       <= closed_i;
            snap_q_reg       <= closed_q;
            snap_windows_reg <= closed_windows_reg;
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
