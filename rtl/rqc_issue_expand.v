// Operation expansion into queue events
//
// We hold one looked-up operation and walk its steps: phase updates first,
// then pulses and windows, with own-qubit conditionals split by expected
// sequence number. Windows are never conditional and go out whole in the
// first pulse step, because a muted window would leave a measurement counted
// that never completes. Each step is registered into an output stage that writes
// all of its queues in one cycle, only when every one of them is ready.
`include "rqc_defs.vh"

module rqc_issue_expand (
    input wire clk,
    input wire rst,
    input wire test_mode,
    input wire copy_busy,

    // Looked-up operation
    input  wire                                  s_valid,
    output wire                                  s_ready,
    input  wire                                  s_marker,
    input  wire [           `RQC_NUM_QUBITS-1:0] s_mask,
    input  wire [               `RQC_TIME_W-1:0] s_time,
    input  wire                                  s_cond_en,
    input  wire                                  s_cond_own,
    input  wire                                  s_cond_pol,
    input  wire [                           3:0] s_cond_qubit,
    input  wire [                           1:0] s_cond_set,
    input  wire [                           4:0] s_enables,
    input  wire [                          15:0] s_xy_phase,
    input  wire [                          50:0] s_xy_pulse,
    input  wire [                          50:0] s_flux_pulse,
    input  wire [                          50:0] s_ro_pulse,
    input  wire [                          11:0] s_acq_len,
    input  wire [                           9:0] s_acq_wstart,
    input  wire [                           9:0] s_acq_delay,
    input  wire [`RQC_NUM_QUBITS*`RQC_SEQ_W-1:0] s_counts,

    // Queues
    output wire [             `RQC_NUM_LANES-1:0] m_q_valid,
    output wire [`RQC_NUM_LANES*`RQC_ENTRY_W-1:0] m_q_entry,
    input  wire [             `RQC_NUM_LANES-1:0] m_q_ready,
    input  wire [             `RQC_NUM_LANES-1:0] m_q_spare,
    input  wire [             `RQC_NUM_LANES-1:0] m_q_release,

    // Record credits
    input  wire [5:0] credits_free,
    output wire [1:0] credit_take,
    output wire       record_drop,

    output wire busy
);

  localparam NQ = `RQC_NUM_QUBITS;
  localparam SW = `RQC_SEQ_W;
  localparam DATA_W = 51;
  localparam ACQ_DATA_W = 22;
  localparam [11:0] MIN_WINDOW_LEN = 12'd31;

  localparam EN_XY_PULSE = `RQC_OP_XY_PULSE_EN;
  localparam EN_XY_PHASE = `RQC_OP_XY_PHASE_EN;
  localparam EN_FLUX = `RQC_OP_FLUX_EN;
  localparam EN_RO = `RQC_OP_RO_EN;
  localparam EN_ACQ = `RQC_OP_ACQ_EN;

  localparam LANE_XY0 = `RQC_LANE_XY0;
  localparam LANE_RO0 = `RQC_LANE_RO0;
  localparam LANE_FLUX0 = `RQC_LANE_FLUX0;
  localparam LANE_ACQ0 = `RQC_LANE_ACQ0;

  genvar g;

  // ---------------------------------------------------------------- Operation stage

  reg s2_valid_reg;
  reg s2_marker_reg;
  reg [NQ-1:0] s2_mask_reg;
  reg [`RQC_TIME_W-1:0] s2_time_reg;
  reg [10:0] s2_win_low_reg;
  reg s2_cond_en_reg;
  reg s2_cond_own_reg;
  reg s2_cond_pol_reg;
  reg [3:0] s2_cond_qubit_reg;
  reg [1:0] s2_cond_set_reg;
  reg [SW-1:0] s2_named_seq_reg;
  reg [NQ*SW-1:0] s2_seq_reg;
  reg [4:0] s2_enables_reg;
  reg [15:0] s2_xy_phase_reg;
  reg [DATA_W-1:0] s2_xy_pulse_reg;
  reg [DATA_W-1:0] s2_flux_pulse_reg;
  reg [DATA_W-1:0] s2_ro_pulse_reg;
  reg [11:0] s2_acq_len_reg;
  reg [9:0] s2_acq_wstart_reg;

  // Step state
  reg s2_phase_mode_reg;
  reg [NQ-1:0] s2_xy_left_reg;
  reg [NQ-1:0] s2_feed_left_reg;
  reg s2_flux_left_reg;
  reg s2_acq_left_reg;

  // Output stage
  reg s3_valid_reg;
  reg [`RQC_NUM_LANES-1:0] s3_lanes_reg;
  reg [`RQC_TIME_W-1:0] s3_time_reg;
  reg [`RQC_TIME_W-1:0] s3_acq_time_reg;
  reg s3_xy_phase_reg;
  reg [DATA_W-1:0] s3_xy_data_reg;
  reg [DATA_W-1:0] s3_ro_data_reg;
  reg [DATA_W-1:0] s3_flux_data_reg;
  reg s3_acq_marker_reg;
  reg [ACQ_DATA_W-1:0] s3_acq_data_reg;
  reg [6:0] s3_cond_reg;
  reg [1:0] s3_cond_set_reg;
  reg [NQ-1:0] s3_xy_tones_reg;
  reg [NQ-1:0] s3_feed_tones_reg;
  reg [NQ-1:0] s3_acq_tones_reg;
  reg [`RQC_NUM_XY_LINES*SW-1:0] s3_xy_seq_reg;
  reg [`RQC_NUM_RO_LINES*SW-1:0] s3_feed_seq_reg;
  reg [NQ*SW-1:0] s3_flux_seq_reg;

  // ---------------------------------------------------------------- Step groups

  wire own = s2_cond_en_reg && s2_cond_own_reg;
  wire [NQ-1:0] xy_group;
  wire [NQ-1:0] feed_group;
  wire [`RQC_NUM_XY_LINES*SW-1:0] xy_group_seq;
  wire [`RQC_NUM_RO_LINES*SW-1:0] feed_group_seq;

  generate
    for (g = 0; g < `RQC_NUM_XY_LINES; g = g + 1) begin : g_xy_group
      rqc_issue_group #(
          .TONES(`RQC_XY_TONES)
      ) u_group (
          .remaining(s2_xy_left_reg[g*`RQC_XY_TONES+:`RQC_XY_TONES]),
          .own      (own),
          .seq      (s2_seq_reg[g*`RQC_XY_TONES*SW+:`RQC_XY_TONES*SW]),
          .group    (xy_group[g*`RQC_XY_TONES+:`RQC_XY_TONES]),
          .group_seq(xy_group_seq[g*SW+:SW])
      );
    end
    for (g = 0; g < `RQC_NUM_RO_LINES; g = g + 1) begin : g_feed_group
      rqc_issue_group #(
          .TONES(`RQC_RO_TONES)
      ) u_group (
          .remaining(s2_feed_left_reg[g*`RQC_RO_TONES+:`RQC_RO_TONES]),
          .own      (own),
          .seq      (s2_seq_reg[g*`RQC_RO_TONES*SW+:`RQC_RO_TONES*SW]),
          .group    (feed_group[g*`RQC_RO_TONES+:`RQC_RO_TONES]),
          .group_seq(feed_group_seq[g*SW+:SW])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- Step lanes

  wire pulse_mode = !s2_phase_mode_reg && !s2_marker_reg;
  wire [NQ-1:0] xy_left_next = s2_xy_left_reg & ~xy_group;
  wire [NQ-1:0] feed_left_next = pulse_mode ? (s2_feed_left_reg & ~feed_group) : s2_feed_left_reg;
  wire phase_done = (xy_left_next == {NQ{1'b0}});

  reg [`RQC_NUM_LANES-1:0] step_lanes;
  integer l;

  always @(*) begin
    step_lanes = {`RQC_NUM_LANES{1'b0}};
    if (s2_marker_reg) begin
      for (l = 0; l < `RQC_NUM_ACQ_LINES; l = l + 1) begin
        step_lanes[LANE_ACQ0+l] = 1'b1;
      end
    end else begin
      for (l = 0; l < `RQC_NUM_XY_LINES; l = l + 1) begin
        step_lanes[LANE_XY0+l] = (xy_group[l*`RQC_XY_TONES+:`RQC_XY_TONES] != 0);
      end
      if (pulse_mode) begin
        for (l = 0; l < `RQC_NUM_RO_LINES; l = l + 1) begin
          step_lanes[LANE_RO0+l] = (feed_group[l*`RQC_RO_TONES+:`RQC_RO_TONES] != 0);
          step_lanes[LANE_ACQ0+l] = s2_acq_left_reg &&
              (s2_mask_reg[l*`RQC_RO_TONES+:`RQC_RO_TONES] != 0);
        end
        for (l = 0; l < `RQC_NUM_FLUX; l = l + 1) begin
          step_lanes[LANE_FLUX0+l] = s2_flux_left_reg && s2_mask_reg[l];
        end
      end
    end
  end

  wire step_emits = (step_lanes != {`RQC_NUM_LANES{1'b0}});
  wire step_last = s2_marker_reg ||
      (s2_phase_mode_reg ? (phase_done && !s2_enables_reg[EN_XY_PULSE] &&
                            (s2_feed_left_reg == {NQ{1'b0}}) && !s2_flux_left_reg &&
                            !s2_acq_left_reg)
                         : ((xy_left_next == {NQ{1'b0}}) && (feed_left_next == {NQ{1'b0}})));

  // ---------------------------------------------------------------- Handshakes

  // Our own copy of each queue's ready, so the write decision starts at a
  // register here and not at the timeline's. A queue is ready next cycle if
  // it releases an entry now, has two entries or more free, or is ready and
  // takes no write from us. That is exactly the queue's own next ready, and
  // both leave reset low.
  reg [`RQC_NUM_LANES-1:0] queue_ready_reg;

  always @(posedge clk) begin
    if (rst) begin
      queue_ready_reg <= {`RQC_NUM_LANES{1'b0}};
    end else begin
      queue_ready_reg <= m_q_release | m_q_spare | (m_q_ready & ~m_q_valid);
    end
  end

  wire s3_fire = s3_valid_reg && !copy_busy && ((s3_lanes_reg & ~queue_ready_reg) == 0);
  wire s3_free = !s3_valid_reg || s3_fire;
  wire s2_step = s2_valid_reg && !copy_busy && (!step_emits || s3_free);
  wire s2_load = s_valid && s_ready;

  assign s_ready = !s2_valid_reg || (s2_step && step_last);

  // ---------------------------------------------------------------- Operation load

  wire s_nonempty = (s_mask != {NQ{1'b0}});
  wire s_phase = s_enables[EN_XY_PHASE] && s_nonempty;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else if (s2_load) begin
      s2_valid_reg <= 1'b1;
    end else if (s2_step && step_last) begin
      s2_valid_reg <= 1'b0;
    end
  end

  // Stage data clocks
  // The operation stage's fields change only on a load or a step, and the
  // output stage's only on a step, so each gate opens while its input stage
  // holds or is offered an operation.
  wire operation_en = s_valid || s2_valid_reg;
  wire output_en = s2_valid_reg;
  wire operation_clk;
  wire output_clk;

  rqc_clock_gate u_operation_gate (
      .clk    (clk),
      .en     (operation_en),
      .test_en(test_mode),
      .gclk   (operation_clk)
  );

  rqc_clock_gate u_output_gate (
      .clk    (clk),
      .en     (output_en),
      .test_en(test_mode),
      .gclk   (output_clk)
  );

  always @(posedge operation_clk) begin
    if (s2_load) begin
      s2_marker_reg <= s_marker;
      s2_mask_reg <= s_mask;
      s2_time_reg <= s_time;
      s2_win_low_reg <= {1'b0, s_time[9:0]} + {1'b0, s_acq_delay};
      s2_cond_en_reg <= s_cond_en;
      s2_cond_own_reg <= s_cond_en && s_cond_own;
      s2_cond_pol_reg <= s_cond_en && s_cond_pol;
      s2_cond_qubit_reg <= s_cond_en ? s_cond_qubit : 4'd0;
      s2_cond_set_reg <= s_cond_set;
      s2_named_seq_reg <= s_cond_en ? s_counts[{s_cond_qubit, 3'd0}+:SW] : {SW{1'b0}};
      s2_enables_reg <= s_enables;
      s2_xy_phase_reg <= s_xy_phase;
      s2_xy_pulse_reg <= s_xy_pulse;
      s2_flux_pulse_reg <= s_flux_pulse;
      s2_ro_pulse_reg <= s_ro_pulse;
      s2_acq_len_reg <= (s_acq_len < MIN_WINDOW_LEN) ? MIN_WINDOW_LEN : s_acq_len;
      s2_acq_wstart_reg <= s_acq_wstart;
      s2_phase_mode_reg <= s_phase && !s_marker;
      s2_xy_left_reg <= (s_marker || !(s_phase || s_enables[EN_XY_PULSE])) ? {NQ{1'b0}} : s_mask;
      s2_feed_left_reg <= (s_marker || !s_enables[EN_RO]) ? {NQ{1'b0}} : s_mask;
      s2_flux_left_reg <= !s_marker && s_enables[EN_FLUX] && s_nonempty;
      s2_acq_left_reg <= !s_marker && s_enables[EN_ACQ] && s_nonempty;
    end else if (s2_step) begin
      if (s2_phase_mode_reg) begin
        if (phase_done) begin
          s2_phase_mode_reg <= 1'b0;
          s2_xy_left_reg <= s2_enables_reg[EN_XY_PULSE] ? s2_mask_reg : {NQ{1'b0}};
        end else begin
          s2_xy_left_reg <= xy_left_next;
        end
      end else begin
        s2_xy_left_reg   <= xy_left_next;
        s2_feed_left_reg <= feed_left_next;
        s2_flux_left_reg <= 1'b0;
        s2_acq_left_reg  <= 1'b0;
      end
    end
  end

  // The snapshot is only read by own-qubit splits, so we load it only then
  always @(posedge operation_clk) begin
    if (s2_load && s_cond_en && s_cond_own) begin
      s2_seq_reg <= s_counts;
    end
  end

  // ---------------------------------------------------------------- Output stage load

  wire s3_load = s2_step && step_emits;
  reg [NQ*SW-1:0] flux_seq;

  always @(*) begin
    for (l = 0; l < NQ; l = l + 1) begin
      flux_seq[l*SW+:SW] = own ? s2_seq_reg[l*SW+:SW] : s2_named_seq_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else if (s3_load) begin
      s3_valid_reg <= 1'b1;
    end else if (s3_fire) begin
      s3_valid_reg <= 1'b0;
    end
  end

  // The window time is split over two stages, because the delay comes late
  // from the opcode table: the low bits and their carry in s2, the carry into
  // the high bits here
  wire [`RQC_TIME_W-11:0] win_high = s2_time_reg[`RQC_TIME_W-1:10]
      + {{(`RQC_TIME_W - 11) {1'b0}}, s2_win_low_reg[10]};
  wire [`RQC_TIME_W-1:0] s2_win_time = {win_high, s2_win_low_reg[9:0]};

  always @(posedge output_clk) begin
    if (s3_load) begin
      s3_lanes_reg <= step_lanes;
      s3_time_reg <= s2_time_reg;
      s3_acq_time_reg <= s2_marker_reg ? s2_time_reg : s2_win_time;
      s3_xy_phase_reg <= s2_phase_mode_reg;
      s3_xy_data_reg <= s2_phase_mode_reg ? {{(DATA_W - 16) {1'b0}}, s2_xy_phase_reg}
          : s2_xy_pulse_reg;
      s3_ro_data_reg <= s2_ro_pulse_reg;
      s3_flux_data_reg <= s2_flux_pulse_reg;
      s3_acq_marker_reg <= s2_marker_reg;
      s3_acq_data_reg <= s2_marker_reg ? {ACQ_DATA_W{1'b0}} : {s2_acq_wstart_reg, s2_acq_len_reg};
      s3_cond_reg <= {s2_cond_en_reg, s2_cond_own_reg, s2_cond_pol_reg, s2_cond_qubit_reg};
      s3_cond_set_reg <= s2_cond_set_reg;
      s3_xy_tones_reg <= xy_group;
      s3_feed_tones_reg <= feed_group;
      s3_acq_tones_reg <= s2_marker_reg ? {NQ{1'b0}} : s2_mask_reg;
      s3_xy_seq_reg <= own ? xy_group_seq : {`RQC_NUM_XY_LINES{s2_named_seq_reg}};
      s3_feed_seq_reg <= own ? feed_group_seq : {`RQC_NUM_RO_LINES{s2_named_seq_reg}};
      s3_flux_seq_reg <= flux_seq;
    end
  end

  // ---------------------------------------------------------------- Record credits

  wire window0 = s3_lanes_reg[LANE_ACQ0] && !s3_acq_marker_reg;
  wire window1 = s3_lanes_reg[LANE_ACQ0+1] && !s3_acq_marker_reg;
  wire credit0 = window0 && (credits_free != 6'd0);
  wire credit1 = window1 && (window0 ? (credits_free >= 6'd2) : (credits_free != 6'd0));

  assign credit_take = s3_fire ? {credit1, credit0} : 2'b00;
  assign record_drop = s3_fire && ((window0 && !credit0) || (window1 && !credit1));

  // ---------------------------------------------------------------- Queue entries

  wire [1:0] xy_type = s3_xy_phase_reg ? `RQC_EV_PHASEUPD : `RQC_EV_PULSE;
  wire [1:0] acq_type = s3_acq_marker_reg ? `RQC_EV_MARKER : `RQC_EV_WINDOW;
  wire [1:0] acq_credit = {credit1, credit0};

  generate
    for (g = 0; g < `RQC_NUM_XY_LINES; g = g + 1) begin : g_xy_entry
      assign m_q_entry[(LANE_XY0+g)*`RQC_ENTRY_W+:`RQC_ENTRY_W] = {
        s3_time_reg,
        xy_type,
        4'd0,
        s3_xy_tones_reg[g*`RQC_XY_TONES+:`RQC_XY_TONES],
        s3_cond_reg,
        s3_xy_seq_reg[g*SW+:SW],
        2'd0,
        s3_cond_set_reg,
        s3_xy_data_reg
      };
    end
    for (g = 0; g < `RQC_NUM_RO_LINES; g = g + 1) begin : g_ro_entry
      assign m_q_entry[(LANE_RO0+g)*`RQC_ENTRY_W+:`RQC_ENTRY_W] = {
        s3_time_reg,
        `RQC_EV_PULSE,
        s3_feed_tones_reg[g*`RQC_RO_TONES+:`RQC_RO_TONES],
        s3_cond_reg,
        s3_feed_seq_reg[g*SW+:SW],
        2'd0,
        s3_cond_set_reg,
        s3_ro_data_reg
      };
    end
    for (g = 0; g < `RQC_NUM_FLUX; g = g + 1) begin : g_flux_entry
      assign m_q_entry[(LANE_FLUX0+g)*`RQC_ENTRY_W+:`RQC_ENTRY_W] = {
        s3_time_reg,
        `RQC_EV_PULSE,
        8'd1,
        s3_cond_reg,
        s3_flux_seq_reg[g*SW+:SW],
        2'd0,
        s3_cond_set_reg,
        s3_flux_data_reg
      };
    end
    for (g = 0; g < `RQC_NUM_ACQ_LINES; g = g + 1) begin : g_acq_entry
      assign m_q_entry[(LANE_ACQ0+g)*`RQC_ENTRY_W+:`RQC_ENTRY_W] = {
        s3_acq_time_reg,
        acq_type,
        s3_acq_tones_reg[g*`RQC_RO_TONES+:`RQC_RO_TONES],
        7'd0,
        {SW{1'b0}},
        32'd0,
        acq_credit[g],
        s3_acq_data_reg
      };
    end
  endgenerate

  assign m_q_valid = s3_fire ? s3_lanes_reg : {`RQC_NUM_LANES{1'b0}};
  assign busy = s2_valid_reg || s3_valid_reg;

endmodule
