`include "rqc_defs.vh"

// Timebase and SYNC alignment
//
// We count samples in a 48-bit timebase that steps by four every cycle and is
// kept through a core reset. An armed rising edge of the registered SYNC loads
// the epoch two cycles after the pin went high, but only while the block is
// drained; otherwise the edge is dropped, reported, and the arm is left set.
module rqc_timebase (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   sync_in,
    input  wire                   sync_arm,
    input  wire [`RQC_TIME_W-1:0] epoch,
    input  wire                   drained,
    output wire [`RQC_TIME_W-1:0] timebase,
    output wire [`RQC_TIME_W-3:0] now_next,
    output wire                   sync_clear_pulse,
    output wire                   sync_clear_next,
    output wire                   sync_done_pulse,
    output wire                   sync_ignored_pulse
);

  localparam [`RQC_TIME_W-1:0] STEP = `RQC_SAMPLES;
  localparam [`RQC_TIME_W-1:0] LOW_BITS = `RQC_SAMPLES - 1;

  reg  [`RQC_TIME_W-1:0] timebase_reg;
  reg                    sync_in_reg;
  reg                    sync_prev_reg;
  reg                    sync_load_reg;
  reg                    sync_ignored_reg;

  wire                   sync_edge = sync_in_reg & ~sync_prev_reg;
  wire                   sync_load = sync_edge & sync_arm & drained;
  wire                   sync_ignore = sync_edge & sync_arm & ~drained;

  // SYNC pin, registered once and not synchronized
  always @(posedge clk) begin
    if (!rst_n) begin
      sync_in_reg   <= 1'b0;
      sync_prev_reg <= 1'b0;
    end else begin
      sync_in_reg   <= sync_in;
      sync_prev_reg <= sync_in_reg;
    end
  end

  // Sample counter
  // The next cycle count also goes to the queues' copies of the time. It
  // ignores rst_n, because the queues hold nothing in the cycle after a reset.
  wire [`RQC_TIME_W-1:0] count_next = sync_load ? (epoch & ~LOW_BITS) : (timebase_reg + STEP);

  always @(posedge clk) begin
    if (!rst_n) begin
      timebase_reg <= {`RQC_TIME_W{1'b0}};
    end else begin
      timebase_reg <= count_next;
    end
  end

  // Outcome pulses, in the cycle the new epoch shows
  always @(posedge clk) begin
    if (!rst_n) begin
      sync_load_reg    <= 1'b0;
      sync_ignored_reg <= 1'b0;
    end else begin
      sync_load_reg    <= sync_load;
      sync_ignored_reg <= sync_ignore;
    end
  end

  assign timebase           = timebase_reg;
  assign now_next           = count_next[`RQC_TIME_W-1:2];
  assign sync_clear_pulse   = sync_load_reg;
  assign sync_clear_next    = sync_load;
  assign sync_done_pulse    = sync_load_reg;
  assign sync_ignored_pulse = sync_ignored_reg;

endmodule
