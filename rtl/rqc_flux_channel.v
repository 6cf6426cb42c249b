`include "rqc_defs.vh"

// One flux channel: envelope playback, scale, static offset and hold.
// In the event cycle we plan which envelope sample each position of the DAC
// cycle eight cycles ahead plays and queue the words it needs. A word holds
// eight samples, so the one RAM port drains the queue in time, and the select
// stage five cycles later finds every word among the last four reads. Between
// pulses the output holds the offset plus the last scaled sample.
module rqc_flux_channel #(
    parameter CHANNEL = 0
) (
    input  wire         lane_clk,
    input  wire         rst_n,
    input  wire         core_rst_n,
    // event of this channel
    input  wire         pulse_valid,
    input  wire [  1:0] pulse_pos,
    input  wire [ 10:0] pulse_start,
    input  wire [ 11:0] pulse_len,
    input  wire [ 15:0] pulse_amp,
    input  wire [ 11:0] pulse_flat,
    input  wire [ 15:0] scale,
    input  wire [ 15:0] offset,
    // lane memory bus
    input  wire         lmem_req,
    input  wire         lmem_we,
    input  wire [  6:0] lmem_sel,
    input  wire [  7:0] lmem_addr,
    input  wire [127:0] lmem_wdata,
    output wire [127:0] host_rdata,
    output wire         host_reading,
    // out
    output reg  [ 63:0] dac_data,
    output reg          sat_pulse,
    output wire         active,
    output wire         cut_pulse
);

  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer WORD_W = 8;
  localparam integer SUB_W = 3;
  localparam integer DATA_W = 128;
  localparam integer COUNT_W = 14;
  localparam integer SAMPLE_W = 16;
  localparam integer SCALED_W = 17;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer DELAY = 5;
  localparam integer PLAN_W = POSITIONS * (1 + 1 + WORD_W + SUB_W);
  localparam integer SEL_CHANNEL = 64 + CHANNEL;

  // Spacing rule
  // A pulse starting less than four cycles after the previous one on this
  // channel is dropped, because the single port could then owe more words
  // than it can read before they play.
  localparam integer MIN_GAP = 4;

  // Playing pulse, as seen from the event cycle
  reg                       play_active_reg;
  reg         [       10:0] play_start_reg;
  reg         [COUNT_W-1:0] play_base_reg;
  reg         [       12:0] play_total_reg;
  reg         [       10:0] play_half_reg;
  reg         [       12:0] play_hold_end_reg;
  reg         [       11:0] play_flat_reg;
  reg         [       15:0] play_amp_reg;
  reg         [ WORD_W-1:0] play_word_reg;
  reg         [MIN_GAP-2:0] recent_reg;

  // Incoming pulse
  wire        [       12:0] new_total = {1'b0, pulse_len} + {1'b0, pulse_flat};
  wire        [       10:0] new_half = pulse_len[11:1];
  wire        [       12:0] new_hold_end = {2'b00, new_half} + {1'b0, pulse_flat};
  wire                      new_real = pulse_valid && (pulse_len != 12'd0);
  wire                      accept = new_real && !(|recent_reg);
  wire                      drop = new_real && (|recent_reg);

  // Effective scale, g = (S a) >>> 16
  // We multiply from the held amplitude in the cycle after the event, well
  // before the select stage needs the product. S only changes at a commit,
  // and a commit waits for the lane to drain.
  wire signed [       31:0] scale_wide = $signed({{16{scale[15]}}, scale});
  wire signed [       31:0] amp_wide = $signed({16'd0, play_amp_reg});
  wire signed [       31:0] gain_product = scale_wide * amp_wide;
  reg         [       15:0] play_gain_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      play_gain_reg <= 16'd0;
    end else if (recent_reg[0]) begin
      play_gain_reg <= gain_product[31:16];
    end
  end

  // Envelope offset under the flat-top rule
  `include "rqc_flat_top.vh"

  // Sample plan of the event cycle
  reg     [       POSITIONS-1:0] old_live;
  reg     [       POSITIONS-1:0] new_live;
  reg     [POSITIONS*WORD_W-1:0] plan_word;
  reg     [ POSITIONS*SUB_W-1:0] plan_sub;
  reg     [          WORD_W-1:0] old_last_word;
  reg     [          WORD_W-1:0] new_last_word;
  reg     [         COUNT_W-1:0] old_n;
  reg     [         COUNT_W-1:0] new_n;
  reg     [                11:0] sample_offset;
  reg     [                10:0] sample_index;
  reg                            cut_live;
  integer                        k;

  always @(*) begin
    old_live = {POSITIONS{1'b0}};
    new_live = {POSITIONS{1'b0}};
    plan_word = {POSITIONS * WORD_W{1'b0}};
    plan_sub = {POSITIONS * SUB_W{1'b0}};
    old_last_word = play_word_reg;
    new_last_word = pulse_start[10:3];
    cut_live = 1'b0;
    for (k = 0; k < POSITIONS; k = k + 1) begin
      old_n = play_base_reg + k[COUNT_W-1:0];
      new_n = k[COUNT_W-1:0] - {{(COUNT_W - 2) {1'b0}}, pulse_pos};
      if (accept && k[1:0] >= pulse_pos) begin
        new_live[k]   = new_n < {1'b0, new_total};
        sample_offset = envelope_offset(new_n, new_half, new_hold_end, pulse_flat);
        sample_index  = pulse_start + sample_offset[10:0];
        if (new_live[k]) begin
          new_last_word = sample_index[10:3];
        end
        if (k[1:0] == pulse_pos) begin
          cut_live = play_active_reg && (old_n < {1'b0, play_total_reg});
        end
      end else begin
        old_live[k]   = play_active_reg && (old_n < {1'b0, play_total_reg});
        sample_offset = envelope_offset(old_n, play_half_reg, play_hold_end_reg, play_flat_reg);
        sample_index  = play_start_reg + sample_offset[10:0];
        if (old_live[k]) begin
          old_last_word = sample_index[10:3];
        end
      end
      plan_word[k*WORD_W+:WORD_W] = sample_index[10:3];
      plan_sub[k*SUB_W+:SUB_W]    = sample_index[2:0];
    end
  end

  // Words to read for this plan, oldest first
  wire [ WORD_W-1:0] new_first_word = pulse_start[10:3];
  wire               old_read = (|old_live) && (old_last_word != play_word_reg);
  wire               new_second = accept && (new_last_word != new_first_word);

  // Next pulse state
  wire [COUNT_W-1:0] play_base_step = play_base_reg + 4;
  wire [COUNT_W-1:0] new_base = 4 - {{(COUNT_W - 2) {1'b0}}, pulse_pos};

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      play_active_reg   <= 1'b0;
      play_start_reg    <= 11'd0;
      play_base_reg     <= {COUNT_W{1'b0}};
      play_total_reg    <= 13'd0;
      play_half_reg     <= 11'd0;
      play_hold_end_reg <= 13'd0;
      play_flat_reg     <= 12'd0;
      play_amp_reg      <= 16'd0;
      play_word_reg     <= {WORD_W{1'b0}};
      recent_reg        <= {(MIN_GAP - 1) {1'b0}};
    end else begin
      recent_reg <= {recent_reg[MIN_GAP-3:0], accept};
      if (accept) begin
        play_active_reg   <= new_base < {1'b0, new_total};
        play_start_reg    <= pulse_start;
        play_base_reg     <= new_base;
        play_total_reg    <= new_total;
        play_half_reg     <= new_half;
        play_hold_end_reg <= new_hold_end;
        play_flat_reg     <= pulse_flat;
        play_amp_reg      <= pulse_amp;
        play_word_reg     <= new_last_word;
      end else if (play_active_reg) begin
        play_active_reg <= play_base_step < {1'b0, play_total_reg};
        play_base_reg   <= play_base_step;
        play_word_reg   <= old_last_word;
      end
    end
  end

  // Read queue
  // Requests enter in plan order and leave one a cycle while the host is not
  // using the port. A word planned in cycle X is read by X + 4 at the latest.
  reg     [     WORD_W-1:0] queue_reg                                        [0:QUEUE_DEPTH-1];
  reg     [QUEUE_DEPTH-1:0] queue_valid_reg;
  wire    [            6:0] sel_channel = SEL_CHANNEL[6:0];
  wire                      host_hit = lmem_req && (lmem_sel == sel_channel);
  wire                      issue = queue_valid_reg[0] && !host_hit;

  reg     [     WORD_W-1:0] queue_next                                       [0:QUEUE_DEPTH-1];
  reg     [QUEUE_DEPTH-1:0] queue_valid_next;
  reg     [            2:0] fill;
  integer                   slot;

  always @(*) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      queue_next[slot] = queue_reg[slot];
    end
    queue_valid_next = queue_valid_reg;
    if (issue) begin
      for (slot = 0; slot < QUEUE_DEPTH - 1; slot = slot + 1) begin
        queue_next[slot] = queue_reg[slot+1];
      end
      queue_next[QUEUE_DEPTH-1] = {WORD_W{1'b0}};
      queue_valid_next = {1'b0, queue_valid_reg[QUEUE_DEPTH-1:1]};
    end
    fill = 3'd0;
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      fill = fill + {2'b00, queue_valid_next[slot]};
    end
    if (old_read) begin
      queue_next[fill[1:0]] = old_last_word;
      queue_valid_next[fill[1:0]] = 1'b1;
      fill = fill + 3'd1;
    end
    if (accept) begin
      queue_next[fill[1:0]] = new_first_word;
      queue_valid_next[fill[1:0]] = 1'b1;
      fill = fill + 3'd1;
    end
    if (new_second) begin
      queue_next[fill[1:0]] = new_last_word;
      queue_valid_next[fill[1:0]] = 1'b1;
    end
  end

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        queue_reg[slot] <= {WORD_W{1'b0}};
      end
      queue_valid_reg <= {QUEUE_DEPTH{1'b0}};
    end else begin
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        queue_reg[slot] <= queue_next[slot];
      end
      queue_valid_reg <= queue_valid_next;
    end
  end

  // Envelope RAM
  wire              ram_cs = host_hit || issue;
  wire              ram_we = host_hit && lmem_we;
  wire [WORD_W-1:0] ram_addr = host_hit ? lmem_addr : queue_reg[0];
  wire [DATA_W-1:0] ram_rdata;

  rqc_ram_sp #(
      .DEPTH(256),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk  (lane_clk),
      .cs   (ram_cs),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(lmem_wdata),
      .rdata(ram_rdata)
  );

  // Recent reads, with their addresses
  // The select stage runs five cycles behind the plan and the queue reads as
  // soon as it can, so a word still in use can be followed by up to five
  // newer reads before its last select.
  localparam integer HOLDS = 5;

  reg     [DATA_W-1:0] hold_word_reg[0:HOLDS-1];
  reg     [WORD_W-1:0] tag_reg      [  0:HOLDS];
  integer              depth;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      for (depth = 0; depth <= HOLDS; depth = depth + 1) begin
        tag_reg[depth] <= {WORD_W{1'b0}};
      end
    end else if (ram_cs && !ram_we) begin
      tag_reg[0] <= ram_addr;
      for (depth = 1; depth <= HOLDS; depth = depth + 1) begin
        tag_reg[depth] <= tag_reg[depth-1];
      end
    end
  end

  always @(posedge lane_clk) begin
    if (ram_cs && !ram_we) begin
      hold_word_reg[0] <= ram_rdata;
      for (depth = 1; depth < HOLDS; depth = depth + 1) begin
        hold_word_reg[depth] <= hold_word_reg[depth-1];
      end
    end
  end

  // Host read data
  // The memory stays open to the host through a core reset, so this path
  // takes the block reset only.
  reg host_read_reg;

  always @(posedge lane_clk) begin
    if (!rst_n) begin
      host_read_reg <= 1'b0;
    end else begin
      host_read_reg <= host_hit && !lmem_we;
    end
  end

  assign host_rdata   = {DATA_W{host_read_reg}} & ram_rdata;
  assign host_reading = host_read_reg;

  // Plan delay to the select stage
  wire    [PLAN_W-1:0] plan_now = {new_live, old_live | new_live, plan_word, plan_sub};
  reg     [PLAN_W-1:0] plan_delay_reg                                                  [0:DELAY-1];
  reg     [      15:0] gain_old_reg                                                    [1:DELAY-1];
  reg     [      15:0] gain_new_reg                                                    [2:DELAY-1];
  integer              stage;

  // The gain of the running pulse is in play_gain_reg one cycle after the
  // plan and that of a new pulse two cycles after, so the gains join the
  // delay line there.
  localparam integer LIVE_LSB = POSITIONS * (SUB_W + WORD_W);
  localparam integer NEW_LSB = POSITIONS * (SUB_W + WORD_W + 1);

  wire [POSITIONS-1:0] first_live = plan_delay_reg[0][LIVE_LSB+:POSITIONS];
  wire [POSITIONS-1:0] first_new = plan_delay_reg[0][NEW_LSB+:POSITIONS];
  wire [POSITIONS-1:0] second_new = plan_delay_reg[1][NEW_LSB+:POSITIONS];

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      for (stage = 0; stage < DELAY; stage = stage + 1) begin
        plan_delay_reg[stage] <= {PLAN_W{1'b0}};
      end
      for (stage = 1; stage < DELAY; stage = stage + 1) begin
        gain_old_reg[stage] <= 16'd0;
      end
      for (stage = 2; stage < DELAY; stage = stage + 1) begin
        gain_new_reg[stage] <= 16'd0;
      end
    end else begin
      plan_delay_reg[0] <= plan_now;
      for (stage = 1; stage < DELAY; stage = stage + 1) begin
        plan_delay_reg[stage] <= plan_delay_reg[stage-1];
      end
      gain_old_reg[1] <= (|(first_live & ~first_new)) ? play_gain_reg : 16'd0;
      for (stage = 2; stage < DELAY; stage = stage + 1) begin
        gain_old_reg[stage] <= gain_old_reg[stage-1];
      end
      gain_new_reg[2] <= (|second_new) ? play_gain_reg : 16'd0;
      for (stage = 3; stage < DELAY; stage = stage + 1) begin
        gain_new_reg[stage] <= gain_new_reg[stage-1];
      end
    end
  end

  // Sample select
  wire    [            PLAN_W-1:0] plan_due = plan_delay_reg[DELAY-1];
  wire    [   POSITIONS*SUB_W-1:0] due_sub = plan_due[0+:POSITIONS*SUB_W];
  wire    [  POSITIONS*WORD_W-1:0] due_word = plan_due[POSITIONS*SUB_W+:POSITIONS*WORD_W];
  wire    [         POSITIONS-1:0] due_live = plan_due[POSITIONS*(SUB_W+WORD_W)+:POSITIONS];
  wire    [         POSITIONS-1:0] due_new = plan_due[POSITIONS*(SUB_W+WORD_W+1)+:POSITIONS];

  reg     [            DATA_W-1:0] select_word;
  reg     [            WORD_W-1:0] want;
  reg     [POSITIONS*SAMPLE_W-1:0] env_next;
  reg     [      POSITIONS*16-1:0] gain_next;
  integer                          lane;
  integer                          pick;

  always @(*) begin
    env_next  = {POSITIONS * SAMPLE_W{1'b0}};
    gain_next = {POSITIONS * 16{1'b0}};
    for (lane = 0; lane < POSITIONS; lane = lane + 1) begin
      want = due_word[lane*WORD_W+:WORD_W];
      select_word = hold_word_reg[HOLDS-1];
      for (pick = HOLDS - 1; pick >= 1; pick = pick - 1) begin
        if (tag_reg[pick] == want) begin
          select_word = hold_word_reg[pick-1];
        end
      end
      if (tag_reg[0] == want) begin
        select_word = ram_rdata;
      end
      if (due_live[lane]) begin
        env_next[lane*SAMPLE_W+:SAMPLE_W] = select_word[{
          due_sub[lane*SUB_W+:SUB_W], 4'd0
        }+:SAMPLE_W];
        gain_next[lane*16+:16] = due_new[lane] ? gain_new_reg[DELAY-1] : gain_old_reg[DELAY-1];
      end
    end
  end

  reg [POSITIONS*SAMPLE_W-1:0] env_reg;
  reg [      POSITIONS*16-1:0] gain_reg;
  reg [         POSITIONS-1:0] env_live_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      env_reg      <= {POSITIONS * SAMPLE_W{1'b0}};
      gain_reg     <= {POSITIONS * 16{1'b0}};
      env_live_reg <= {POSITIONS{1'b0}};
    end else begin
      env_reg      <= env_next;
      gain_reg     <= gain_next;
      env_live_reg <= due_live;
    end
  end

  // Scaling, w = (v g + 2^14) >>> 15
  localparam integer PRODUCT_W = 33;
  localparam signed [PRODUCT_W-1:0] SCALE_HALF = {{(PRODUCT_W - 15) {1'b0}}, 1'b1, 14'd0};

  reg signed [PRODUCT_W-1:0] env_wide;
  reg signed [PRODUCT_W-1:0] gain_wide;
  reg signed [PRODUCT_W-1:0] product;
  reg [POSITIONS*SCALED_W-1:0] scaled_next;
  integer scale_lane;

  always @(*) begin
    for (scale_lane = 0; scale_lane < POSITIONS; scale_lane = scale_lane + 1) begin
      env_wide = $signed(
          {
            {(PRODUCT_W - SAMPLE_W) {env_reg[scale_lane*SAMPLE_W+SAMPLE_W-1]}},
            env_reg[scale_lane*SAMPLE_W+:SAMPLE_W]
          }
      );
      gain_wide =
          $signed({{(PRODUCT_W - 16) {gain_reg[scale_lane*16+15]}}, gain_reg[scale_lane*16+:16]});
      product = env_wide * gain_wide + SCALE_HALF;
      scaled_next[scale_lane*SCALED_W+:SCALED_W] = product[15+:SCALED_W];
    end
  end

  reg [POSITIONS*SCALED_W-1:0] scaled_reg;
  reg [         POSITIONS-1:0] scaled_live_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      scaled_reg      <= {POSITIONS * SCALED_W{1'b0}};
      scaled_live_reg <= {POSITIONS{1'b0}};
    end else begin
      scaled_reg      <= scaled_next;
      scaled_live_reg <= env_live_reg;
    end
  end

  // Hold, offset and saturation
  // Positions with no sample repeat the last scaled sample, from earlier in
  // the cycle or from the held register.
  localparam integer OUT_W = SCALED_W + 1;
  localparam [SAMPLE_W-1:0] DAC_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam [SAMPLE_W-1:0] DAC_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  reg     [SCALED_W-1:0] held_reg;
  reg     [SCALED_W-1:0] run_w;
  reg     [   OUT_W-1:0] level;
  reg     [        63:0] dac_next;
  reg                    sat_next;
  integer                out_lane;

  always @(*) begin
    run_w    = held_reg;
    dac_next = 64'd0;
    sat_next = 1'b0;
    for (out_lane = 0; out_lane < POSITIONS; out_lane = out_lane + 1) begin
      if (scaled_live_reg[out_lane]) begin
        run_w = scaled_reg[out_lane*SCALED_W+:SCALED_W];
      end
      level = {{2{offset[15]}}, offset} + {run_w[SCALED_W-1], run_w};
      if (level[OUT_W-1:SAMPLE_W-1] == {(OUT_W - SAMPLE_W + 1) {level[OUT_W-1]}}) begin
        dac_next[out_lane*SAMPLE_W+:SAMPLE_W] = level[SAMPLE_W-1:0];
      end else begin
        dac_next[out_lane*SAMPLE_W+:SAMPLE_W] = level[OUT_W-1] ? DAC_MIN : DAC_MAX;
        sat_next = 1'b1;
      end
    end
  end

  // The bus is zero in a block reset and shows the offset in a core reset
  always @(posedge lane_clk) begin
    if (!rst_n) begin
      held_reg  <= {SCALED_W{1'b0}};
      dac_data  <= 64'd0;
      sat_pulse <= 1'b0;
    end else if (!core_rst_n) begin
      held_reg  <= {SCALED_W{1'b0}};
      dac_data  <= {POSITIONS{offset}};
      sat_pulse <= 1'b0;
    end else begin
      held_reg  <= run_w;
      dac_data  <= dac_next;
      sat_pulse <= sat_next;
    end
  end

  // True while any register after this edge holds a live sample
  reg plan_pending;
  integer pending_stage;

  always @(*) begin
    plan_pending = 1'b0;
    for (pending_stage = 0; pending_stage < DELAY; pending_stage = pending_stage + 1) begin
      plan_pending = plan_pending ||
          (|plan_delay_reg[pending_stage][POSITIONS*(SUB_W+WORD_W)+:POSITIONS]);
    end
  end

  assign active = play_active_reg || accept || plan_pending || (|env_live_reg) ||
      (|scaled_live_reg) || (|queue_valid_reg);

  assign cut_pulse = (accept && cut_live) || drop;

endmodule
