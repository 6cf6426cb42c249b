// Roanoke-QCP top level
//
// We hold the ten units and the wiring between them, and nothing else of
// substance: the host port, calibration bank, classical pipeline, quantum
// issue, timeline, two tone-synthesis configurations, flux, readout, results
// and the power manager. Event and error pulses of the units are ORed here.
// The size parameters give a smaller build for gate-level runs. It keeps
// every register and lane number, and an absent tone, line or channel reads
// and drives zero.
`include "rqc_defs.vh"

module rqc_top #(
    parameter AXI_ID_WIDTH    = 4,
    parameter XY_LINES        = `RQC_NUM_XY_LINES,
    parameter XY_TONES        = `RQC_XY_TONES,
    parameter RO_TONES        = `RQC_RO_TONES,
    parameter FLUX_CHANNELS   = `RQC_NUM_FLUX,
    parameter FILTER_TAPS     = `RQC_FILTER_TAPS,
    parameter FILTER_SECTIONS = `RQC_FILTER_SECTIONS,
    parameter QUEUE_DEPTH     = `RQC_QUEUE_DEPTH
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             sync_in,
    input  wire                             test_mode,
    // AXI4 slave
    input  wire [         AXI_ID_WIDTH-1:0] s_axi_awid,
    input  wire [      `RQC_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                      7:0] s_axi_awlen,
    input  wire [                      2:0] s_axi_awsize,
    input  wire [                      1:0] s_axi_awburst,
    input  wire                             s_axi_awlock,
    input  wire [                      3:0] s_axi_awcache,
    input  wire [                      2:0] s_axi_awprot,
    input  wire [                      3:0] s_axi_awqos,
    input  wire                             s_axi_awvalid,
    output wire                             s_axi_awready,
    input  wire [                     63:0] s_axi_wdata,
    input  wire [                      7:0] s_axi_wstrb,
    input  wire                             s_axi_wlast,
    input  wire                             s_axi_wvalid,
    output wire                             s_axi_wready,
    output wire [         AXI_ID_WIDTH-1:0] s_axi_bid,
    output wire [                      1:0] s_axi_bresp,
    output wire                             s_axi_bvalid,
    input  wire                             s_axi_bready,
    input  wire [         AXI_ID_WIDTH-1:0] s_axi_arid,
    input  wire [      `RQC_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                      7:0] s_axi_arlen,
    input  wire [                      2:0] s_axi_arsize,
    input  wire [                      1:0] s_axi_arburst,
    input  wire                             s_axi_arlock,
    input  wire [                      3:0] s_axi_arcache,
    input  wire [                      2:0] s_axi_arprot,
    input  wire [                      3:0] s_axi_arqos,
    input  wire                             s_axi_arvalid,
    output wire                             s_axi_arready,
    output wire [         AXI_ID_WIDTH-1:0] s_axi_rid,
    output wire [                     63:0] s_axi_rdata,
    output wire [                      1:0] s_axi_rresp,
    output wire                             s_axi_rlast,
    output wire                             s_axi_rvalid,
    input  wire                             s_axi_rready,
    output wire                             irq,
    // Converter buses
    output wire [`RQC_NUM_XY_LINES*128-1:0] dac_xy_data,
    output wire [`RQC_NUM_RO_LINES*128-1:0] dac_ro_data,
    output wire [     `RQC_NUM_FLUX*64-1:0] dac_flux_data,
    input  wire [`RQC_NUM_ACQ_LINES*96-1:0] adc_data
);

  localparam LANE_FLUX0 = `RQC_LANE_FLUX0;
  localparam LANE_ACQ0 = `RQC_LANE_ACQ0;
  localparam READOUT_TONES = `RQC_NUM_ACQ_LINES * RO_TONES;

  // Test mode, registered once
  // The pin fans out to several hundred clock gates across the block, so the
  // net starts at a register rather than at the port.
  reg test_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      test_mode_reg <= 1'b0;
    end else begin
      test_mode_reg <= test_mode;
    end
  end

  // Control and status
  wire                                                            core_rst_n;
  wire                                                            run_pulse;
  wire                                                            stop_pulse;
  wire [                                    `RQC_PROG_ADDR_W-1:0] start_pc;
  wire                                                            commit_pending;
  wire                                                            sync_arm;
  wire [                                         `RQC_TIME_W-1:0] epoch;
  wire                                                            gate_force;
  wire [                                                     5:0] record_reserve;
  wire                                                            drained;
  wire                                                            late_clear;
  wire [                                                     1:0] core_state;
  wire [                                    `RQC_PROG_ADDR_W-1:0] halt_pc;
  wire [                                                     3:0] halt_cause;
  wire                                                            core_running;
  wire                                                            timeline_drained;

  // Program and scratchpad
  wire                                                            prog_rd_en;
  wire [                                    `RQC_PROG_ADDR_W-1:0] prog_rd_addr;
  wire [                                                    31:0] prog_rd_data;
  wire                                                            spad_req;
  wire                                                            spad_we;
  wire [                                    `RQC_SPAD_ADDR_W-1:0] spad_addr;
  wire [                                                    31:0] spad_wdata;
  wire [                                                    31:0] spad_rdata;

  // Register bus
  wire                                                            rb_cal_req;
  wire                                                            rb_res_req;
  wire                                                            rb_tl_req;
  wire                                                            rb_pwr_req;
  wire                                                            rb_we;
  wire [                                     `RQC_AXI_ADDR_W-1:0] rb_addr;
  wire [                                                    63:0] rb_wdata;
  wire [                                                     7:0] rb_wstrb;
  wire                                                            rb_cal_ack;
  wire [                                                    63:0] rb_cal_rdata;
  wire                                                            rb_res_ack;
  wire [                                                    63:0] rb_res_rdata;
  wire                                                            rb_tl_ack;
  wire [                                                    63:0] rb_tl_rdata;
  wire                                                            rb_pwr_ack;
  wire [                                                    63:0] rb_pwr_rdata;

  // Lane memory bus
  wire                                                            lmem_req;
  wire                                                            lmem_we;
  wire [                                     `RQC_LMEM_SEL_W-1:0] lmem_sel;
  wire [                                    `RQC_LMEM_ADDR_W-1:0] lmem_addr;
  wire [                                    `RQC_LMEM_DATA_W-1:0] lmem_wdata;
  wire [                                  6*`RQC_LMEM_DATA_W-1:0] lmem_rdata_tone;
  wire [                                    `RQC_LMEM_DATA_W-1:0] lmem_rdata_flux;
  wire [                                    `RQC_LMEM_DATA_W-1:0] lmem_rdata_readout;

  // Calibration
  wire                                                            copy_busy;
  wire                                                            commit_done_pulse;
  wire [                                      `RQC_VERSION_W-1:0] version;
  wire                                                            op_rd_en;
  wire [                                                     7:0] op_rd_addr;
  wire [                                     `RQC_OP_ENTRY_W-1:0] op_rd_data;
  wire [                                   `RQC_NUM_TONES*32-1:0] tone_freq;
  wire                                                            tone_freq_load;
  wire [                                   `RQC_NUM_TONES*16-1:0] tone_amp;
  wire [                                    `RQC_NUM_FLUX*16-1:0] flux_scale;
  wire [                                    `RQC_NUM_FLUX*16-1:0] flux_offset;
  wire [                                  `RQC_NUM_QUBITS*16-1:0] disc_cos;
  wire [                                  `RQC_NUM_QUBITS*16-1:0] disc_sin;
  wire [                                  `RQC_NUM_QUBITS*32-1:0] disc_thr;
  wire [                                     `RQC_NUM_QUBITS-1:0] disc_mode;
  wire [                                  `RQC_NUM_QUBITS*16-1:0] disc2_cos;
  wire [                                  `RQC_NUM_QUBITS*16-1:0] disc2_sin;
  wire [                                  `RQC_NUM_QUBITS*32-1:0] disc2_thr;
  wire [                                       `RQC_NUM_FLUX-1:0] filter_enable;
  wire [                   `RQC_NUM_FLUX*`RQC_FILTER_TAPS*16-1:0] filter_taps;
  wire [                  `RQC_NUM_FLUX*`RQC_FILTER_SECTIONS-1:0] filter_on;
  wire [`RQC_NUM_FLUX*`RQC_FILTER_SECTIONS*8*`RQC_FILTER_A_W-1:0] filter_coef_a;
  wire [`RQC_NUM_FLUX*`RQC_FILTER_SECTIONS*4*`RQC_FILTER_B_W-1:0] filter_coef_b;
  wire [                                       `RQC_NUM_FLUX-1:0] filter_load;
  wire [                 `RQC_NUM_FLUX*`RQC_FILTER_TAP_SUM_W-1:0] filter_tap_sum;
  wire [                                       `RQC_NUM_FLUX-1:0] filter_settling;

  // Issue
  wire                                                            qi_valid;
  wire [                                                     2:0] qi_kind;
  wire [                                                    31:0] qi_data;
  wire                                                            qi_ready;
  wire                                                            issue_idle;
  wire                                                            issue_at_shot;
  wire [                          `RQC_NUM_QUBITS*`RQC_SEQ_W-1:0] issued_count;
  wire [                                         `RQC_TIME_W-1:0] cursor_start;
  wire [                                                    63:0] rebase;
  wire [                                                     1:0] credit_take;
  wire [                                      `RQC_NUM_LANES-1:0] q_valid;
  wire [                         `RQC_NUM_LANES*`RQC_ENTRY_W-1:0] q_entry;
  wire [                                      `RQC_NUM_LANES-1:0] q_ready;
  wire [                                      `RQC_NUM_LANES-1:0] q_spare;
  wire [                                      `RQC_NUM_LANES-1:0] q_release;

  // Timeline
  wire [                                         `RQC_TIME_W-1:0] timebase;
  wire                                                            sync_clear_next;
  wire                                                            sync_done_pulse;
  wire                                                            timeline_empty;
  wire [                                                    52:0] late_info;
  wire [                                      `RQC_NUM_LANES-1:0] lane_wake_next;
  wire [                                      `RQC_NUM_LANES-1:0] lane_start;
  wire [                                      `RQC_NUM_TONES-1:0] tone_pulse_valid;
  wire [                                    `RQC_NUM_TONES*2-1:0] tone_pulse_pos;
  wire [                                   `RQC_NUM_TONES*11-1:0] tone_pulse_start;
  wire [                                   `RQC_NUM_TONES*12-1:0] tone_pulse_len;
  wire [                                   `RQC_NUM_TONES*16-1:0] tone_pulse_amp;
  wire [                                   `RQC_NUM_TONES*12-1:0] tone_pulse_flat;
  wire [                                      `RQC_NUM_TONES-1:0] tone_phase_valid;
  wire [                                   `RQC_NUM_TONES*64-1:0] tone_phase_inc;
  wire [                                       `RQC_NUM_FLUX-1:0] flux_pulse_valid;
  wire [                                     `RQC_NUM_FLUX*2-1:0] flux_pulse_pos;
  wire [                                    `RQC_NUM_FLUX*11-1:0] flux_pulse_start;
  wire [                                    `RQC_NUM_FLUX*12-1:0] flux_pulse_len;
  wire [                                    `RQC_NUM_FLUX*16-1:0] flux_pulse_amp;
  wire [                                    `RQC_NUM_FLUX*12-1:0] flux_pulse_flat;
  wire [                                     `RQC_NUM_QUBITS-1:0] win_valid;
  wire [                                   `RQC_NUM_QUBITS*2-1:0] win_pos;
  wire [                                  `RQC_NUM_QUBITS*12-1:0] win_len;
  wire [                                  `RQC_NUM_QUBITS*10-1:0] win_wstart;
  wire [                                     `RQC_NUM_QUBITS-1:0] win_late;
  wire [                                     `RQC_NUM_QUBITS-1:0] win_gap;
  wire [                                     `RQC_NUM_QUBITS-1:0] win_first;
  wire [                                   `RQC_NUM_QUBITS*8-1:0] win_mask;
  wire [                                     `RQC_NUM_QUBITS-1:0] win_credit;
  wire [                                     `RQC_NUM_QUBITS-1:0] win_shot;
  wire [                         `RQC_NUM_QUBITS*`RQC_TIME_W-1:0] win_time;
  wire [                                  `RQC_NUM_QUBITS*11-1:0] win_delay;
  wire [                                  `RQC_NUM_ACQ_LINES-1:0] marker_valid;

  // Lanes
  wire [                                      `RQC_NUM_LANES-1:0] lane_clk;
  wire [                                      `RQC_NUM_LANES-1:0] lane_busy;
  wire [                                    READOUT_TONES*32-1:0] ro_acc;
  wire [                                                     5:0] tone_cut_pulse;
  wire [                                                 6*5-1:0] tone_cut_tone;
  wire [                                                     5:0] tone_sat_pulse;
  wire                                                            flux_cut_pulse;
  wire [                                                     3:0] flux_cut_channel;
  wire [                                       `RQC_NUM_FLUX-1:0] flux_sat_pulse;
  wire [                                    FLUX_CHANNELS*64-1:0] flux_dac_data;
  wire [                                       FLUX_CHANNELS-1:0] flux_busy;
  wire [                                       FLUX_CHANNELS-1:0] flux_sat;
  wire [                                       FLUX_CHANNELS-1:0] flux_settling;
  wire [                                      `RQC_NUM_LANES-1:0] power_busy;

  // Results
  wire [                                     `RQC_NUM_QUBITS-1:0] res_valid;
  wire [                                     `RQC_NUM_QUBITS-1:0] res_bit;
  wire [                                     `RQC_NUM_QUBITS-1:0] res_leaked;
  wire [                                     `RQC_NUM_QUBITS-1:0] res_late;
  wire [                                     `RQC_NUM_QUBITS-1:0] res_gap;
  wire [                                  `RQC_NUM_QUBITS*32-1:0] res_i;
  wire [                                  `RQC_NUM_QUBITS*32-1:0] res_q;
  wire [                         `RQC_NUM_QUBITS*`RQC_TIME_W-1:0] res_time;
  wire [                                     `RQC_NUM_QUBITS-1:0] res_record_next;
  wire [                                     `RQC_NUM_QUBITS-1:0] res_record_gap_next;
  wire [                                   `RQC_NUM_QUBITS*8-1:0] res_mask;
  wire [                                     `RQC_NUM_QUBITS-1:0] res_credit;
  wire [                                     `RQC_NUM_QUBITS-1:0] res_shot;
  wire [                                  `RQC_NUM_ACQ_LINES-1:0] res_marker;
  wire [                                  `RQC_NUM_ACQ_LINES-1:0] res_marker_shot;
  wire [                                  `RQC_NUM_QUBITS*16-1:0] result_reg;
  wire [                                                     5:0] credits_free;
  wire                                                            results_busy;

  // Events
  wire [                                          `RQC_ERR_W-1:0] err_set_classical;
  wire [                                          `RQC_ERR_W-1:0] err_set_issue;
  wire [                                          `RQC_ERR_W-1:0] err_set_timeline;
  wire [                                                     6:0] cut_set;
  wire                                                            err_info_issue_pulse;
  wire [                                                    12:0] err_info_issue;
  wire                                                            err_info_timeline_pulse;
  wire [                                                    12:0] err_info_timeline;
  wire                                                            err_info_pulse;
  wire [                                                    12:0] err_info;
  wire [                                                    21:0] sat_set;

  // Glue
  assign core_running = (core_state == `RQC_CORE_RUNNING);
  // Issue must be idle or holding a shot boundary, so no looked-up operation
  // can play under the new version.
  assign timeline_drained = timeline_empty & ~|lane_busy & ~results_busy & (issue_idle | issue_at_shot);

  // A flux lane whose filter still settles keeps its clock, but only the
  // power manager sees that, so a settling tail holds off no drain.
  assign power_busy = lane_busy | {
    {(`RQC_NUM_LANES - LANE_FLUX0 - `RQC_NUM_FLUX) {1'b0}}, filter_settling, {LANE_FLUX0{1'b0}}
  };

  // Event vectors go to the host port unmerged
  assign cut_set = {flux_cut_pulse, tone_cut_pulse};
  assign sat_set = {flux_sat_pulse, tone_sat_pulse};

  // Error info, one source a cycle by priority
  rqc_err_info_select u_err_info_select (
      .timeline_pulse(err_info_timeline_pulse),
      .timeline_info (err_info_timeline),
      .issue_pulse   (err_info_issue_pulse),
      .issue_info    (err_info_issue),
      .tone_cut_pulse(tone_cut_pulse),
      .tone_cut_tone (tone_cut_tone),
      .flux_cut_pulse(flux_cut_pulse),
      .flux_cut_chan (flux_cut_channel),
      .info_pulse    (err_info_pulse),
      .info          (err_info)
  );

  // Host port
  rqc_host_port #(
      .AXI_ID_WIDTH(AXI_ID_WIDTH),
      .TONE_LINES  (6)
  ) u_host_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode         (test_mode_reg),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (s_axi_awlock),
      .s_axi_awcache     (s_axi_awcache),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_awqos       (s_axi_awqos),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arlock      (s_axi_arlock),
      .s_axi_arcache     (s_axi_arcache),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_arqos       (s_axi_arqos),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .irq               (irq),
      .prog_rd_en        (prog_rd_en),
      .prog_rd_addr      (prog_rd_addr),
      .prog_rd_data      (prog_rd_data),
      .spad_req          (spad_req),
      .spad_we           (spad_we),
      .spad_addr         (spad_addr),
      .spad_wdata        (spad_wdata),
      .spad_rdata        (spad_rdata),
      .run_pulse         (run_pulse),
      .stop_pulse        (stop_pulse),
      .start_pc          (start_pc),
      .core_rst_n        (core_rst_n),
      .commit_pending    (commit_pending),
      .sync_arm          (sync_arm),
      .epoch             (epoch),
      .gate_force        (gate_force),
      .record_reserve    (record_reserve),
      .drained           (drained),
      .late_clear        (late_clear),
      .core_state        (core_state),
      .halt_pc           (halt_pc),
      .halt_cause        (halt_cause),
      .issue_idle        (issue_idle),
      .timeline_empty    (timeline_empty),
      .lane_busy         (lane_busy),
      .results_busy      (results_busy),
      .copy_busy         (copy_busy),
      .commit_done_pulse (commit_done_pulse),
      .sync_done_pulse   (sync_done_pulse),
      .timebase          (timebase),
      .cursor_start      (cursor_start),
      .rebase            (rebase),
      .version           (version),
      .late_info         (late_info),
      .err_set_classical (err_set_classical),
      .err_set_issue     (err_set_issue),
      .err_set_timeline  (err_set_timeline),
      .cut_set           (cut_set),
      .err_info_pulse    (err_info_pulse),
      .err_info          (err_info),
      .sat_set           (sat_set),
      .rb_cal_req        (rb_cal_req),
      .rb_res_req        (rb_res_req),
      .rb_tl_req         (rb_tl_req),
      .rb_pwr_req        (rb_pwr_req),
      .rb_we             (rb_we),
      .rb_addr           (rb_addr),
      .rb_wdata          (rb_wdata),
      .rb_wstrb          (rb_wstrb),
      .rb_cal_ack        (rb_cal_ack),
      .rb_cal_rdata      (rb_cal_rdata),
      .rb_res_ack        (rb_res_ack),
      .rb_res_rdata      (rb_res_rdata),
      .rb_tl_ack         (rb_tl_ack),
      .rb_tl_rdata       (rb_tl_rdata),
      .rb_pwr_ack        (rb_pwr_ack),
      .rb_pwr_rdata      (rb_pwr_rdata),
      .lmem_req          (lmem_req),
      .lmem_we           (lmem_we),
      .lmem_sel          (lmem_sel),
      .lmem_addr         (lmem_addr),
      .lmem_wdata        (lmem_wdata),
      .lmem_rdata_tone   (lmem_rdata_tone),
      .lmem_rdata_flux   (lmem_rdata_flux),
      .lmem_rdata_readout(lmem_rdata_readout)
  );

  // Calibration bank
  rqc_calib_bank #(
      .FILTER_TAPS(FILTER_TAPS)
  ) u_calib_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_mode        (test_mode_reg),
      .rb_cal_req       (rb_cal_req),
      .rb_we            (rb_we),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_wstrb         (rb_wstrb),
      .rb_cal_ack       (rb_cal_ack),
      .rb_cal_rdata     (rb_cal_rdata),
      .commit_pending   (commit_pending),
      .core_running     (core_running),
      .issue_at_shot    (issue_at_shot),
      .timeline_drained (timeline_drained),
      .copy_busy        (copy_busy),
      .commit_done_pulse(commit_done_pulse),
      .version          (version),
      .op_rd_en         (op_rd_en),
      .op_rd_addr       (op_rd_addr),
      .op_rd_data       (op_rd_data),
      .tone_freq        (tone_freq),
      .tone_freq_load   (tone_freq_load),
      .tone_amp         (tone_amp),
      .flux_scale       (flux_scale),
      .flux_offset      (flux_offset),
      .disc_cos         (disc_cos),
      .disc_sin         (disc_sin),
      .disc_thr         (disc_thr),
      .disc_mode        (disc_mode),
      .disc2_cos        (disc2_cos),
      .disc2_sin        (disc2_sin),
      .disc2_thr        (disc2_thr),
      .filter_settling  (filter_settling),
      .filter_enable    (filter_enable),
      .filter_taps      (filter_taps),
      .filter_on        (filter_on),
      .filter_coef_a    (filter_coef_a),
      .filter_coef_b    (filter_coef_b),
      .filter_load      (filter_load),
      .filter_tap_sum   (filter_tap_sum)
  );

  // Classical pipeline
  rqc_classical u_classical (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_rst_n  (core_rst_n),
      .test_mode   (test_mode_reg),
      .run_pulse   (run_pulse),
      .stop_pulse  (stop_pulse),
      .start_pc    (start_pc),
      .core_state  (core_state),
      .halt_pc     (halt_pc),
      .halt_cause  (halt_cause),
      .halt_pulse  (),
      .err_set     (err_set_classical),
      .prog_rd_en  (prog_rd_en),
      .prog_rd_addr(prog_rd_addr),
      .prog_rd_data(prog_rd_data),
      .spad_req    (spad_req),
      .spad_we     (spad_we),
      .spad_addr   (spad_addr),
      .spad_wdata  (spad_wdata),
      .spad_rdata  (spad_rdata),
      .m_qi_valid  (qi_valid),
      .m_qi_kind   (qi_kind),
      .m_qi_data   (qi_data),
      .m_qi_ready  (qi_ready),
      .issue_idle  (issue_idle),
      .issued_count(issued_count),
      .result_reg  (result_reg)
  );

  // Quantum issue
  rqc_quantum_issue u_quantum_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_rst_n    (core_rst_n),
      .test_mode     (test_mode_reg),
      .s_qi_valid    (qi_valid),
      .s_qi_kind     (qi_kind),
      .s_qi_data     (qi_data),
      .s_qi_ready    (qi_ready),
      .op_rd_en      (op_rd_en),
      .op_rd_addr    (op_rd_addr),
      .op_rd_data    (op_rd_data),
      .m_q_valid     (q_valid),
      .m_q_entry     (q_entry),
      .m_q_ready     (q_ready),
      .m_q_spare     (q_spare),
      .m_q_release   (q_release),
      .run_pulse     (run_pulse),
      .timebase      (timebase),
      .copy_busy     (copy_busy),
      .commit_pending(commit_pending),
      .credits_free  (credits_free),
      .record_reserve(record_reserve),
      .issue_idle    (issue_idle),
      .issue_at_shot (issue_at_shot),
      .issued_count  (issued_count),
      .cursor_start  (cursor_start),
      .rebase        (rebase),
      .credit_take   (credit_take),
      .err_set       (err_set_issue),
      .err_info_pulse(err_info_issue_pulse),
      .err_info      (err_info_issue)
  );

  // Timebase, queues and arm stages
  rqc_timeline #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_timeline (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rst_n      (core_rst_n),
      .test_mode       (test_mode_reg),
      .s_q_valid       (q_valid),
      .s_q_entry       (q_entry),
      .s_q_ready       (q_ready),
      .s_q_spare       (q_spare),
      .s_q_release     (q_release),
      .sync_in         (sync_in),
      .sync_arm        (sync_arm),
      .epoch           (epoch),
      .drained         (drained),
      .timebase        (timebase),
      .sync_clear_next (sync_clear_next),
      .sync_done_pulse (sync_done_pulse),
      .result_reg      (result_reg),
      .tone_pulse_valid(tone_pulse_valid),
      .tone_pulse_pos  (tone_pulse_pos),
      .tone_pulse_start(tone_pulse_start),
      .tone_pulse_len  (tone_pulse_len),
      .tone_pulse_amp  (tone_pulse_amp),
      .tone_pulse_flat (tone_pulse_flat),
      .tone_phase_valid(tone_phase_valid),
      .tone_phase_inc  (tone_phase_inc),
      .flux_pulse_valid(flux_pulse_valid),
      .flux_pulse_pos  (flux_pulse_pos),
      .flux_pulse_start(flux_pulse_start),
      .flux_pulse_len  (flux_pulse_len),
      .flux_pulse_amp  (flux_pulse_amp),
      .flux_pulse_flat (flux_pulse_flat),
      .win_valid       (win_valid),
      .win_pos         (win_pos),
      .win_len         (win_len),
      .win_wstart      (win_wstart),
      .win_late        (win_late),
      .win_gap         (win_gap),
      .win_first       (win_first),
      .win_mask        (win_mask),
      .win_credit      (win_credit),
      .win_shot        (win_shot),
      .win_time        (win_time),
      .win_delay       (win_delay),
      .marker_valid    (marker_valid),
      .lane_wake_next  (lane_wake_next),
      .lane_wake       (),
      .lane_start      (lane_start),
      .timeline_empty  (timeline_empty),
      .late_info       (late_info),
      .late_clear      (late_clear),
      .rb_tl_req       (rb_tl_req),
      .rb_addr         (rb_addr),
      .rb_tl_ack       (rb_tl_ack),
      .rb_tl_rdata     (rb_tl_rdata),
      .err_set         (err_set_timeline),
      .err_info_pulse  (err_info_timeline_pulse),
      .err_info        (err_info_timeline)
  );

  // Tone synthesis, XY lines
  genvar line;
  generate
    for (line = 0; line < XY_LINES; line = line + 1) begin : g_xy
      localparam TB = line * `RQC_XY_TONES;

      rqc_tone_synth #(
          .TONES    (XY_TONES),
          .TONE_BASE(TB)
      ) u_tone_synth (
          .clk             (clk),
          .lane_clk        (lane_clk[`RQC_LANE_XY0+line]),
          .rst_n           (rst_n),
          .core_rst_n      (core_rst_n),
          .test_mode       (test_mode_reg),
          .sync_clear_next (sync_clear_next),
          .tone_pulse_valid(tone_pulse_valid[TB+:XY_TONES]),
          .tone_pulse_pos  (tone_pulse_pos[TB*2+:XY_TONES*2]),
          .tone_pulse_start(tone_pulse_start[TB*11+:XY_TONES*11]),
          .tone_pulse_len  (tone_pulse_len[TB*12+:XY_TONES*12]),
          .tone_pulse_amp  (tone_pulse_amp[TB*16+:XY_TONES*16]),
          .tone_pulse_flat (tone_pulse_flat[TB*12+:XY_TONES*12]),
          .tone_phase_valid(tone_phase_valid[TB+:XY_TONES]),
          .tone_phase_inc  (tone_phase_inc[TB*64+:XY_TONES*64]),
          .tone_freq       (tone_freq[TB*32+:XY_TONES*32]),
          .tone_freq_load  (tone_freq_load),
          .tone_amp        (tone_amp[TB*16+:XY_TONES*16]),
          .lmem_req        (lmem_req),
          .lmem_we         (lmem_we),
          .lmem_sel        (lmem_sel),
          .lmem_addr       (lmem_addr),
          .lmem_wdata      (lmem_wdata),
          .lmem_rdata      (lmem_rdata_tone[line*128+:128]),
          .dac_data        (dac_xy_data[line*128+:128]),
          .busy            (lane_busy[`RQC_LANE_XY0+line]),
          .acc_out         (),
          .cut_pulse       (tone_cut_pulse[line]),
          .cut_tone        (tone_cut_tone[line*5+:5]),
          .sat_pulse       (tone_sat_pulse[line])
      );
    end

    // Tone synthesis, readout-drive lines
    for (line = 0; line < `RQC_NUM_RO_LINES; line = line + 1) begin : g_ro
      localparam TB = `RQC_NUM_QUBITS + line * `RQC_RO_TONES;

      rqc_tone_synth #(
          .TONES    (RO_TONES),
          .TONE_BASE(TB)
      ) u_tone_synth (
          .clk             (clk),
          .lane_clk        (lane_clk[`RQC_LANE_RO0+line]),
          .rst_n           (rst_n),
          .core_rst_n      (core_rst_n),
          .test_mode       (test_mode_reg),
          .sync_clear_next (sync_clear_next),
          .tone_pulse_valid(tone_pulse_valid[TB+:RO_TONES]),
          .tone_pulse_pos  (tone_pulse_pos[TB*2+:RO_TONES*2]),
          .tone_pulse_start(tone_pulse_start[TB*11+:RO_TONES*11]),
          .tone_pulse_len  (tone_pulse_len[TB*12+:RO_TONES*12]),
          .tone_pulse_amp  (tone_pulse_amp[TB*16+:RO_TONES*16]),
          .tone_pulse_flat (tone_pulse_flat[TB*12+:RO_TONES*12]),
          .tone_phase_valid(tone_phase_valid[TB+:RO_TONES]),
          .tone_phase_inc  (tone_phase_inc[TB*64+:RO_TONES*64]),
          .tone_freq       (tone_freq[TB*32+:RO_TONES*32]),
          .tone_freq_load  (tone_freq_load),
          .tone_amp        (tone_amp[TB*16+:RO_TONES*16]),
          .lmem_req        (lmem_req),
          .lmem_we         (lmem_we),
          .lmem_sel        (lmem_sel),
          .lmem_addr       (lmem_addr),
          .lmem_wdata      (lmem_wdata),
          .lmem_rdata      (lmem_rdata_tone[(`RQC_NUM_XY_LINES+line)*128+:128]),
          .dac_data        (dac_ro_data[line*128+:128]),
          .busy            (lane_busy[`RQC_LANE_RO0+line]),
          .acc_out         (ro_acc[line*RO_TONES*32+:RO_TONES*32]),
          .cut_pulse       (tone_cut_pulse[`RQC_NUM_XY_LINES+line]),
          .cut_tone        (tone_cut_tone[(`RQC_NUM_XY_LINES+line)*5+:5]),
          .sat_pulse       (tone_sat_pulse[`RQC_NUM_XY_LINES+line])
      );
    end

    // Absent XY lines of a reduced build
    for (line = XY_LINES; line < `RQC_NUM_XY_LINES; line = line + 1) begin : g_xy_absent
      assign lmem_rdata_tone[line*128+:128] = 128'd0;
      assign dac_xy_data[line*128+:128]     = 128'd0;
      assign lane_busy[`RQC_LANE_XY0+line]  = 1'b0;
      assign tone_cut_pulse[line]           = 1'b0;
      assign tone_cut_tone[line*5+:5]       = 5'd0;
      assign tone_sat_pulse[line]           = 1'b0;
    end
  endgenerate

  // Filter settings of the channels present, with the first FILTER_TAPS taps
  // and FILTER_SECTIONS sections of each
  wire [FLUX_CHANNELS*FILTER_TAPS*16-1:0] flux_filter_taps;
  wire [FLUX_CHANNELS*FILTER_SECTIONS-1:0] flux_filter_on;
  wire [FLUX_CHANNELS*FILTER_SECTIONS*8*`RQC_FILTER_A_W-1:0] flux_filter_coef_a;
  wire [FLUX_CHANNELS*FILTER_SECTIONS*4*`RQC_FILTER_B_W-1:0] flux_filter_coef_b;

  genvar channel;
  genvar part;
  generate
    for (channel = 0; channel < FLUX_CHANNELS; channel = channel + 1) begin : g_filter
      localparam TAP0 = channel * `RQC_FILTER_TAPS;
      localparam SECTION0 = channel * `RQC_FILTER_SECTIONS;
      localparam USED_TAP0 = channel * FILTER_TAPS;
      localparam USED_SECTION0 = channel * FILTER_SECTIONS;
      localparam A_BITS = 8 * `RQC_FILTER_A_W;
      localparam B_BITS = 4 * `RQC_FILTER_B_W;

      for (part = 0; part < FILTER_TAPS; part = part + 1) begin : g_tap
        assign flux_filter_taps[(USED_TAP0+part)*16+:16] = filter_taps[(TAP0+part)*16+:16];
      end

      for (part = 0; part < FILTER_SECTIONS; part = part + 1) begin : g_section
        assign flux_filter_on[USED_SECTION0+part] = filter_on[SECTION0+part];
        assign flux_filter_coef_a[(USED_SECTION0+part)*A_BITS+:A_BITS] =
            filter_coef_a[(SECTION0+part)*A_BITS+:A_BITS];
        assign flux_filter_coef_b[(USED_SECTION0+part)*B_BITS+:B_BITS] =
            filter_coef_b[(SECTION0+part)*B_BITS+:B_BITS];
      end
    end
  endgenerate

  // Flux
  rqc_flux #(
      .CHANNELS(FLUX_CHANNELS),
      .TAPS    (FILTER_TAPS),
      .SECTIONS(FILTER_SECTIONS)
  ) u_flux (
      .clk             (clk),
      .lane_clk        (lane_clk[LANE_FLUX0+:FLUX_CHANNELS]),
      .rst_n           (rst_n),
      .test_mode       (test_mode_reg),
      .core_rst_n      (core_rst_n),
      .flux_pulse_valid(flux_pulse_valid[FLUX_CHANNELS-1:0]),
      .flux_pulse_pos  (flux_pulse_pos[FLUX_CHANNELS*2-1:0]),
      .flux_pulse_start(flux_pulse_start[FLUX_CHANNELS*11-1:0]),
      .flux_pulse_len  (flux_pulse_len[FLUX_CHANNELS*12-1:0]),
      .flux_pulse_amp  (flux_pulse_amp[FLUX_CHANNELS*16-1:0]),
      .flux_pulse_flat (flux_pulse_flat[FLUX_CHANNELS*12-1:0]),
      .flux_scale      (flux_scale[FLUX_CHANNELS*16-1:0]),
      .flux_offset     (flux_offset[FLUX_CHANNELS*16-1:0]),
      .filter_enable   (filter_enable[FLUX_CHANNELS-1:0]),
      .filter_taps     (flux_filter_taps),
      .filter_on       (flux_filter_on),
      .filter_coef_a   (flux_filter_coef_a),
      .filter_coef_b   (flux_filter_coef_b),
      .filter_load     (filter_load[FLUX_CHANNELS-1:0]),
      .filter_tap_sum  (filter_tap_sum[FLUX_CHANNELS*`RQC_FILTER_TAP_SUM_W-1:0]),
      .lmem_req        (lmem_req),
      .lmem_we         (lmem_we),
      .lmem_sel        (lmem_sel),
      .lmem_addr       (lmem_addr),
      .lmem_wdata      (lmem_wdata),
      .lmem_rdata      (lmem_rdata_flux),
      .dac_flux_data   (flux_dac_data),
      .busy            (flux_busy),
      .cut_pulse       (flux_cut_pulse),
      .cut_channel     (flux_cut_channel),
      .sat_pulse       (flux_sat),
      .filter_settling (flux_settling)
  );

  // A reduced build drives zero from its absent channels
  assign dac_flux_data                        = flux_dac_data;
  assign lane_busy[LANE_FLUX0+:`RQC_NUM_FLUX] = flux_busy;
  assign flux_sat_pulse                       = flux_sat;
  assign filter_settling                      = flux_settling;

  // Readout tones, the first RO_TONES of each feedline
  wire [         READOUT_TONES*32-1:0] readout_freq;
  wire [            READOUT_TONES-1:0] readout_win_valid;
  wire [          READOUT_TONES*2-1:0] readout_win_pos;
  wire [         READOUT_TONES*12-1:0] readout_win_len;
  wire [         READOUT_TONES*10-1:0] readout_win_wstart;
  wire [            READOUT_TONES-1:0] readout_win_late;
  wire [            READOUT_TONES-1:0] readout_win_gap;
  wire [            READOUT_TONES-1:0] readout_win_first;
  wire [          READOUT_TONES*8-1:0] readout_win_mask;
  wire [            READOUT_TONES-1:0] readout_win_credit;
  wire [            READOUT_TONES-1:0] readout_win_shot;
  wire [READOUT_TONES*`RQC_TIME_W-1:0] readout_win_time;
  wire [         READOUT_TONES*11-1:0] readout_win_delay;
  wire [         READOUT_TONES*16-1:0] readout_disc_cos;
  wire [         READOUT_TONES*16-1:0] readout_disc_sin;
  wire [         READOUT_TONES*32-1:0] readout_disc_thr;
  wire [            READOUT_TONES-1:0] readout_disc_mode;
  wire [         READOUT_TONES*16-1:0] readout_disc2_cos;
  wire [         READOUT_TONES*16-1:0] readout_disc2_sin;
  wire [         READOUT_TONES*32-1:0] readout_disc2_thr;
  wire [            READOUT_TONES-1:0] readout_res_valid;
  wire [            READOUT_TONES-1:0] readout_res_bit;
  wire [            READOUT_TONES-1:0] readout_res_leaked;
  wire [            READOUT_TONES-1:0] readout_res_late;
  wire [            READOUT_TONES-1:0] readout_res_gap;
  wire [         READOUT_TONES*32-1:0] readout_res_i;
  wire [         READOUT_TONES*32-1:0] readout_res_q;
  wire [READOUT_TONES*`RQC_TIME_W-1:0] readout_res_time;
  wire [            READOUT_TONES-1:0] readout_res_record_next;
  wire [            READOUT_TONES-1:0] readout_res_record_gap_next;
  wire [          READOUT_TONES*8-1:0] readout_res_mask;
  wire [            READOUT_TONES-1:0] readout_res_credit;
  wire [            READOUT_TONES-1:0] readout_res_shot;

  generate
    for (line = 0; line < `RQC_NUM_ACQ_LINES; line = line + 1) begin : g_readout_tones
      localparam FULL = line * `RQC_RO_TONES;
      localparam USED = line * RO_TONES;

      assign readout_freq[USED*32+:RO_TONES*32] = tone_freq[(`RQC_NUM_QUBITS+FULL)*32+:RO_TONES*32];
      assign readout_win_valid[USED+:RO_TONES] = win_valid[FULL+:RO_TONES];
      assign readout_win_pos[USED*2+:RO_TONES*2] = win_pos[FULL*2+:RO_TONES*2];
      assign readout_win_len[USED*12+:RO_TONES*12] = win_len[FULL*12+:RO_TONES*12];
      assign readout_win_wstart[USED*10+:RO_TONES*10] = win_wstart[FULL*10+:RO_TONES*10];
      assign readout_win_late[USED+:RO_TONES] = win_late[FULL+:RO_TONES];
      assign readout_win_gap[USED+:RO_TONES] = win_gap[FULL+:RO_TONES];
      assign readout_win_first[USED+:RO_TONES] = win_first[FULL+:RO_TONES];
      assign readout_win_mask[USED*8+:RO_TONES*8] = win_mask[FULL*8+:RO_TONES*8];
      assign readout_win_credit[USED+:RO_TONES] = win_credit[FULL+:RO_TONES];
      assign readout_win_shot[USED+:RO_TONES] = win_shot[FULL+:RO_TONES];
      assign readout_win_time[USED*`RQC_TIME_W+:RO_TONES*`RQC_TIME_W] = win_time[FULL*`RQC_TIME_W+:RO_TONES*`RQC_TIME_W];
      assign readout_win_delay[USED*11+:RO_TONES*11] = win_delay[FULL*11+:RO_TONES*11];
      assign readout_disc_cos[USED*16+:RO_TONES*16] = disc_cos[FULL*16+:RO_TONES*16];
      assign readout_disc_sin[USED*16+:RO_TONES*16] = disc_sin[FULL*16+:RO_TONES*16];
      assign readout_disc_thr[USED*32+:RO_TONES*32] = disc_thr[FULL*32+:RO_TONES*32];
      assign readout_disc_mode[USED+:RO_TONES] = disc_mode[FULL+:RO_TONES];
      assign readout_disc2_cos[USED*16+:RO_TONES*16] = disc2_cos[FULL*16+:RO_TONES*16];
      assign readout_disc2_sin[USED*16+:RO_TONES*16] = disc2_sin[FULL*16+:RO_TONES*16];
      assign readout_disc2_thr[USED*32+:RO_TONES*32] = disc2_thr[FULL*32+:RO_TONES*32];

      // Absent tones report nothing
      assign res_valid[FULL+:`RQC_RO_TONES] = readout_res_valid[USED+:RO_TONES];
      assign res_bit[FULL+:`RQC_RO_TONES] = readout_res_bit[USED+:RO_TONES];
      assign res_leaked[FULL+:`RQC_RO_TONES] = readout_res_leaked[USED+:RO_TONES];
      assign res_late[FULL+:`RQC_RO_TONES] = readout_res_late[USED+:RO_TONES];
      assign res_gap[FULL+:`RQC_RO_TONES] = readout_res_gap[USED+:RO_TONES];
      assign res_i[FULL*32+:`RQC_RO_TONES*32] = readout_res_i[USED*32+:RO_TONES*32];
      assign res_q[FULL*32+:`RQC_RO_TONES*32] = readout_res_q[USED*32+:RO_TONES*32];
      assign res_time[FULL*`RQC_TIME_W+:`RQC_RO_TONES*`RQC_TIME_W] = readout_res_time[USED*`RQC_TIME_W+:RO_TONES*`RQC_TIME_W];
      assign res_record_next[FULL+:`RQC_RO_TONES] = readout_res_record_next[USED+:RO_TONES];
      assign res_record_gap_next[FULL+:`RQC_RO_TONES] = readout_res_record_gap_next[USED+:RO_TONES];
      assign res_mask[FULL*8+:`RQC_RO_TONES*8] = readout_res_mask[USED*8+:RO_TONES*8];
      assign res_credit[FULL+:`RQC_RO_TONES] = readout_res_credit[USED+:RO_TONES];
      assign res_shot[FULL+:`RQC_RO_TONES] = readout_res_shot[USED+:RO_TONES];
    end
  endgenerate

  // Readout
  rqc_readout #(
      .TONES(RO_TONES)
  ) u_readout (
      .clk                (clk),
      .lane_clk           (lane_clk[LANE_ACQ0+:`RQC_NUM_ACQ_LINES]),
      .rst_n              (rst_n),
      .core_rst_n         (core_rst_n),
      .test_mode          (test_mode_reg),
      .timebase           (timebase),
      .adc_data           (adc_data),
      .ro_acc             (ro_acc),
      .ro_freq            (readout_freq),
      .ro_freq_load       (tone_freq_load),
      .win_valid          (readout_win_valid),
      .win_pos            (readout_win_pos),
      .win_len            (readout_win_len),
      .win_wstart         (readout_win_wstart),
      .win_late           (readout_win_late),
      .win_gap            (readout_win_gap),
      .win_first          (readout_win_first),
      .win_mask           (readout_win_mask),
      .win_credit         (readout_win_credit),
      .win_shot           (readout_win_shot),
      .win_time           (readout_win_time),
      .win_delay          (readout_win_delay),
      .marker_valid       (marker_valid),
      .disc_cos           (readout_disc_cos),
      .disc_sin           (readout_disc_sin),
      .disc_thr           (readout_disc_thr),
      .disc_mode          (readout_disc_mode),
      .disc2_cos          (readout_disc2_cos),
      .disc2_sin          (readout_disc2_sin),
      .disc2_thr          (readout_disc2_thr),
      .lmem_req           (lmem_req),
      .lmem_we            (lmem_we),
      .lmem_sel           (lmem_sel),
      .lmem_addr          (lmem_addr),
      .lmem_wdata         (lmem_wdata),
      .lmem_rdata         (lmem_rdata_readout),
      .res_valid          (readout_res_valid),
      .res_bit            (readout_res_bit),
      .res_leaked         (readout_res_leaked),
      .res_late           (readout_res_late),
      .res_gap            (readout_res_gap),
      .res_i              (readout_res_i),
      .res_q              (readout_res_q),
      .res_time           (readout_res_time),
      .res_record_next    (readout_res_record_next),
      .res_record_gap_next(readout_res_record_gap_next),
      .res_mask           (readout_res_mask),
      .res_credit         (readout_res_credit),
      .res_shot           (readout_res_shot),
      .res_marker         (res_marker),
      .res_marker_shot    (res_marker_shot),
      .busy               (lane_busy[LANE_ACQ0+:`RQC_NUM_ACQ_LINES])
  );

  // Results
  rqc_results u_results (
      .clk                (clk),
      .rst_n              (rst_n),
      .core_rst_n         (core_rst_n),
      .test_mode          (test_mode_reg),
      .res_valid          (res_valid),
      .res_bit            (res_bit),
      .res_leaked         (res_leaked),
      .res_late           (res_late),
      .res_gap            (res_gap),
      .res_time           (res_time),
      .res_record_next    (res_record_next),
      .res_record_gap_next(res_record_gap_next),
      .res_mask           (res_mask),
      .res_credit         (res_credit),
      .res_shot           (res_shot),
      .res_marker         (res_marker),
      .res_marker_shot    (res_marker_shot),
      .res_i              (res_i),
      .res_q              (res_q),
      .version            (version),
      .credit_take        (credit_take),
      .core_state         (core_state),
      .drained            (drained),
      .rb_res_req         (rb_res_req),
      .rb_we              (rb_we),
      .rb_addr            (rb_addr),
      .rb_wdata           (rb_wdata),
      .rb_wstrb           (rb_wstrb),
      .rb_res_ack         (rb_res_ack),
      .rb_res_rdata       (rb_res_rdata),
      .result_reg         (result_reg),
      .credits_free       (credits_free),
      .results_busy       (results_busy)
  );

  // Power manager
  rqc_power u_power (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_rst_n    (core_rst_n),
      .test_mode     (test_mode_reg),
      .gate_force    (gate_force),
      .copy_busy     (copy_busy),
      .lane_wake_next(lane_wake_next),
      .lane_busy     (power_busy),
      .lane_start    (lane_start),
      .lmem_req      (lmem_req),
      .lmem_sel      (lmem_sel),
      .rb_pwr_req    (rb_pwr_req),
      .rb_addr       (rb_addr),
      .rb_pwr_ack    (rb_pwr_ack),
      .rb_pwr_rdata  (rb_pwr_rdata),
      .lane_clk      (lane_clk),
      .lane_en       ()
  );

endmodule
