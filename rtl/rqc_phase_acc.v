// Free-running phase accumulator of one tone, on the ungated clock
module rqc_phase_acc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sync_clear_pulse,
    input  wire [31:0] freq,
    output wire [31:0] acc
);

  reg [31:0] acc_reg;

  // SYNC reads zero in its own cycle, so the clear sits after the register
  assign acc = sync_clear_pulse ? 32'd0 : acc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= 32'd0;
    end else begin
      acc_reg <= acc + {freq[29:0], 2'b00};
    end
  end

endmodule
