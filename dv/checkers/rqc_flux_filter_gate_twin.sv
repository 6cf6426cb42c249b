// Concurrent twins of the flux filter's gate proofs, one checker per gated
// group: the gate is open for every edge that would change its group

module rqc_flux_filter_gate_twin #(
    parameter int SECTIONS = 4,
    parameter int INPUT_W  = 1,
    parameter int DELAY_W  = 1,
    parameter int OUTPUT_W = 1
) (
    input logic                lane_clk,
    input logic                rst_n,
    input logic                core_rst_n,
    input logic                test_mode,
    input logic                input_en,
    input logic                input_clk,
    input logic [ INPUT_W-1:0] input_now,
    input logic [ INPUT_W-1:0] input_next,
    input logic                delay_en,
    input logic                delay_clk,
    input logic [ DELAY_W-1:0] delay_now,
    input logic [ DELAY_W-1:0] delay_next,
    input logic                output_en,
    input logic                output_clk,
    input logic [OUTPUT_W-1:0] output_now,
    input logic [OUTPUT_W-1:0] output_next
);

  // Widths of a section's groups, fixed by the block arithmetic
  localparam int IN_W = 2 * 49 + 4 * 42;
  localparam int STATE_W = 33 + 49 + 48 + 2 + 4 * 32;

  wire reset = !rst_n || !core_rst_n;

  rqc_gate_group_chk #(
      .WIDTH(INPUT_W)
  ) u_input (
      .clk      (lane_clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .en       (input_en),
      .gclk     (input_clk),
      .request  (input_next != input_now || reset),
      .words    ('{input_now})
  );

  rqc_gate_group_chk #(
      .WIDTH(DELAY_W)
  ) u_delay (
      .clk      (lane_clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .en       (delay_en),
      .gclk     (delay_clk),
      .request  (delay_next != delay_now || reset),
      .words    ('{delay_now})
  );

  rqc_gate_group_chk #(
      .WIDTH(OUTPUT_W)
  ) u_output (
      .clk      (lane_clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .en       (output_en),
      .gclk     (output_clk),
      .request  (output_next != output_now || reset),
      .words    ('{output_now})
  );

  // The section groups sit in the filter's generate blocks
  for (genvar k = 0; k < SECTIONS; k++) begin : g_section
    wire [IN_W-1:0] in_now = {
      rqc_flux_filter.g_section[k].u_section.inject_reg,
      rqc_flux_filter.g_section[k].u_section.carry_reg,
      rqc_flux_filter.g_section[k].u_section.bd_reg
    };
    wire [STATE_W-1:0] state_now = {
      rqc_flux_filter.g_section[k].u_section.state_reg,
      rqc_flux_filter.g_section[k].u_section.high_reg,
      rqc_flux_filter.g_section[k].u_section.low_reg,
      rqc_flux_filter.g_section[k].u_section.negative_reg,
      rqc_flux_filter.g_section[k].u_section.nonzero_reg,
      rqc_flux_filter.g_section[k].u_section.term_reg
    };

    rqc_gate_group_chk #(
        .WIDTH(IN_W)
    ) u_in (
        .clk      (lane_clk),
        .rst_n    (rst_n),
        .test_mode(test_mode),
        .en       (rqc_flux_filter.g_section[k].u_section.in_en),
        .gclk     (rqc_flux_filter.g_section[k].u_section.in_clk),
        .request  (rqc_flux_filter.g_section[k].u_section.in_group_next != in_now || reset),
        .words    ('{in_now})
    );

    rqc_gate_group_chk #(
        .WIDTH(STATE_W)
    ) u_state (
        .clk      (lane_clk),
        .rst_n    (rst_n),
        .test_mode(test_mode),
        .en       (rqc_flux_filter.g_section[k].u_section.state_en),
        .gclk     (rqc_flux_filter.g_section[k].u_section.state_clk),
        .request  (rqc_flux_filter.g_section[k].u_section.state_group_next != state_now || reset),
        .words    ('{state_now})
    );
  end

endmodule

bind rqc_flux_filter rqc_flux_filter_gate_twin #(
    .SECTIONS(SECTIONS),
    .INPUT_W (INPUT_GROUP_W),
    .DELAY_W (DELAY_GROUP_W),
    .OUTPUT_W(OUTPUT_GROUP_W)
) u_gate_twin (
    .lane_clk(lane_clk),
    .rst_n(rst_n),
    .core_rst_n(core_rst_n),
    .test_mode(test_mode),
    .input_en(input_en),
    .input_clk(input_clk),
    .input_now(input_group),
    .input_next(input_group_next),
    .delay_en(delay_en),
    .delay_clk(delay_clk),
    .delay_now({
      w_reg,
      w_delay_reg[0],
      w_delay_reg[1],
      w_delay_reg[2],
      offset_seen_reg,
      load_sample_reg,
      load_clamped_reg,
      act_delay_reg
    }),
    .delay_next(delay_group_next),
    .output_en(output_en),
    .output_clk(output_clk),
    .output_now({
      dac_data, sat_pulse, hold_reg, ran_input_reg, ran_any_reg, enable_seen_reg, active_seen_reg
    }),
    .output_next(output_group_next)
);
