`include "rqc_defs.vh"

// Readout: two feedlines of eight tones, each on its own lane clock.
// Here we split the packed buses per feedline and keep the copy of the active
// frequencies on the free-running clock. Each feedline integrates its windows
// against the kernels of the readout-drive accumulators and reports per-tone
// results and its shot markers. LINES and TONES shrink the unit for layout
// runs, and the full size is the default.
module rqc_readout #(
    parameter integer LINES        = `RQC_NUM_ACQ_LINES,
    parameter integer TONES        = `RQC_RO_TONES,
    parameter integer MUTED_DEPTH  = 4,
    parameter integer MARKER_DEPTH = 4
) (
    input  wire                                     clk,
    input  wire [                        LINES-1:0] lane_clk,
    input  wire                                     rst_n,
    input  wire                                     core_rst_n,
    input  wire                                     test_mode,
    input  wire [                  `RQC_TIME_W-1:0] timebase,
    input  wire [         LINES*4*2*`RQC_ADC_W-1:0] adc_data,
    input  wire [               LINES*TONES*32-1:0] ro_acc,
    input  wire [               LINES*TONES*32-1:0] ro_freq,
    input  wire                                     ro_freq_load,
    // windows and markers
    input  wire [                  LINES*TONES-1:0] win_valid,
    input  wire [                LINES*TONES*2-1:0] win_pos,
    input  wire [   LINES*TONES*`RQC_WIN_LEN_W-1:0] win_len,
    input  wire [LINES*TONES*`RQC_WIN_WSTART_W-1:0] win_wstart,
    input  wire [                  LINES*TONES-1:0] win_late,
    input  wire [                  LINES*TONES-1:0] win_gap,
    input  wire [                  LINES*TONES-1:0] win_first,
    input  wire [                LINES*TONES*8-1:0] win_mask,
    input  wire [                  LINES*TONES-1:0] win_credit,
    input  wire [                  LINES*TONES-1:0] win_shot,
    input  wire [      LINES*TONES*`RQC_TIME_W-1:0] win_time,
    input  wire [LINES*TONES*`RQC_WIN_CYCLES_W-1:0] win_delay,
    input  wire [                        LINES-1:0] marker_valid,
    // calibration
    input  wire [      LINES*TONES*`RQC_DISC_W-1:0] disc_cos,
    input  wire [      LINES*TONES*`RQC_DISC_W-1:0] disc_sin,
    input  wire [  LINES*TONES*`RQC_DISC_THR_W-1:0] disc_thr,
    input  wire [                  LINES*TONES-1:0] disc_mode,
    input  wire [      LINES*TONES*`RQC_DISC_W-1:0] disc2_cos,
    input  wire [      LINES*TONES*`RQC_DISC_W-1:0] disc2_sin,
    input  wire [  LINES*TONES*`RQC_DISC_THR_W-1:0] disc2_thr,
    // lane memory bus
    input  wire                                     lmem_req,
    input  wire                                     lmem_we,
    input  wire [              `RQC_LMEM_SEL_W-1:0] lmem_sel,
    input  wire [             `RQC_LMEM_ADDR_W-1:0] lmem_addr,
    input  wire [             `RQC_LMEM_DATA_W-1:0] lmem_wdata,
    output wire [             `RQC_LMEM_DATA_W-1:0] lmem_rdata,
    // results
    output wire [                  LINES*TONES-1:0] res_valid,
    output wire [                  LINES*TONES-1:0] res_bit,
    output wire [                  LINES*TONES-1:0] res_leaked,
    output wire [                  LINES*TONES-1:0] res_late,
    output wire [                  LINES*TONES-1:0] res_gap,
    output wire [   LINES*TONES*`RQC_ACQ_ACC_W-1:0] res_i,
    output wire [   LINES*TONES*`RQC_ACQ_ACC_W-1:0] res_q,
    output wire [      LINES*TONES*`RQC_TIME_W-1:0] res_time,
    output wire [                  LINES*TONES-1:0] res_record_next,
    output wire [                  LINES*TONES-1:0] res_record_gap_next,
    output wire [                LINES*TONES*8-1:0] res_mask,
    output wire [                  LINES*TONES-1:0] res_credit,
    output wire [                  LINES*TONES-1:0] res_shot,
    output wire [                        LINES-1:0] res_marker,
    output wire [                        LINES-1:0] res_marker_shot,
    output wire [                        LINES-1:0] busy
);

  localparam integer ADC_BUS_W = 4 * 2 * `RQC_ADC_W;
  localparam integer LEN_W = `RQC_WIN_LEN_W;
  localparam integer WSTART_W = `RQC_WIN_WSTART_W;
  localparam integer DISC_W = `RQC_DISC_W;
  localparam integer THR_W = `RQC_DISC_THR_W;
  localparam integer ACC_W = `RQC_ACQ_ACC_W;
  localparam integer TIME_W = `RQC_TIME_W;
  localparam integer DELAY_W = `RQC_WIN_CYCLES_W;
  localparam integer WORD_W = `RQC_LMEM_DATA_W;
  localparam integer SEL_WEIGHT = 80;
  localparam integer FREQ_W = LINES * TONES * 32;

  // Frequencies
  // The bank shows a new frequency in its copy cycle, a cycle before it is
  // active, so this copy holds the active frequency of the current cycle. It
  // changes only with a commit copy and keeps its value through a core reset,
  // as the bank does.
  reg  [FREQ_W-1:0] freq_reg;
  wire              freq_en = ro_freq_load || !rst_n;
  wire              freq_clk;

  rqc_clock_gate u_freq_gate (
      .clk    (clk),
      .en     (freq_en),
      .test_en(test_mode),
      .gclk   (freq_clk)
  );

  always @(posedge freq_clk) begin
    if (!rst_n) begin
      freq_reg <= {FREQ_W{1'b0}};
    end else if (ro_freq_load) begin
      freq_reg <= ro_freq;
    end
  end

  wire [WORD_W-1:0] line_rdata[0:LINES-1];

  genvar l;

  generate
    for (l = 0; l < LINES; l = l + 1) begin : g_line
      localparam integer Q0 = TONES * l;

      rqc_feedline #(
          .TONES       (TONES),
          .SEL_BASE    (SEL_WEIGHT + `RQC_RO_TONES * l),
          .MUTED_DEPTH (MUTED_DEPTH),
          .MARKER_DEPTH(MARKER_DEPTH)
      ) u_feedline (
          .clk                (lane_clk[l]),
          .core_rst_n         (core_rst_n),
          .test_mode          (test_mode),
          .timebase           (timebase),
          .adc                (adc_data[ADC_BUS_W*l+:ADC_BUS_W]),
          .acc                (ro_acc[32*Q0+:32*TONES]),
          .freq               (freq_reg[32*Q0+:32*TONES]),
          .win_valid          (win_valid[Q0+:TONES]),
          .win_pos            (win_pos[2*Q0+:2*TONES]),
          .win_len            (win_len[LEN_W*Q0+:LEN_W*TONES]),
          .win_wstart         (win_wstart[WSTART_W*Q0+:WSTART_W*TONES]),
          .win_late           (win_late[Q0+:TONES]),
          .win_gap            (win_gap[Q0+:TONES]),
          .win_first          (win_first[Q0+:TONES]),
          .win_mask           (win_mask[8*Q0+:8*TONES]),
          .win_credit         (win_credit[Q0+:TONES]),
          .win_shot           (win_shot[Q0+:TONES]),
          .win_time           (win_time[TIME_W*Q0+:TIME_W*TONES]),
          .win_delay          (win_delay[DELAY_W*Q0+:DELAY_W*TONES]),
          .marker_valid       (marker_valid[l]),
          .disc_cos           (disc_cos[DISC_W*Q0+:DISC_W*TONES]),
          .disc_sin           (disc_sin[DISC_W*Q0+:DISC_W*TONES]),
          .disc_thr           (disc_thr[THR_W*Q0+:THR_W*TONES]),
          .disc_mode          (disc_mode[Q0+:TONES]),
          .disc2_cos          (disc2_cos[DISC_W*Q0+:DISC_W*TONES]),
          .disc2_sin          (disc2_sin[DISC_W*Q0+:DISC_W*TONES]),
          .disc2_thr          (disc2_thr[THR_W*Q0+:THR_W*TONES]),
          .lmem_req           (lmem_req),
          .lmem_we            (lmem_we),
          .lmem_sel           (lmem_sel),
          .lmem_addr          (lmem_addr),
          .lmem_wdata         (lmem_wdata),
          .lmem_rdata         (line_rdata[l]),
          .res_valid          (res_valid[Q0+:TONES]),
          .res_bit            (res_bit[Q0+:TONES]),
          .res_leaked         (res_leaked[Q0+:TONES]),
          .res_late           (res_late[Q0+:TONES]),
          .res_gap            (res_gap[Q0+:TONES]),
          .res_i              (res_i[ACC_W*Q0+:ACC_W*TONES]),
          .res_q              (res_q[ACC_W*Q0+:ACC_W*TONES]),
          .res_time           (res_time[TIME_W*Q0+:TIME_W*TONES]),
          .res_record_next    (res_record_next[Q0+:TONES]),
          .res_record_gap_next(res_record_gap_next[Q0+:TONES]),
          .res_mask           (res_mask[8*Q0+:8*TONES]),
          .res_credit         (res_credit[Q0+:TONES]),
          .res_shot           (res_shot[Q0+:TONES]),
          .res_marker         (res_marker[l]),
          .res_marker_shot    (res_marker_shot[l]),
          .busy               (busy[l])
      );
    end
  endgenerate

  // Every register is zero unless its feedline was read two cycles ago
  reg [WORD_W-1:0] rdata_any;
  integer n;

  always @(*) begin
    rdata_any = {WORD_W{1'b0}};
    for (n = 0; n < LINES; n = n + 1) begin
      rdata_any = rdata_any | line_rdata[n];
    end
  end

  assign lmem_rdata = rdata_any;

endmodule
