`include "rqc_defs.vh"

// Proof harness for the clock gates of the flux filter registers: each
// channel's shadow and active groups and the derivation operands
module rqc_gate_calib_filter_formal #(
    parameter int CHANNELS = `RQC_NUM_FLUX
) (
    input logic                clk,
    input logic                rst_n,
    input logic                test_mode,
    input logic                wr_en,
    input logic [         7:0] index,
    input logic [        63:0] wr_data,
    input logic [         7:0] wr_strb,
    input logic                rd_active,
    input logic                copy_start,
    input logic                copy,
    input logic [CHANNELS-1:0] filter_settling
);

  localparam int SECTIONS = `RQC_FILTER_SECTIONS;
  localparam int TAPS_W = `RQC_FILTER_TAPS * `RQC_FILTER_TAP_W;
  localparam int GROUP_W = 1 + TAPS_W + SECTIONS * `RQC_FILTER_SECTION_STORE_W;
  localparam int ACTIVE_W = GROUP_W + `RQC_FILTER_TAP_SUM_W;
  localparam int SECTION_W = `RQC_FILTER_POLE_W + `RQC_FILTER_GAIN_W;
  localparam int OPERAND_W = SECTION_W + `RQC_FILTER_A_W + `RQC_FILTER_POLE_W + 1 + `RQC_FILTER_B_W;

  // Unit under proof
  // verilator lint_off UNUSEDSIGNAL
  logic [                                   63:0] rd_data;
  logic                                           deriving;
  logic                                           commit_hold;
  logic [                           CHANNELS-1:0] filter_enable;
  logic [       CHANNELS*`RQC_FILTER_TAPS*16-1:0] filter_taps;
  logic [                  CHANNELS*SECTIONS-1:0] filter_on;
  logic [CHANNELS*SECTIONS*8*`RQC_FILTER_A_W-1:0] filter_coef_a;
  logic [CHANNELS*SECTIONS*4*`RQC_FILTER_B_W-1:0] filter_coef_b;
  logic [                           CHANNELS-1:0] filter_load;
  logic [     CHANNELS*`RQC_FILTER_TAP_SUM_W-1:0] filter_tap_sum;
  // verilator lint_on UNUSEDSIGNAL

  rqc_calib_filter #(
      .CHANNELS(CHANNELS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_mode      (test_mode),
      .wr_en          (wr_en),
      .index          (index),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .rd_active      (rd_active),
      .rd_data        (rd_data),
      .copy_start     (copy_start),
      .copy           (copy),
      .deriving       (deriving),
      .commit_hold    (commit_hold),
      .filter_settling(filter_settling),
      .filter_enable  (filter_enable),
      .filter_taps    (filter_taps),
      .filter_on      (filter_on),
      .filter_coef_a  (filter_coef_a),
      .filter_coef_b  (filter_coef_b),
      .filter_load    (filter_load),
      .filter_tap_sum (filter_tap_sum)
  );

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Derivation operands and result
  // The cell of this proof passes every edge, so a register whose gate was
  // shut must come out of that edge unchanged by itself.
  wire [OPERAND_W-1:0] operands = {
    dut.u_derive.pole_reg,
    dut.u_derive.gain_reg,
    dut.u_derive.coef_reg,
    dut.u_derive.factor_reg,
    dut.u_derive.b_result_reg
  };
  logic [OPERAND_W-1:0] operands_reg;
  logic operand_pass_reg;

  always @(posedge clk) begin
    operands_reg <= operands;
    operand_pass_reg <= dut.u_derive.operand_en || test_mode;
  end

  always @(posedge clk) begin
    if (started_reg) begin
      a_operand_start : assert (!dut.u_derive.start || dut.u_derive.operand_en);
      a_operand_step : assert (!dut.u_derive.busy_reg || dut.u_derive.operand_en);
      a_operand_held : assert (operand_pass_reg || operands == operands_reg);
      c_operand_shut : cover (rst_n && !test_mode && !dut.u_derive.operand_en);
    end
  end

  // Channel groups
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    wire [GROUP_W-1:0] shadow = {
      dut.g_channel[c].u_channel.enable_shadow_reg,
      dut.g_channel[c].u_channel.taps_shadow_reg,
      dut.g_channel[c].u_channel.sections_shadow_reg,
      dut.g_channel[c].u_channel.derived_shadow_reg
    };
    wire [ACTIVE_W-1:0] active = {
      dut.g_channel[c].u_channel.enable_active_reg,
      dut.g_channel[c].u_channel.taps_active_reg,
      dut.g_channel[c].u_channel.sections_active_reg,
      dut.g_channel[c].u_channel.derived_active_reg,
      dut.g_channel[c].u_channel.tap_sum_active_reg
    };
    wire shadow_en = dut.g_channel[c].u_channel.shadow_en;
    wire active_en = dut.g_channel[c].u_channel.active_en;
    wire written = dut.g_channel[c].u_channel.write;
    wire derived = dut.g_channel[c].u_channel.derive;

    logic [GROUP_W-1:0] shadow_reg;
    logic [ACTIVE_W-1:0] active_reg;
    logic shadow_pass_reg;
    logic active_pass_reg;

    always @(posedge clk) begin
      shadow_reg <= shadow;
      active_reg <= active;
      shadow_pass_reg <= shadow_en || test_mode;
      active_pass_reg <= active_en || test_mode;
    end

    always @(posedge clk) begin
      if (started_reg) begin
        a_reset : assert (rst_n || (shadow_en && active_en));
        a_write : assert (!written || shadow_en);
        a_derive : assert (!derived || shadow_en);
        a_copy : assert (!copy || active_en);
        a_shadow_held : assert (shadow_pass_reg || shadow == shadow_reg);
        a_active_held : assert (active_pass_reg || active == active_reg);
        c_shadow_shut : cover (rst_n && !test_mode && !shadow_en && derived == 1'b0);
        c_derive : cover (rst_n && derived);
      end
    end
  end

endmodule
