`include "rqc_defs.vh"

// One per-line event queue with its release decision
//
// Entries sit in a 32-deep RAM and flow through a fetch register into a head
// register, so we can release one entry a cycle. Every cycle we recompute the
// head's distance to its cycle C from the absolute time, clamped to a few
// bits, and release it into the arm stage once it is at most 20 cycles ahead.
// At release we judge lateness and hand on how long it waits before leaving.
// The RAM, the head payload, the last released time and our copy of the time
// sit on a clock that is gated while the queue is empty and takes no write.
// A last released time that the timebase has left far behind is forgotten.
module rqc_event_queue #(
    parameter DEPTH = `RQC_QUEUE_DEPTH
) (
    input  wire                    clk,
    input  wire                    core_rst_n,
    input  wire                    test_mode,
    input  wire                    sync_clear,
    input  wire                    s_valid,
    input  wire [`RQC_ENTRY_W-1:0] s_entry,
    output wire                    s_ready,
    output wire                    s_spare,
    input  wire [ `RQC_TIME_W-3:0] now_next,
    input  wire [`RQC_TIME_W-`RQC_FORGET_LSB-1:0] now_high,
    input  wire                    arm_room,
    output wire                    rel_valid,
    output wire [`RQC_ENTRY_W-1:0] rel_entry,
    output wire [             3:0] rel_wait,
    output wire                    rel_late,
    output wire                    idle_next
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam CYCLE_W = `RQC_TIME_W - 2;
  localparam DELTA_W = 5;
  localparam LOW_W = CYCLE_W / 2;
  localparam HIGH_W = CYCLE_W - LOW_W;
  localparam TIME_LSB = `RQC_PAYLOAD_W;
  localparam HIGH_LSB = `RQC_FORGET_LSB;
  localparam AGE_W = `RQC_TIME_W - HIGH_LSB;

  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH;
  localparam [COUNT_W-1:0] SPARE_LIMIT = DEPTH - 1;
  localparam [DELTA_W-1:0] RELEASE_LEAD = `RQC_RELEASE_LEAD;
  localparam [DELTA_W-1:0] MIN_LEAD = `RQC_MIN_LEAD;
  localparam [DELTA_W-1:0] WAIT_BIAS = `RQC_ENTRY_LEAD + 1;

  // RAM pointers and counts
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] ram_count_reg;
  reg [COUNT_W-1:0] occupancy_reg;
  reg ready_reg;
  reg spare_reg;

  // Fetch and head stages
  reg fetch_valid_reg;
  reg head_valid_reg;
  reg [`RQC_ENTRY_W-1:0] head_entry_reg;
  reg [DELTA_W:0] fetch_measure_reg;
  reg [DELTA_W:0] head_measure_reg;
  reg head_fresh_reg;
  reg head_order_late_reg;
  reg [`RQC_TIME_W-1:0] prev_time_reg;
  reg prev_valid_reg;
  reg [CYCLE_W-1:0] now_cycle_reg;

  wire [`RQC_ENTRY_W-1:0] fetch_entry;

  wire [DELTA_W-1:0] head_delta;
  wire head_near;

  wire release_head = head_valid_reg & head_near & arm_room;
  wire head_load = fetch_valid_reg & (~head_valid_reg | release_head);
  wire ram_read = (ram_count_reg != {COUNT_W{1'b0}}) & (~fetch_valid_reg | head_load);

  wire [`RQC_TIME_W-1:0] head_time = head_entry_reg[`RQC_ENTRY_W-1:TIME_LSB];
  wire [`RQC_TIME_W-1:0] fetch_time = fetch_entry[`RQC_ENTRY_W-1:TIME_LSB];
  wire head_is_marker = head_entry_reg[`RQC_EV_TYPE] == `RQC_EV_MARKER;

  wire [COUNT_W-1:0] ram_count_next = ram_count_reg + {{PTR_W{1'b0}}, s_valid} -
                                      {{PTR_W{1'b0}}, ram_read};
  wire [COUNT_W-1:0] occupancy_next = occupancy_reg + {{PTR_W{1'b0}}, s_valid} -
                                      {{PTR_W{1'b0}}, release_head};

  // Forgetting the last released time
  // With the timebase's upper 16 bits two or more ahead of the time's, modulo
  // 2^16, no event on time can be earlier, so we clear its flag long before
  // the signed compare would turn round.
  wire [AGE_W-1:0] prev_age = now_high - prev_time_reg[`RQC_TIME_W-1:HIGH_LSB];
  wire prev_forget = prev_valid_reg & ~prev_age[AGE_W-1] & (|prev_age[AGE_W-2:1]);

  // Storage clock
  // The RAM, the head payload and the time copy change only while the queue
  // holds or takes an entry. The last released time also changes at a SYNC,
  // which finds the queue empty, and its valid flag when it is forgotten, so
  // both open the gate too. The gate also opens in reset, like every other
  // gate.
  wire storage_busy = s_valid | (occupancy_reg != {COUNT_W{1'b0}});
  wire storage_en = storage_busy | sync_clear | prev_forget | ~core_rst_n;
  wire storage_clk;

  rqc_clock_gate u_storage_gate (
      .clk    (clk),
      .en     (storage_en),
      .test_en(test_mode),
      .gclk   (storage_clk)
  );

  // Storage
  rqc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(`RQC_ENTRY_W)
  ) u_ram (
      .clk    (storage_clk),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(fetch_entry),
      .wr_en  (s_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_entry)
  );

  // Issue keeps a copy of ready and updates it from our ready, spare (at
  // least two entries free) and the release of the cycle, so its handshake
  // never waits for this register. Spare leaves reset set, as for an empty
  // queue, while ready stays low for the first cycle.
  always @(posedge clk) begin
    if (!core_rst_n) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      ram_count_reg <= {COUNT_W{1'b0}};
      occupancy_reg <= {COUNT_W{1'b0}};
      ready_reg     <= 1'b0;
      spare_reg     <= 1'b1;
    end else begin
      if (s_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      ram_count_reg <= ram_count_next;
      occupancy_reg <= occupancy_next;
      ready_reg     <= occupancy_next != FULL_COUNT;
      spare_reg     <= occupancy_next < SPARE_LIMIT;
    end
  end

  // Distance of the head to its cycle, seen from the next cycle
  // The fetch entry and the head are measured every cycle into registers of
  // their own, and the head takes the fetch measure in the cycle after a
  // load. Picking before the subtraction would put the release decision in
  // front of it. Each subtraction is split in two halves with the upper one
  // formed for both carries, because one 46-bit carry chain does not fit in
  // the cycle.
  function [DELTA_W:0] measure;
    input [CYCLE_W-1:0] cycle;
    input [CYCLE_W-1:0] now;
    reg [LOW_W:0] low;
    reg [HIGH_W-1:0] high_carry;
    reg [HIGH_W-1:0] high_plain;
    reg [HIGH_W-1:0] high;
    reg past;
    reg far;
    begin
      low = {1'b0, cycle[LOW_W-1:0]} + {1'b0, ~now[LOW_W-1:0]};
      high_plain = cycle[CYCLE_W-1:LOW_W] + ~now[CYCLE_W-1:LOW_W];
      high_carry = cycle[CYCLE_W-1:LOW_W] + ~now[CYCLE_W-1:LOW_W] + 1'b1;
      high = low[LOW_W] ? high_carry : high_plain;
      past = high[HIGH_W-1];
      far = |high[HIGH_W-2:0] | |low[LOW_W-1:DELTA_W];
      measure[DELTA_W] = past | (~far & (low[DELTA_W-1:0] <= RELEASE_LEAD));
      measure[DELTA_W-1:0] = past ? {DELTA_W{1'b0}} : far ? {DELTA_W{1'b1}} : low[DELTA_W-1:0];
    end
  endfunction

  wire [DELTA_W:0] head_measure = head_fresh_reg ? fetch_measure_reg : head_measure_reg;

  assign head_delta = head_measure[DELTA_W-1:0];
  assign head_near  = head_measure[DELTA_W];

  // Order check against the event released just before
  // Times are compared modulo 2^48 by the sign of their difference, and a
  // cleared valid flag means no earlier event. A SYNC may move the timebase
  // back, so it forgets the last time. It is only honoured with every queue
  // empty.
  wire [`RQC_TIME_W-1:0] before_time = head_valid_reg ? head_time : prev_time_reg;
  wire before_valid = head_valid_reg | prev_valid_reg;
  wire order_late_next = before_valid & ($signed(fetch_time - before_time) < 0);

  always @(posedge clk) begin
    if (!core_rst_n) begin
      fetch_valid_reg     <= 1'b0;
      head_valid_reg      <= 1'b0;
      fetch_measure_reg   <= {(DELTA_W + 1) {1'b0}};
      head_measure_reg    <= {(DELTA_W + 1) {1'b0}};
      head_fresh_reg      <= 1'b0;
      head_order_late_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= ram_read | (fetch_valid_reg & ~head_load);
      head_valid_reg <= head_load | (head_valid_reg & ~release_head);
      fetch_measure_reg <= measure(fetch_time[`RQC_TIME_W-1:2], now_cycle_reg);
      head_measure_reg <= measure(head_time[`RQC_TIME_W-1:2], now_cycle_reg);
      head_fresh_reg <= head_load;
      // A head judged against the last released time is no longer late by
      // order once that time is forgotten
      if (head_load) begin
        head_order_late_reg <= order_late_next & ~(prev_forget & ~head_valid_reg);
      end else if (prev_forget) begin
        head_order_late_reg <= 1'b0;
      end
    end
  end

  always @(posedge storage_clk) begin
    if (!core_rst_n) begin
      prev_time_reg  <= {`RQC_TIME_W{1'b0}};
      prev_valid_reg <= 1'b0;
    end else if (release_head) begin
      prev_time_reg  <= head_time;
      prev_valid_reg <= 1'b1;
    end else if (sync_clear) begin
      prev_time_reg  <= {`RQC_TIME_W{1'b0}};
      prev_valid_reg <= 1'b0;
    end else if (prev_forget) begin
      prev_valid_reg <= 1'b0;
    end
  end

  // Head payload is data and needs no reset
  always @(posedge storage_clk) begin
    if (head_load) begin
      head_entry_reg <= fetch_entry;
    end
  end

  // The measures take the time from a copy that follows the timebase only
  // while the queue holds or takes an entry, so their adders stand still
  // while it is empty. The copy is current in every cycle with a fetch entry
  // or a head, because the queue held an entry in the cycle before. Its
  // enable leaves out the reset term of the gate's, which keeps the reset
  // tree off the copy's 46 enables, and the compare path no longer starts at
  // the timebase fan-out.
  always @(posedge storage_clk) begin
    if (storage_busy) begin
      now_cycle_reg <= now_next;
    end
  end

  // Release
  wire time_late = head_delta < MIN_LEAD;

  assign rel_valid = release_head;
  assign rel_entry = head_entry_reg;
  // At release the distance is at most the release lead, so four bits hold
  // the wait
  assign rel_wait  = (head_delta > WAIT_BIAS) ? head_delta[3:0] - WAIT_BIAS[3:0] : 4'd0;
  assign rel_late  = (time_late | head_order_late_reg) & ~head_is_marker;
  assign s_ready   = ready_reg;
  assign s_spare   = spare_reg;
  assign idle_next = occupancy_next == {COUNT_W{1'b0}};

endmodule
