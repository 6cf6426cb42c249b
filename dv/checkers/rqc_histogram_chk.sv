// Bound checker of the histogram: read-modify-write hazards, bank ports and
// the frozen copy
module rqc_histogram_chk #(
    parameter int BIN_W   = 10,
    parameter int COUNT_W = 32
) (
    input logic               clk,
    input logic               rst_n,
    input logic               upd_valid,
    input logic               upd_token,
    input logic [  BIN_W-1:0] upd_bin,
    input logic               upd_copy,
    input logic               upd_ready,
    input logic               token_done,
    input logic               sweep_start,
    input logic               sweep_busy,
    input logic               sweep_all_reg,
    input logic               sweep_copy_reg,
    input logic [  BIN_W-2:0] sweep_addr_reg,
    input logic               host_read,
    input logic               host_copy,
    input logic               a_valid_reg,
    input logic               a_token_reg,
    input logic               a_copy_reg,
    input logic [  BIN_W-1:0] a_bin_reg,
    input logic               bank_conflict,
    input logic               b_valid_reg,
    input logic               b_token_reg,
    input logic               b_copy_reg,
    input logic               c_valid_reg,
    input logic               c_token_reg,
    input logic [  BIN_W-1:0] c_bin_reg,
    input logic               c_copy_reg,
    input logic [COUNT_W-1:0] c_sum_reg,
    input logic [        3:0] port_write,
    input logic [        3:0] port_read,
    input logic [        3:0] port_sweep,
    input logic [        3:0] port_host
);

  localparam int BINS = 1 << BIN_W;

  default clocking cb @(posedge clk);
  endclocking

  // One user per bank port and cycle
  for (genvar g = 0; g < 4; g++) begin : g_port
    a_one_user :
    assert property (disable iff (!rst_n) $countones(
        {port_write[g], port_read[g], port_sweep[g], port_host[g]}
    ) <= 1);
  end

  // Nothing is counted while both copies are cleared after reset
  a_hold_in_init :
  assert property (disable iff (!rst_n) sweep_all_reg |-> !b_valid_reg);

  // The host and the sweep only touch the copy the pipeline is not counting in
  a_host_frozen :
  assert property (disable iff (!rst_n) host_read |->
      !(a_valid_reg && !a_token_reg && a_copy_reg == host_copy) &&
      !(b_valid_reg && !b_token_reg && b_copy_reg == host_copy) &&
      !(c_valid_reg && !c_token_reg && c_copy_reg == host_copy));
  a_sweep_frozen :
  assert property (disable iff (!rst_n) sweep_busy && !sweep_all_reg |->
      !(a_valid_reg && !a_token_reg && a_copy_reg == sweep_copy_reg) &&
      !(b_valid_reg && !b_token_reg && b_copy_reg == sweep_copy_reg) &&
      !(c_valid_reg && !c_token_reg && c_copy_reg == sweep_copy_reg));
  a_no_sweep_under_sweep :
  assert property (disable iff (!rst_n) sweep_start |-> !sweep_busy);

  // A bin counted again right behind itself never waits: it is taken from the
  // pipeline, not read
  a_repeat_no_wait :
  assert property (disable iff (!rst_n) a_valid_reg && !a_token_reg && c_valid_reg && !c_token_reg &&
      a_copy_reg == c_copy_reg && a_bin_reg == c_bin_reg |-> !bank_conflict);

  // A held update stays, its bin included, because the bin is formed from
  // the HIST_CFG setting of the cycle its shot was paired in
  a_update_held :
  assert property (disable iff (!rst_n) upd_valid && !upd_ready |=> upd_valid && $stable(
      upd_token
  ) && $stable(
      upd_copy
  ) && (upd_token || $stable(
      upd_bin
  )));

  // A token comes out of the pipeline three cycles after it went in
  a_token_latency :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) && token_done |-> $past(
      upd_valid && upd_ready && upd_token, 3
  ));

  // Mirror of both copies. Every write of the pipeline must be the mirrored
  // bin plus one, which fails if a bypass or a stall is wrong.
  logic [COUNT_W-1:0] mirror[2*BINS];
  logic known[2*BINS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 2 * BINS; i++) known[i] <= 1'b0;
    end else begin
      if (sweep_busy) begin
        for (int copy = 0; copy < 2; copy++) begin
          if (sweep_all_reg || sweep_copy_reg == copy[0]) begin
            for (int bank = 0; bank < 2; bank++) begin
              mirror[copy*BINS+2*sweep_addr_reg+bank] <= '0;
              known[copy*BINS+2*sweep_addr_reg+bank]  <= 1'b1;
            end
          end
        end
      end
      if (c_valid_reg && !c_token_reg) begin
        a_bin_known :
        assert (known[c_copy_reg*BINS+c_bin_reg])
        else
          $error("histogram copy %0d bin %0d counted before it was cleared", c_copy_reg, c_bin_reg);
        a_bin_sum :
        assert (c_sum_reg == mirror[c_copy_reg*BINS+c_bin_reg] + 1'b1)
        else
          $error(
              "histogram copy %0d bin %0d written %0d, expected %0d",
              c_copy_reg,
              c_bin_reg,
              c_sum_reg,
              mirror[c_copy_reg*BINS+c_bin_reg] + 1'b1
          );
        mirror[c_copy_reg*BINS+c_bin_reg] <= c_sum_reg;
      end
    end
  end

  // Every accepted update is written exactly once, in order
  int in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(upd_valid && upd_ready) - int'(c_valid_reg);
    end
  end

  a_in_flight :
  assert property (disable iff (!rst_n) in_flight >= 0 && in_flight <= 3);

endmodule

bind rqc_histogram rqc_histogram_chk #(
    .BIN_W  (BIN_W),
    .COUNT_W(COUNT_W)
) u_rqc_histogram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_valid(upd_valid),
    .upd_token(upd_token),
    .upd_bin(upd_bin),
    .upd_copy(upd_copy),
    .upd_ready(upd_ready),
    .token_done(token_done),
    .sweep_start(sweep_start),
    .sweep_busy(sweep_busy),
    .sweep_all_reg(sweep_all_reg),
    .sweep_copy_reg(sweep_copy_reg),
    .sweep_addr_reg(sweep_addr_reg),
    .host_read(host_read),
    .host_copy(host_copy),
    .a_valid_reg(a_valid_reg),
    .a_token_reg(a_token_reg),
    .a_copy_reg(a_copy_reg),
    .a_bin_reg(a_bin_reg),
    .bank_conflict(bank_conflict),
    .b_valid_reg(b_valid_reg),
    .b_token_reg(b_token_reg),
    .b_copy_reg(b_copy_reg),
    .c_valid_reg(c_valid_reg),
    .c_token_reg(c_token_reg),
    .c_bin_reg(c_bin_reg),
    .c_copy_reg(c_copy_reg),
    .c_sum_reg(c_sum_reg),
    .port_write({
      g_bank[3].pipe_write, g_bank[2].pipe_write, g_bank[1].pipe_write, g_bank[0].pipe_write
    }),
    .port_read({
      g_bank[3].pipe_read, g_bank[2].pipe_read, g_bank[1].pipe_read, g_bank[0].pipe_read
    }),
    .port_sweep({
      g_bank[3].sweep_write, g_bank[2].sweep_write, g_bank[1].sweep_write, g_bank[0].sweep_write
    }),
    .port_host({
      g_bank[3].host_access, g_bank[2].host_access, g_bank[1].host_access, g_bank[0].host_access
    })
);
