// Cover points of the flux predistortion filter, from its ports
module rqc_flux_filter_cover #(
    parameter int SECTIONS = 4
) (
    input logic                lane_clk,
    input logic                rst_n,
    input logic                core_rst_n,
    input logic                test_mode,
    input logic                enable,
    input logic [SECTIONS-1:0] section_on,
    input logic                load,
    input logic                sat_pulse,
    input logic                settled
);

  wire live = rst_n && core_rst_n;

  logic settled_before;
  logic enable_before;
  logic core_before;

  always_ff @(posedge lane_clk) begin
    settled_before <= settled;
    enable_before  <= enable;
    core_before    <= core_rst_n;
  end

  cp_filter_load_enabled :
  cover property (@(posedge lane_clk) live && enable && load && !settled);

  cp_filter_load_at_rest :
  cover property (@(posedge lane_clk) live && enable && load && settled);

  cp_filter_settle :
  cover property (@(posedge lane_clk) live && enable && settled && !settled_before);

  cp_filter_section_off :
  cover property (@(posedge lane_clk) live && enable && !settled && section_on != '0 &&
      section_on != '1);

  cp_filter_output_saturation :
  cover property (@(posedge lane_clk) live && enable && sat_pulse);

  cp_filter_disable_in_tail :
  cover property (@(posedge lane_clk) live && enable_before && !enable && !settled);

  cp_filter_core_reset_in_tail :
  cover property (@(posedge lane_clk) rst_n && core_before && !core_rst_n && enable && !settled);

  cp_filter_test_mode :
  cover property (@(posedge lane_clk) live && enable && test_mode && !settled);

endmodule

bind rqc_flux_filter rqc_flux_filter_cover #(
    .SECTIONS(SECTIONS)
) u_flux_filter_cover (
    .lane_clk  (lane_clk),
    .rst_n     (rst_n),
    .core_rst_n(core_rst_n),
    .test_mode (test_mode),
    .enable    (enable),
    .section_on(section_on),
    .load      (load),
    .sat_pulse (sat_pulse),
    .settled   (settled)
);
