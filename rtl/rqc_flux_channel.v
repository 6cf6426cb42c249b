`include "rqc_defs.vh"

// One flux channel: envelope playback, scale, static offset and hold, ahead of
// the predistortion filter. In the event cycle we plan the four samples of the
// DAC cycle eight cycles on and read a new pulse's first word at once. Every
// later word is scheduled two plans ahead, so the one RAM port is free for the
// next pulse's first two words. The channel hands the filter its word five
// cycles before the DAC cycle, and between pulses it holds the last sample.
module rqc_flux_channel #(
    parameter CHANNEL  = 0,
    parameter TAPS     = `RQC_FILTER_TAPS,
    parameter SECTIONS = `RQC_FILTER_SECTIONS
) (
    input  wire                     lane_clk,
    input  wire                     rst_n,
    input  wire                     core_rst_n,
    input  wire                     test_mode,
    // event of this channel
    input  wire                     pulse_valid,
    input  wire [              1:0] pulse_pos,
    input  wire [             10:0] pulse_start,
    input  wire [             11:0] pulse_len,
    input  wire [             15:0] pulse_amp,
    input  wire [             11:0] pulse_flat,
    input  wire [             15:0] scale,
    input  wire [             15:0] offset,
    // filter settings
    input  wire                     filter_enable,
    input  wire [      TAPS*16-1:0] filter_taps,
    input  wire [             18:0] filter_tap_sum,
    input  wire [     SECTIONS-1:0] filter_on,
    input  wire [SECTIONS*8*32-1:0] filter_coef_a,
    input  wire [SECTIONS*4*25-1:0] filter_coef_b,
    input  wire                     filter_load,
    // lane memory bus
    input  wire                     lmem_req,
    input  wire                     lmem_we,
    input  wire [              6:0] lmem_sel,
    input  wire [              7:0] lmem_addr,
    input  wire [            127:0] lmem_wdata,
    output wire [            127:0] host_rdata,
    output wire                     host_reading,
    // out
    output wire [             63:0] dac_data,
    output wire                     sat_pulse,
    output wire                     active,
    output wire                     settling,
    output wire                     cut_pulse
);

  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer WORD_W = 8;
  localparam integer SUB_W = 3;
  localparam integer DATA_W = 128;
  localparam integer COUNT_W = 14;
  localparam integer SAMPLE_W = 16;
  localparam integer SCALED_W = 17;
  localparam integer FETCH_DEPTH = 2;
  localparam integer TAIL = 4;
  localparam integer SEL_CHANNEL = 64 + CHANNEL;

  // Envelope path clock, see the gate at the end
  wire front_clk;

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
  reg         [MIN_GAP-2:0] recent_reg;

  // Incoming pulse
  wire        [       12:0] new_total = {1'b0, pulse_len} + {1'b0, pulse_flat};
  wire        [       10:0] new_half = pulse_len[11:1];
  wire        [       12:0] new_hold_end = {2'b00, new_half} + {1'b0, pulse_flat};
  wire                      new_real = pulse_valid && (pulse_len != 12'd0);
  wire                      accept = new_real && !(|recent_reg);
  wire                      drop = new_real && (|recent_reg);

  // Effective scale, g = (S a) >>> 16
  // We multiply from the held amplitude in the cycle after the event, so the
  // product is ready for the scale stage two cycles after the event. S only
  // changes at a commit, and a commit waits for the lane to drain.
  wire signed [       31:0] scale_wide = $signed({{16{scale[15]}}, scale});
  wire signed [       31:0] amp_wide = $signed({16'd0, play_amp_reg});
  wire signed [       31:0] gain_product = scale_wide * amp_wide;
  reg         [       15:0] play_gain_reg;

  always @(posedge front_clk) begin
    if (!core_rst_n) begin
      play_gain_reg <= 16'd0;
    end else if (recent_reg[0]) begin
      play_gain_reg <= gain_product[31:16];
    end
  end

  // Envelope offset under the flat-top rule
  `include "rqc_flat_top.vh"

  // Envelope word of a sample, from the pulse start and the sample offset
  function automatic [7:0] word_of;
    input [10:0] start;
    input [11:0] step;
    reg carry;
    begin
      carry   = ({1'b0, start[2:0]} + {1'b0, step[2:0]}) > 4'd7;
      word_of = start[10:3] + step[10:3] + {7'd0, carry};
    end
  endfunction

  // Sample plan of the event cycle
  reg     [       POSITIONS-1:0] old_live;
  reg     [       POSITIONS-1:0] new_live;
  reg     [POSITIONS*WORD_W-1:0] plan_word;
  reg     [ POSITIONS*SUB_W-1:0] plan_sub;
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
      end
      plan_word[k*WORD_W+:WORD_W] = sample_index[10:3];
      plan_sub[k*SUB_W+:SUB_W]    = sample_index[2:0];
    end
  end

  // Next pulse state
  wire [COUNT_W-1:0] play_base_step = play_base_reg + 4;
  wire [COUNT_W-1:0] new_base = 4 - {{(COUNT_W - 2) {1'b0}}, pulse_pos};

  always @(posedge front_clk) begin
    if (!core_rst_n) begin
      play_active_reg   <= 1'b0;
      play_start_reg    <= 11'd0;
      play_base_reg     <= {COUNT_W{1'b0}};
      play_total_reg    <= 13'd0;
      play_half_reg     <= 11'd0;
      play_hold_end_reg <= 13'd0;
      play_flat_reg     <= 12'd0;
      play_amp_reg      <= 16'd0;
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
      end else if (play_active_reg) begin
        play_active_reg <= play_base_step < {1'b0, play_total_reg};
        play_base_reg   <= play_base_step;
      end
    end
  end

  // Last words of the coming plans
  // A plan's words are the last word of the plan before and its own last
  // word, because the sample index never falls. So we fetch each plan's last
  // word, found from the pulse playing after this cycle two plans ahead, and
  // for a new pulse also from its second plan.
  wire [COUNT_W-1:0] next_base = accept ? new_base : play_base_step;
  wire [12:0] next_total = accept ? new_total : play_total_reg;
  wire [10:0] next_half = accept ? new_half : play_half_reg;
  wire [12:0] next_hold_end = accept ? new_hold_end : play_hold_end_reg;
  wire [11:0] next_flat = accept ? pulse_flat : play_flat_reg;
  wire [10:0] next_start = accept ? pulse_start : play_start_reg;
  wire next_playing = accept || play_active_reg;

  wire [COUNT_W-1:0] ahead_first = next_base + 4;
  wire [COUNT_W-1:0] ahead_end = next_base + 7;
  wire [COUNT_W-1:0] next_final = {1'b0, next_total} - 1;
  wire ahead_live = next_playing && (ahead_first < {1'b0, next_total});
  wire [COUNT_W-1:0] ahead_n = (ahead_end < {1'b0, next_total}) ? ahead_end : next_final;
  wire [WORD_W-1:0] ahead_word = word_of(
      next_start, envelope_offset(ahead_n, next_half, next_hold_end, next_flat)
  );

  wire [COUNT_W-1:0] second_end = new_base + 3;
  wire [COUNT_W-1:0] new_final = {1'b0, new_total} - 1;
  wire second_live = new_base < {1'b0, new_total};
  wire [COUNT_W-1:0] second_n = (second_end < {1'b0, new_total}) ? second_end : new_final;
  wire [WORD_W-1:0] second_word = word_of(
      pulse_start, envelope_offset(second_n, new_half, new_hold_end, pulse_flat)
  );

  // Word reads
  // A new pulse reads its first word in the event cycle and cancels what the
  // cut pulse still had scheduled. Every other read waits in a two-entry
  // fetch queue and leaves one a cycle. A plan's last word enters the queue
  // two cycles before the plan and leaves by the plan's own cycle, which
  // leaves the event cycle and the one after free for the next pulse.
  wire [WORD_W-1:0] new_first_word = pulse_start[10:3];
  wire new_span = accept && (new_last_word != new_first_word);

  reg [WORD_W-1:0] fetch_word_reg[0:FETCH_DEPTH-1];
  reg [FETCH_DEPTH-1:0] fetch_valid_reg;
  reg [WORD_W-1:0] scheduled_reg;

  wire [6:0] sel_channel = SEL_CHANNEL[6:0];
  wire host_hit = lmem_req && (lmem_sel == sel_channel);
  wire issue = fetch_valid_reg[0] && !accept && !host_hit;

  reg [WORD_W-1:0] fetch_word_next[0:FETCH_DEPTH-1];
  reg [FETCH_DEPTH-1:0] fetch_valid_next;
  reg [WORD_W-1:0] scheduled_next;
  reg [1:0] push_count;
  reg [WORD_W-1:0] push_word[0:1];
  reg kept;
  integer slot;

  always @(*) begin
    push_count = 2'd0;
    push_word[0] = {WORD_W{1'b0}};
    push_word[1] = {WORD_W{1'b0}};
    scheduled_next = accept ? new_first_word : scheduled_reg;

    // New pulse, its own second word first
    if (new_span) begin
      push_word[0] = new_last_word;
      push_count = 2'd1;
      scheduled_next = new_last_word;
    end else if (accept && second_live && second_word != scheduled_next) begin
      push_word[0] = second_word;
      push_count = 2'd1;
      scheduled_next = second_word;
    end

    // Plan two ahead
    if (ahead_live && ahead_word != scheduled_next) begin
      push_word[push_count[0]] = ahead_word;
      push_count = push_count + 2'd1;
      scheduled_next = ahead_word;
    end

    // Queue after cancel or issue
    for (slot = 0; slot < FETCH_DEPTH; slot = slot + 1) begin
      fetch_word_next[slot] = fetch_word_reg[slot];
    end
    fetch_valid_next = fetch_valid_reg;
    if (accept) begin
      fetch_valid_next = {FETCH_DEPTH{1'b0}};
    end else if (issue) begin
      fetch_word_next[0] = fetch_word_reg[1];
      fetch_valid_next   = {1'b0, fetch_valid_reg[1]};
    end
    kept = fetch_valid_next[0];
    if (push_count != 2'd0) begin
      fetch_word_next[kept]  = push_word[0];
      fetch_valid_next[kept] = 1'b1;
    end
    if (push_count == 2'd2) begin
      fetch_word_next[1]  = push_word[1];
      fetch_valid_next[1] = 1'b1;
    end
  end

  always @(posedge front_clk) begin
    if (!core_rst_n) begin
      for (slot = 0; slot < FETCH_DEPTH; slot = slot + 1) begin
        fetch_word_reg[slot] <= {WORD_W{1'b0}};
      end
      fetch_valid_reg <= {FETCH_DEPTH{1'b0}};
      scheduled_reg   <= {WORD_W{1'b0}};
    end else begin
      for (slot = 0; slot < FETCH_DEPTH; slot = slot + 1) begin
        fetch_word_reg[slot] <= fetch_word_next[slot];
      end
      fetch_valid_reg <= fetch_valid_next;
      scheduled_reg   <= scheduled_next;
    end
  end

  // Envelope RAM
  wire              ram_cs = host_hit || accept || issue;
  wire              ram_we = host_hit && lmem_we;
  wire [WORD_W-1:0] ram_addr = host_hit ? lmem_addr : accept ? new_first_word : fetch_word_reg[0];
  wire [DATA_W-1:0] ram_rdata;

  rqc_ram_sp #(
      .DEPTH(256),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk  (front_clk),
      .cs   (ram_cs),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(lmem_wdata),
      .rdata(ram_rdata)
  );

  // Recent reads, with their addresses
  // The pick stage finds every word of its plan among the RAM output and the
  // two reads before it, newest first.
  localparam integer HOLDS = 2;

  reg     [DATA_W-1:0] hold_word_reg[0:HOLDS-1];
  reg     [WORD_W-1:0] tag_reg      [  0:HOLDS];
  integer              depth;

  always @(posedge front_clk) begin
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

  always @(posedge front_clk) begin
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

  always @(posedge front_clk) begin
    if (!rst_n) begin
      host_read_reg <= 1'b0;
    end else begin
      host_read_reg <= host_hit && !lmem_we;
    end
  end

  assign host_rdata   = {DATA_W{host_read_reg}} & ram_rdata;
  assign host_reading = host_read_reg;

  // Plan register
  // A late position takes the new pulse's second word, which is read in the
  // cycle after the event and reaches the scale stage straight from the RAM.
  wire [POSITIONS-1:0] plan_live = old_live | new_live;
  reg [POSITIONS-1:0] plan_late;

  // Words and sample offsets of positions without a sample are kept at zero
  reg [POSITIONS*WORD_W-1:0] plan_word_live;
  reg [POSITIONS*SUB_W-1:0] plan_sub_live;

  always @(*) begin
    for (k = 0; k < POSITIONS; k = k + 1) begin
      plan_late[k] = new_live[k] && (plan_word[k*WORD_W+:WORD_W] != new_first_word);
      plan_word_live[k*WORD_W+:WORD_W] = plan_word[k*WORD_W+:WORD_W] & {WORD_W{plan_live[k]}};
      plan_sub_live[k*SUB_W+:SUB_W] = plan_sub[k*SUB_W+:SUB_W] & {SUB_W{plan_live[k]}};
    end
  end

  reg [       POSITIONS-1:0] plan_live_reg;
  reg [       POSITIONS-1:0] plan_new_reg;
  reg [       POSITIONS-1:0] plan_late_reg;
  reg [POSITIONS*WORD_W-1:0] plan_word_reg;
  reg [ POSITIONS*SUB_W-1:0] plan_sub_reg;

  always @(posedge front_clk) begin
    if (!core_rst_n) begin
      plan_live_reg <= {POSITIONS{1'b0}};
      plan_new_reg  <= {POSITIONS{1'b0}};
      plan_late_reg <= {POSITIONS{1'b0}};
      plan_word_reg <= {POSITIONS * WORD_W{1'b0}};
      plan_sub_reg  <= {POSITIONS * SUB_W{1'b0}};
    end else begin
      plan_live_reg <= plan_live;
      plan_new_reg  <= new_live;
      plan_late_reg <= plan_late;
      plan_word_reg <= plan_word_live;
      plan_sub_reg  <= plan_sub_live;
    end
  end

  // Pick stage
  // The running pulse's gain is already in play_gain_reg here. A new
  // pulse's gain arrives a cycle later and is taken in the scale stage.
  reg     [            DATA_W-1:0] pick_word;
  reg     [            WORD_W-1:0] want;
  reg     [POSITIONS*SAMPLE_W-1:0] pick_sample_next;
  reg     [      POSITIONS*16-1:0] pick_gain_next;
  integer                          lane;

  always @(*) begin
    pick_sample_next = {POSITIONS * SAMPLE_W{1'b0}};
    pick_gain_next   = {POSITIONS * 16{1'b0}};
    for (lane = 0; lane < POSITIONS; lane = lane + 1) begin
      want = plan_word_reg[lane*WORD_W+:WORD_W];
      pick_word = hold_word_reg[HOLDS-1];
      for (depth = HOLDS - 1; depth >= 1; depth = depth - 1) begin
        if (tag_reg[depth] == want) begin
          pick_word = hold_word_reg[depth-1];
        end
      end
      if (tag_reg[0] == want) begin
        pick_word = ram_rdata;
      end
      if (plan_live_reg[lane] && !plan_late_reg[lane]) begin
        pick_sample_next[lane*SAMPLE_W+:SAMPLE_W] = pick_word[{
          plan_sub_reg[lane*SUB_W+:SUB_W], 4'd0
        }+:SAMPLE_W];
      end
      if (plan_live_reg[lane] && !plan_new_reg[lane]) begin
        pick_gain_next[lane*16+:16] = play_gain_reg;
      end
    end
  end

  reg [POSITIONS*SAMPLE_W-1:0] pick_sample_reg;
  reg [      POSITIONS*16-1:0] pick_gain_reg;
  reg [         POSITIONS-1:0] pick_live_reg;
  reg [         POSITIONS-1:0] pick_new_reg;
  reg [         POSITIONS-1:0] pick_late_reg;
  reg [   POSITIONS*SUB_W-1:0] pick_sub_reg;

  always @(posedge front_clk) begin
    if (!core_rst_n) begin
      pick_sample_reg <= {POSITIONS * SAMPLE_W{1'b0}};
      pick_gain_reg   <= {POSITIONS * 16{1'b0}};
      pick_live_reg   <= {POSITIONS{1'b0}};
      pick_new_reg    <= {POSITIONS{1'b0}};
      pick_late_reg   <= {POSITIONS{1'b0}};
      pick_sub_reg    <= {POSITIONS * SUB_W{1'b0}};
    end else begin
      pick_sample_reg <= pick_sample_next;
      pick_gain_reg   <= pick_gain_next;
      pick_live_reg   <= plan_live_reg;
      pick_new_reg    <= plan_new_reg & plan_live_reg;
      pick_late_reg   <= plan_late_reg & plan_live_reg;
      pick_sub_reg    <= plan_sub_reg;
    end
  end

  // Scale stage, w = (v g + 2^14) >>> 15
  // The multiplier takes the late word straight from the RAM output, so this
  // stage is the RAM access, one sample mux and the multiply.
  localparam integer PRODUCT_W = 33;
  localparam signed [PRODUCT_W-1:0] SCALE_HALF = {{(PRODUCT_W - 15) {1'b0}}, 1'b1, 14'd0};

  reg        [          SAMPLE_W-1:0] operand_env;
  reg        [                  15:0] operand_gain;
  reg signed [         PRODUCT_W-1:0] env_wide;
  reg signed [         PRODUCT_W-1:0] gain_wide;
  reg signed [         PRODUCT_W-1:0] product;
  reg        [POSITIONS*SCALED_W-1:0] scaled_next;
  integer                             scale_lane;

  always @(*) begin
    for (scale_lane = 0; scale_lane < POSITIONS; scale_lane = scale_lane + 1) begin
      operand_env = pick_sample_reg[scale_lane*SAMPLE_W+:SAMPLE_W];
      if (pick_late_reg[scale_lane]) begin
        operand_env = ram_rdata[{pick_sub_reg[scale_lane*SUB_W+:SUB_W], 4'd0}+:SAMPLE_W];
      end
      operand_gain = pick_new_reg[scale_lane] ? play_gain_reg : pick_gain_reg[scale_lane*16+:16];
      env_wide = $signed({{(PRODUCT_W - SAMPLE_W) {operand_env[SAMPLE_W-1]}}, operand_env});
      gain_wide = $signed({{(PRODUCT_W - 16) {operand_gain[15]}}, operand_gain});
      product = env_wide * gain_wide + SCALE_HALF;
      scaled_next[scale_lane*SCALED_W+:SCALED_W] = product[15+:SCALED_W];
    end
  end

  reg [POSITIONS*SCALED_W-1:0] scaled_reg;
  reg [         POSITIONS-1:0] scaled_live_reg;

  always @(posedge front_clk) begin
    if (!core_rst_n) begin
      scaled_reg      <= {POSITIONS * SCALED_W{1'b0}};
      scaled_live_reg <= {POSITIONS{1'b0}};
    end else begin
      scaled_reg      <= scaled_next;
      scaled_live_reg <= pick_live_reg;
    end
  end

  // Hold, offset and saturation
  // Positions with no sample repeat the last scaled sample, from earlier in
  // the cycle or from the held register.
  localparam integer OUT_W = SCALED_W + 1;
  localparam [SAMPLE_W-1:0] DAC_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam [SAMPLE_W-1:0] DAC_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  reg     [          SCALED_W-1:0] held_reg;
  reg     [          SCALED_W-1:0] run_w;
  reg     [             OUT_W-1:0] level;
  reg     [                  63:0] x_next;
  reg     [POSITIONS*SCALED_W-1:0] w_next;
  reg                              x_sat_next;
  integer                          out_lane;

  always @(*) begin
    run_w      = held_reg;
    x_next     = 64'd0;
    w_next     = {POSITIONS * SCALED_W{1'b0}};
    x_sat_next = 1'b0;
    for (out_lane = 0; out_lane < POSITIONS; out_lane = out_lane + 1) begin
      if (scaled_live_reg[out_lane]) begin
        run_w = scaled_reg[out_lane*SCALED_W+:SCALED_W];
      end
      w_next[out_lane*SCALED_W+:SCALED_W] = run_w;
      level = {{2{offset[15]}}, offset} + {run_w[SCALED_W-1], run_w};
      if (level[OUT_W-1:SAMPLE_W-1] == {(OUT_W - SAMPLE_W + 1) {level[OUT_W-1]}}) begin
        x_next[out_lane*SAMPLE_W+:SAMPLE_W] = level[SAMPLE_W-1:0];
      end else begin
        x_next[out_lane*SAMPLE_W+:SAMPLE_W] = level[OUT_W-1] ? DAC_MIN : DAC_MAX;
        x_sat_next = 1'b1;
      end
    end
  end

  always @(posedge front_clk) begin
    if (!core_rst_n) begin
      held_reg <= {SCALED_W{1'b0}};
    end else begin
      held_reg <= run_w;
    end
  end

  // Predistortion filter, the last four stages and the DAC register
  wire settled;

  rqc_flux_filter #(
      .TAPS    (TAPS),
      .SECTIONS(SECTIONS)
  ) u_filter (
      .lane_clk  (lane_clk),
      .rst_n     (rst_n),
      .core_rst_n(core_rst_n),
      .test_mode (test_mode),
      .enable    (filter_enable),
      .taps      (filter_taps),
      .tap_sum   (filter_tap_sum),
      .section_on(filter_on),
      .coef_a    (filter_coef_a),
      .coef_b    (filter_coef_b),
      .offset    (offset),
      .load      (filter_load),
      .x_next    (x_next),
      .x_sat_next(x_sat_next),
      .w_next    (w_next),
      .dac_data  (dac_data),
      .sat_pulse (sat_pulse),
      .settled   (settled)
  );

  assign settling = !settled;

  // Pulse pipeline past the scale stage
  // The filter's stages carry the last sample to the DAC register four
  // cycles after the hold stage, and the lane counts as busy until then.
  reg [TAIL-1:0] tail_reg;

  always @(posedge front_clk) begin
    if (!core_rst_n) begin
      tail_reg <= {TAIL{1'b0}};
    end else begin
      tail_reg <= {tail_reg[TAIL-2:0], |scaled_live_reg};
    end
  end

  assign active = play_active_reg || accept || (|fetch_valid_reg) || (|plan_live_reg) ||
      (|pick_live_reg) || (|scaled_live_reg) || (|tail_reg);

  assign cut_pulse = (accept && cut_live) || drop;

  // Envelope path gate
  // While the filter settles the lane clock keeps running, but the envelope
  // path, its RAM and the pipeline ahead of the filter only take edges for a
  // pulse, a host access and reset. The RAM wrapper needs the edge after a
  // read, which every read gets, because a pulse is still active then and a
  // host read keeps host_read_reg set for it.
  wire front_en = active || (|recent_reg) || host_hit || host_read_reg || !core_rst_n || !rst_n;

  rqc_clock_gate u_front_gate (
      .clk    (lane_clk),
      .en     (front_en),
      .test_en(test_mode),
      .gclk   (front_clk)
  );

endmodule
