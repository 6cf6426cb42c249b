// Small flop FIFO with registered ready, valid and head data
//
// Entries shift toward the head, so the head is always a register and the
// ports see no read mux. The FIFO is meant for two to four entries on the AXI
// channels; s_ready is high whenever the FIFO will have room next cycle.
module rqc_host_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam COUNT_W = $clog2(DEPTH + 1);

  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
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
      count_reg   <= {COUNT_W{1'b0}};
      s_ready_reg <= 1'b1;
      m_valid_reg <= 1'b0;
    end else begin
      count_reg   <= count_next;
      s_ready_reg <= (count_next != DEPTH[COUNT_W-1:0]);
      m_valid_reg <= (count_next != {COUNT_W{1'b0}});
    end
  end

  // Storage
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      localparam [COUNT_W-1:0] SLOT = g;
      localparam [COUNT_W-1:0] SLOT_AFTER = g + 1;
      wire fill_here = push && (pop ? (count_reg == SLOT_AFTER) : (count_reg == SLOT));

      if (g < DEPTH - 1) begin : g_shift
        always @(posedge clk) begin
          if (fill_here) begin
            entry_reg[g] <= s_data;
          end else if (pop) begin
            entry_reg[g] <= entry_reg[g+1];
          end
        end
      end else begin : g_tail
        always @(posedge clk) begin
          if (fill_here) begin
            entry_reg[g] <= s_data;
          end
        end
      end
    end
  endgenerate

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = entry_reg[0];

endmodule
