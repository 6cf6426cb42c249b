`include "rqc_defs.vh"

// Proof harness for the calibration bank's clock gates: shadow and active
// registers, table holding register, table RAMs and read data. One filter
// channel is enough here, since the filter gates have a proof of their own.
module rqc_gate_calib_formal #(
    parameter int FILTER_CHANNELS = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       test_mode,
    input logic                       rb_cal_req,
    input logic                       rb_we,
    input logic [`RQC_AXI_ADDR_W-1:0] rb_addr,
    input logic [               63:0] rb_wdata,
    input logic [                7:0] rb_wstrb,
    input logic                       commit_pending,
    input logic                       core_running,
    input logic                       issue_at_shot,
    input logic                       timeline_drained,
    input logic                       op_rd_en,
    input logic [                7:0] op_rd_addr,
    input logic [FILTER_CHANNELS-1:0] filter_settling
);

  localparam int TONES = `RQC_NUM_TONES;
  localparam int FLUX = `RQC_NUM_FLUX;
  localparam int QUBITS = `RQC_NUM_QUBITS;
  localparam int ENTRY_W = `RQC_OP_ENTRY_W;

  // Unit under proof
  // verilator lint_off UNUSEDSIGNAL
  logic                                                              rb_cal_ack;
  logic [                                                      63:0] rb_cal_rdata;
  logic                                                              copy_busy;
  logic                                                              commit_done_pulse;
  logic [                                        `RQC_VERSION_W-1:0] version;
  logic [                                               ENTRY_W-1:0] op_rd_data;
  logic [                                     `RQC_NUM_TONES*32-1:0] tone_freq;
  logic                                                              tone_freq_load;
  logic [                                     `RQC_NUM_TONES*16-1:0] tone_amp;
  logic [                                      `RQC_NUM_FLUX*16-1:0] flux_scale;
  logic [                                      `RQC_NUM_FLUX*16-1:0] flux_offset;
  logic [                                    `RQC_NUM_QUBITS*16-1:0] disc_cos;
  logic [                                    `RQC_NUM_QUBITS*16-1:0] disc_sin;
  logic [                                    `RQC_NUM_QUBITS*32-1:0] disc_thr;
  logic [                                       `RQC_NUM_QUBITS-1:0] disc_mode;
  logic [                                    `RQC_NUM_QUBITS*16-1:0] disc2_cos;
  logic [                                    `RQC_NUM_QUBITS*16-1:0] disc2_sin;
  logic [                                    `RQC_NUM_QUBITS*32-1:0] disc2_thr;
  logic [                                       FILTER_CHANNELS-1:0] filter_enable;
  logic [                   FILTER_CHANNELS*`RQC_FILTER_TAPS*16-1:0] filter_taps;
  logic [                  FILTER_CHANNELS*`RQC_FILTER_SECTIONS-1:0] filter_on;
  logic [FILTER_CHANNELS*`RQC_FILTER_SECTIONS*8*`RQC_FILTER_A_W-1:0] filter_coef_a;
  logic [FILTER_CHANNELS*`RQC_FILTER_SECTIONS*4*`RQC_FILTER_B_W-1:0] filter_coef_b;
  logic [                                       FILTER_CHANNELS-1:0] filter_load;
  logic [                 FILTER_CHANNELS*`RQC_FILTER_TAP_SUM_W-1:0] filter_tap_sum;
  // verilator lint_on UNUSEDSIGNAL

  rqc_calib_bank #(
      .FILTER_CHANNELS(FILTER_CHANNELS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_mode        (test_mode),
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

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Everything behind each gate
  // The clock-gate cell of this proof passes every edge, so a register whose
  // gate was shut must come out of that edge unchanged by itself. The macros
  // are black boxes: they may change only in a cycle with their chip select.
  wire [ TONES*48-1:0] tone_shadow;
  wire [ TONES*48-1:0] tone_active;
  wire [  FLUX*32-1:0] flux_shadow;
  wire [  FLUX*32-1:0] flux_active;
  wire [QUBITS*64-1:0] disc_shadow;
  wire [QUBITS*64-1:0] disc_active;
  wire [QUBITS*64-1:0] disc2_shadow;
  wire [QUBITS*64-1:0] disc2_active;
  wire [   QUBITS-1:0] mode_shadow;
  wire [   QUBITS-1:0] mode_active;

  for (genvar k = 0; k < TONES; k++) begin : g_tone
    assign tone_shadow[48*k+:48] = dut.u_regs.tone_shadow_reg[k];
    assign tone_active[48*k+:48] = dut.u_regs.tone_active_reg[k];
  end

  for (genvar k = 0; k < FLUX; k++) begin : g_flux
    assign flux_shadow[32*k+:32] = dut.u_regs.flux_shadow_reg[k];
    assign flux_active[32*k+:32] = dut.u_regs.flux_active_reg[k];
  end

  for (genvar k = 0; k < QUBITS; k++) begin : g_disc
    assign disc_shadow[64*k+:64] = dut.u_regs.disc_shadow_reg[k];
    assign disc_active[64*k+:64] = dut.u_regs.disc_active_reg[k];
  end

  for (genvar k = 0; k < QUBITS; k++) begin : g_disc2
    assign disc2_shadow[64*k+:64] = dut.u_regs.disc2_shadow_reg[k];
    assign disc2_active[64*k+:64] = dut.u_regs.disc2_active_reg[k];
  end

  assign mode_shadow = dut.u_regs.mode_shadow_reg;
  assign mode_active = dut.u_regs.mode_active_reg;

  wire [ENTRY_W:0] shadow_ram = {
    dut.u_table.u_shadow_ram.g_macros.read_reg, dut.u_table.u_shadow_ram.g_macros.hold_reg
  };
  wire [ENTRY_W:0] active_ram = {
    dut.u_table.u_active_ram.g_macros.read_reg, dut.u_table.u_active_ram.g_macros.hold_reg
  };

  logic [5:0] pass_reg;
  logic [1:0] state_pass_reg;
  logic [TONES*48-1:0] tone_shadow_reg;
  logic [FLUX*32-1:0] flux_shadow_reg;
  logic [QUBITS*64-1:0] disc_shadow_reg;
  logic [TONES*48+FLUX*32+QUBITS*64-1:0] active_reg;
  logic [QUBITS-1:0] mode_shadow_reg;
  logic [QUBITS*64-1:0] disc2_shadow_reg;
  logic [QUBITS*65-1:0] state_active_reg;
  logic [ENTRY_W-1:0] hold_reg;
  logic [ENTRY_W:0] shadow_ram_reg;
  logic [ENTRY_W:0] active_ram_reg;
  logic [63:0] rdata_reg;
  logic shadow_pass_reg;
  logic active_pass_reg;

  always @(posedge clk) begin
    pass_reg <= {
      dut.u_regs.tone_shadow_en,
      dut.u_regs.flux_shadow_en,
      dut.u_regs.disc_shadow_en,
      dut.u_regs.active_en,
      dut.u_table.hold_en,
      dut.rdata_en
    } | {6{test_mode}};
    state_pass_reg <= {dut.u_regs.mode_shadow_en, dut.u_regs.disc2_shadow_en} | {2{test_mode}};
    shadow_pass_reg <= dut.u_table.u_shadow_ram_gate.en || test_mode;
    active_pass_reg <= dut.u_table.u_active_ram_gate.en || test_mode;
    tone_shadow_reg <= tone_shadow;
    flux_shadow_reg <= flux_shadow;
    disc_shadow_reg <= disc_shadow;
    active_reg <= {tone_active, flux_active, disc_active};
    mode_shadow_reg <= mode_shadow;
    disc2_shadow_reg <= disc2_shadow;
    state_active_reg <= {mode_active, disc2_active};
    hold_reg <= dut.u_table.hold_reg;
    shadow_ram_reg <= shadow_ram;
    active_ram_reg <= active_ram;
    rdata_reg <= dut.rdata_reg;
  end

  // Properties
  always @(posedge clk) begin
    if (started_reg) begin
      a_reset :
      assert (rst_n || (dut.u_regs.tone_shadow_en && dut.u_regs.flux_shadow_en &&
                                  dut.u_regs.disc_shadow_en && dut.u_regs.mode_shadow_en &&
                                  dut.u_regs.disc2_shadow_en && dut.u_regs.active_en));
      a_tone_write : assert (!dut.u_regs.wr_tone || dut.u_regs.tone_shadow_en);
      a_flux_write : assert (!dut.u_regs.wr_flux || dut.u_regs.flux_shadow_en);
      a_disc_write : assert (!dut.u_regs.wr_disc || dut.u_regs.disc_shadow_en);
      a_mode_write : assert (!dut.u_regs.wr_mode || dut.u_regs.mode_shadow_en);
      a_disc2_write : assert (!dut.u_regs.wr_disc2 || dut.u_regs.disc2_shadow_en);
      a_copy : assert (!dut.u_regs.copy || dut.u_regs.active_en);
      a_hold_write : assert (!dut.u_table.host_wr_en || dut.u_table.hold_en);
      a_shadow_select : assert (!dut.u_table.u_shadow_ram.cs || dut.u_table.u_shadow_ram_gate.en);
      a_active_select : assert (!dut.u_table.u_active_ram.cs || dut.u_table.u_active_ram_gate.en);

      a_tone_shadow_held : assert (pass_reg[5] || tone_shadow == tone_shadow_reg);
      a_flux_shadow_held : assert (pass_reg[4] || flux_shadow == flux_shadow_reg);
      a_disc_shadow_held : assert (pass_reg[3] || disc_shadow == disc_shadow_reg);
      a_active_held : assert (pass_reg[2] || {tone_active, flux_active, disc_active} == active_reg);
      a_mode_shadow_held : assert (state_pass_reg[1] || mode_shadow == mode_shadow_reg);
      a_disc2_shadow_held : assert (state_pass_reg[0] || disc2_shadow == disc2_shadow_reg);
      a_state_active_held : assert (pass_reg[2] || {mode_active, disc2_active} == state_active_reg);
      a_hold_held : assert (pass_reg[1] || dut.u_table.hold_reg == hold_reg);
      a_rdata_held : assert (pass_reg[0] || dut.rdata_reg == rdata_reg);
      a_shadow_ram_held : assert (shadow_pass_reg || shadow_ram == shadow_ram_reg);
      a_active_ram_held : assert (active_pass_reg || active_ram == active_ram_reg);

      c_regs_shut :
      cover (rst_n && !test_mode && !dut.u_regs.tone_shadow_en && !dut.u_regs.active_en);
      c_ram_shut :
      cover (rst_n && !test_mode && !dut.u_table.u_active_ram_gate.en && active_ram_reg[ENTRY_W]);
      c_copy : cover (rst_n && dut.u_regs.copy);
    end
  end

endmodule
