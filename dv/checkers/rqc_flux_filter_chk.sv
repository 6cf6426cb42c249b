// Assertions on the flux predistortion filter, bound into every instance

module rqc_flux_filter_chk #(
    parameter int SECTIONS = 4,
    parameter int STATE_W  = 33
) (
    input logic                        lane_clk,
    input logic                        rst_n,
    input logic                        core_rst_n,
    input logic                        enable,
    input logic                        load,
    input logic [        SECTIONS-1:0] active,
    input logic [SECTIONS*STATE_W-1:0] states,
    input logic [        SECTIONS-1:0] nonzero,
    input logic [                 1:0] steady,
    input logic [                63:0] dac_data,
    input logic                        settled
);

  wire  live = rst_n && core_rst_n;

  // Checks start one edge after the first reset edge, once the registers hold
  // their reset values
  logic seen_reset;
  logic checking;

  initial begin
    seen_reset = 1'b0;
    checking   = 1'b0;
  end

  always @(posedge lane_clk) begin
    if (!rst_n) seen_reset <= 1'b1;
    checking <= seen_reset;
  end

  function automatic logic [STATE_W-1:0] magnitude(input logic [STATE_W-1:0] value);
    return value[STATE_W-1] ? -value : value;
  endfunction

  // Settled flag
  // The flag refers to the word on the bus, so the next word holds when the
  // next DAC cycle's x continues the flat input. steady[1] is that test for
  // DAC cycle C + 1 in cycle C.
  a_settled_holds :
  assert property (@(posedge lane_clk) disable iff (!checking)
      live && enable && !load && settled && steady[1] |=> dac_data == $past(
      dac_data
  ))
  else $error("flux filter settled but its output moved");

  a_settled_disabled :
  assert property (@(posedge lane_clk) disable iff (!checking) !enable || !live |=> settled)
  else $error("flux filter unsettled while disabled or in reset");

  // Disabled filter holds no state
  a_disabled_clear :
  assert property (@(posedge lane_clk) disable iff (!checking) rst_n && $past(
      rst_n
  ) && !enable && $past(
      !enable
  ) |-> states == '0 && nonzero == '0)
  else $error("disabled flux filter holds a section state");

  for (genvar k = 0; k < SECTIONS; k++) begin : g_section
    wire [STATE_W-1:0] state = states[k*STATE_W+:STATE_W];

    // |L| < 2^32
    a_state_range :
    assert property (@(posedge lane_clk) disable iff (!checking)
        state != {1'b1, {(STATE_W - 1) {1'b0}}})
    else $error("flux filter section %0d state out of range", k);

    a_off_clear :
    assert property (@(posedge lane_clk) disable iff (!checking) rst_n && $past(
        rst_n
    ) && !active[k] && $past(
        !active[k]
    ) |-> state == '0 && !nonzero[k])
    else $error("flux filter section %0d is off but holds a state", k);

    // Without new differences a state decays toward zero, two cycles a step
    // The history is taken from the bus slice, not from the local net,
    // because in Verilator the $past of a net declared in a generate loop
    // returns the history of the loop's first copy.
    a_decay_shrinks :
    assert property (@(posedge lane_clk) disable iff (!checking) $past(
        live && active[k] && (&steady), 1
    ) && $past(
        live && active[k], 2
    ) |-> state == '0 || (state[STATE_W-1] == $past(
        states[k*STATE_W+STATE_W-1], 2
    ) && magnitude(
        state
    ) < magnitude(
        $past(states[k*STATE_W+:STATE_W], 2)
    )))
    else $error("flux filter section %0d state did not decay", k);
  end

endmodule

bind rqc_flux_filter rqc_flux_filter_chk #(
    .SECTIONS(SECTIONS),
    .STATE_W (STATE_W)
) u_flux_filter_chk (
    .lane_clk  (lane_clk),
    .rst_n     (rst_n),
    .core_rst_n(core_rst_n),
    .enable    (enable),
    .load      (load),
    .active    (active),
    .states    (section_states),
    .nonzero   (section_nonzero),
    .steady    (steady_reg[3:2]),
    .dac_data  (dac_data),
    .settled   (settled)
);
