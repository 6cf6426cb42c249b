`include "rqc_defs.vh"

// Per-tone sums of the window I and Q values and a count of the windows summed,
// so the host can average. Late and gap windows are left out. A capture moves
// a feedline's live sums to its snapshot and restarts them with the windows
// that report in that same cycle, which already belong to the next interval.
// Reports and captures are registered first, so the adds start from flops.
module rqc_iq_sums #(
    parameter integer QUBITS  = `RQC_NUM_QUBITS,
    parameter integer TONES   = `RQC_RO_TONES,
    parameter integer VALUE_W = `RQC_ACQ_ACC_W,
    parameter integer SUM_W   = `RQC_STATS_IQ_SUM_W,
    parameter integer COUNT_W = `RQC_STATS_COUNT_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      core_rst_n,
    input  wire [        QUBITS-1:0] res_valid,
    input  wire [        QUBITS-1:0] res_late,
    input  wire [        QUBITS-1:0] res_gap,
    input  wire [QUBITS*VALUE_W-1:0] res_i,
    input  wire [QUBITS*VALUE_W-1:0] res_q,
    input  wire [               1:0] capture,
    output wire [  QUBITS*SUM_W-1:0] snap_i,
    output wire [  QUBITS*SUM_W-1:0] snap_q,
    output wire [QUBITS*COUNT_W-1:0] snap_windows
);

  genvar g;

  generate
    for (g = 0; g < QUBITS; g = g + 1) begin : g_tone
      reg good_reg;
      reg take_reg;
      reg [VALUE_W-1:0] value_i_reg;
      reg [VALUE_W-1:0] value_q_reg;
      reg [COUNT_W-1:0] live_windows_reg;
      reg [COUNT_W-1:0] snap_windows_reg;

      // Registered report
      wire good = core_rst_n && res_valid[g] && !res_late[g] && !res_gap[g];

      always @(posedge clk) begin
        if (!rst_n) begin
          good_reg <= 1'b0;
          take_reg <= 1'b0;
        end else begin
          good_reg <= good;
          take_reg <= capture[g/TONES];
        end
        if (good) begin
          value_i_reg <= res_i[VALUE_W*g+:VALUE_W];
          value_q_reg <= res_q[VALUE_W*g+:VALUE_W];
        end
      end

      // Sums
      rqc_iq_acc #(
          .VALUE_W(VALUE_W),
          .SUM_W  (SUM_W)
      ) u_sum_i (
          .clk    (clk),
          .rst_n  (rst_n),
          .add    (good_reg),
          .restart(take_reg),
          .value  (value_i_reg),
          .snap   (snap_i[SUM_W*g+:SUM_W])
      );

      rqc_iq_acc #(
          .VALUE_W(VALUE_W),
          .SUM_W  (SUM_W)
      ) u_sum_q (
          .clk    (clk),
          .rst_n  (rst_n),
          .add    (good_reg),
          .restart(take_reg),
          .value  (value_q_reg),
          .snap   (snap_q[SUM_W*g+:SUM_W])
      );

      // Window count
      always @(posedge clk) begin
        if (!rst_n) begin
          live_windows_reg <= {COUNT_W{1'b0}};
          snap_windows_reg <= {COUNT_W{1'b0}};
        end else if (take_reg) begin
          live_windows_reg <= {{(COUNT_W - 1) {1'b0}}, good_reg};
          snap_windows_reg <= live_windows_reg;
        end else if (good_reg) begin
          live_windows_reg <= live_windows_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end
      end

      assign snap_windows[COUNT_W*g+:COUNT_W] = snap_windows_reg;
    end
  endgenerate

endmodule
