`include "rqc_defs.vh"

// Opcode table, shadow and active copies
//
// Each copy is one 256 x 256 single-port RAM. Host beats merge into a 256-bit
// holding register, and the beat at offset 0x18 writes the merged entry to the
// shadow RAM. A copy reads one shadow entry a cycle and writes it into the
// active RAM the cycle after, so the whole table moves in 257 cycles. Issue
// reads the active RAM, which it never does while a copy runs. The holding
// register and each RAM sit behind a clock gate of their own.
module rqc_calib_table (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       test_mode,
    // Host access to the shadow copy
    input  wire                       host_wr_en,
    input  wire                       host_rd_en,
    input  wire [                7:0] host_entry,
    input  wire [                1:0] host_beat,
    input  wire [               63:0] host_wdata,
    input  wire [                7:0] host_wstrb,
    output wire [               63:0] host_rdata,
    // Copy
    input  wire                       copy_start,
    output wire                       copy_first,
    output wire                       copy_last,
    // Issue read port
    input  wire                       op_rd_en,
    input  wire [                7:0] op_rd_addr,
    output wire [`RQC_OP_ENTRY_W-1:0] op_rd_data
);

  localparam ENTRY_W = `RQC_OP_ENTRY_W;
  localparam LAST_BEAT = 2'd3;

  // Holding register merge
  reg [ENTRY_W-1:0] hold_reg;
  reg [ENTRY_W-1:0] merged_entry;
  integer b;

  always @(*) begin
    merged_entry = hold_reg;
    for (b = 0; b < 8; b = b + 1) begin
      if (host_wstrb[b]) begin
        merged_entry[{host_beat, b[2:0], 3'b000}+:8] = host_wdata[8*b+:8];
      end
    end
  end

  wire hold_en = host_wr_en;
  wire hold_clk;

  rqc_clock_gate u_hold_gate (
      .clk    (clk),
      .en     (hold_en),
      .test_en(test_mode),
      .gclk   (hold_clk)
  );

  always @(posedge hold_clk) begin
    if (host_wr_en) begin
      hold_reg <= merged_entry;
    end
  end

  // Copy sequencer
  // The first copy cycle has a register of its own rather than a decode of
  // the read pointer, because it selects the bank's frequency outputs and
  // loads every active register.
  reg       reading_reg;
  reg [7:0] rd_ptr_reg;
  reg       writing_reg;
  reg [7:0] wr_ptr_reg;
  reg       first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg <= 1'b0;
      writing_reg <= 1'b0;
      first_reg   <= 1'b0;
      rd_ptr_reg  <= 8'd0;
    end else begin
      writing_reg <= reading_reg;
      first_reg   <= copy_start;
      if (copy_start) begin
        reading_reg <= 1'b1;
        rd_ptr_reg  <= 8'd0;
      end else if (reading_reg) begin
        rd_ptr_reg <= rd_ptr_reg + 8'd1;
        if (rd_ptr_reg == 8'hff) begin
          reading_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (reading_reg) begin
      wr_ptr_reg <= rd_ptr_reg;
    end
  end

  assign copy_first = first_reg;
  assign copy_last  = writing_reg && (wr_ptr_reg == 8'hff);

  // Shadow RAM: the copy and the host never meet, since host accesses wait
  // for the copy to end
  wire               host_write_entry = host_wr_en && (host_beat == LAST_BEAT);
  wire               shadow_cs = reading_reg || host_write_entry || host_rd_en;
  wire [        7:0] shadow_addr = reading_reg ? rd_ptr_reg : host_entry;
  wire [ENTRY_W-1:0] shadow_rdata;

  // RAM clock gates
  wire               active_cs = writing_reg || op_rd_en;
  wire               shadow_ram_clk;
  wire               active_ram_clk;

  rqc_ram_clock_gate u_shadow_ram_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .cs       (shadow_cs),
      .gclk     (shadow_ram_clk)
  );

  rqc_ram_clock_gate u_active_ram_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .cs       (active_cs),
      .gclk     (active_ram_clk)
  );

  rqc_ram_sp #(
      .DEPTH(`RQC_OP_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_shadow_ram (
      .clk  (shadow_ram_clk),
      .cs   (shadow_cs),
      .we   (!reading_reg && host_write_entry),
      .addr (shadow_addr),
      .wdata(merged_entry),
      .rdata(shadow_rdata)
  );

  // Host read select
  reg [1:0] rd_beat_reg;

  always @(posedge clk) begin
    if (host_rd_en) begin
      rd_beat_reg <= host_beat;
    end
  end

  assign host_rdata = shadow_rdata[{rd_beat_reg, 6'd0}+:64];

  // Active RAM: copy writes win, and issue is held off while they run
  rqc_ram_sp #(
      .DEPTH(`RQC_OP_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_active_ram (
      .clk  (active_ram_clk),
      .cs   (active_cs),
      .we   (writing_reg),
      .addr (writing_reg ? wr_ptr_reg : op_rd_addr),
      .wdata(shadow_rdata),
      .rdata(op_rd_data)
  );

endmodule
