// Small flop FIFO with registered ready and valid
//
// Entries stay where they were written and a read pointer picks the head, so
// a late push or pop only reaches the pointers and the write enables, never
// every stored bit. The FIFO is meant for two to six entries on the AXI
// channels; s_ready is high whenever the FIFO will have room next cycle. The
// entries sit behind a clock gate that opens for a push.
module rqc_host_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             test_mode,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [POINTER_W-1:0] LAST = LAST_INDEX[POINTER_W-1:0];

  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [POINTER_W-1:0] write_ptr_reg;
  reg [POINTER_W-1:0] read_ptr_reg;
  reg s_ready_reg;
  reg m_valid_reg;

  wire push = s_valid && s_ready_reg;
  wire pop = m_valid_reg && m_ready;

  // Occupancy
  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg     <= {COUNT_W{1'b0}};
      write_ptr_reg <= {POINTER_W{1'b0}};
      read_ptr_reg  <= {POINTER_W{1'b0}};
      s_ready_reg   <= 1'b1;
      m_valid_reg   <= 1'b0;
    end else begin
      count_reg   <= count_next;
      s_ready_reg <= (count_next != DEPTH[COUNT_W-1:0]);
      m_valid_reg <= (count_next != {COUNT_W{1'b0}});
      if (push) begin
        write_ptr_reg <= (write_ptr_reg == LAST) ? {POINTER_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= (read_ptr_reg == LAST) ? {POINTER_W{1'b0}} : read_ptr_reg + 1'b1;
      end
    end
  end

  // Storage clock gate
  wire storage_en = push;
  wire storage_clk;

  rqc_clock_gate u_storage_gate (
      .clk    (clk),
      .en     (storage_en),
      .test_en(test_mode),
      .gclk   (storage_clk)
  );

  // Storage and head select
  // The head is an AND-OR over the entries, so a pointer past the last entry
  // reads zero rather than an undefined array element.
  wire [WIDTH-1:0] head[0:DEPTH];
  genvar g;

  assign head[0] = {WIDTH{1'b0}};
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      localparam [POINTER_W-1:0] SLOT = g;

      always @(posedge storage_clk) begin
        if (push && write_ptr_reg == SLOT) begin
          entry_reg[g] <= s_data;
        end
      end

      assign head[g+1] = head[g] | (entry_reg[g] & {WIDTH{read_ptr_reg == SLOT}});
    end
  endgenerate

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = head[DEPTH];

endmodule
