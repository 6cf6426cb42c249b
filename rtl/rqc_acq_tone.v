`include "rqc_defs.vh"

// One acquisition tone: weight playback, kernel, integration and discriminator.
// A window captured in cycle E starts in ADC cycle S = E + 8. We read its
// weight words from S - 4 on, one a cycle into a two-word window, and compute
// the phase six cycles ahead of each ADC cycle so that the kernel meets the
// ADC sample in the cycle it is registered. The integrated I and Q are
// discriminated from W + 5 on and handed to the feedline in cycle W + 8.
module rqc_acq_tone (
    input  wire                         clk,
    input  wire                         core_rst_n,
    // window
    input  wire                         start,
    input  wire [                  1:0] win_pos,
    input  wire [                  1:0] win_last_pos,
    input  wire [`RQC_WIN_CYCLES_W-1:0] win_cycles,
    input  wire [`RQC_WIN_WSTART_W-1:0] win_wstart,
    input  wire                         win_record,
    input  wire                         win_record_gap,
    input  wire [                  7:0] win_mask,
    input  wire                         win_credit,
    input  wire                         win_shot,
    // drive tone and ADC
    input  wire [                 31:0] acc,
    input  wire [                 31:0] freq,
    input  wire [   4*2*`RQC_ADC_W-1:0] adc,
    // discriminator
    input  wire                         three_state,
    input  wire [      `RQC_DISC_W-1:0] rot_cos,
    input  wire [      `RQC_DISC_W-1:0] rot_sin,
    input  wire [  `RQC_DISC_THR_W-1:0] threshold,
    input  wire [      `RQC_DISC_W-1:0] rot2_cos,
    input  wire [      `RQC_DISC_W-1:0] rot2_sin,
    input  wire [  `RQC_DISC_THR_W-1:0] threshold2,
    // host access to the weight RAM
    input  wire                         host_req,
    input  wire                         host_we,
    input  wire [ `RQC_LMEM_ADDR_W-1:0] host_addr,
    input  wire [ `RQC_LMEM_DATA_W-1:0] host_wdata,
    output wire [ `RQC_LMEM_DATA_W-1:0] host_rdata,
    // result, loaded by the feedline in this cycle
    output wire                         result_load,
    output wire                         result_bit,
    output wire                         result_leaked,
    output wire [   `RQC_ACQ_ACC_W-1:0] result_i,
    output wire [   `RQC_ACQ_ACC_W-1:0] result_q,
    output wire                         result_record,
    output wire                         result_record_gap,
    output wire [                  7:0] result_mask,
    output wire                         result_credit,
    output wire                         result_shot,
    output wire [`RQC_WIN_CYCLES_W-1:0] result_cycles,
    output wire [                  1:0] result_pos,
    output wire                         busy
);

  localparam integer SAMPLES = `RQC_SAMPLES;
  localparam integer ADC_W = `RQC_ADC_W;
  localparam integer WORD_W = `RQC_LMEM_DATA_W;
  localparam integer WEIGHT_PAIR_W = 2 * `RQC_WEIGHT_W;
  localparam integer RAM_DEPTH = `RQC_WEIGHT_DEPTH;
  localparam integer RAM_ADDR_W = `RQC_LMEM_ADDR_W;
  localparam integer CYCLES_W = `RQC_WIN_CYCLES_W;
  localparam integer ADDR_W = 12;
  localparam integer PRODUCT_W = `RQC_ACQ_PRODUCT_W;
  localparam integer ACC_W = `RQC_ACQ_ACC_W;
  localparam integer SUM_SHIFT = `RQC_ACQ_SUM_SHIFT;
  localparam integer SUM_FULL_W = PRODUCT_W + 2;
  localparam integer SUM_W = SUM_FULL_W - SUM_SHIFT;

  // Schedule, in cycles after the capture cycle E. The sine and cosine take
  // three cycles, their gated copy one and the kernel two, so each ADC
  // cycle's phase is formed six cycles ahead.
  localparam integer SINCOS_LATENCY = 3;
  localparam integer TRIG_LATENCY = 1;
  localparam integer KERNEL_LATENCY = 2;
  localparam integer TOKEN_STAGES = SINCOS_LATENCY + TRIG_LATENCY + KERNEL_LATENCY;
  localparam integer LEAD = TOKEN_STAGES;
  localparam [31:0] LEAD_SAMPLES = 4 * LEAD;
  localparam [2:0] STEP_LOAD = 3'd1;
  localparam [2:0] PHASE_LOAD = 3'd1;
  localparam [2:0] READ_LOAD = 3'd3;

  // Weight word sources
  localparam [1:0] WORD_RAM = 2'd0;
  localparam [1:0] WORD_CLAMP = 2'd1;
  localparam [1:0] WORD_ZERO = 2'd2;

  integer k;
  genvar g;

  // Weight start
  wire [ADDR_W-1:0] weight_offset = {{(ADDR_W - `RQC_WIN_WSTART_W) {1'b0}}, win_wstart} -
      {{(ADDR_W - 2) {1'b0}}, win_pos};
  wire [ADDR_W-1:0] win_base = {{2{weight_offset[ADDR_W-1]}}, weight_offset[ADDR_W-1:2]};

  // Pending window
  reg pend_valid;
  reg [2:0] pend_count;
  reg [1:0] pend_pos;
  reg [1:0] pend_last_pos;
  reg [CYCLES_W-1:0] pend_cycles;
  reg [ADDR_W-1:0] pend_base;
  reg [1:0] pend_shift;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      pend_valid <= 1'b0;
      pend_count <= 3'd0;
    end else if (start) begin
      pend_valid <= 1'b1;
      pend_count <= 3'd1;
    end else if (pend_valid) begin
      pend_valid <= pend_count != READ_LOAD;
      pend_count <= pend_count + 3'd1;
    end
  end

  reg [31:0] freq_reg;

  always @(posedge clk) begin
    if (start) begin
      freq_reg      <= freq;
      pend_pos      <= win_pos;
      pend_last_pos <= win_last_pos;
      pend_cycles   <= win_cycles;
      pend_base     <= win_base;
      pend_shift    <= weight_offset[1:0];
    end
  end

  // Phase sequencer, one token per ADC cycle of the window
  reg phase_active;
  reg phase_first;
  reg [CYCLES_W-1:0] phase_left;
  reg [1:0] phase_pos;
  reg [1:0] phase_last_pos;

  wire phase_load_now = pend_valid && pend_count == PHASE_LOAD;
  wire phase_last = phase_left == {CYCLES_W{1'b0}};

  always @(posedge clk) begin
    if (!core_rst_n) begin
      phase_active <= 1'b0;
    end else if (phase_load_now) begin
      phase_active <= 1'b1;
    end else if (phase_active && phase_last) begin
      phase_active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (phase_load_now) begin
      phase_first    <= 1'b1;
      phase_left     <= pend_cycles;
      phase_pos      <= pend_pos;
      phase_last_pos <= pend_last_pos;
    end else if (phase_active) begin
      phase_first <= 1'b0;
      phase_left  <= phase_left - {{(CYCLES_W - 1) {1'b0}}, 1'b1};
    end
  end

  reg [SAMPLES-1:0] phase_mask;

  always @(*) begin
    for (k = 0; k < SAMPLES; k = k + 1) begin
      phase_mask[k] = (!phase_first || k[1:0] >= phase_pos) &&
          (!phase_last || k[1:0] <= phase_last_pos);
    end
  end

  // Tokens through the sine and cosine and the kernel sums
  reg [TOKEN_STAGES-1:0] token_valid;
  reg [TOKEN_STAGES-1:0] token_first;
  reg [TOKEN_STAGES-1:0] token_last;
  reg [SAMPLES-1:0] token_mask[0:TOKEN_STAGES-1];

  always @(posedge clk) begin
    if (!core_rst_n) begin
      token_valid <= {TOKEN_STAGES{1'b0}};
    end else begin
      token_valid <= {token_valid[TOKEN_STAGES-2:0], phase_active};
    end
  end

  always @(posedge clk) begin
    token_first   <= {token_first[TOKEN_STAGES-2:0], phase_first};
    token_last    <= {token_last[TOKEN_STAGES-2:0], phase_last};
    token_mask[0] <= phase_mask;
    for (k = 1; k < TOKEN_STAGES; k = k + 1) begin
      token_mask[k] <= token_mask[k-1];
    end
  end

  wire sincos_en = |token_valid[SINCOS_LATENCY-1:0];
  wire trig_load = token_valid[SINCOS_LATENCY];
  wire kernel_sum_valid = token_valid[SINCOS_LATENCY+TRIG_LATENCY];
  wire kernel_valid = token_valid[TOKEN_STAGES-1];

  // Drive-tone phase and ADC samples
  // The drive tone's accumulator arrives late from its own unit, so we add
  // its next step here a cycle early. A SYNC clear never falls in a window,
  // because SYNC waits for a drained block. Each tone keeps its own copy of
  // the ADC samples, loaded only while its kernel runs, which also keeps the
  // fan-out of the ADC bus low.
  reg [31:0] acc_next_reg;
  reg [4*2*ADC_W-1:0] adc_reg;

  always @(posedge clk) begin
    if (phase_load_now || phase_active) begin
      acc_next_reg <= acc + {freq[29:0], 2'b00};
    end
    if (kernel_valid) begin
      adc_reg <= adc;
    end
  end

  // Weight read sequencer, one word a cycle from S - 4 to W - 3
  reg read_active;
  reg [CYCLES_W-1:0] read_left;
  reg [ADDR_W-1:0] read_addr;
  reg [1:0] read_shift;
  reg read_first;
  reg [1:0] read_pos;
  reg [1:0] read_last_pos;

  wire read_load_now = pend_valid && pend_count == READ_LOAD;
  wire read_negative = read_addr[ADDR_W-1];
  wire read_beyond = !read_negative && read_addr >= RAM_DEPTH[ADDR_W-1:0];

  // The first word reaches the lanes from 0 to 3 - shift of the first ADC
  // cycle and the last word the lanes from 4 - shift of the last. A word whose
  // lanes all lie outside the window is not read, so the RAM is only selected
  // for weights in use.
  wire first_outside = {1'b0, read_shift} + {1'b0, read_pos} >= 3'd4;
  wire last_outside = {1'b0, read_shift} + {1'b0, read_last_pos} < 3'd4;
  wire read_unused = (read_first && first_outside) ||
      (read_left == {CYCLES_W{1'b0}} && last_outside);
  wire [1:0] read_source = (read_negative || read_unused) ? WORD_ZERO :
      (read_beyond ? WORD_CLAMP : WORD_RAM);
  wire read_ram = read_active && read_source == WORD_RAM;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      read_active <= 1'b0;
    end else if (read_load_now) begin
      read_active <= 1'b1;
    end else if (read_active && read_left == {CYCLES_W{1'b0}}) begin
      read_active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_load_now) begin
      read_left     <= pend_cycles + {{(CYCLES_W - 1) {1'b0}}, 1'b1};
      read_addr     <= pend_base;
      read_shift    <= pend_shift;
      read_first    <= 1'b1;
      read_pos      <= pend_pos;
      read_last_pos <= pend_last_pos;
    end else if (read_active) begin
      read_first <= 1'b0;
      read_left  <= read_left - {{(CYCLES_W - 1) {1'b0}}, 1'b1};
      if (!read_beyond) begin
        read_addr <= read_addr + {{(ADDR_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Weight RAM, shared with host access while the block is drained
  wire ram_cs = host_req || read_ram;
  wire ram_we = host_req && host_we;
  wire [RAM_ADDR_W-1:0] ram_addr = host_req ? host_addr : read_addr[RAM_ADDR_W-1:0];
  wire [WORD_W-1:0] ram_rdata;

  rqc_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_weights (
      .clk  (clk),
      .cs   (ram_cs),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(host_wdata),
      .rdata(ram_rdata)
  );

  reg host_read_reg;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      host_read_reg <= 1'b0;
    end else begin
      host_read_reg <= host_req && !host_we;
    end
  end

  assign host_rdata = host_read_reg ? ram_rdata : {WORD_W{1'b0}};

  // Two-word weight window. Past word 255 we repeat weight 1,023, which is the
  // top element of the last word read.
  reg shift_valid;
  reg shift_primed;
  reg [1:0] shift_source;
  reg [1:0] shift_offset;
  reg [WORD_W-1:0] high_word_reg;
  reg [WEIGHT_PAIR_W-1:0] weight_reg[0:SAMPLES-1];

  always @(posedge clk) begin
    if (!core_rst_n) begin
      shift_valid <= 1'b0;
    end else begin
      shift_valid <= read_active;
    end
  end

  always @(posedge clk) begin
    if (read_active) begin
      shift_source <= read_source;
      shift_offset <= read_shift;
    end
  end

  wire [WEIGHT_PAIR_W-1:0] last_weight = high_word_reg[WORD_W-1:WORD_W-WEIGHT_PAIR_W];
  wire [WORD_W-1:0] next_word = (shift_source == WORD_RAM) ? ram_rdata :
      (shift_source == WORD_CLAMP) ? {SAMPLES{last_weight}} : {WORD_W{1'b0}};
  wire [2*WORD_W-1:0] word_pair = {next_word, high_word_reg};
  wire [WORD_W-1:0] aligned = word_pair[{1'b0, shift_offset, 5'd0}+:WORD_W];

  always @(posedge clk) begin
    if (!core_rst_n) begin
      shift_primed <= 1'b0;
    end else begin
      shift_primed <= shift_valid;
    end
  end

  always @(posedge clk) begin
    if (shift_valid) begin
      high_word_reg <= next_word;
    end
  end

  // The weights hold zero outside the kernel-sum cycles, so the multipliers
  // of an idle tone see zero operands. The first shift only fills the high
  // word and leaves them at zero.
  always @(posedge clk) begin
    if (!core_rst_n || shift_valid || kernel_sum_valid) begin
      for (k = 0; k < SAMPLES; k = k + 1) begin
        weight_reg[k] <= (core_rst_n && shift_valid && shift_primed) ?
            aligned[WEIGHT_PAIR_W*k+:WEIGHT_PAIR_W] : {WEIGHT_PAIR_W{1'b0}};
      end
    end
  end

  // Samples
  reg kernel_token;
  reg kernel_first;
  reg kernel_last;
  wire [PRODUCT_W-1:0] product_i[0:SAMPLES-1];
  wire [PRODUCT_W-1:0] product_q[0:SAMPLES-1];

  generate
    for (g = 0; g < SAMPLES; g = g + 1) begin : g_sample
      rqc_acq_sample #(
          .STEP(LEAD_SAMPLES + g)
      ) u_sample (
          .clk             (clk),
          .core_rst_n      (core_rst_n),
          .step_load       (pend_valid && pend_count == STEP_LOAD),
          .freq            (freq_reg),
          .phase_load      (phase_active),
          .acc             (acc_next_reg),
          .sincos_en       (sincos_en),
          .trig_load       (trig_load),
          .kernel_sum_valid(kernel_sum_valid),
          .kernel_valid    (kernel_valid && token_mask[TOKEN_STAGES-1][g]),
          .weight          (weight_reg[g]),
          .product_valid   (kernel_token),
          .adc             (adc_reg[2*ADC_W*g+:2*ADC_W]),
          .product_i       (product_i[g]),
          .product_q       (product_q[g])
      );
    end
  endgenerate

  // Stage tokens after the kernel
  reg product_token;
  reg product_first;
  reg product_last;
  reg sum_token;
  reg sum_first;
  reg sum_last;
  reg acc_done;
  reg load_token;
  reg rotate_token;
  reg join_token;
  reg result_token;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      kernel_token  <= 1'b0;
      product_token <= 1'b0;
      sum_token     <= 1'b0;
      acc_done      <= 1'b0;
      load_token    <= 1'b0;
      rotate_token  <= 1'b0;
      join_token    <= 1'b0;
      result_token  <= 1'b0;
    end else begin
      kernel_token  <= kernel_valid;
      product_token <= kernel_token;
      sum_token     <= product_token;
      acc_done      <= sum_token && sum_last;
      load_token    <= acc_done;
      rotate_token  <= load_token;
      join_token    <= rotate_token;
      result_token  <= join_token;
    end
  end

  always @(posedge clk) begin
    kernel_first  <= token_first[TOKEN_STAGES-1];
    kernel_last   <= token_last[TOKEN_STAGES-1];
    product_first <= kernel_first;
    product_last  <= kernel_last;
    sum_first     <= product_first;
    sum_last      <= product_last;
  end

  // Sum of the cycle's products
  reg [SUM_FULL_W-1:0] cycle_i;
  reg [SUM_FULL_W-1:0] cycle_q;

  always @(*) begin
    cycle_i = {SUM_FULL_W{1'b0}};
    cycle_q = {SUM_FULL_W{1'b0}};
    for (k = 0; k < SAMPLES; k = k + 1) begin
      cycle_i = cycle_i + {{(SUM_FULL_W - PRODUCT_W) {product_i[k][PRODUCT_W-1]}}, product_i[k]};
      cycle_q = cycle_q + {{(SUM_FULL_W - PRODUCT_W) {product_q[k][PRODUCT_W-1]}}, product_q[k]};
    end
  end

  reg [SUM_W-1:0] sum_i_reg;
  reg [SUM_W-1:0] sum_q_reg;

  always @(posedge clk) begin
    if (product_token) begin
      sum_i_reg <= cycle_i[SUM_FULL_W-1:SUM_SHIFT];
      sum_q_reg <= cycle_q[SUM_FULL_W-1:SUM_SHIFT];
    end
  end

  // Integration
  reg  [ACC_W-1:0] acc_i_reg;
  reg  [ACC_W-1:0] acc_q_reg;

  wire [ACC_W-1:0] sum_i_wide = {{(ACC_W - SUM_W) {sum_i_reg[SUM_W-1]}}, sum_i_reg};
  wire [ACC_W-1:0] sum_q_wide = {{(ACC_W - SUM_W) {sum_q_reg[SUM_W-1]}}, sum_q_reg};

  always @(posedge clk) begin
    if (sum_token) begin
      acc_i_reg <= sum_i_wide + (sum_first ? {ACC_W{1'b0}} : acc_i_reg);
      acc_q_reg <= sum_q_wide + (sum_first ? {ACC_W{1'b0}} : acc_q_reg);
    end
  end

  // Discriminator, operands taken in W + 5 while the integrator still holds.
  // The rotate stage runs in W + 6, the join in W + 7 and the state comes
  // out in W + 8.
  rqc_discriminator u_discriminator (
      .clk          (clk),
      .load         (load_token),
      .rotate       (rotate_token),
      .join_products(join_token),
      .acc_i        (acc_i_reg),
      .acc_q        (acc_q_reg),
      .three_state  (three_state),
      .rot_cos      (rot_cos),
      .rot_sin      (rot_sin),
      .threshold    (threshold),
      .rot2_cos     (rot2_cos),
      .rot2_sin     (rot2_sin),
      .threshold2   (threshold2),
      .value_i      (result_i),
      .value_q      (result_q),
      .bit_out      (result_bit),
      .leaked_out   (result_leaked)
  );

  // Window descriptors, from capture to result. At most three windows of one
  // tone are between the two under the window gap rule.
  localparam integer DESC_W = 1 + 1 + 8 + 1 + 1 + CYCLES_W + 2;
  localparam integer DESC_DEPTH = 4;

  reg [DESC_W-1:0] desc_reg[0:DESC_DEPTH-1];
  reg [1:0] desc_head;
  reg [1:0] desc_tail;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      desc_head <= 2'd0;
      desc_tail <= 2'd0;
    end else begin
      if (start) begin
        desc_tail <= desc_tail + 2'd1;
      end
      if (result_token) begin
        desc_head <= desc_head + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      desc_reg[desc_tail] <= {
        win_record, win_record_gap, win_mask, win_credit, win_shot, win_cycles, win_pos
      };
    end
  end

  assign result_load = result_token;
  assign {
    result_record,
    result_record_gap,
    result_mask,
    result_credit,
    result_shot,
    result_cycles,
    result_pos
  } = desc_reg[desc_head];

  assign busy = pend_valid || phase_active || |token_valid || read_active || shift_valid ||
      kernel_token || product_token || sum_token || acc_done || load_token || rotate_token ||
      join_token || result_token;

endmodule
