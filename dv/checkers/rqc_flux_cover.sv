// Cover points of the flux unit
module rqc_flux_cover #(
    parameter int CHANNELS = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   core_rst_n,
    input logic [   CHANNELS-1:0] flux_pulse_valid,
    input logic [CHANNELS*16-1:0] flux_offset,
    input logic [   CHANNELS-1:0] busy,
    input logic                   cut_pulse,
    input logic [   CHANNELS-1:0] sat_pulse
);

  wire live = rst_n && core_rst_n;

  // Pulse starts of the last three cycles and the offsets of the last one
  logic [CHANNELS-1:0] pulse_before[3];
  logic [CHANNELS*16-1:0] offset_before;

  always_ff @(posedge clk) begin
    pulse_before[0] <= flux_pulse_valid;
    pulse_before[1] <= pulse_before[0];
    pulse_before[2] <= pulse_before[1];
    offset_before   <= flux_offset;
  end

  logic [CHANNELS-1:0] offset_moved;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      offset_moved[c] = flux_offset[16*c+:16] != offset_before[16*c+:16];
    end
  end

  cp_flux_cut :
  cover property (@(posedge clk) live && cut_pulse);

  cp_flux_close_drop :
  cover property (@(posedge clk) live &&
      |(flux_pulse_valid & (pulse_before[0] | pulse_before[1] | pulse_before[2])));

  cp_flux_offset_idle :
  cover property (@(posedge clk) live && |(offset_moved & ~busy & ~flux_pulse_valid));

  cp_flux_saturation :
  cover property (@(posedge clk) live && |sat_pulse);

endmodule

bind rqc_flux rqc_flux_cover #(
    .CHANNELS(CHANNELS)
) u_flux_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_rst_n      (core_rst_n),
    .flux_pulse_valid(flux_pulse_valid),
    .flux_offset     (flux_offset),
    .busy            (busy),
    .cut_pulse       (cut_pulse),
    .sat_pulse       (sat_pulse)
);
