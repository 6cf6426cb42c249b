`include "rqc_defs.vh"

// Timebase, event queues and arm stages of all lanes
//
// Each lane has a queue that releases into its arm stage up to 20 cycles
// ahead, an arm stage that decides conditions in cycle C - 10, and a merge
// stage that presents the lane inputs in cycle C - 8. Around them we keep the
// timebase, the per-lane late and unresolved counters, LATE_INFO and the
// error events. The line counts default to the full block and are lowered
// only for layout trials.
module rqc_timeline #(
    parameter XY_LINES      = `RQC_NUM_XY_LINES,
    parameter RO_LINES      = `RQC_NUM_RO_LINES,
    parameter FLUX_CHANNELS = `RQC_NUM_FLUX,
    parameter ACQ_LINES     = `RQC_NUM_ACQ_LINES,
    parameter QUEUE_DEPTH   = `RQC_QUEUE_DEPTH
) (
    input  wire                                                                clk,
    input  wire                                                                rst_n,
    input  wire                                                                core_rst_n,
    input  wire                                                                test_mode,
    // Queues
    input  wire [             (XY_LINES+RO_LINES+FLUX_CHANNELS+ACQ_LINES)-1:0] s_q_valid,
    input  wire [(XY_LINES+RO_LINES+FLUX_CHANNELS+ACQ_LINES)*`RQC_ENTRY_W-1:0] s_q_entry,
    output wire [             (XY_LINES+RO_LINES+FLUX_CHANNELS+ACQ_LINES)-1:0] s_q_ready,
    output wire [             (XY_LINES+RO_LINES+FLUX_CHANNELS+ACQ_LINES)-1:0] s_q_spare,
    output wire [             (XY_LINES+RO_LINES+FLUX_CHANNELS+ACQ_LINES)-1:0] s_q_release,
    // Time
    input  wire                                                                sync_in,
    input  wire                                                                sync_arm,
    input  wire [                                             `RQC_TIME_W-1:0] epoch,
    input  wire                                                                drained,
    output wire [                                             `RQC_TIME_W-1:0] timebase,
    output wire                                                                sync_clear_next,
    output wire                                                                sync_done_pulse,
    // Results
    input  wire [                                      `RQC_NUM_QUBITS*16-1:0] result_reg,
    // Tone lanes, by global tone
    output wire [         (XY_LINES*`RQC_XY_TONES+RO_LINES*`RQC_RO_TONES)-1:0] tone_pulse_valid,
    output wire [       (XY_LINES*`RQC_XY_TONES+RO_LINES*`RQC_RO_TONES)*2-1:0] tone_pulse_pos,
    output wire [      (XY_LINES*`RQC_XY_TONES+RO_LINES*`RQC_RO_TONES)*11-1:0] tone_pulse_start,
    output wire [      (XY_LINES*`RQC_XY_TONES+RO_LINES*`RQC_RO_TONES)*12-1:0] tone_pulse_len,
    output wire [      (XY_LINES*`RQC_XY_TONES+RO_LINES*`RQC_RO_TONES)*16-1:0] tone_pulse_amp,
    output wire [      (XY_LINES*`RQC_XY_TONES+RO_LINES*`RQC_RO_TONES)*12-1:0] tone_pulse_flat,
    output wire [         (XY_LINES*`RQC_XY_TONES+RO_LINES*`RQC_RO_TONES)-1:0] tone_phase_valid,
    output wire [      (XY_LINES*`RQC_XY_TONES+RO_LINES*`RQC_RO_TONES)*64-1:0] tone_phase_inc,
    // Flux lanes
    output wire [                                           FLUX_CHANNELS-1:0] flux_pulse_valid,
    output wire [                                         FLUX_CHANNELS*2-1:0] flux_pulse_pos,
    output wire [                                        FLUX_CHANNELS*11-1:0] flux_pulse_start,
    output wire [                                        FLUX_CHANNELS*12-1:0] flux_pulse_len,
    output wire [                                        FLUX_CHANNELS*16-1:0] flux_pulse_amp,
    output wire [                                        FLUX_CHANNELS*12-1:0] flux_pulse_flat,
    // Acquisition lanes, by readout tone
    output wire [                               (ACQ_LINES*`RQC_RO_TONES)-1:0] win_valid,
    output wire [                             (ACQ_LINES*`RQC_RO_TONES)*2-1:0] win_pos,
    output wire [                            (ACQ_LINES*`RQC_RO_TONES)*12-1:0] win_len,
    output wire [                            (ACQ_LINES*`RQC_RO_TONES)*10-1:0] win_wstart,
    output wire [                               (ACQ_LINES*`RQC_RO_TONES)-1:0] win_late,
    output wire [                               (ACQ_LINES*`RQC_RO_TONES)-1:0] win_gap,
    output wire [                               (ACQ_LINES*`RQC_RO_TONES)-1:0] win_first,
    output wire [                             (ACQ_LINES*`RQC_RO_TONES)*8-1:0] win_mask,
    output wire [                               (ACQ_LINES*`RQC_RO_TONES)-1:0] win_credit,
    output wire [                               (ACQ_LINES*`RQC_RO_TONES)-1:0] win_shot,
    output wire [                   (ACQ_LINES*`RQC_RO_TONES)*`RQC_TIME_W-1:0] win_time,
    output wire [             (ACQ_LINES*`RQC_RO_TONES)*`RQC_WIN_CYCLES_W-1:0] win_delay,
    output wire [                                               ACQ_LINES-1:0] marker_valid,
    // Power and status
    output wire [             (XY_LINES+RO_LINES+FLUX_CHANNELS+ACQ_LINES)-1:0] lane_wake_next,
    output wire [             (XY_LINES+RO_LINES+FLUX_CHANNELS+ACQ_LINES)-1:0] lane_wake,
    output wire [             (XY_LINES+RO_LINES+FLUX_CHANNELS+ACQ_LINES)-1:0] lane_start,
    output wire                                                                timeline_empty,
    output wire [                                                        52:0] late_info,
    input  wire                                                                late_clear,
    // Register bus
    input  wire                                                                rb_tl_req,
    input  wire [                                         `RQC_AXI_ADDR_W-1:0] rb_addr,
    output wire                                                                rb_tl_ack,
    output wire [                                                        63:0] rb_tl_rdata,
    // Events
    output wire [                                              `RQC_ERR_W-1:0] err_set,
    output wire                                                                err_info_pulse,
    output wire [                                                        12:0] err_info
);

  localparam LANE_RO0 = XY_LINES;
  localparam LANE_FLUX0 = XY_LINES + RO_LINES;
  localparam LANE_ACQ0 = LANE_FLUX0 + FLUX_CHANNELS;
  localparam LANES = LANE_ACQ0 + ACQ_LINES;
  localparam XY_TONE_COUNT = XY_LINES * `RQC_XY_TONES;
  localparam CYCLE_W = `RQC_TIME_W - 2;
  localparam TIME_LSB = `RQC_PAYLOAD_W;
  localparam LANE_W = 5;
  localparam SLOTS = `RQC_ARM_DEPTH;
  localparam CLASS_W = `RQC_TL_CLASS_W;
  localparam PAYLOAD_W = `RQC_TL_PAYLOAD_W;

  wire core_clear_n = rst_n & core_rst_n;

  // Timebase
  wire sync_clear_pulse;
  wire sync_ignored_pulse;
  wire [CYCLE_W-1:0] now_next;

  rqc_timebase u_timebase (
      .clk               (clk),
      .rst_n             (rst_n),
      .sync_in           (sync_in),
      .sync_arm          (sync_arm),
      .epoch             (epoch),
      .drained           (drained),
      .timebase          (timebase),
      .now_next          (now_next),
      .sync_clear_pulse  (sync_clear_pulse),
      .sync_clear_next   (sync_clear_next),
      .sync_done_pulse   (sync_done_pulse),
      .sync_ignored_pulse(sync_ignored_pulse)
  );

  wire [CYCLE_W-1:0] now_cycle = timebase[`RQC_TIME_W-1:2];
  // Upper bits of the registered timebase, for forgetting remembered times
  wire [`RQC_TIME_W-`RQC_FORGET_LSB-1:0] now_high = timebase[`RQC_TIME_W-1:`RQC_FORGET_LSB];

  // Per-lane results
  wire [LANES-1:0] queue_idle;
  wire [LANES-1:0] arm_idle;
  wire [LANES-1:0] late_event;
  wire [`RQC_TIME_W*LANES-1:0] late_time;
  wire [4*LANES-1:0] late_inc;
  wire [4*LANES-1:0] unresolved_count;
  wire [4*LANES-1:0] unresolved_qubit;
  wire [LANES-1:0] replaced_event;
  wire [4*LANES-1:0] replaced_qubit;
  wire [LANES-1:0] gap_event;
  wire [4*LANES-1:0] gap_qubit;

  genvar n;
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane

      localparam IS_XY = n < LANE_RO0;
      localparam IS_RO = (n >= LANE_RO0) && (n < LANE_FLUX0);
      localparam IS_FLUX = (n >= LANE_FLUX0) && (n < LANE_ACQ0);
      localparam TONES = IS_XY ? `RQC_XY_TONES : IS_FLUX ? 1 : `RQC_RO_TONES;
      localparam KIND = IS_FLUX ? 1 : (IS_XY || IS_RO) ? 0 : 2;
      localparam QUBIT_BASE = IS_XY ? `RQC_XY_TONES * n :
                              IS_RO ? `RQC_RO_TONES * (n - LANE_RO0) :
                              IS_FLUX ? n - LANE_FLUX0 :
                                        `RQC_RO_TONES * (n - LANE_ACQ0);
      localparam [3:0] QUBIT_FIRST = QUBIT_BASE[3:0];
      localparam LANE_PAYLOAD_W = KIND == 2 ? `RQC_TL_ACQ_PAYLOAD_W : PAYLOAD_W;

      // Queue
      wire                    rel_valid;
      wire [`RQC_ENTRY_W-1:0] rel_entry;
      wire [             3:0] rel_wait;
      wire                    rel_late;
      wire                    arm_room;

      rqc_event_queue #(
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk       (clk),
          .core_rst_n(core_clear_n),
          .test_mode (test_mode),
          .sync_clear(sync_clear_pulse),
          .s_valid   (s_q_valid[n]),
          .s_entry   (s_q_entry[n*`RQC_ENTRY_W+:`RQC_ENTRY_W]),
          .s_ready   (s_q_ready[n]),
          .s_spare   (s_q_spare[n]),
          .now_next  (now_next),
          .now_high  (now_high),
          .arm_room  (arm_room),
          .rel_valid (rel_valid),
          .rel_entry (rel_entry),
          .rel_wait  (rel_wait),
          .rel_late  (rel_late),
          .idle_next (queue_idle[n])
      );

      assign s_q_release[n] = rel_valid;

      // Late events: one late at release, and windows held in the arm stage
      // past their entry cycle, which the merge stage reports two cycles
      // after they leave. A held window is older in queue order than the
      // entry released with its report, so LATE_INFO takes it first.
      wire                   release_late = rel_valid & rel_late;
      wire [            3:0] held_count;
      wire [`RQC_TIME_W-1:0] held_time;

      assign late_event[n] = release_late | (held_count != 4'd0);
      assign late_time[n*`RQC_TIME_W+:`RQC_TIME_W] = (held_count != 4'd0) ? held_time :
          rel_entry[`RQC_ENTRY_W-1:TIME_LSB];
      assign late_inc[n*4+:4] = held_count + {3'd0, release_late};

      // Slot copy, with the window's gap, shot and time on acquisition lanes
      wire [LANE_PAYLOAD_W-1:0] rel_store;

      if (KIND == 2) begin : g_acq_release
        rqc_window_release u_release (
            .clk       (clk),
            .core_rst_n(core_clear_n),
            .test_mode (test_mode),
            .sync_clear(sync_clear_pulse),
            .now_high  (now_high),
            .rel_valid (rel_valid),
            .rel_type  (rel_entry[`RQC_EV_TYPE]),
            .rel_tones (rel_entry[`RQC_EV_TONES]),
            .rel_time  (rel_entry[`RQC_ENTRY_W-1:TIME_LSB]),
            .rel_window(rel_entry[`RQC_EV_WIN_CREDIT:0]),
            .rel_store (rel_store)
        );
      end else begin : g_release
        assign rel_store = rel_entry[LANE_PAYLOAD_W-1:0];
      end

      // Arm stage
      wire [       SLOTS*CLASS_W-1:0] grp_class;
      wire [         SLOTS*TONES-1:0] grp_pass;
      wire [             SLOTS*2-1:0] grp_pos;
      wire [SLOTS*LANE_PAYLOAD_W-1:0] grp_payload;
      wire [                     3:0] grp_unresolved_count;
      wire [                     3:0] grp_unresolved_qubit;

      rqc_arm_stage #(
          .TONES     (TONES),
          .KIND      (KIND),
          .QUBIT_BASE(QUBIT_BASE),
          .PAYLOAD_W (LANE_PAYLOAD_W)
      ) u_arm (
          .clk                 (clk),
          .core_rst_n          (core_clear_n),
          .test_mode           (test_mode),
          .rel_valid           (rel_valid),
          .rel_payload         (rel_entry[`RQC_PAYLOAD_W-1:0]),
          .rel_store           (rel_store),
          .rel_pos             (rel_entry[TIME_LSB+1:TIME_LSB]),
          .rel_wait            (rel_wait),
          .rel_late            (rel_late),
          .arm_room            (arm_room),
          .result_reg          (result_reg),
          .grp_class           (grp_class),
          .grp_pass            (grp_pass),
          .grp_pos             (grp_pos),
          .grp_payload         (grp_payload),
          .grp_unresolved_count(grp_unresolved_count),
          .grp_unresolved_qubit(grp_unresolved_qubit),
          .idle_next           (arm_idle[n])
      );

      // Wake and start flags, registered with the lane inputs
      // The power manager registers the wake itself from lane_wake_next, so
      // its gate enables start at its own flops.
      reg     presents;
      reg     starts;
      reg     lane_wake_reg;
      reg     lane_start_reg;
      integer g;
      always @(*) begin
        presents = 1'b0;
        starts   = 1'b0;
        for (g = 0; g < SLOTS; g = g + 1) begin
          case (grp_class[g*CLASS_W+:CLASS_W])
            `RQC_TL_CLASS_PULSE: begin
              presents = presents | (|grp_pass[g*TONES+:TONES]);
              starts   = starts | (|grp_pass[g*TONES+:TONES]);
            end
            `RQC_TL_CLASS_PHASE: presents = presents | (|grp_pass[g*TONES+:TONES]);
            `RQC_TL_CLASS_WINDOW, `RQC_TL_CLASS_LATE_WIN: begin
              presents = presents | (|grp_pass[g*TONES+:TONES]);
              starts   = starts | (|grp_pass[g*TONES+:TONES]);
            end
            `RQC_TL_CLASS_MARKER: presents = 1'b1;
            default: ;
          endcase
        end
      end

      // Unresolved events, one cycle on to line up with the merge outputs
      reg [3:0] unresolved_count_reg;
      reg [3:0] unresolved_qubit_reg;

      always @(posedge clk) begin
        if (!core_clear_n) begin
          lane_wake_reg        <= 1'b0;
          lane_start_reg       <= 1'b0;
          unresolved_count_reg <= 4'd0;
          unresolved_qubit_reg <= 4'd0;
        end else begin
          lane_wake_reg        <= presents;
          lane_start_reg       <= starts;
          unresolved_count_reg <= grp_unresolved_count;
          unresolved_qubit_reg <= grp_unresolved_qubit;
        end
      end

      assign lane_wake_next[n]        = presents;
      assign lane_wake[n]             = lane_wake_reg;
      assign lane_start[n]            = lane_start_reg;
      assign unresolved_count[n*4+:4] = unresolved_count_reg;
      assign unresolved_qubit[n*4+:4] = unresolved_qubit_reg;

      // Merge and present
      if (KIND == 2) begin : g_acq

        wire [2:0] gap_tone;
        wire [2:0] late_tone;

        rqc_window_merge #(
            .TONES(TONES)
        ) u_window (
            .clk         (clk),
            .core_rst_n  (core_clear_n),
            .test_mode   (test_mode),
            .now_cycle   (now_cycle),
            .grp_class   (grp_class),
            .grp_pass    (grp_pass),
            .grp_pos     (grp_pos),
            .grp_payload (grp_payload),
            .win_valid   (win_valid[QUBIT_BASE+:TONES]),
            .win_pos     (win_pos[QUBIT_BASE*2+:TONES*2]),
            .win_len     (win_len[QUBIT_BASE*12+:TONES*12]),
            .win_wstart  (win_wstart[QUBIT_BASE*10+:TONES*10]),
            .win_late    (win_late[QUBIT_BASE+:TONES]),
            .win_gap     (win_gap[QUBIT_BASE+:TONES]),
            .win_first   (win_first[QUBIT_BASE+:TONES]),
            .win_mask    (win_mask[QUBIT_BASE*8+:TONES*8]),
            .win_credit  (win_credit[QUBIT_BASE+:TONES]),
            .win_shot    (win_shot[QUBIT_BASE+:TONES]),
            .win_time    (win_time[QUBIT_BASE*`RQC_TIME_W+:TONES*`RQC_TIME_W]),
            .win_delay   (win_delay[QUBIT_BASE*`RQC_WIN_CYCLES_W+:TONES*`RQC_WIN_CYCLES_W]),
            .marker_valid(marker_valid[n-LANE_ACQ0]),
            .gap_pulse   (gap_event[n]),
            .gap_tone    (gap_tone),
            .late_count  (held_count),
            .late_tone   (late_tone)
        );

        assign gap_qubit[n*4+:4] = QUBIT_FIRST + {1'b0, gap_tone};

        // Queued time of the oldest held window
        reg     [`RQC_TIME_W-1:0] held_pick;
        integer                   h;
        always @(*) begin
          held_pick = {`RQC_TIME_W{1'b0}};
          for (h = 0; h < TONES; h = h + 1) begin
            if (late_tone == h[2:0]) begin
              held_pick = win_time[(QUBIT_BASE+h)*`RQC_TIME_W+:`RQC_TIME_W];
            end
          end
        end

        assign held_time = held_pick;
        assign replaced_event[n] = 1'b0;
        assign replaced_qubit[n*4+:4] = 4'd0;

      end else begin : g_pulse

        wire [2:0] replaced_tone;

        if (KIND == 1) begin : g_flux

          localparam CHANNEL = n - LANE_FLUX0;

          rqc_pulse_merge #(
              .TONES(1)
          ) u_pulse (
              .clk           (clk),
              .core_rst_n    (core_clear_n),
              .test_mode     (test_mode),
              .grp_class     (grp_class),
              .grp_pass      (grp_pass),
              .grp_pos       (grp_pos),
              .grp_payload   (grp_payload),
              .pulse_valid   (flux_pulse_valid[CHANNEL]),
              .pulse_pos     (flux_pulse_pos[CHANNEL*2+:2]),
              .pulse_start   (flux_pulse_start[CHANNEL*11+:11]),
              .pulse_len     (flux_pulse_len[CHANNEL*12+:12]),
              .pulse_amp     (flux_pulse_amp[CHANNEL*16+:16]),
              .pulse_flat    (flux_pulse_flat[CHANNEL*12+:12]),
              .replaced_pulse(replaced_event[n]),
              .replaced_tone (replaced_tone)
          );

        end else begin : g_tone

          localparam TONE0 = IS_XY ? `RQC_XY_TONES * n :
                                     XY_TONE_COUNT + `RQC_RO_TONES * (n - LANE_RO0);

          rqc_pulse_merge #(
              .TONES(TONES)
          ) u_pulse (
              .clk           (clk),
              .core_rst_n    (core_clear_n),
              .test_mode     (test_mode),
              .grp_class     (grp_class),
              .grp_pass      (grp_pass),
              .grp_pos       (grp_pos),
              .grp_payload   (grp_payload),
              .pulse_valid   (tone_pulse_valid[TONE0+:TONES]),
              .pulse_pos     (tone_pulse_pos[TONE0*2+:TONES*2]),
              .pulse_start   (tone_pulse_start[TONE0*11+:TONES*11]),
              .pulse_len     (tone_pulse_len[TONE0*12+:TONES*12]),
              .pulse_amp     (tone_pulse_amp[TONE0*16+:TONES*16]),
              .pulse_flat    (tone_pulse_flat[TONE0*12+:TONES*12]),
              .replaced_pulse(replaced_event[n]),
              .replaced_tone (replaced_tone)
          );

          rqc_phase_merge #(
              .TONES(TONES)
          ) u_phase (
              .clk        (clk),
              .core_rst_n (core_clear_n),
              .test_mode  (test_mode),
              .grp_class  (grp_class),
              .grp_pass   (grp_pass),
              .grp_pos    (grp_pos),
              .grp_payload(grp_payload),
              .phase_valid(tone_phase_valid[TONE0+:TONES]),
              .phase_inc  (tone_phase_inc[TONE0*64+:TONES*64])
          );

        end

        assign replaced_qubit[n*4+:4] = QUBIT_FIRST + {1'b0, replaced_tone};
        assign gap_event[n] = 1'b0;
        assign gap_qubit[n*4+:4] = 4'd0;
        assign held_count = 4'd0;
        assign held_time = {`RQC_TIME_W{1'b0}};

      end

    end
  endgenerate

  // Drain status
  // The lane registers of this cycle still count, so timeline_empty rises
  // only once the lanes hold the last event and report busy themselves.
  reg timeline_empty_reg;
  always @(posedge clk) begin
    if (!core_clear_n) begin
      timeline_empty_reg <= 1'b1;
    end else begin
      timeline_empty_reg <= &queue_idle & &arm_idle & ~|lane_wake;
    end
  end

  assign timeline_empty = timeline_empty_reg;

  // Late and unresolved counters
  rqc_lane_counters #(
      .LANES(LANES),
      .INC_W(4),
      .BASE (`RQC_CSR_LANE_CNT)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .low_inc  (late_inc),
      .high_inc (unresolved_count),
      .rb_req   (rb_tl_req),
      .rb_addr  (rb_addr),
      .rb_ack   (rb_tl_ack),
      .rb_rdata (rb_tl_rdata)
  );

  // First late event, lowest lane first
  reg [LANE_W-1:0] late_lane;
  reg [`RQC_TIME_W-1:0] late_when;
  integer m;
  always @(*) begin
    late_lane = {LANE_W{1'b0}};
    late_when = {`RQC_TIME_W{1'b0}};
    for (m = LANES - 1; m >= 0; m = m - 1) begin
      if (late_event[m]) begin
        late_lane = m[LANE_W-1:0];
        late_when = late_time[m*`RQC_TIME_W+:`RQC_TIME_W];
      end
    end
  end

  // LATE_INFO is decided a cycle after the event, in step with the ERR.LATE
  // pulse, because a clear written in that cycle must re-arm it for this event
  reg [52:0] late_next_reg;
  always @(posedge clk) begin
    if (|late_event) begin
      late_next_reg <= {late_lane, late_when};
    end
  end

  // Error info, lowest lane first, then unresolved, replaced, gap
  reg              info_any;
  reg [LANE_W-1:0] info_lane;
  reg [       3:0] info_qubit;
  always @(*) begin
    info_any   = 1'b0;
    info_lane  = {LANE_W{1'b0}};
    info_qubit = 4'd0;
    for (m = LANES - 1; m >= 0; m = m - 1) begin
      if (unresolved_count[m*4+:4] != 4'd0) begin
        info_any   = 1'b1;
        info_lane  = m[LANE_W-1:0];
        info_qubit = unresolved_qubit[m*4+:4];
      end else if (replaced_event[m]) begin
        info_any   = 1'b1;
        info_lane  = m[LANE_W-1:0];
        info_qubit = replaced_qubit[m*4+:4];
      end else if (gap_event[m]) begin
        info_any   = 1'b1;
        info_lane  = m[LANE_W-1:0];
        info_qubit = gap_qubit[m*4+:4];
      end
    end
  end

  reg        late_set_reg;
  reg        unresolved_set_reg;
  reg        replaced_set_reg;
  reg        gap_set_reg;
  reg        info_pulse_reg;
  reg [12:0] info_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      late_set_reg       <= 1'b0;
      unresolved_set_reg <= 1'b0;
      replaced_set_reg   <= 1'b0;
      gap_set_reg        <= 1'b0;
      info_pulse_reg     <= 1'b0;
      info_reg           <= 13'd0;
    end else begin
      late_set_reg       <= |late_event;
      unresolved_set_reg <= |unresolved_count;
      replaced_set_reg   <= |replaced_event;
      gap_set_reg        <= |gap_event;
      info_pulse_reg     <= info_any;
      if (info_any) begin
        info_reg <= {info_lane, 4'd0, info_qubit};
      end
    end
  end

  reg        late_held_reg;
  reg [52:0] late_info_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      late_held_reg <= 1'b0;
      late_info_reg <= 53'd0;
    end else if (late_set_reg && (!late_held_reg || late_clear)) begin
      late_held_reg <= 1'b1;
      late_info_reg <= late_next_reg;
    end else if (late_clear) begin
      late_held_reg <= 1'b0;
    end
  end

  assign late_info = late_info_reg;

  // SYNC_DONE reaches the host port on sync_done_pulse alone, so its bit
  // stays clear here
  reg [`RQC_ERR_W-1:0] err_bits;
  always @(*) begin
    err_bits                        = {`RQC_ERR_W{1'b0}};
    err_bits[`RQC_ERR_LATE]         = late_set_reg;
    err_bits[`RQC_ERR_UNRESOLVED]   = unresolved_set_reg;
    err_bits[`RQC_ERR_REPLACED]     = replaced_set_reg;
    err_bits[`RQC_ERR_WINDOW_GAP]   = gap_set_reg;
    err_bits[`RQC_ERR_SYNC_IGNORED] = sync_ignored_pulse;
  end

  assign err_set        = err_bits;
  assign err_info_pulse = info_pulse_reg;
  assign err_info       = info_reg;

endmodule
