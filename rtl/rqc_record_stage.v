`include "rqc_defs.vh"

// Staging ring between the per-cycle record build and the record FIFO.
// Up to one record per input arrives in a cycle. Each comes with its rank
// among the records of its half of the inputs, and each half with its count,
// all worked out a cycle earlier. We pack them in input order behind the
// tail and hand them out one a cycle from the head. The depth covers every
// record that can hold a credit at once.
module rqc_record_stage #(
    parameter integer INPUTS = 16,
    parameter integer DEPTH  = 32,
    parameter integer WIDTH  = 98
) (
    input  wire                              clk,
    input  wire                              clear_n,
    input  wire                              test_mode,
    input  wire [                INPUTS-1:0] in_valid,
    input  wire [          INPUTS*WIDTH-1:0] in_data,
    input  wire [INPUTS*$clog2(DEPTH+1)-1:0] in_rank,
    input  wire [     2*$clog2(DEPTH+1)-1:0] in_count,
    input  wire                              pop,
    output wire [                 WIDTH-1:0] head_data,
    output reg  [       $clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  integer i;
  integer j;

  reg [WIDTH-1:0] entry[0:DEPTH-1];
  reg [PTR_W-1:0] head;
  reg [PTR_W-1:0] tail;

  // Slot of each arriving record, in input order
  reg [PTR_W-1:0] slot[0:INPUTS-1];

  wire [PTR_W-1:0] second_tail = tail + in_count[PTR_W-1:0];
  wire [COUNT_W-1:0] arrivals = in_count[0+:COUNT_W] + in_count[COUNT_W+:COUNT_W];

  always @(*) begin
    for (i = 0; i < INPUTS; i = i + 1) begin
      slot[i] = (i < INPUTS / 2 ? tail : second_tail) + in_rank[COUNT_W*i+:PTR_W];
    end
  end

  // Entries, clocked only in a cycle with arrivals
  wire entry_en = |in_valid || !clear_n;
  wire entry_clk;

  rqc_clock_gate u_entry_gate (
      .clk    (clk),
      .en     (entry_en),
      .test_en(test_mode),
      .gclk   (entry_clk)
  );

  always @(posedge entry_clk) begin
    for (j = 0; j < DEPTH; j = j + 1) begin
      for (i = 0; i < INPUTS; i = i + 1) begin
        if (in_valid[i] && slot[i] == j[PTR_W-1:0]) begin
          entry[j] <= in_data[WIDTH*i+:WIDTH];
        end
      end
    end
  end

  wire do_pop = pop && count != {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (!clear_n) begin
      head  <= {PTR_W{1'b0}};
      tail  <= {PTR_W{1'b0}};
      count <= {COUNT_W{1'b0}};
    end else begin
      tail  <= tail + arrivals[PTR_W-1:0];
      count <= count + arrivals - {{(COUNT_W - 1) {1'b0}}, do_pop};
      if (do_pop) begin
        head <= head + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign head_data = entry[head];

endmodule
