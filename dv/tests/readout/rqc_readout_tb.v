// Readout with each feedline on its own gated lane clock, and the record flags
// registered a cycle after readout sends them, as results registers them
`include "rqc_defs.vh"

module rqc_readout_tb (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         core_rst_n,
    input  wire [               `RQC_NUM_ACQ_LINES-1:0] gate_en,
    input  wire [                      `RQC_TIME_W-1:0] timebase,
    input  wire [`RQC_NUM_ACQ_LINES*4*2*`RQC_ADC_W-1:0] adc_data,
    input  wire [               `RQC_NUM_QUBITS*32-1:0] ro_acc,
    input  wire [               `RQC_NUM_QUBITS*32-1:0] ro_freq,
    input  wire                                         ro_freq_load,
    input  wire [                  `RQC_NUM_QUBITS-1:0] win_valid,
    input  wire [                `RQC_NUM_QUBITS*2-1:0] win_pos,
    input  wire [   `RQC_NUM_QUBITS*`RQC_WIN_LEN_W-1:0] win_len,
    input  wire [`RQC_NUM_QUBITS*`RQC_WIN_WSTART_W-1:0] win_wstart,
    input  wire [                  `RQC_NUM_QUBITS-1:0] win_late,
    input  wire [                  `RQC_NUM_QUBITS-1:0] win_gap,
    input  wire [                  `RQC_NUM_QUBITS-1:0] win_first,
    input  wire [                `RQC_NUM_QUBITS*8-1:0] win_mask,
    input  wire [                  `RQC_NUM_QUBITS-1:0] win_credit,
    input  wire [                  `RQC_NUM_QUBITS-1:0] win_shot,
    input  wire [      `RQC_NUM_QUBITS*`RQC_TIME_W-1:0] win_time,
    input  wire [`RQC_NUM_QUBITS*`RQC_WIN_CYCLES_W-1:0] win_delay,
    input  wire [               `RQC_NUM_ACQ_LINES-1:0] marker_valid,
    input  wire [      `RQC_NUM_QUBITS*`RQC_DISC_W-1:0] disc_cos,
    input  wire [      `RQC_NUM_QUBITS*`RQC_DISC_W-1:0] disc_sin,
    input  wire [  `RQC_NUM_QUBITS*`RQC_DISC_THR_W-1:0] disc_thr,
    input  wire [                  `RQC_NUM_QUBITS-1:0] disc_mode,
    input  wire [      `RQC_NUM_QUBITS*`RQC_DISC_W-1:0] disc2_cos,
    input  wire [      `RQC_NUM_QUBITS*`RQC_DISC_W-1:0] disc2_sin,
    input  wire [  `RQC_NUM_QUBITS*`RQC_DISC_THR_W-1:0] disc2_thr,
    input  wire                                         lmem_req,
    input  wire                                         lmem_we,
    input  wire [                  `RQC_LMEM_SEL_W-1:0] lmem_sel,
    input  wire [                 `RQC_LMEM_ADDR_W-1:0] lmem_addr,
    input  wire [                 `RQC_LMEM_DATA_W-1:0] lmem_wdata,
    output wire [                 `RQC_LMEM_DATA_W-1:0] lmem_rdata,
    output wire [                  `RQC_NUM_QUBITS-1:0] res_valid,
    output wire [                  `RQC_NUM_QUBITS-1:0] res_bit,
    output wire [                  `RQC_NUM_QUBITS-1:0] res_leaked,
    output wire [                  `RQC_NUM_QUBITS-1:0] res_late,
    output wire [                  `RQC_NUM_QUBITS-1:0] res_gap,
    output wire [   `RQC_NUM_QUBITS*`RQC_ACQ_ACC_W-1:0] res_i,
    output wire [   `RQC_NUM_QUBITS*`RQC_ACQ_ACC_W-1:0] res_q,
    output wire [      `RQC_NUM_QUBITS*`RQC_TIME_W-1:0] res_time,
    output reg  [                  `RQC_NUM_QUBITS-1:0] res_record,
    output reg  [                  `RQC_NUM_QUBITS-1:0] res_record_gap,
    output wire [                `RQC_NUM_QUBITS*8-1:0] res_mask,
    output wire [                  `RQC_NUM_QUBITS-1:0] res_credit,
    output wire [                  `RQC_NUM_QUBITS-1:0] res_shot,
    output wire [               `RQC_NUM_ACQ_LINES-1:0] res_marker,
    output wire [               `RQC_NUM_ACQ_LINES-1:0] res_marker_shot,
    output wire [               `RQC_NUM_ACQ_LINES-1:0] busy
);

  // Lane clocks as the power manager forms them
  wire [`RQC_NUM_ACQ_LINES-1:0] lane_clk;

  genvar line;
  generate
    for (line = 0; line < `RQC_NUM_ACQ_LINES; line = line + 1) begin : g_gate
      rqc_clock_gate gate (
          .clk    (clk),
          .en     (gate_en[line] | busy[line] | ~rst_n | ~core_rst_n),
          .test_en(1'b0),
          .gclk   (lane_clk[line])
      );
    end
  endgenerate

  wire [`RQC_NUM_QUBITS-1:0] res_record_next;
  wire [`RQC_NUM_QUBITS-1:0] res_record_gap_next;

  rqc_readout readout (
      .clk                (clk),
      .lane_clk           (lane_clk),
      .rst_n              (rst_n),
      .core_rst_n         (core_rst_n),
      .test_mode          (1'b0),
      .timebase           (timebase),
      .adc_data           (adc_data),
      .ro_acc             (ro_acc),
      .ro_freq            (ro_freq),
      .ro_freq_load       (ro_freq_load),
      .win_valid          (win_valid),
      .win_pos            (win_pos),
      .win_len            (win_len),
      .win_wstart         (win_wstart),
      .win_late           (win_late),
      .win_gap            (win_gap),
      .win_first          (win_first),
      .win_mask           (win_mask),
      .win_credit         (win_credit),
      .win_shot           (win_shot),
      .win_time           (win_time),
      .win_delay          (win_delay),
      .marker_valid       (marker_valid),
      .disc_cos           (disc_cos),
      .disc_sin           (disc_sin),
      .disc_thr           (disc_thr),
      .disc_mode          (disc_mode),
      .disc2_cos          (disc2_cos),
      .disc2_sin          (disc2_sin),
      .disc2_thr          (disc2_thr),
      .lmem_req           (lmem_req),
      .lmem_we            (lmem_we),
      .lmem_sel           (lmem_sel),
      .lmem_addr          (lmem_addr),
      .lmem_wdata         (lmem_wdata),
      .lmem_rdata         (lmem_rdata),
      .res_valid          (res_valid),
      .res_bit            (res_bit),
      .res_leaked         (res_leaked),
      .res_late           (res_late),
      .res_gap            (res_gap),
      .res_i              (res_i),
      .res_q              (res_q),
      .res_time           (res_time),
      .res_record_next    (res_record_next),
      .res_record_gap_next(res_record_gap_next),
      .res_mask           (res_mask),
      .res_credit         (res_credit),
      .res_shot           (res_shot),
      .res_marker         (res_marker),
      .res_marker_shot    (res_marker_shot),
      .busy               (busy)
  );

  always @(posedge clk) begin
    res_record     <= res_record_next;
    res_record_gap <= res_record_gap_next;
  end

endmodule
