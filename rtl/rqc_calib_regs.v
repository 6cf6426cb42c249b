`include "rqc_defs.vh"

// Shadow and active calibration registers
//
// The host writes the shadow copy with byte strobes, and a copy strobe moves
// the whole shadow copy into the active copy in one cycle. The active copy
// drives the flat buses to the lanes, except that the tone frequencies run a
// cycle ahead of it so that their receivers can register them. Both copies
// read back with the window layout (TONE, FLUX, DISC, DISC_MODE and DISC2 at
// 8-byte offsets). Each shadow array sits behind a clock gate that opens only
// for its writes and in reset. The active copy has two gates, one for the
// TONE, FLUX and DISC arrays and one for DISC_MODE and DISC2, both open only
// in the copy cycle and in reset.
module rqc_calib_regs (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          test_mode,
    // Host access, offset in 64-bit words within the window
    input  wire                          wr_en,
    input  wire [                   7:0] wr_index,
    input  wire [                  63:0] wr_data,
    input  wire [                   7:0] wr_strb,
    input  wire                          rd_active,
    input  wire [                   7:0] rd_index,
    output reg  [                  63:0] rd_data,
    // Commit
    input  wire                          copy,
    // Active values
    output wire [ `RQC_NUM_TONES*32-1:0] tone_freq,
    output wire [ `RQC_NUM_TONES*16-1:0] tone_amp,
    output wire [  `RQC_NUM_FLUX*16-1:0] flux_scale,
    output wire [  `RQC_NUM_FLUX*16-1:0] flux_offset,
    output wire [`RQC_NUM_QUBITS*16-1:0] disc_cos,
    output wire [`RQC_NUM_QUBITS*16-1:0] disc_sin,
    output wire [`RQC_NUM_QUBITS*32-1:0] disc_thr,
    output wire [   `RQC_NUM_QUBITS-1:0] disc_mode,
    output wire [`RQC_NUM_QUBITS*16-1:0] disc2_cos,
    output wire [`RQC_NUM_QUBITS*16-1:0] disc2_sin,
    output wire [`RQC_NUM_QUBITS*32-1:0] disc2_thr
);

  localparam TONES = `RQC_NUM_TONES;
  localparam FLUX = `RQC_NUM_FLUX;
  localparam QUBITS = `RQC_NUM_QUBITS;
  localparam TONE_W = 48;
  localparam FLUX_W = 32;
  localparam DISC_W = 64;
  localparam [10:0] MODE_OFFSET = `RQC_CAL_DISC_MODE;
  localparam [10:0] DISC2_OFFSET = `RQC_CAL_DISC2;

  reg  [TONE_W-1:0] tone_shadow_reg               [ 0:TONES-1];
  reg  [TONE_W-1:0] tone_active_reg               [ 0:TONES-1];
  reg  [FLUX_W-1:0] flux_shadow_reg               [  0:FLUX-1];
  reg  [FLUX_W-1:0] flux_active_reg               [  0:FLUX-1];
  reg  [DISC_W-1:0] disc_shadow_reg               [0:QUBITS-1];
  reg  [DISC_W-1:0] disc_active_reg               [0:QUBITS-1];
  reg  [QUBITS-1:0] mode_shadow_reg;
  reg  [QUBITS-1:0] mode_active_reg;
  reg  [DISC_W-1:0] disc2_shadow_reg              [0:QUBITS-1];
  reg  [DISC_W-1:0] disc2_active_reg              [0:QUBITS-1];

  // Byte strobes
  wire [      63:0] byte_mask;
  wire [      63:0] wr_bits = wr_data & byte_mask;

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_mask
      assign byte_mask[8*g+:8] = {8{wr_strb[g]}};
    end
  endgenerate

  // Window rows: TONE 0-31, FLUX 32-47, DISC 48-63, DISC_MODE 194 and
  // DISC2 208-223
  wire wr_tone = wr_en && (wr_index[7:5] == 3'b000);
  wire wr_flux = wr_en && (wr_index[7:4] == 4'b0010);
  wire wr_disc = wr_en && (wr_index[7:4] == 4'b0011);
  wire wr_mode = wr_en && (wr_index == MODE_OFFSET[10:3]);
  wire wr_disc2 = wr_en && (wr_index[7:4] == DISC2_OFFSET[10:7]);

  // Clock gates
  wire tone_shadow_en = wr_tone | ~rst_n;
  wire flux_shadow_en = wr_flux | ~rst_n;
  wire disc_shadow_en = wr_disc | ~rst_n;
  wire mode_shadow_en = wr_mode | ~rst_n;
  wire disc2_shadow_en = wr_disc2 | ~rst_n;
  wire active_en = copy | ~rst_n;
  wire tone_shadow_clk;
  wire flux_shadow_clk;
  wire disc_shadow_clk;
  wire mode_shadow_clk;
  wire disc2_shadow_clk;
  wire active_clk;
  wire state_active_clk;

  rqc_clock_gate u_tone_shadow_gate (
      .clk    (clk),
      .en     (tone_shadow_en),
      .test_en(test_mode),
      .gclk   (tone_shadow_clk)
  );

  rqc_clock_gate u_flux_shadow_gate (
      .clk    (clk),
      .en     (flux_shadow_en),
      .test_en(test_mode),
      .gclk   (flux_shadow_clk)
  );

  rqc_clock_gate u_disc_shadow_gate (
      .clk    (clk),
      .en     (disc_shadow_en),
      .test_en(test_mode),
      .gclk   (disc_shadow_clk)
  );

  rqc_clock_gate u_mode_shadow_gate (
      .clk    (clk),
      .en     (mode_shadow_en),
      .test_en(test_mode),
      .gclk   (mode_shadow_clk)
  );

  rqc_clock_gate u_disc2_shadow_gate (
      .clk    (clk),
      .en     (disc2_shadow_en),
      .test_en(test_mode),
      .gclk   (disc2_shadow_clk)
  );

  rqc_clock_gate u_active_gate (
      .clk    (clk),
      .en     (active_en),
      .test_en(test_mode),
      .gclk   (active_clk)
  );

  rqc_clock_gate u_state_active_gate (
      .clk    (clk),
      .en     (active_en),
      .test_en(test_mode),
      .gclk   (state_active_clk)
  );

  wire [TONES*32-1:0] tone_freq_active;

  generate
    for (g = 0; g < TONES; g = g + 1) begin : g_tone
      always @(posedge tone_shadow_clk) begin
        if (!rst_n) begin
          tone_shadow_reg[g] <= {TONE_W{1'b0}};
        end else if (wr_tone && wr_index[4:0] == g) begin
          tone_shadow_reg[g] <= (tone_shadow_reg[g] & ~byte_mask[TONE_W-1:0]) | wr_bits[TONE_W-1:0];
        end
      end

      always @(posedge active_clk) begin
        if (!rst_n) begin
          tone_active_reg[g] <= {TONE_W{1'b0}};
        end else if (copy) begin
          tone_active_reg[g] <= tone_shadow_reg[g];
        end
      end

      // In the copy cycle the frequency is already the shadow value that the
      // active copy takes at the end of it
      assign tone_freq_active[32*g+:32] = tone_active_reg[g][`RQC_CAL_TONE_FREQ];
      assign tone_freq[32*g+:32] = copy ? tone_shadow_reg[g][`RQC_CAL_TONE_FREQ]
          : tone_freq_active[32*g+:32];
      assign tone_amp[16*g+:16] = tone_active_reg[g][`RQC_CAL_TONE_AMP];
    end

    for (g = 0; g < FLUX; g = g + 1) begin : g_flux
      always @(posedge flux_shadow_clk) begin
        if (!rst_n) begin
          flux_shadow_reg[g] <= {FLUX_W{1'b0}};
        end else if (wr_flux && wr_index[3:0] == g) begin
          flux_shadow_reg[g] <= (flux_shadow_reg[g] & ~byte_mask[FLUX_W-1:0]) | wr_bits[FLUX_W-1:0];
        end
      end

      always @(posedge active_clk) begin
        if (!rst_n) begin
          flux_active_reg[g] <= {FLUX_W{1'b0}};
        end else if (copy) begin
          flux_active_reg[g] <= flux_shadow_reg[g];
        end
      end

      assign flux_scale[16*g+:16]  = flux_active_reg[g][`RQC_CAL_FLUX_SCALE];
      assign flux_offset[16*g+:16] = flux_active_reg[g][`RQC_CAL_FLUX_OFFSET];
    end

    for (g = 0; g < QUBITS; g = g + 1) begin : g_disc
      always @(posedge disc_shadow_clk) begin
        if (!rst_n) begin
          disc_shadow_reg[g] <= {DISC_W{1'b0}};
        end else if (wr_disc && wr_index[3:0] == g) begin
          disc_shadow_reg[g] <= (disc_shadow_reg[g] & ~byte_mask) | wr_bits;
        end
      end

      always @(posedge active_clk) begin
        if (!rst_n) begin
          disc_active_reg[g] <= {DISC_W{1'b0}};
        end else if (copy) begin
          disc_active_reg[g] <= disc_shadow_reg[g];
        end
      end

      assign disc_cos[16*g+:16] = disc_active_reg[g][`RQC_CAL_DISC_COS];
      assign disc_sin[16*g+:16] = disc_active_reg[g][`RQC_CAL_DISC_SIN];
      assign disc_thr[32*g+:32] = disc_active_reg[g][`RQC_CAL_DISC_THR];
    end

    for (g = 0; g < QUBITS; g = g + 1) begin : g_disc2
      always @(posedge disc2_shadow_clk) begin
        if (!rst_n) begin
          disc2_shadow_reg[g] <= {DISC_W{1'b0}};
        end else if (wr_disc2 && wr_index[3:0] == g) begin
          disc2_shadow_reg[g] <= (disc2_shadow_reg[g] & ~byte_mask) | wr_bits;
        end
      end

      always @(posedge state_active_clk) begin
        if (!rst_n) begin
          disc2_active_reg[g] <= {DISC_W{1'b0}};
        end else if (copy) begin
          disc2_active_reg[g] <= disc2_shadow_reg[g];
        end
      end

      assign disc2_cos[16*g+:16] = disc2_active_reg[g][`RQC_CAL_DISC2_COS];
      assign disc2_sin[16*g+:16] = disc2_active_reg[g][`RQC_CAL_DISC2_SIN];
      assign disc2_thr[32*g+:32] = disc2_active_reg[g][`RQC_CAL_DISC2_THR];
    end
  endgenerate

  // Three-state modes
  always @(posedge mode_shadow_clk) begin
    if (!rst_n) begin
      mode_shadow_reg <= {QUBITS{1'b0}};
    end else if (wr_mode) begin
      mode_shadow_reg <= (mode_shadow_reg & ~byte_mask[`RQC_CAL_DISC_MODE_BITS])
          | wr_bits[`RQC_CAL_DISC_MODE_BITS];
    end
  end

  always @(posedge state_active_clk) begin
    if (!rst_n) begin
      mode_active_reg <= {QUBITS{1'b0}};
    end else if (copy) begin
      mode_active_reg <= mode_shadow_reg;
    end
  end

  assign disc_mode = mode_active_reg;

  // Read back
  always @(*) begin
    rd_data = 64'd0;
    if (rd_index[7:5] == 3'b000) begin
      rd_data[TONE_W-1:0] = rd_active ? tone_active_reg[rd_index[4:0]]
          : tone_shadow_reg[rd_index[4:0]];
    end else if (rd_index[7:4] == 4'b0010) begin
      rd_data[FLUX_W-1:0] = rd_active ? flux_active_reg[rd_index[3:0]]
          : flux_shadow_reg[rd_index[3:0]];
    end else if (rd_index[7:4] == 4'b0011) begin
      rd_data = rd_active ? disc_active_reg[rd_index[3:0]] : disc_shadow_reg[rd_index[3:0]];
    end else if (rd_index == MODE_OFFSET[10:3]) begin
      rd_data[`RQC_CAL_DISC_MODE_BITS] = rd_active ? mode_active_reg : mode_shadow_reg;
    end else if (rd_index[7:4] == DISC2_OFFSET[10:7]) begin
      rd_data = rd_active ? disc2_active_reg[rd_index[3:0]] : disc2_shadow_reg[rd_index[3:0]];
    end
  end

endmodule
