// Concurrent twins of the gate proof's properties for the lane counters
module rqc_counter_gate_twin #(
    parameter int LANES = 24,
    parameter int INC_W = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   test_mode,
    input logic [LANES*INC_W-1:0] low_inc,
    input logic [LANES*INC_W-1:0] high_inc,
    input logic [      LANES-1:0] count_en,
    input logic [   LANES*64-1:0] count_words
);

  // Checks start after the first reset, since state before it is random
  logic seen_reset;
  logic checking;
  logic [LANES-1:0] pass_before;
  logic [LANES*64-1:0] words_before;

  initial begin
    seen_reset = 1'b0;
    checking   = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
    checking    <= seen_reset;
    pass_before  <= count_en | {LANES{test_mode}};
    words_before <= count_words;
  end

  logic [LANES-1:0] stepping;
  logic [LANES-1:0] changed;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      stepping[n] = (low_inc[n*INC_W+:INC_W] | high_inc[n*INC_W+:INC_W]) != '0;
      changed[n]  = count_words[n*64+:64] != words_before[n*64+:64];
    end
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!seen_reset) (stepping & ~count_en) == '0)
  else $error("lane counter step with its gate shut");

  a_count_reset :
  assert property (@(posedge clk) disable iff (!seen_reset) !rst_n |-> count_en == '1)
  else $error("lane counter gate shut in reset");

  a_count_held :
  assert property (@(posedge clk) disable iff (!checking) (changed & ~pass_before) == '0)
  else $error("lane counter changed behind a shut gate");

endmodule

bind rqc_lane_counters rqc_counter_gate_twin #(
    .LANES(LANES),
    .INC_W(INC_W)
) u_counter_gate_twin (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_mode  (test_mode),
    .low_inc    (low_inc),
    .high_inc   (high_inc),
    .count_en   (count_en),
    .count_words(count_words)
);

bind rqc_lane_counters rqc_gate_group_chk #(
    .WIDTH(64)
) u_read_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (read_en),
    .gclk     (read_clk),
    .request  (rb_req || !rst_n),
    .words    ('{rb_rdata})
);
