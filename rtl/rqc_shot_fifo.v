`include "rqc_defs.vh"

// Shot states of one feedline, waiting for the other feedline and for the
// statistics pipeline. We keep the states of up to DEPTH shots. A shot that
// comes while we are full, or behind such a shot, is only counted, so both
// feedlines stay paired shot by shot and that shot leaves as lost. The lost
// count is 16 bits, far above the few hundred shots one feedline can lead by,
// because a window ends at most 5,119 samples after its shot's marker time and
// issue takes three cycles a shot.
module rqc_shot_fifo #(
    parameter integer DEPTH   = `RQC_STATS_LAG_DEPTH,
    parameter integer WIDTH   = 2 * `RQC_RO_TONES,
    parameter integer COUNT_W = `RQC_STATS_COUNT_W,
    parameter integer LOST_W  = 16
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               core_rst_n,
    input  wire               test_mode,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_states,
    input  wire               pop,
    input  wire               truncate,
    input  wire [COUNT_W-1:0] truncate_total,
    output wire               push_lost,
    output wire               head_valid,
    output wire               head_lost,
    output wire [  WIDTH-1:0] head_states,
    output wire [COUNT_W-1:0] total
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer HELD_W = $clog2(DEPTH + 1);
  localparam [HELD_W-1:0] FULL = DEPTH[HELD_W-1:0];

  reg [WIDTH-1:0] entry[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [HELD_W-1:0] held_reg;
  reg [LOST_W-1:0] lost_reg;

  wire held_any = held_reg != {HELD_W{1'b0}};
  wire lost_any = lost_reg != {LOST_W{1'b0}};

  // Keep or count
  wire push_keep = push && !lost_any && held_reg != FULL;
  assign push_lost = push && !push_keep;
  wire pop_keep = pop && held_any;
  wire pop_lost = pop && !held_any;

  // Truncation keeps the oldest shots, the kept ones before the lost ones
  wire [COUNT_W-1:0] held_wide = {{(COUNT_W - HELD_W) {1'b0}}, held_reg};
  wire truncate_held = truncate_total < held_wide;
  wire [HELD_W-1:0] held_truncated = truncate_held ? truncate_total[HELD_W-1:0] : held_reg;
  wire [LOST_W-1:0] lost_left = truncate_total[LOST_W-1:0] - {{(LOST_W - HELD_W) {1'b0}}, held_reg};
  wire [LOST_W-1:0] lost_truncated = truncate_held ? {LOST_W{1'b0}} : lost_left;

  // Storage, clocked only for a push
  wire entry_en = push || !core_rst_n || !rst_n;
  wire entry_clk;

  rqc_clock_gate u_entry_gate (
      .clk    (clk),
      .en     (entry_en),
      .test_en(test_mode),
      .gclk   (entry_clk)
  );

  always @(posedge entry_clk) begin
    if (push_keep && !truncate) begin
      entry[tail_reg] <= push_states;
    end
  end

  // Both neighbours of the lost count are formed from the register alone, so
  // the marker and the pop only pick one late in the cycle
  wire [LOST_W-1:0] lost_up = lost_reg + {{(LOST_W - 1) {1'b0}}, 1'b1};
  wire [LOST_W-1:0] lost_down = lost_reg - {{(LOST_W - 1) {1'b0}}, 1'b1};
  wire [HELD_W-1:0] held_up = held_reg + {{(HELD_W - 1) {1'b0}}, 1'b1};
  wire [HELD_W-1:0] held_down = held_reg - {{(HELD_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      held_reg <= {HELD_W{1'b0}};
      lost_reg <= {LOST_W{1'b0}};
    end else if (truncate) begin
      tail_reg <= head_reg + held_truncated[PTR_W-1:0];
      held_reg <= held_truncated;
      lost_reg <= lost_truncated;
    end else begin
      if (push_keep) begin
        tail_reg <= tail_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (pop_keep) begin
        head_reg <= head_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (push_keep && !pop_keep) begin
        held_reg <= held_up;
      end else if (pop_keep && !push_keep) begin
        held_reg <= held_down;
      end
      if (push_lost && !pop_lost) begin
        lost_reg <= lost_up;
      end else if (pop_lost && !push_lost) begin
        lost_reg <= lost_down;
      end
    end
  end

  assign head_valid  = held_any || lost_any;
  assign head_lost   = !held_any;
  assign head_states = entry[head_reg];
  assign total       = held_wide + {{(COUNT_W - LOST_W) {1'b0}}, lost_reg};

endmodule
