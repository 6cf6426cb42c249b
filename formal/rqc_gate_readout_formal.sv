`include "rqc_defs.vh"

// Proof harness for the readout's clock gates on one feedline of full size,
// with the tones free and every input free after reset
module rqc_gate_readout_formal (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       core_rst_n,
    input logic                                       test_mode,
    input logic [                    `RQC_TIME_W-1:0] timebase,
    input logic [                 4*2*`RQC_ADC_W-1:0] adc,
    input logic [               `RQC_RO_TONES*32-1:0] ro_freq,
    input logic                                       ro_freq_load,
    input logic [                  `RQC_RO_TONES-1:0] win_valid,
    input logic [                `RQC_RO_TONES*2-1:0] win_pos,
    input logic [   `RQC_RO_TONES*`RQC_WIN_LEN_W-1:0] win_len,
    input logic [`RQC_RO_TONES*`RQC_WIN_WSTART_W-1:0] win_wstart,
    input logic [                  `RQC_RO_TONES-1:0] win_late,
    input logic [                  `RQC_RO_TONES-1:0] win_gap,
    input logic [                  `RQC_RO_TONES-1:0] win_first,
    input logic [                `RQC_RO_TONES*8-1:0] win_mask,
    input logic [                  `RQC_RO_TONES-1:0] win_credit,
    input logic [                  `RQC_RO_TONES-1:0] win_shot,
    input logic [      `RQC_RO_TONES*`RQC_TIME_W-1:0] win_time,
    input logic [`RQC_RO_TONES*`RQC_WIN_CYCLES_W-1:0] win_delay,
    input logic                                       marker_valid,
    input logic                                       lmem_req,
    input logic                                       lmem_we,
    input logic [                `RQC_LMEM_SEL_W-1:0] lmem_sel,
    input logic [               `RQC_LMEM_ADDR_W-1:0] lmem_addr,
    input logic [               `RQC_LMEM_DATA_W-1:0] lmem_wdata
);

  localparam int TONES = `RQC_RO_TONES;
  localparam int DEPTH = 4;
  localparam int PAYLOAD_W = `RQC_TIME_W + 14;

  // Unit under proof
  // verilator lint_off UNUSEDSIGNAL
  logic [`RQC_LMEM_DATA_W-1:0] lmem_rdata;
  logic [TONES-1:0] res_valid;
  // verilator lint_on UNUSEDSIGNAL

  rqc_readout #(
      .LINES      (1),
      .TONES      (TONES),
      .MUTED_DEPTH(DEPTH)
  ) u (
      .clk                (clk),
      .lane_clk           (clk),
      .rst_n              (rst_n),
      .core_rst_n         (core_rst_n),
      .test_mode          (test_mode),
      .timebase           (timebase),
      .adc_data           (adc),
      .ro_acc             ('0),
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
      .disc_cos           ('0),
      .disc_sin           ('0),
      .disc_thr           ('0),
      .disc_mode          ('0),
      .disc2_cos          ('0),
      .disc2_sin          ('0),
      .disc2_thr          ('0),
      .lmem_req           (lmem_req),
      .lmem_we            (lmem_we),
      .lmem_sel           (lmem_sel),
      .lmem_addr          (lmem_addr),
      .lmem_wdata         (lmem_wdata),
      .lmem_rdata         (lmem_rdata),
      .res_valid          (res_valid),
      .res_bit            (),
      .res_leaked         (),
      .res_late           (),
      .res_gap            (),
      .res_i              (),
      .res_q              (),
      .res_time           (),
      .res_record_next    (),
      .res_record_gap_next(),
      .res_mask           (),
      .res_credit         (),
      .res_shot           (),
      .res_marker         (),
      .res_marker_shot    (),
      .busy               ()
  );

  // Start in both resets
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n && !core_rst_n);
  end

  // The groups behind the gates. The clock-gate cell of this proof passes
  // every edge, so a group whose gate was shut must come out of that edge
  // unchanged by itself. The payload has no reset, and the frequency copy is
  // reset by rst_n alone.
  wire [TONES*DEPTH*PAYLOAD_W-1:0] payload_group;
  wire muted_store_en = u.g_line[0].u_feedline.muted_store_en;
  wire muted_any = u.g_line[0].u_feedline.muted_any;
  wire [TONES-1:0] muted_take = u.g_line[0].u_feedline.muted_take;

  for (genvar k = 0; k < TONES * DEPTH; k++) begin : g_slot
    assign payload_group[k*PAYLOAD_W+:PAYLOAD_W] = u.g_line[0].u_feedline.muted_payload[k];
  end

  rqc_gate_held_formal #(
      .WIDTH(TONES * DEPTH * PAYLOAD_W)
  ) u_payload_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (muted_store_en),
      .resets_n (1'b1),
      .group    (payload_group)
  );

  rqc_gate_held_formal #(
      .WIDTH(TONES * 32)
  ) u_freq_held (
      .clk      (clk),
      .checking (started_reg),
      .test_mode(test_mode),
      .en       (u.freq_en),
      .resets_n (rst_n),
      .group    (u.freq_reg)
  );

  // Reachability: a slot taken, a shut gate while slots wait, and a
  // frequency load
  always @(posedge clk) begin
    if (started_reg && core_rst_n) begin
      c_take : cover (muted_take != '0);
      c_shut_waiting : cover (!muted_store_en && muted_any);
      c_freq_load : cover (ro_freq_load && ro_freq != u.freq_reg);
    end
  end

endmodule
