`include "rqc_defs.vh"

// Envelope playback of one tone, from the lane event to the scaled envelope.
// In the event cycle we work out which envelope sample every position of the
// DAC cycle eight cycles ahead plays, read a new pulse's first words at once in
// any bank the running pulse leaves free, and queue the rest for the next
// cycle. Each bank keeps its last three words with their addresses, so the old
// pulse's tail and the new pulse's head can be picked in the same cycle, and
// then we scale by the pulse gain. A pulse starting in the cycle after the
// previous start on this tone is dropped, because two banks cannot keep up.
module rqc_tone_player #(
    parameter TONE = 0
) (
    input  wire         lane_clk,
    input  wire         rst_n,
    input  wire         core_rst_n,
    // event of this tone
    input  wire         pulse_valid,
    input  wire [  1:0] pulse_pos,
    input  wire [ 10:0] pulse_start,
    input  wire [ 11:0] pulse_len,
    input  wire [ 15:0] pulse_amp,
    input  wire [ 11:0] pulse_flat,
    input  wire [ 15:0] cal_amp,
    // lane memory bus
    input  wire         lmem_req,
    input  wire         lmem_we,
    input  wire [  6:0] lmem_sel,
    input  wire [  7:0] lmem_addr,
    input  wire [127:0] lmem_wdata,
    output wire [127:0] host_rdata,
    // positions playing in the event cycle, for the phase path
    output wire [  3:0] sample_live,
    output wire         phase_enable,
    // scaled envelope, four cycles before the DAC cycle
    output reg  [ 79:0] scaled_i,
    output reg  [ 79:0] scaled_q,
    output reg  [  3:0] scaled_valid,
    output wire         active,
    output wire         cut_pulse
);

  localparam integer POSITIONS = `RQC_SAMPLES;
  localparam integer WORD_W = 9;
  localparam integer ADDR_W = 8;
  localparam integer DATA_W = 128;
  localparam integer COUNT_W = 14;
  localparam integer SAMPLE_W = 16;
  localparam integer SCALED_W = `RQC_ENV_SCALED_W;
  localparam integer SEL_BANK0 = 2 * TONE;
  localparam integer SEL_BANK1 = 2 * TONE + 1;

  // Playing pulse, as seen from the event cycle
  reg                play_active_reg;
  reg  [       10:0] play_start_reg;
  reg  [COUNT_W-1:0] play_base_reg;
  reg  [       12:0] play_total_reg;
  reg  [       10:0] play_half_reg;
  reg  [       12:0] play_hold_end_reg;
  reg  [       11:0] play_flat_reg;
  reg  [       15:0] play_amp_reg;
  reg  [ WORD_W-1:0] play_word_reg;
  reg                started_reg;

  // Incoming pulse
  wire [       12:0] new_total = {1'b0, pulse_len} + {1'b0, pulse_flat};
  wire [       10:0] new_half = pulse_len[11:1];
  wire [       12:0] new_hold_end = {2'b00, new_half} + {1'b0, pulse_flat};
  wire               new_real = pulse_valid && (pulse_len != 12'd0);
  wire               accept = new_real && !started_reg;
  wire               drop = new_real && started_reg;

  // Pulse gain, g = (A a) >> 16
  // We multiply from the held amplitude in the cycle after the event and
  // register the product, which the select stage needs a cycle later still.
  // A only changes at a commit, and a commit waits for the line to drain.
  wire [       31:0] play_gain_product = cal_amp * play_amp_reg;
  reg  [       15:0] play_gain_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      play_gain_reg <= 16'd0;
    end else if (started_reg) begin
      play_gain_reg <= play_gain_product[31:16];
    end
  end

  // Envelope offset under the flat-top rule
  `include "rqc_flat_top.vh"

  // A new pulse's samples in its event cycle are its first four at most, so
  // the head gets the same rule on two-bit sample numbers, which keeps the
  // pulse's length and flat count off the long compares into the read plan
  function automatic head_live;
    input [1:0] n;
    input [11:0] len;
    input [11:0] flat;
    reg [2:0] short_total;
    begin
      short_total = {1'b0, len[1:0]} + {1'b0, flat[1:0]};
      head_live = (|len[11:2]) || (|flat[11:2]) || (short_total > {1'b0, n});
    end
  endfunction

  function automatic [1:0] head_offset;
    input [1:0] n;
    input [10:0] half;
    input [11:0] flat;
    reg [1:0] past_half;
    begin
      past_half = n - half[1:0];
      if ((|half[10:2]) || (half[1:0] > n)) begin
        head_offset = n;
      end else if ((|flat[11:2]) || (flat[1:0] > past_half)) begin
        head_offset = half[1:0];
      end else begin
        head_offset = n - flat[1:0];
      end
    end
  endfunction

  // Sample plan of the event cycle
  reg     [       POSITIONS-1:0] old_live;
  reg     [       POSITIONS-1:0] new_live;
  reg     [POSITIONS*WORD_W-1:0] plan_word;
  reg     [     POSITIONS*2-1:0] plan_sub;
  reg     [          WORD_W-1:0] old_last_word;
  reg     [         COUNT_W-1:0] old_n;
  reg     [                 1:0] new_n;
  reg     [                 1:0] new_offset;
  reg     [                 1:0] new_last_offset;
  reg     [                11:0] sample_offset;
  reg     [                10:0] sample_index;
  reg                            cut_live;
  integer                        k;
  integer                        slot;
  integer                        lane;

  always @(*) begin
    old_live = {POSITIONS{1'b0}};
    new_live = {POSITIONS{1'b0}};
    plan_word = {POSITIONS * WORD_W{1'b0}};
    plan_sub = {POSITIONS * 2{1'b0}};
    old_last_word = play_word_reg;
    new_last_offset = 2'd0;
    new_offset = 2'd0;
    sample_offset = 12'd0;
    sample_index = 11'd0;
    cut_live = 1'b0;
    for (k = 0; k < POSITIONS; k = k + 1) begin
      old_n = play_base_reg + k[COUNT_W-1:0];
      new_n = k[1:0] - pulse_pos;
      if (accept && k[1:0] >= pulse_pos) begin
        new_live[k]   = head_live(new_n, pulse_len, pulse_flat);
        new_offset    = head_offset(new_n, new_half, pulse_flat);
        sample_index  = pulse_start + {9'd0, new_offset};
        if (new_live[k]) begin
          new_last_offset = new_offset;
        end
        if (k[1:0] == pulse_pos) begin
          cut_live = play_active_reg && (old_n < {1'b0, play_total_reg});
        end
      end else begin
        old_live[k]   = play_active_reg && (old_n < {1'b0, play_total_reg});
        sample_offset = envelope_offset(old_n, play_half_reg, play_hold_end_reg, play_flat_reg);
        sample_index  = play_start_reg + sample_offset[10:0];
        if (old_live[k]) begin
          old_last_word = sample_index[10:2];
        end
      end
      plan_word[k*WORD_W+:WORD_W] = sample_index[10:2];
      plan_sub[k*2+:2] = sample_index[1:0];
    end
  end

  // Word reads
  // The running pulse needs at most one new word a cycle and reads it one
  // cycle later from the address register. A new pulse's first words go out
  // now in banks that register leaves free, and the rest join it.
  // The head's last word is the first or the next, as its offset carries
  // out of the start's sample bits
  wire [WORD_W-1:0] new_first_word = pulse_start[10:2];
  wire              new_carry = ({1'b0, pulse_start[1:0]} + {1'b0, new_last_offset}) > 3'd3;
  wire              new_second = accept && new_carry;
  wire [WORD_W-1:0] new_last_word = new_first_word + {{(WORD_W - 1) {1'b0}}, new_carry};
  wire old_read = (|old_live) && (old_last_word != play_word_reg);

  reg [1:0] std_cs_reg;
  reg [ADDR_W-1:0] std_addr_reg[0:1];
  reg [1:0] out_valid_reg;
  reg [ADDR_W-1:0] tag_now_reg[0:1];
  reg [ADDR_W-1:0] tag_hold_reg[0:1];
  wire [6:0] sel_bank0 = SEL_BANK0[6:0];
  wire [6:0] sel_bank1 = SEL_BANK1[6:0];
  wire [1:0] host_hit = {lmem_req && (lmem_sel == sel_bank1), lmem_req && (lmem_sel == sel_bank0)};

  reg [1:0] new_want;
  reg [1:0] new_held;
  reg [1:0] old_held;
  reg [ADDR_W-1:0] new_addr[0:1];
  wire [ADDR_W-1:0] old_addr = old_last_word[WORD_W-1:1];
  reg [1:0] prefetch_cs;
  reg [1:0] std_cs_next;
  reg [ADDR_W-1:0] std_addr_next[0:1];
  integer b;
  integer port;
  integer tag_bank;
  integer hold_bank;

  always @(*) begin
    new_want = 2'b00;
    new_addr[0] = {ADDR_W{1'b0}};
    new_addr[1] = {ADDR_W{1'b0}};
    if (accept) begin
      new_want[new_first_word[0]] = 1'b1;
      new_addr[new_first_word[0]] = new_first_word[WORD_W-1:1];
    end
    if (new_second) begin
      new_want[new_last_word[0]] = 1'b1;
      new_addr[new_last_word[0]] = new_last_word[WORD_W-1:1];
    end
    for (b = 0; b < 2; b = b + 1) begin
      // Around a cut the two pulses often want the same word. We skip a read
      // when the bank shows that word or reads it now, and the select stage
      // finds it by its tag as usual. The envelopes cannot change meanwhile,
      // because the host reaches them only while nothing plays.
      new_held[b] = std_cs_reg[b] ? (std_addr_reg[b] == new_addr[b]) :
          (out_valid_reg[b] && !host_hit[b] && (tag_now_reg[b] == new_addr[b]));
      old_held[b] = std_cs_reg[b] ? (std_addr_reg[b] == old_addr) :
          (out_valid_reg[b] && !host_hit[b] && (tag_now_reg[b] == old_addr));
      new_want[b] = new_want[b] && !new_held[b];
      prefetch_cs[b] = new_want[b] && !std_cs_reg[b] && !host_hit[b];
      std_cs_next[b] = 1'b0;
      std_addr_next[b] = {ADDR_W{1'b0}};
      if (new_want[b] && !prefetch_cs[b]) begin
        std_cs_next[b]   = 1'b1;
        std_addr_next[b] = new_addr[b];
      end
      // The running pulse's next word may also be the one the prefetch
      // reads now for a new pulse
      if (old_read && old_last_word[0] == b[0] && !old_held[b] &&
          !(prefetch_cs[b] && new_addr[b] == old_addr)) begin
        std_cs_next[b]   = 1'b1;
        std_addr_next[b] = old_addr;
      end
    end
  end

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
      started_reg       <= 1'b0;
      std_cs_reg        <= 2'b00;
      std_addr_reg[0]   <= {ADDR_W{1'b0}};
      std_addr_reg[1]   <= {ADDR_W{1'b0}};
    end else begin
      started_reg     <= accept;
      std_cs_reg      <= std_cs_next;
      std_addr_reg[0] <= std_addr_next[0];
      std_addr_reg[1] <= std_addr_next[1];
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

  // Envelope banks
  reg  [       1:0] bank_cs;
  reg  [       1:0] bank_we;
  reg  [ADDR_W-1:0] bank_addr [0:1];
  wire [DATA_W-1:0] bank_rdata[0:1];

  always @(*) begin
    for (port = 0; port < 2; port = port + 1) begin
      bank_cs[port] = host_hit[port] || std_cs_reg[port] || prefetch_cs[port];
      bank_we[port] = host_hit[port] && lmem_we;
      bank_addr[port] = host_hit[port] ? lmem_addr : std_cs_reg[port] ? std_addr_reg[port] : new_addr[port];
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      rqc_ram_sp #(
          .DEPTH(256),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk  (lane_clk),
          .cs   (bank_cs[bank]),
          .we   (bank_we[bank]),
          .addr (bank_addr[bank]),
          .wdata(lmem_wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Last three words of each bank
  // A word the select stage needs is the bank's latest read or one of the two
  // before it, kept in hold copies with their addresses. Three deep covers a
  // new pulse's prefetched word being pushed down by the cut pulse's last read
  // and then by the next pulse's prefetch before its own second cycle plays.
  reg [DATA_W-1:0] hold_word_reg [0:1];
  reg [DATA_W-1:0] older_word_reg[0:1];

  always @(posedge lane_clk) begin
    for (tag_bank = 0; tag_bank < 2; tag_bank = tag_bank + 1) begin
      if (!core_rst_n) begin
        tag_now_reg[tag_bank]  <= {ADDR_W{1'b0}};
        tag_hold_reg[tag_bank] <= {ADDR_W{1'b0}};
      end else if (bank_cs[tag_bank] && !bank_we[tag_bank]) begin
        tag_now_reg[tag_bank]  <= bank_addr[tag_bank];
        tag_hold_reg[tag_bank] <= tag_now_reg[tag_bank];
      end
    end
  end

  // Bank output holds a word the player read
  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      out_valid_reg <= 2'b00;
    end else begin
      out_valid_reg <= (out_valid_reg | bank_cs) & ~host_hit;
    end
  end

  always @(posedge lane_clk) begin
    for (hold_bank = 0; hold_bank < 2; hold_bank = hold_bank + 1) begin
      if (bank_cs[hold_bank] && !bank_we[hold_bank]) begin
        hold_word_reg[hold_bank]  <= bank_rdata[hold_bank];
        older_word_reg[hold_bank] <= hold_word_reg[hold_bank];
      end
    end
  end

  // Host read data
  // The memories stay open to the host through a core reset, so this path
  // takes the block reset only.
  reg [1:0] host_read_reg;

  always @(posedge lane_clk) begin
    if (!rst_n) begin
      host_read_reg <= 2'b00;
    end else begin
      host_read_reg <= host_hit & {2{!lmem_we}};
    end
  end

  assign host_rdata = ({DATA_W{host_read_reg[0]}} & bank_rdata[0]) |
                      ({DATA_W{host_read_reg[1]}} & bank_rdata[1]);

  // Plan pipeline: read stage, then select stage
  reg  [       POSITIONS-1:0] read_live_reg;
  reg  [       POSITIONS-1:0] read_new_reg;
  reg  [POSITIONS*WORD_W-1:0] read_word_reg;
  reg  [     POSITIONS*2-1:0] read_sub_reg;
  reg                         read_old_reg;

  reg  [       POSITIONS-1:0] select_live_reg;
  reg  [       POSITIONS-1:0] select_new_reg;
  reg  [POSITIONS*WORD_W-1:0] select_word_reg;
  reg  [     POSITIONS*2-1:0] select_sub_reg;
  reg  [                15:0] select_gain_old_reg;

  wire [       POSITIONS-1:0] plan_live = old_live | new_live;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      read_live_reg       <= {POSITIONS{1'b0}};
      read_new_reg        <= {POSITIONS{1'b0}};
      read_word_reg       <= {POSITIONS * WORD_W{1'b0}};
      read_sub_reg        <= {POSITIONS * 2{1'b0}};
      read_old_reg        <= 1'b0;
      select_live_reg     <= {POSITIONS{1'b0}};
      select_new_reg      <= {POSITIONS{1'b0}};
      select_word_reg     <= {POSITIONS * WORD_W{1'b0}};
      select_sub_reg      <= {POSITIONS * 2{1'b0}};
      select_gain_old_reg <= 16'd0;
    end else begin
      read_live_reg       <= plan_live;
      read_new_reg        <= new_live;
      read_word_reg       <= plan_word;
      read_sub_reg        <= plan_sub;
      read_old_reg        <= |old_live;
      select_live_reg     <= read_live_reg;
      select_new_reg      <= read_new_reg;
      select_word_reg     <= read_word_reg;
      select_sub_reg      <= read_sub_reg;
      select_gain_old_reg <= read_old_reg ? play_gain_reg : 16'd0;
    end
  end

  assign sample_live  = plan_live;

  // A superset of |sample_live straight from registers, so the phase adders
  // do not wait for the plan
  assign phase_enable = play_active_reg || pulse_valid;

  // Sample select
  reg [            DATA_W-1:0] select_word;
  reg [                  31:0] select_sample;
  reg [POSITIONS*SAMPLE_W-1:0] env_i_next;
  reg [POSITIONS*SAMPLE_W-1:0] env_q_next;
  reg [      POSITIONS*16-1:0] gain_next;
  reg [            WORD_W-1:0] want;

  always @(*) begin
    env_i_next = {POSITIONS * SAMPLE_W{1'b0}};
    env_q_next = {POSITIONS * SAMPLE_W{1'b0}};
    gain_next  = {POSITIONS * 16{1'b0}};
    for (slot = 0; slot < POSITIONS; slot = slot + 1) begin
      want = select_word_reg[slot*WORD_W+:WORD_W];
      if (tag_now_reg[want[0]] == want[WORD_W-1:1]) begin
        select_word = bank_rdata[want[0]];
      end else if (tag_hold_reg[want[0]] == want[WORD_W-1:1]) begin
        select_word = hold_word_reg[want[0]];
      end else begin
        select_word = older_word_reg[want[0]];
      end
      select_sample = select_word[{select_sub_reg[slot*2+:2], 5'd0}+:32];
      if (select_live_reg[slot]) begin
        env_i_next[slot*SAMPLE_W+:SAMPLE_W] = select_sample[15:0];
        env_q_next[slot*SAMPLE_W+:SAMPLE_W] = select_sample[31:16];
        gain_next[slot*16+:16] = select_new_reg[slot] ? play_gain_reg : select_gain_old_reg;
      end
    end
  end

  reg [POSITIONS*SAMPLE_W-1:0] env_i_reg;
  reg [POSITIONS*SAMPLE_W-1:0] env_q_reg;
  reg [      POSITIONS*16-1:0] gain_reg;
  reg [         POSITIONS-1:0] env_live_reg;

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      env_i_reg    <= {POSITIONS * SAMPLE_W{1'b0}};
      env_q_reg    <= {POSITIONS * SAMPLE_W{1'b0}};
      gain_reg     <= {POSITIONS * 16{1'b0}};
      env_live_reg <= {POSITIONS{1'b0}};
    end else begin
      env_i_reg    <= env_i_next;
      env_q_reg    <= env_q_next;
      gain_reg     <= gain_next;
      env_live_reg <= select_live_reg;
    end
  end

  // Gain scaling, u = (v g + 2^11) >>> 12
  localparam integer PRODUCT_W = SAMPLE_W + 17;
  localparam signed [PRODUCT_W-1:0] SCALE_HALF = 1 <<< 11;

  reg signed [PRODUCT_W-1:0] product_i;
  reg signed [PRODUCT_W-1:0] product_q;
  reg signed [PRODUCT_W-1:0] env_i_wide;
  reg signed [PRODUCT_W-1:0] env_q_wide;
  reg signed [PRODUCT_W-1:0] gain_wide;
  reg [POSITIONS*SCALED_W-1:0] scaled_i_next;
  reg [POSITIONS*SCALED_W-1:0] scaled_q_next;

  always @(*) begin
    for (lane = 0; lane < POSITIONS; lane = lane + 1) begin
      env_i_wide = $signed(
          {
            {(PRODUCT_W - SAMPLE_W) {env_i_reg[lane*SAMPLE_W+SAMPLE_W-1]}},
            env_i_reg[lane*SAMPLE_W+:SAMPLE_W]
          }
      );
      env_q_wide = $signed(
          {
            {(PRODUCT_W - SAMPLE_W) {env_q_reg[lane*SAMPLE_W+SAMPLE_W-1]}},
            env_q_reg[lane*SAMPLE_W+:SAMPLE_W]
          }
      );
      gain_wide = $signed({{(PRODUCT_W - 16) {1'b0}}, gain_reg[lane*16+:16]});
      product_i = env_i_wide * gain_wide + SCALE_HALF;
      product_q = env_q_wide * gain_wide + SCALE_HALF;
      scaled_i_next[lane*SCALED_W+:SCALED_W] = product_i[12+:SCALED_W];
      scaled_q_next[lane*SCALED_W+:SCALED_W] = product_q[12+:SCALED_W];
    end
  end

  always @(posedge lane_clk) begin
    if (!core_rst_n) begin
      scaled_i     <= {POSITIONS * SCALED_W{1'b0}};
      scaled_q     <= {POSITIONS * SCALED_W{1'b0}};
      scaled_valid <= {POSITIONS{1'b0}};
    end else begin
      scaled_i     <= scaled_i_next;
      scaled_q     <= scaled_q_next;
      scaled_valid <= env_live_reg;
    end
  end

  // Activity, true while any register after this edge holds a live sample
  assign active = play_active_reg || accept || (|read_live_reg) || (|select_live_reg) ||
      (|env_live_reg);

  assign cut_pulse = (accept && cut_live) || drop;

endmodule
