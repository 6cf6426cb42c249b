`include "rqc_defs.vh"

// Proof harness for the clock gates of an acquisition lane: the window
// release's gap limits and shot parity, and the window merge's fields
module rqc_gate_window_formal (
    input logic                                            clk,
    input logic                                            core_rst_n,
    input logic                                            test_mode,
    // Window release
    input logic                                            sync_clear,
    input logic [         `RQC_TIME_W-`RQC_FORGET_LSB-1:0] now_high,
    input logic                                            rel_valid,
    input logic [                                     1:0] rel_type,
    input logic [                       `RQC_RO_TONES-1:0] rel_tones,
    input logic [                         `RQC_TIME_W-1:0] rel_time,
    input logic [                    `RQC_EV_WIN_CREDIT:0] rel_window,
    // Window merge
    input logic [                         `RQC_TIME_W-3:0] now_cycle,
    input logic [      `RQC_ARM_DEPTH*`RQC_TL_CLASS_W-1:0] grp_class,
    input logic [                    `RQC_ARM_DEPTH*8-1:0] grp_pass,
    input logic [                    `RQC_ARM_DEPTH*2-1:0] grp_pos,
    input logic [`RQC_ARM_DEPTH*`RQC_TL_ACQ_PAYLOAD_W-1:0] grp_payload
);

  localparam int TONES = `RQC_RO_TONES;
  localparam int TIME_W = `RQC_TIME_W;
  localparam int CYCLE_W = `RQC_TIME_W - 2;
  localparam int DELAY_W = `RQC_WIN_CYCLES_W;
  localparam int LIMITS_W = TONES * TIME_W + TONES + 1;
  localparam int FIELD_W = 2 + 12 + 10 + 1 + 1 + 8 + 1 + 1 + TIME_W + DELAY_W;

  // Units under proof
  // verilator lint_off UNUSEDSIGNAL
  logic [`RQC_TL_ACQ_PAYLOAD_W-1:0] rel_store;
  logic [                TONES-1:0] win_valid;
  logic [                TONES-1:0] win_gap;
  logic                             marker_valid;
  logic                             gap_pulse;
  logic [                      2:0] gap_tone;
  logic [                      3:0] late_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [                      2:0] late_tone;
  logic [              TONES*2-1:0] win_pos;
  logic [             TONES*12-1:0] win_len;
  logic [             TONES*10-1:0] win_wstart;
  logic [                TONES-1:0] win_late;
  logic [                TONES-1:0] win_first;
  logic [              TONES*8-1:0] win_mask;
  logic [                TONES-1:0] win_credit;
  logic [                TONES-1:0] win_shot;
  logic [         TONES*TIME_W-1:0] win_time;
  logic [        TONES*DELAY_W-1:0] win_delay;

  rqc_window_release u_release (
      .clk       (clk),
      .core_rst_n(core_rst_n),
      .test_mode (test_mode),
      .sync_clear(sync_clear),
      .now_high  (now_high),
      .rel_valid (rel_valid),
      .rel_type  (rel_type),
      .rel_tones (rel_tones),
      .rel_time  (rel_time),
      .rel_window(rel_window),
      .rel_store (rel_store)
  );

  rqc_window_merge #(
      .TONES(TONES)
  ) u_window (
      .clk         (clk),
      .core_rst_n  (core_rst_n),
      .test_mode   (test_mode),
      .now_cycle   (now_cycle),
      .grp_class   (grp_class),
      .grp_pass    (grp_pass),
      .grp_pos     (grp_pos),
      .grp_payload (grp_payload),
      .win_valid   (win_valid),
      .win_pos     (win_pos),
      .win_len     (win_len),
      .win_wstart  (win_wstart),
      .win_late    (win_late),
      .win_gap     (win_gap),
      .win_first   (win_first),
      .win_mask    (win_mask),
      .win_credit  (win_credit),
      .win_shot    (win_shot),
      .win_time    (win_time),
      .win_delay   (win_delay),
      .marker_valid(marker_valid),
      .gap_pulse   (gap_pulse),
      .gap_tone    (gap_tone),
      .late_count  (late_count),
      .late_tone   (late_tone)
  );

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!core_rst_n);
  end

  // Everything behind each gate
  // The clock-gate cell of this proof passes every edge, so a register whose
  // gate was shut must come out of that edge unchanged by itself.
  wire [LIMITS_W-1:0] limits = {
    u_release.limit_valid_reg,
    u_release.limit_reg[7],
    u_release.limit_reg[6],
    u_release.limit_reg[5],
    u_release.limit_reg[4],
    u_release.limit_reg[3],
    u_release.limit_reg[2],
    u_release.limit_reg[1],
    u_release.limit_reg[0],
    u_release.shot_reg
  };

  logic [TONES*FIELD_W-1:0] tone_fields;
  logic [TONES*FIELD_W-1:0] decided_fields;

  for (genvar t = 0; t < TONES; t++) begin : g_fields
    assign tone_fields[t*FIELD_W+:FIELD_W] = {
      win_pos[t*2+:2],
      win_len[t*12+:12],
      win_wstart[t*10+:10],
      win_late[t],
      win_first[t],
      win_mask[t*8+:8],
      win_credit[t],
      win_shot[t],
      win_time[t*TIME_W+:TIME_W],
      win_delay[t*DELAY_W+:DELAY_W]
    };
    assign decided_fields[t*FIELD_W+:FIELD_W] = {
      u_window.pos[t*2+:2],
      u_window.len[t*12+:12],
      u_window.wstart[t*10+:10],
      u_window.late[t],
      u_window.first[t],
      u_window.mask[t*8+:8],
      u_window.credit[t],
      u_window.shot[t],
      u_window.cycle[t*CYCLE_W+:CYCLE_W],
      u_window.pos[t*2+:2],
      u_window.delay[t*DELAY_W+:DELAY_W]
    };
  end

  // Tones whose limit the timebase has left far behind: its bits 47:32 run 2
  // to 2^15 - 1 ahead of the limit's. The timebase is free here, so any
  // limit may be forgotten in any cycle.
  logic [TONES-1:0] far_behind;
  logic [TONES-1:0] own_window;

  for (genvar t = 0; t < TONES; t++) begin : g_forget
    wire [15:0] age = now_high - u_release.limit_reg[t][TIME_W-1:`RQC_FORGET_LSB];
    assign far_behind[t] = u_release.limit_valid_reg[t] && age >= 16'd2 && age < 16'h8000;
    assign own_window[t] = rel_valid && rel_type == `RQC_EV_WINDOW && rel_tones[t];
  end

  logic [TONES-1:0] forgotten_reg;

  always @(posedge clk) begin
    forgotten_reg <= far_behind & ~own_window & {TONES{core_rst_n && !sync_clear}};
  end

  logic limits_pass_reg;
  logic fields_pass_reg;
  logic [LIMITS_W-1:0] limits_reg;
  logic [TONES*FIELD_W-1:0] tone_fields_reg;
  logic [TONES*FIELD_W-1:0] decided_fields_reg;
  logic limit_seen_reg;
  logic [2:0] late_tone_reg;

  always @(posedge clk) begin
    limits_pass_reg    <= u_release.limit_en || test_mode;
    fields_pass_reg    <= u_window.fields_en || test_mode;
    limits_reg         <= limits;
    tone_fields_reg    <= tone_fields;
    decided_fields_reg <= decided_fields;
    limit_seen_reg     <= started_reg && u_release.limit_reg[0] != '0;
    late_tone_reg      <= late_tone;
  end

  // Properties
  always @(posedge clk) begin
    if (started_reg) begin
      a_release_load :
      assert (!(|u_release.raise || u_release.is_marker || sync_clear) || u_release.limit_en);
      a_release_forget : assert (far_behind == '0 || u_release.limit_en);
      a_release_forgotten : assert ((u_release.limit_valid_reg & forgotten_reg) == '0);
      a_release_reset : assert (core_rst_n || u_release.limit_en);
      a_release_held : assert (limits_pass_reg || limits == limits_reg);
      a_window_load : assert (!(|u_window.valid) || u_window.fields_en);
      a_window_held :
      assert (fields_pass_reg || (tone_fields == tone_fields_reg && late_tone == late_tone_reg));

      c_release_shut : cover (core_rst_n && !test_mode && !u_release.limit_en && limit_seen_reg);
      c_release_sync : cover (core_rst_n && sync_clear && !rel_valid && limit_seen_reg);
      c_release_forget : cover (core_rst_n && far_behind != '0 && !rel_valid && !sync_clear);
      c_window_shut : cover (core_rst_n && !test_mode && !u_window.fields_en && |win_valid);
    end
  end

  // A tone presented with its valid bit shows the fields decided in the cycle
  // before. The fields load only under their own enable, so this is what
  // fails for an enable that misses a window, where the held check cannot.
  for (genvar t = 0; t < TONES; t++) begin : g_current
    always @(posedge clk) begin
      if (started_reg) begin
        a_window_current :
        assert (!win_valid[t] ||
                tone_fields[t*FIELD_W+:FIELD_W] == decided_fields_reg[t*FIELD_W+:FIELD_W]);
      end
    end
  end

endmodule
