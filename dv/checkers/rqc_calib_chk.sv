// Commit, version and opcode-port assertions for the calibration bank
module rqc_calib_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          rb_cal_req,
    input logic          rb_cal_ack,
    input logic          commit_pending,
    input logic          core_running,
    input logic          issue_at_shot,
    input logic          timeline_drained,
    input logic          copy_busy,
    input logic          commit_done_pulse,
    input logic [  15:0] version,
    input logic          op_rd_en,
    input logic [4111:0] active_values,
    input logic          shadow_write,
    input logic          active_table_write,
    input logic          register_copy
);

  localparam COPY_CYCLES = 257;

  // Checks start with the first reset, since state before it is random
  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  // Issue never reads the active table while the copy owns it
  a_no_read_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) !(op_rd_en && copy_busy))
  else $error("op_rd_en while copy_busy");

  // Version steps by one, only with commit_done_pulse
  a_version_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) $past(
      rst_n
  ) && !$stable(
      version
  ) |-> commit_done_pulse)
  else $error("version changed without commit_done_pulse");

  a_version_step :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) $past(
      rst_n
  ) && commit_done_pulse |-> version == $past(
      version
  ) + 16'd1)
  else $error("version did not step by one at commit_done_pulse");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) commit_done_pulse |=> !commit_done_pulse)
  else $error("commit_done_pulse longer than one cycle");

  // Active values change only while a copy runs
  a_active_only_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) $past(
      rst_n
  ) && !$stable(
      active_values
  ) |-> copy_busy)
  else $error("active calibration changed outside a copy");

  a_table_write_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) active_table_write |-> copy_busy)
  else $error("active opcode table written outside a copy");

  a_register_copy_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) register_copy |-> copy_busy)
  else $error("register copy outside a copy");

  // A copy starts only when allowed, runs its full length and ends in done
  a_copy_start :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) $past(
      rst_n
  ) && $rose(
      copy_busy
  ) |-> $past(
      commit_pending && timeline_drained && (!core_running || issue_at_shot)
  ))
  else $error("copy started without a pending commit at a safe point");

  a_copy_length :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) $past(
      rst_n
  ) && $rose(
      copy_busy
  ) |-> copy_busy [* COPY_CYCLES] ##1 (!copy_busy && commit_done_pulse))
  else $error("copy did not run exactly %0d cycles into commit_done_pulse", COPY_CYCLES);

  // Shadow writes wait for the copy
  a_no_shadow_write_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) shadow_write |-> !copy_busy)
  else $error("shadow copy written during a commit copy");

  // Register bus target
  logic outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (rb_cal_req) begin
      outstanding <= 1'b1;
    end else if (rb_cal_ack) begin
      outstanding <= 1'b0;
    end
  end

  a_ack_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) rb_cal_ack |-> outstanding && !rb_cal_req)
  else $error("acknowledge without an outstanding request");

  a_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) rb_cal_ack |=> !rb_cal_ack)
  else $error("acknowledge longer than one cycle");

endmodule

bind rqc_calib_bank rqc_calib_chk u_calib_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rb_cal_req(rb_cal_req),
    .rb_cal_ack(rb_cal_ack),
    .commit_pending(commit_pending),
    .core_running(core_running),
    .issue_at_shot(issue_at_shot),
    .timeline_drained(timeline_drained),
    .copy_busy(copy_busy),
    .commit_done_pulse(commit_done_pulse),
    .version(version),
    .op_rd_en(op_rd_en),
    .active_values({
      tone_freq,
      tone_amp,
      flux_scale,
      flux_offset,
      disc_cos,
      disc_sin,
      disc_thr,
      disc_mode,
      disc2_cos,
      disc2_sin,
      disc2_thr
    }),
    .shadow_write(u_regs.wr_en || u_table.host_wr_en),
    .active_table_write(u_table.writing_reg),
    .register_copy(u_regs.copy)
);
