`include "rqc_defs.vh"

// Results: per-qubit result registers, shot records and record credits.
// Each reported window writes its qubit's result register at the end of the
// report cycle. The first tone of a window event with a credit builds its
// record in that cycle, records stage in tone order and drain one a cycle into
// the record FIFO, which the host reads on the register bus.
module rqc_results #(
    parameter integer STAGE_DEPTH = `RQC_RECORD_DEPTH
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   core_rst_n,
    // readout
    input  wire [            `RQC_NUM_QUBITS-1:0] res_valid,
    input  wire [            `RQC_NUM_QUBITS-1:0] res_bit,
    input  wire [            `RQC_NUM_QUBITS-1:0] res_late,
    input  wire [            `RQC_NUM_QUBITS-1:0] res_gap,
    input  wire [`RQC_NUM_QUBITS*`RQC_TIME_W-1:0] res_time,
    input  wire [            `RQC_NUM_QUBITS-1:0] res_first,
    input  wire [          `RQC_NUM_QUBITS*8-1:0] res_mask,
    input  wire [            `RQC_NUM_QUBITS-1:0] res_credit,
    input  wire [         `RQC_NUM_ACQ_LINES-1:0] res_marker,
    // calibration and issue
    input  wire [             `RQC_VERSION_W-1:0] version,
    input  wire [         `RQC_NUM_ACQ_LINES-1:0] credit_take,
    // register bus
    input  wire                                   rb_res_req,
    input  wire                                   rb_we,
    input  wire [            `RQC_AXI_ADDR_W-1:0] rb_addr,
    output reg                                    rb_res_ack,
    output reg  [                           63:0] rb_res_rdata,
    // status
    output wire [  `RQC_NUM_QUBITS*`RQC_RR_W-1:0] result_reg,
    output reg  [           `RQC_REC_COUNT_W-1:0] credits_free,
    output reg                                    results_busy
);

  localparam integer QUBITS = `RQC_NUM_QUBITS;
  localparam integer LINES = `RQC_NUM_ACQ_LINES;
  localparam integer TONES = `RQC_RO_TONES;
  localparam integer TIME_W = `RQC_TIME_W;
  localparam integer SEQ_W = `RQC_SEQ_W;
  localparam integer RR_W = `RQC_RR_W;
  localparam integer REC_W = `RQC_REC_W;
  localparam integer SHOT_W = `RQC_REC_SHOT_W;
  localparam integer SHOTS_W = `RQC_SHOT_COUNT_W;
  localparam integer COUNT_W = `RQC_REC_COUNT_W;
  localparam integer DEPTH = `RQC_RECORD_DEPTH;
  localparam integer STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];

  // Staged record: {line, shot, gap, late, bits, tones, time}
  localparam integer STAGED_W = 1 + SHOT_W + 1 + 1 + 8 + 8 + TIME_W;

  // Register bus decode
  localparam [`RQC_AXI_ADDR_W-1:0] BASE_RESULTS = `RQC_BASE_RESULTS;
  localparam [7:0] PAGE_RESULTS = BASE_RESULTS[19:12];
  localparam [11:0] OFFSET_RESULT_END = 12'h080;

  integer q;
  integer l;

  // Result registers
  reg [SEQ_W-1:0] result_seq[0:QUBITS-1];
  reg [QUBITS-1:0] result_bit;
  reg [QUBITS-1:0] result_late;
  reg [QUBITS-1:0] result_gap;

  always @(posedge clk) begin
    for (q = 0; q < QUBITS; q = q + 1) begin
      if (!core_rst_n) begin
        result_seq[q]  <= {SEQ_W{1'b0}};
        result_bit[q]  <= 1'b0;
        result_late[q] <= 1'b0;
        result_gap[q]  <= 1'b0;
      end else if (res_valid[q]) begin
        result_seq[q]  <= result_seq[q] + {{(SEQ_W - 1) {1'b0}}, 1'b1};
        result_bit[q]  <= res_bit[q];
        result_late[q] <= res_late[q];
        result_gap[q]  <= res_gap[q];
      end
    end
  end

  genvar g;

  generate
    for (g = 0; g < QUBITS; g = g + 1) begin : g_result
      assign result_reg[RR_W*g+:RR_W] = {
        result_seq[g], 5'b00000, result_gap[g], result_late[g], result_bit[g]
      };
    end
  endgenerate

  // Shots. A shot closes once both feedlines have passed its marker, so the
  // closed count is the smaller line count. The difference stays small, which
  // keeps the comparison right across the wrap.
  reg [SHOTS_W-1:0] line_shots[0:LINES-1];
  reg [SHOTS_W-1:0] shot_count;

  wire [SHOTS_W-1:0] line0_next = line_shots[0] + {{(SHOTS_W - 1) {1'b0}}, res_marker[0]};
  wire [SHOTS_W-1:0] line1_next = line_shots[1] + {{(SHOTS_W - 1) {1'b0}}, res_marker[1]};
  wire [SHOTS_W-1:0] line_difference = line0_next - line1_next;
  wire [SHOTS_W-1:0] closed_next = line_difference[SHOTS_W-1] ? line0_next : line1_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_shots[0] <= {SHOTS_W{1'b0}};
      line_shots[1] <= {SHOTS_W{1'b0}};
      shot_count    <= {SHOTS_W{1'b0}};
    end else if (!core_rst_n) begin
      line_shots[0] <= shot_count;
      line_shots[1] <= shot_count;
    end else begin
      line_shots[0] <= line0_next;
      line_shots[1] <= line1_next;
      shot_count    <= closed_next;
    end
  end

  // Record build, one candidate per first tone of a window event
  reg [QUBITS-1:0] build_valid;
  reg [QUBITS*STAGED_W-1:0] build_data;

  always @(*) begin : build
    reg [7:0] reported;
    reg [7:0] tones;
    reg [7:0] bits;
    reg late;
    reg gap;
    reg [SHOT_W-1:0] shot;
    for (q = 0; q < QUBITS; q = q + 1) begin
      l = q / TONES;
      reported = res_valid[TONES*l+:TONES];
      tones = res_mask[8*q+:8];
      bits = res_bit[TONES*l+:TONES] & reported & tones;
      late = |(res_late[TONES*l+:TONES] & reported & tones);
      gap = |(res_gap[TONES*l+:TONES] & reported & tones);
      shot = line_shots[l][SHOT_W-1:0];
      build_valid[q] = core_rst_n && res_valid[q] && res_first[q] && res_credit[q];
      build_data[STAGED_W*q+:STAGED_W] = {
        l[0], shot, gap, late, bits, tones, res_time[TIME_W*q+:TIME_W]
      };
    end
  end

  // Staging
  wire [STAGED_W-1:0] staged_head;
  wire [STAGE_COUNT_W-1:0] staged_count;
  wire [COUNT_W-1:0] held;
  wire fifo_full = held == DEPTH_COUNT;
  wire drain = core_rst_n && staged_count != {STAGE_COUNT_W{1'b0}} && !fifo_full;

  rqc_record_stage #(
      .INPUTS(QUBITS),
      .DEPTH (STAGE_DEPTH),
      .WIDTH (STAGED_W)
  ) u_stage (
      .clk      (clk),
      .clear_n  (core_rst_n),
      .in_valid (build_valid),
      .in_data  (build_data),
      .pop      (drain),
      .head_data(staged_head),
      .count    (staged_count)
  );

  // Record FIFO
  wire [TIME_W-1:0] staged_time = staged_head[TIME_W-1:0];
  wire [7:0] staged_tones = staged_head[TIME_W+:8];
  wire [7:0] staged_bits = staged_head[TIME_W+8+:8];
  wire staged_late = staged_head[TIME_W+16];
  wire staged_gap = staged_head[TIME_W+17];
  wire [SHOT_W-1:0] staged_shot = staged_head[TIME_W+18+:SHOT_W];
  wire staged_line = staged_head[STAGED_W-1];
  wire [REC_W-1:0] record = {
    1'b1,
    staged_shot,
    13'd0,
    staged_line,
    staged_gap,
    staged_late,
    staged_bits,
    staged_tones,
    version,
    staged_time
  };

  wire record_read = rb_res_req && !rb_we && rb_addr[19:12] == PAGE_RESULTS &&
      (rb_addr[11:0] == `RQC_RES_RECORD_LO || rb_addr[11:0] == `RQC_RES_RECORD_HI);
  wire [REC_W-1:0] head_record;
  reg request_reg;
  reg request_empty;
  wire pop = request_reg && !rb_we && !request_empty && rb_addr[19:12] == PAGE_RESULTS &&
      rb_addr[11:0] == `RQC_RES_RECORD_HI;

  rqc_record_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(REC_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (drain),
      .wr_data(record),
      .rd_en  (record_read),
      .rd_data(head_record),
      .pop    (pop),
      .count  (held)
  );

  // Credits: free entries less the records still owed to issued windows
  wire [COUNT_W-1:0] takes = {{(COUNT_W - 1) {1'b0}}, credit_take[0]} +
      {{(COUNT_W - 1) {1'b0}}, credit_take[1]};
  wire [COUNT_W-1:0] held_next = held + {{(COUNT_W - 1) {1'b0}}, drain} -
      {{(COUNT_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      credits_free <= DEPTH_COUNT;
    end else if (!core_rst_n) begin
      credits_free <= DEPTH_COUNT - held_next;
    end else begin
      credits_free <= credits_free + {{(COUNT_W - 1) {1'b0}}, pop} - takes;
    end
  end

  always @(posedge clk) begin
    if (!core_rst_n) begin
      results_busy <= 1'b0;
    end else begin
      results_busy <= |build_valid || staged_count > {{(STAGE_COUNT_W - 1) {1'b0}}, drain};
    end
  end

  // Register bus, answered two cycles after the request
  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= 1'b0;
    end else begin
      request_reg <= rb_res_req;
    end
    if (rb_res_req) begin
      request_empty <= held == {COUNT_W{1'b0}};
    end
  end

  reg [63:0] read_data;

  always @(*) begin
    read_data = 64'd0;
    if (rb_addr[19:12] == PAGE_RESULTS) begin
      if (rb_addr[11:0] < OFFSET_RESULT_END) begin
        read_data[RR_W-1:0] = result_reg[{rb_addr[6:3], 4'd0}+:RR_W];
      end else begin
        case (rb_addr[11:0])
          `RQC_RES_RECORD_LO: read_data = request_empty ? 64'd0 : head_record[63:0];
          `RQC_RES_RECORD_HI: read_data = request_empty ? 64'd0 : head_record[127:64];
          `RQC_RES_RECORD_COUNT: begin
            read_data[`RQC_RES_COUNT_HELD] = held;
            read_data[`RQC_RES_COUNT_FREE] = credits_free;
          end
          `RQC_RES_SHOT_COUNT: read_data[SHOTS_W-1:0] = shot_count;
          default: read_data = 64'd0;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_res_ack <= 1'b0;
    end else begin
      rb_res_ack <= request_reg;
    end
    if (request_reg) begin
      rb_res_rdata <= rb_we ? 64'd0 : read_data;
    end
  end

endmodule
