`include "rqc_defs.vh"

// Read data of the snapshot words of the results window
module rqc_snapshot_read #(
    parameter integer QUBITS  = `RQC_NUM_QUBITS,
    parameter integer COUNT_W = `RQC_STATS_COUNT_W,
    parameter integer SUM_W   = `RQC_STATS_IQ_SUM_W
) (
    input  wire [              11:0] offset,
    input  wire                      snap_ready,
    input  wire                      snap_busy,
    input  wire [       COUNT_W-1:0] snap_end,
    input  wire [       COUNT_W-1:0] snap_counted,
    input  wire [       COUNT_W-1:0] snap_lost,
    input  wire [QUBITS*COUNT_W-1:0] snap_excited,
    input  wire [QUBITS*COUNT_W-1:0] snap_leaked,
    input  wire [  QUBITS*SUM_W-1:0] snap_i,
    input  wire [  QUBITS*SUM_W-1:0] snap_q,
    input  wire [QUBITS*COUNT_W-1:0] snap_windows,
    output reg  [              63:0] rdata
);

  localparam [11:0] OFFSET_EXCITED = `RQC_RES_EXCITED;
  localparam [11:0] OFFSET_LEAKED = `RQC_RES_LEAKED;
  localparam [11:0] OFFSET_IQ = `RQC_RES_IQ_SUM;

  wire [3:0] count_index = offset[6:3];
  wire [3:0] iq_index = offset[8:5];

  // Every word but SNAPSHOT itself reads zero until the snapshot is ready
  always @(*) begin
    rdata = 64'd0;
    if (offset == `RQC_RES_SNAPSHOT) begin
      rdata[`RQC_RES_SNAP_READY] = snap_ready;
      rdata[`RQC_RES_SNAP_BUSY]  = snap_busy;
      rdata[`RQC_RES_SNAP_END]   = snap_busy ? {COUNT_W{1'b0}} : snap_end;
    end else if (snap_ready) begin
      if (offset == `RQC_RES_SNAP_SHOTS) begin
        rdata[`RQC_RES_SNAP_COUNTED] = snap_counted;
        rdata[`RQC_RES_SNAP_LOST]    = snap_lost;
      end else if (offset[11:7] == OFFSET_EXCITED[11:7]) begin
        rdata[`RQC_RES_EXCITED_COUNT] = snap_excited[{count_index, 5'd0}+:COUNT_W];
      end else if (offset[11:7] == OFFSET_LEAKED[11:7]) begin
        rdata[`RQC_RES_LEAKED_COUNT] = snap_leaked[{count_index, 5'd0}+:COUNT_W];
      end else if (offset[11:9] == OFFSET_IQ[11:9]) begin
        case (offset[4:3])
          2'd0: rdata = snap_i[{iq_index, 6'd0}+:SUM_W];
          2'd1: rdata = snap_q[{iq_index, 6'd0}+:SUM_W];
          2'd2: rdata[`RQC_RES_IQ_WINDOWS_COUNT] = snap_windows[{iq_index, 5'd0}+:COUNT_W];
          default: rdata = 64'd0;
        endcase
      end
    end
  end

endmodule
