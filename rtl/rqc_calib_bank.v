`include "rqc_defs.vh"

// Calibration bank: shadow and active calibration, opcode table and commit
//
// The host reads and writes the shadow copy over the register bus and reads
// the active copy back. A commit starts once the host has asked for it, the
// timeline is drained and the core is stopped or waiting at a shot boundary.
// It copies the registers in its first cycle and the table one entry a cycle
// under copy_busy, then steps the version. Shadow writes and table reads that
// arrive during the copy are held, unacknowledged, until it ends, and so are
// writes behind a filter section's derivation.
module rqc_calib_bank #(
    parameter FILTER_CHANNELS = `RQC_NUM_FLUX,
    parameter FILTER_TAPS = `RQC_FILTER_TAPS
) (
    input  wire                                                              clk,
    input  wire                                                              rst_n,
    input  wire                                                              test_mode,
    // Register bus target
    input  wire                                                              rb_cal_req,
    input  wire                                                              rb_we,
    input  wire [                                       `RQC_AXI_ADDR_W-1:0] rb_addr,
    input  wire [                                                      63:0] rb_wdata,
    input  wire [                                                       7:0] rb_wstrb,
    output wire                                                              rb_cal_ack,
    output wire [                                                      63:0] rb_cal_rdata,
    // Commit
    input  wire                                                              commit_pending,
    input  wire                                                              core_running,
    input  wire                                                              issue_at_shot,
    input  wire                                                              timeline_drained,
    output wire                                                              copy_busy,
    output wire                                                              commit_done_pulse,
    output wire [                                        `RQC_VERSION_W-1:0] version,
    // Opcode read
    input  wire                                                              op_rd_en,
    input  wire [                                                       7:0] op_rd_addr,
    output wire [                                       `RQC_OP_ENTRY_W-1:0] op_rd_data,
    // Active values
    output wire [                                     `RQC_NUM_TONES*32-1:0] tone_freq,
    output wire                                                              tone_freq_load,
    output wire [                                     `RQC_NUM_TONES*16-1:0] tone_amp,
    output wire [                                      `RQC_NUM_FLUX*16-1:0] flux_scale,
    output wire [                                      `RQC_NUM_FLUX*16-1:0] flux_offset,
    output wire [                                    `RQC_NUM_QUBITS*16-1:0] disc_cos,
    output wire [                                    `RQC_NUM_QUBITS*16-1:0] disc_sin,
    output wire [                                    `RQC_NUM_QUBITS*32-1:0] disc_thr,
    output wire [                                       `RQC_NUM_QUBITS-1:0] disc_mode,
    output wire [                                    `RQC_NUM_QUBITS*16-1:0] disc2_cos,
    output wire [                                    `RQC_NUM_QUBITS*16-1:0] disc2_sin,
    output wire [                                    `RQC_NUM_QUBITS*32-1:0] disc2_thr,
    // Flux filters
    input  wire [                                       FILTER_CHANNELS-1:0] filter_settling,
    output wire [                                       FILTER_CHANNELS-1:0] filter_enable,
    output wire [                   FILTER_CHANNELS*`RQC_FILTER_TAPS*16-1:0] filter_taps,
    output wire [                  FILTER_CHANNELS*`RQC_FILTER_SECTIONS-1:0] filter_on,
    output wire [FILTER_CHANNELS*`RQC_FILTER_SECTIONS*8*`RQC_FILTER_A_W-1:0] filter_coef_a,
    output wire [FILTER_CHANNELS*`RQC_FILTER_SECTIONS*4*`RQC_FILTER_B_W-1:0] filter_coef_b,
    output wire [                                       FILTER_CHANNELS-1:0] filter_load,
    output wire [                 FILTER_CHANNELS*`RQC_FILTER_TAP_SUM_W-1:0] filter_tap_sum
);

  // Window decode
  localparam [`RQC_AXI_ADDR_W-1:0] SHADOW_BASE = `RQC_BASE_CAL_SHADOW;
  localparam [`RQC_AXI_ADDR_W-1:0] ACTIVE_BASE = `RQC_BASE_CAL_ACTIVE;
  localparam [`RQC_AXI_ADDR_W-1:0] TABLE_BASE = `RQC_BASE_OPTABLE;

  wire is_shadow = (rb_addr[19:11] == SHADOW_BASE[19:11]);
  wire is_active = (rb_addr[19:11] == ACTIVE_BASE[19:11]);
  wire is_table = (rb_addr[19:13] == TABLE_BASE[19:13]);

  // Commit control
  reg copy_busy_reg;
  reg done_pulse_reg;
  reg [`RQC_VERSION_W-1:0] version_reg;
  wire copy_first;
  wire copy_last;
  wire deriving;
  wire filter_hold;

  wire commit_start = commit_pending && timeline_drained && (!core_running || issue_at_shot)
      && !copy_busy_reg && !done_pulse_reg && !filter_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_busy_reg  <= 1'b0;
      done_pulse_reg <= 1'b0;
      version_reg    <= {`RQC_VERSION_W{1'b0}};
    end else begin
      done_pulse_reg <= copy_last;
      if (commit_start) begin
        copy_busy_reg <= 1'b1;
      end else if (copy_last) begin
        copy_busy_reg <= 1'b0;
      end
      if (copy_last) begin
        version_reg <= version_reg + 1'b1;
      end
    end
  end

  // Register bus target
  // An access is performed in the cycle it is seen unless it has to wait for
  // the copy or a derivation; a table read takes one more cycle for the RAM.
  reg pending_reg;
  reg table_rd_wait_reg;
  reg ack_reg;
  reg [63:0] rdata_reg;
  wire [63:0] calib_rdata;
  wire [63:0] filter_rdata;
  wire [63:0] regs_rdata = calib_rdata | filter_rdata;
  wire [63:0] table_rdata;

  wire access = (rb_cal_req || pending_reg) && !table_rd_wait_reg;
  wire blocked = (copy_busy_reg && ((rb_we && (is_shadow || is_table)) || (!rb_we && is_table)))
      || (deriving && rb_we && (is_shadow || is_table));
  wire go = access && !blocked;
  wire go_table_read = go && is_table && !rb_we;
  wire finish = (go && !go_table_read) || table_rd_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg       <= 1'b0;
      table_rd_wait_reg <= 1'b0;
      ack_reg           <= 1'b0;
    end else begin
      pending_reg       <= (rb_cal_req || pending_reg) && !finish;
      table_rd_wait_reg <= go_table_read;
      ack_reg           <= finish;
    end
  end

  wire rdata_en = go | table_rd_wait_reg;
  wire rdata_clk;

  rqc_clock_gate u_rdata_gate (
      .clk    (clk),
      .en     (rdata_en),
      .test_en(test_mode),
      .gclk   (rdata_clk)
  );

  always @(posedge rdata_clk) begin
    if (table_rd_wait_reg) begin
      rdata_reg <= table_rdata;
    end else if (go) begin
      rdata_reg <= (is_shadow || is_active) && !rb_we ? regs_rdata : 64'd0;
    end
  end

  assign rb_cal_ack   = ack_reg;
  assign rb_cal_rdata = rdata_reg;

  // Registers
  rqc_calib_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_mode  (test_mode),
      .wr_en      (go && rb_we && is_shadow),
      .wr_index   (rb_addr[10:3]),
      .wr_data    (rb_wdata),
      .wr_strb    (rb_wstrb),
      .rd_active  (is_active),
      .rd_index   (rb_addr[10:3]),
      .rd_data    (calib_rdata),
      .copy       (copy_first),
      .tone_freq  (tone_freq),
      .tone_amp   (tone_amp),
      .flux_scale (flux_scale),
      .flux_offset(flux_offset),
      .disc_cos   (disc_cos),
      .disc_sin   (disc_sin),
      .disc_thr   (disc_thr),
      .disc_mode  (disc_mode),
      .disc2_cos  (disc2_cos),
      .disc2_sin  (disc2_sin),
      .disc2_thr  (disc2_thr)
  );

  // Flux filter registers
  rqc_calib_filter #(
      .CHANNELS(FILTER_CHANNELS),
      .SUM_TAPS(FILTER_TAPS)
  ) u_filter (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_mode      (test_mode),
      .wr_en          (go && rb_we && is_shadow),
      .index          (rb_addr[10:3]),
      .wr_data        (rb_wdata),
      .wr_strb        (rb_wstrb),
      .rd_active      (is_active),
      .rd_data        (filter_rdata),
      .copy_start     (commit_start),
      .copy           (copy_first),
      .deriving       (deriving),
      .commit_hold    (filter_hold),
      .filter_settling(filter_settling),
      .filter_enable  (filter_enable),
      .filter_taps    (filter_taps),
      .filter_on      (filter_on),
      .filter_coef_a  (filter_coef_a),
      .filter_coef_b  (filter_coef_b),
      .filter_load    (filter_load),
      .filter_tap_sum (filter_tap_sum)
  );

  // Opcode table
  rqc_calib_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .test_mode (test_mode),
      .host_wr_en(go && rb_we && is_table),
      .host_rd_en(go_table_read),
      .host_entry(rb_addr[12:5]),
      .host_beat (rb_addr[4:3]),
      .host_wdata(rb_wdata),
      .host_wstrb(rb_wstrb),
      .host_rdata(table_rdata),
      .copy_start(commit_start),
      .copy_first(copy_first),
      .copy_last (copy_last),
      .op_rd_en  (op_rd_en),
      .op_rd_addr(op_rd_addr),
      .op_rd_data(op_rd_data)
  );

  assign copy_busy         = copy_busy_reg;
  assign commit_done_pulse = done_pulse_reg;
  assign version           = version_reg;

  // Receivers of tone_freq load it in the register copy cycle
  assign tone_freq_load    = copy_first;

endmodule
