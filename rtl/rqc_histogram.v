`include "rqc_defs.vh"

// Shot histogram: two copies of 1,024 32-bit bins, each in two single-port
// banks split by the low bin bit. Shots count into the live copy with a
// read, increment and write pipeline while the host reads the frozen copy.
// A bin that is still in the pipeline is taken from there instead of the RAM,
// and a read that meets a write on its bank waits a cycle.
module rqc_histogram #(
    parameter integer BINS    = `RQC_HIST_BINS,
    parameter integer COUNT_W = `RQC_STATS_COUNT_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    core_rst_n,
    input  wire                    test_mode,
    // shot updates
    input  wire                    upd_valid,
    input  wire                    upd_token,
    input  wire [$clog2(BINS)-1:0] upd_bin,
    input  wire                    upd_copy,
    output wire                    upd_ready,
    output wire                    token_done,
    // clearing
    input  wire                    sweep_start,
    input  wire                    sweep_copy,
    output reg                     sweep_busy,
    output reg                     sweep_done,
    // host reads, two bins a word
    input  wire                    host_read,
    input  wire                    host_copy,
    input  wire [$clog2(BINS)-2:0] host_word,
    output wire [   2*COUNT_W-1:0] host_rdata
);

  localparam integer BIN_W = $clog2(BINS);
  localparam integer BANK_DEPTH = BINS / 2;
  localparam integer ADDR_W = BIN_W - 1;
  localparam [ADDR_W-1:0] SWEEP_LAST = {ADDR_W{1'b1}};
  localparam [1:0] SRC_RAM = 2'd0;
  localparam [1:0] SRC_WRITE = 2'd1;
  localparam [1:0] SRC_HOLD = 2'd2;

  // Clearing. After rst_n we clear both copies and hold the pipeline.
  reg sweep_all_reg;
  reg sweep_copy_reg;
  reg [ADDR_W-1:0] sweep_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy     <= 1'b1;
      sweep_all_reg  <= 1'b1;
      sweep_done     <= 1'b0;
      sweep_addr_reg <= {ADDR_W{1'b0}};
    end else begin
      sweep_done <= sweep_busy && sweep_addr_reg == SWEEP_LAST;
      if (sweep_busy) begin
        sweep_addr_reg <= sweep_addr_reg + {{(ADDR_W - 1) {1'b0}}, 1'b1};
        if (sweep_addr_reg == SWEEP_LAST) begin
          sweep_busy    <= 1'b0;
          sweep_all_reg <= 1'b0;
        end
      end else if (sweep_start) begin
        sweep_busy <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sweep_start && !sweep_busy) begin
      sweep_copy_reg <= sweep_copy;
    end
  end

  // Pipeline: A reads, B increments, C writes
  reg a_valid_reg;
  reg a_token_reg;
  reg [BIN_W-1:0] a_bin_reg;
  reg a_copy_reg;
  reg b_valid_reg;
  reg b_token_reg;
  reg [BIN_W-1:0] b_bin_reg;
  reg b_copy_reg;
  reg [1:0] b_source_reg;
  reg [COUNT_W-1:0] b_hold_reg;
  reg c_valid_reg;
  reg c_token_reg;
  reg [BIN_W-1:0] c_bin_reg;
  reg c_copy_reg;
  reg [COUNT_W-1:0] c_sum_reg;

  // Hazards of the bin in A against the two younger bins ahead of it
  wire a_shot = a_valid_reg && !a_token_reg;
  wire b_shot = b_valid_reg && !b_token_reg;
  wire c_shot = c_valid_reg && !c_token_reg;
  wire same_as_b = a_shot && b_shot && b_copy_reg == a_copy_reg && b_bin_reg == a_bin_reg;
  wire same_as_c = a_shot && c_shot && c_copy_reg == a_copy_reg && c_bin_reg == a_bin_reg;
  wire a_needs_read = a_shot && !same_as_b && !same_as_c;
  wire bank_conflict = a_needs_read && c_shot && c_copy_reg == a_copy_reg &&
      c_bin_reg[0] == a_bin_reg[0];
  wire a_go = a_valid_reg && !sweep_all_reg && !bank_conflict;
  wire a_read = a_go && a_needs_read;

  assign upd_ready = !a_valid_reg || a_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      if (upd_ready) begin
        a_valid_reg <= upd_valid;
      end
      b_valid_reg <= a_go;
      c_valid_reg <= b_valid_reg;
    end
  end

  // Stage data, clocked only while a stage can load
  wire stage_en = upd_valid || a_valid_reg || b_valid_reg || !core_rst_n || !rst_n;
  wire stage_clk;

  rqc_clock_gate u_stage_gate (
      .clk    (clk),
      .en     (stage_en),
      .test_en(test_mode),
      .gclk   (stage_clk)
  );

  always @(posedge stage_clk) begin
    if (upd_valid && upd_ready) begin
      a_token_reg <= upd_token;
      a_bin_reg   <= upd_bin;
      a_copy_reg  <= upd_copy;
    end
  end

  always @(posedge stage_clk) begin
    if (a_go) begin
      b_token_reg  <= a_token_reg;
      b_bin_reg    <= a_bin_reg;
      b_copy_reg   <= a_copy_reg;
      b_source_reg <= same_as_b ? SRC_WRITE : same_as_c ? SRC_HOLD : SRC_RAM;
    end
    if (a_go && same_as_c && !same_as_b) begin
      b_hold_reg <= c_sum_reg;
    end
  end

  // RAM banks, [copy][bank]
  wire [COUNT_W-1:0] bank_rdata[0:3];
  wire [COUNT_W-1:0] b_ram_word = bank_rdata[{b_copy_reg, b_bin_reg[0]}];
  wire [COUNT_W-1:0] b_base = (b_source_reg == SRC_WRITE) ? c_sum_reg
      : (b_source_reg == SRC_HOLD) ? b_hold_reg : b_ram_word;

  always @(posedge stage_clk) begin
    if (b_valid_reg) begin
      c_token_reg <= b_token_reg;
      c_bin_reg   <= b_bin_reg;
      c_copy_reg  <= b_copy_reg;
    end
    if (b_shot) begin
      c_sum_reg <= b_base + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign token_done = c_valid_reg && c_token_reg;

  // The banks and their read registers take an edge only while the pipeline,
  // the sweep or a host read can use them, and in the cycle after a read
  reg ram_read_reg;

  wire ram_en = a_valid_reg || c_valid_reg || sweep_busy || host_read || ram_read_reg ||
      !core_rst_n || !rst_n;
  wire ram_clk;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_read_reg <= 1'b0;
    end else begin
      ram_read_reg <= a_valid_reg || host_read;
    end
  end

  rqc_clock_gate u_ram_gate (
      .clk    (clk),
      .en     (ram_en),
      .test_en(test_mode),
      .gclk   (ram_clk)
  );

  genvar g;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_bank
      localparam [1:0] INDEX = g;

      wire pipe_write = c_shot && {c_copy_reg, c_bin_reg[0]} == INDEX;
      wire pipe_read = a_read && {a_copy_reg, a_bin_reg[0]} == INDEX;
      wire sweep_write = sweep_busy && (sweep_all_reg || sweep_copy_reg == INDEX[1]);
      wire host_access = host_read && host_copy == INDEX[1];
      wire [ADDR_W-1:0] addr = pipe_write ? c_bin_reg[BIN_W-1:1]
          : pipe_read ? a_bin_reg[BIN_W-1:1]
          : sweep_write ? sweep_addr_reg : host_word;

      rqc_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(COUNT_W)
      ) u_bank (
          .clk  (ram_clk),
          .cs   (pipe_write || pipe_read || sweep_write || host_access),
          .we   (pipe_write || sweep_write),
          .addr (addr),
          .wdata(pipe_write ? c_sum_reg : {COUNT_W{1'b0}}),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  // Host read data, the cycle after the read
  reg host_copy_reg;

  always @(posedge clk) begin
    if (host_read) begin
      host_copy_reg <= host_copy;
    end
  end

  assign host_rdata = {bank_rdata[{host_copy_reg, 1'b1}], bank_rdata[{host_copy_reg, 1'b0}]};

endmodule
