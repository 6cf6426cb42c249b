// AXI, register bus and access-rule assertions for the host port
module rqc_axi_chk #(
    parameter ID_W = 4
) (
    input logic            clk,
    input logic            rst_n,
    // AXI
    input logic [ID_W-1:0] awid,
    input logic [    19:0] awaddr,
    input logic [     7:0] awlen,
    input logic [     2:0] awsize,
    input logic [     1:0] awburst,
    input logic            awvalid,
    input logic            awready,
    input logic [    63:0] wdata,
    input logic [     7:0] wstrb,
    input logic            wlast,
    input logic            wvalid,
    input logic            wready,
    input logic [ID_W-1:0] bid,
    input logic [     1:0] bresp,
    input logic            bvalid,
    input logic            bready,
    input logic [ID_W-1:0] arid,
    input logic [    19:0] araddr,
    input logic [     7:0] arlen,
    input logic [     2:0] arsize,
    input logic [     1:0] arburst,
    input logic            arvalid,
    input logic            arready,
    input logic [ID_W-1:0] rid,
    input logic [    63:0] rdata,
    input logic [     1:0] rresp,
    input logic            rlast,
    input logic            rvalid,
    input logic            rready,
    input logic            irq,
    // Register bus
    input logic            rb_cal_req,
    input logic            rb_res_req,
    input logic            rb_tl_req,
    input logic            rb_pwr_req,
    input logic            rb_cal_ack,
    input logic            rb_res_ack,
    input logic            rb_tl_ack,
    input logic            rb_pwr_ack,
    input logic            rb_we,
    input logic [    19:0] rb_addr,
    input logic [    63:0] rb_wdata,
    input logic [     7:0] rb_wstrb,
    // Lane memory bus and access rules
    input logic            lmem_req,
    input logic            drained,
    input logic            core_rst_n,
    input logic            prog_write,
    input logic            core_running,
    input logic            r_push,
    input logic            r_fifo_ready
);

  // Checks start with the first reset, since state before it is random
  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  // Reset
  // The procedural checks read the values that the rising edge samples, as
  // the concurrent assertions do, so a master may change its outputs anywhere
  // between two rising edges. The ready and valid outputs are gated by rst_n
  // itself, so they are low at every edge that samples it low, and irq is low
  // from the cycle after.
  logic reset_before;

  always @(posedge clk) begin
    if (!$sampled(rst_n)) begin
      assert (!$sampled(awready || wready || arready || bvalid || rvalid))
      else $error("AXI handshake active while rst_n is low");
    end
    if (reset_before) begin
      assert (!$sampled(irq))
      else $error("irq high in the cycle after an edge that sampled rst_n low");
    end
    reset_before <= !$sampled(rst_n);
  end

  a_core_reset_follows :
  assert property (@(posedge clk) seen_reset && !rst_n |=> !core_rst_n)
  else $error("core_rst_n high in the cycle after rst_n was low");

  // Handshake stability on the slave's channels
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) bvalid && !bready |=> bvalid && $stable(
      bid
  ) && $stable(
      bresp
  ))
  else $error("B dropped or changed before its handshake");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) rvalid && !rready |=> rvalid && $stable(
      rid
  ) && $stable(
      rdata
  ) && $stable(
      rresp
  ) && $stable(
      rlast
  ))
  else $error("R dropped or changed before its handshake");

  // Handshake stability on the master's channels (testbench check)
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ) && $stable(
      awid
  ))
  else $error("AW dropped or changed before its handshake");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("W dropped or changed before its handshake");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ) && $stable(
      arid
  ))
  else $error("AR dropped or changed before its handshake");

  // Burst bookkeeping: R beats and B responses follow the accepted bursts in
  // order, with the accepted IDs and lengths, and WLAST closes each W burst
  // on the beat AWLEN asks for
  logic [ID_W+7:0] ar_queue[$];
  logic [ID_W-1:0] b_ids[$];
  logic [7:0] aw_lens[$];
  logic [7:0] w_lens[$];
  int r_count;
  int w_count;
  int w_done;

  always @(posedge clk) begin
    automatic logic [ID_W-1:0] r_id = $sampled(rid);
    automatic logic [ID_W-1:0] b_id = $sampled(bid);
    automatic logic r_last = $sampled(rlast);

    if (!$sampled(rst_n)) begin
      ar_queue.delete();
      b_ids.delete();
      aw_lens.delete();
      w_lens.delete();
      r_count = 0;
      w_count = 0;
      w_done  = 0;
    end else if (seen_reset) begin
      if ($sampled(rvalid && rready)) begin
        assert (ar_queue.size() > 0)
        else $error("R beat with no outstanding read burst");
        if (ar_queue.size() > 0) begin
          assert (r_id == ar_queue[0][ID_W+7:8])
          else $error("R beat id %0d, expected %0d", r_id, ar_queue[0][ID_W+7:8]);
          assert (r_last == (r_count == ar_queue[0][7:0]))
          else
            $error(
                "RLAST %0d on beat %0d of a %0d-beat burst", r_last, r_count, ar_queue[0][7:0] + 1
            );
          if (r_count == ar_queue[0][7:0]) begin
            void'(ar_queue.pop_front());
            r_count = 0;
          end else begin
            r_count = r_count + 1;
          end
        end
      end
      if ($sampled(bvalid && bready)) begin
        assert (w_done > 0)
        else $error("B response before all W beats of its burst were accepted");
        assert (b_ids.size() > 0 && b_id == b_ids[0])
        else $error("B id %0d out of order", b_id);
        if (b_ids.size() > 0) begin
          void'(b_ids.pop_front());
        end
        w_done = w_done - 1;
      end
      if ($sampled(wvalid && wready)) begin
        if ($sampled(wlast)) begin
          w_lens.push_back(w_count[7:0]);
          w_count = 0;
        end else begin
          w_count = w_count + 1;
        end
      end
      if ($sampled(arvalid && arready)) begin
        ar_queue.push_back($sampled({arid, arlen}));
      end
      if ($sampled(awvalid && awready)) begin
        b_ids.push_back($sampled(awid));
        aw_lens.push_back($sampled(awlen));
      end
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        assert (aw_lens[0] == w_lens[0])
        else $error("W burst of %0d beats for AWLEN %0d", w_lens[0] + 1, aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
        w_done = w_done + 1;
      end
    end
  end

  // R FIFO room comes from credits taken at issue
  a_r_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) r_push |-> r_fifo_ready)
  else $error("R FIFO push without room");

  // Register bus
  logic [3:0] req_vec;
  logic [3:0] ack_vec;
  logic [3:0] outstanding;

  assign req_vec = {rb_pwr_req, rb_tl_req, rb_res_req, rb_cal_req};
  assign ack_vec = {rb_pwr_ack, rb_tl_ack, rb_res_ack, rb_cal_ack};

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 4'd0;
    end else begin
      outstanding <= (outstanding | req_vec) & ~ack_vec;
    end
  end

  a_rb_one_req :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) $onehot0(req_vec))
  else $error("register bus requests to two targets at once");

  a_rb_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) req_vec != 4'd0 |-> outstanding == 4'd0)
  else $error("register bus request while one is outstanding");

  a_rb_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) (ack_vec & ~outstanding) == 4'd0)
  else $error("register bus acknowledge without a request");

  a_rb_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset)
    (outstanding != 4'd0) && ((outstanding & ack_vec) == 4'd0) |=> $stable(
      rb_we
  ) && $stable(
      rb_addr
  ) && $stable(
      rb_wdata
  ) && $stable(
      rb_wstrb
  ))
  else $error("register bus fields changed before the acknowledge");

  a_rb_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) req_vec != 4'd0 |-> rb_addr[2:0] == 3'd0)
  else $error("register bus address not 64-bit aligned");

  // Access rules
  a_lmem_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) $past(
      rst_n
  ) && lmem_req |-> $past(
      drained
  ))
  else $error("lane memory request sent while the block was not drained");

  a_prog_write_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || !seen_reset) prog_write |-> !core_running)
  else $error("program RAM written while the core is running");

endmodule

bind rqc_host_port rqc_axi_chk #(
    .ID_W(AXI_ID_WIDTH)
) u_axi_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .awid        (s_axi_awid),
    .awaddr      (s_axi_awaddr),
    .awlen       (s_axi_awlen),
    .awsize      (s_axi_awsize),
    .awburst     (s_axi_awburst),
    .awvalid     (s_axi_awvalid),
    .awready     (s_axi_awready),
    .wdata       (s_axi_wdata),
    .wstrb       (s_axi_wstrb),
    .wlast       (s_axi_wlast),
    .wvalid      (s_axi_wvalid),
    .wready      (s_axi_wready),
    .bid         (s_axi_bid),
    .bresp       (s_axi_bresp),
    .bvalid      (s_axi_bvalid),
    .bready      (s_axi_bready),
    .arid        (s_axi_arid),
    .araddr      (s_axi_araddr),
    .arlen       (s_axi_arlen),
    .arsize      (s_axi_arsize),
    .arburst     (s_axi_arburst),
    .arvalid     (s_axi_arvalid),
    .arready     (s_axi_arready),
    .rid         (s_axi_rid),
    .rdata       (s_axi_rdata),
    .rresp       (s_axi_rresp),
    .rlast       (s_axi_rlast),
    .rvalid      (s_axi_rvalid),
    .rready      (s_axi_rready),
    .irq         (irq),
    .rb_cal_req  (rb_cal_req),
    .rb_res_req  (rb_res_req),
    .rb_tl_req   (rb_tl_req),
    .rb_pwr_req  (rb_pwr_req),
    .rb_cal_ack  (rb_cal_ack),
    .rb_res_ack  (rb_res_ack),
    .rb_tl_ack   (rb_tl_ack),
    .rb_pwr_ack  (rb_pwr_ack),
    .rb_we       (rb_we),
    .rb_addr     (rb_addr),
    .rb_wdata    (rb_wdata),
    .rb_wstrb    (rb_wstrb),
    .lmem_req    (lmem_req),
    .drained     (drained),
    .core_rst_n  (core_rst_n),
    .prog_write  (u_mem.prog_cs && u_mem.prog_we),
    .core_running(u_csr.core_running),
    .r_push      (u_read.r_push),
    .r_fifo_ready(u_read.r_fifo_ready)
);
