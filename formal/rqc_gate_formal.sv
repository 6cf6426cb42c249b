// Proof harness for the clock gate's behavioural models
module rqc_gate_formal (
    input logic step,
    input logic clk,
    input logic en,
    input logic test_en
);

  logic gclk;
  logic cell_gclk;

  rqc_clock_gate dut (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(cell_gclk)
  );

  // Previous solver step
  // The harness flops run on step, which the script maps onto the solver's
  // own step, so clk is an ordinary input here.
  logic started_reg;
  logic clk_prev_reg;
  logic gclk_prev_reg;
  logic cell_gclk_prev_reg;
  logic pass_prev_reg;

  initial started_reg = 1'b0;

  always @(posedge step) begin
    started_reg        <= 1'b1;
    clk_prev_reg       <= clk;
    gclk_prev_reg      <= gclk;
    cell_gclk_prev_reg <= cell_gclk;
    pass_prev_reg      <= en | test_en;
  end

  wire clk_rise = started_reg && clk && !clk_prev_reg;
  wire clk_high = started_reg && clk && clk_prev_reg;

  // The first low phase sets the latch
  always_comb begin
    if (!started_reg) assume (!clk);
  end

  always_comb begin
    if (started_reg) begin
      a_low_phase : assert (clk || !gclk);
      a_edge : assert (!clk_rise || gclk == pass_prev_reg);
      a_high_phase : assert (!clk_high || gclk == gclk_prev_reg);
      a_cell_low_phase : assert (clk || !cell_gclk);
      a_cell_edge : assert (!clk_rise || cell_gclk == pass_prev_reg);
      a_cell_high_phase : assert (!clk_high || cell_gclk == cell_gclk_prev_reg);
      c_pass : cover (clk_rise && gclk && !(en | test_en));
      c_block : cover (clk_rise && !gclk && (en | test_en));
    end
  end

endmodule
