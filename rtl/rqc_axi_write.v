`include "rqc_defs.vh"

// AXI write engine of the host port
//
// We take AW and W through small FIFOs, walk the burst address and run each
// beat straight to its target: CSRs, the register bus, the lane memory bus or
// the 32-bit program and scratchpad RAMs. A RAM beat writes one word a cycle,
// and a word with a partial strobe is read, merged and written back. Every
// beat gets its own response and B carries the worst of the burst.
module rqc_axi_write #(
    parameter ID_W = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        test_mode,
    // AXI write channels
    input  wire [            ID_W-1:0] s_axi_awid,
    input  wire [ `RQC_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                 7:0] s_axi_awlen,
    input  wire [                 2:0] s_axi_awsize,
    input  wire [                 1:0] s_axi_awburst,
    input  wire                        s_axi_awvalid,
    output wire                        s_axi_awready,
    input  wire [                63:0] s_axi_wdata,
    input  wire [                 7:0] s_axi_wstrb,
    input  wire                        s_axi_wvalid,
    output wire                        s_axi_wready,
    output wire [            ID_W-1:0] s_axi_bid,
    output wire [                 1:0] s_axi_bresp,
    output wire                        s_axi_bvalid,
    input  wire                        s_axi_bready,
    // Access rules
    input  wire                        core_running,
    input  wire                        drained,
    output wire                        busy_write_pulse,
    // CSR write port
    output wire                        csr_wr_en,
    output wire [                11:3] csr_wr_addr,
    output wire [                47:0] csr_wr_data,
    output wire [                 5:0] csr_wr_strb,
    // Program and scratchpad RAM port
    output reg                         mem_req,
    output wire                        mem_spad,
    output reg                         mem_we,
    output wire [`RQC_PROG_ADDR_W-1:0] mem_addr,
    output reg  [                31:0] mem_wdata,
    input  wire                        mem_gnt,
    input  wire [                31:0] host_prog_rdata,
    input  wire [                31:0] host_spad_rdata,
    input  wire                        spad_req,
    input  wire                        spad_we,
    input  wire [`RQC_SPAD_ADDR_W-1:0] spad_addr,
    // Register bus port
    output wire                        rb_req,
    output wire [                 1:0] rb_target,
    output wire [ `RQC_AXI_ADDR_W-1:3] rb_addr,
    output wire [                63:0] rb_wdata,
    output wire [                 7:0] rb_wstrb,
    input  wire                        rb_done,
    // Lane memory port
    output wire                        lm_valid,
    output wire [ `RQC_LMEM_SEL_W-1:0] lm_sel,
    output wire [`RQC_LMEM_ADDR_W-1:0] lm_addr,
    output wire                        lm_half,
    output wire [                63:0] lm_data,
    output wire [                 7:0] lm_strb
);

  localparam AW_W = ID_W + `RQC_AXI_ADDR_W + 8 + 3 + 2;
  localparam B_W = ID_W + 2;

  localparam PHASE_IDLE = 2'd0;
  localparam PHASE_RMW_WAIT = 2'd1;
  localparam PHASE_RMW_WRITE = 2'd2;

  // Channel FIFOs
  wire            aw_fifo_ready;
  wire            aw_valid;
  wire [AW_W-1:0] aw_data;
  wire            aw_pop;

  rqc_host_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .s_valid  (s_axi_awvalid),
      .s_ready  (aw_fifo_ready),
      .s_data   ({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}),
      .m_valid  (aw_valid),
      .m_ready  (aw_pop),
      .m_data   (aw_data)
  );

  wire        w_fifo_ready;
  wire        w_valid;
  wire [71:0] w_data;
  wire        beat_done;

  rqc_host_fifo #(
      .WIDTH(72),
      .DEPTH(2)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .s_valid  (s_axi_wvalid),
      .s_ready  (w_fifo_ready),
      .s_data   ({s_axi_wstrb, s_axi_wdata}),
      .m_valid  (w_valid),
      .m_ready  (beat_done),
      .m_data   (w_data)
  );

  wire           b_fifo_ready;
  wire           b_push;
  wire [B_W-1:0] b_push_data;
  wire [B_W-1:0] b_data;
  wire           b_valid;

  rqc_host_fifo #(
      .WIDTH(B_W),
      .DEPTH(2)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .s_valid  (b_push),
      .s_ready  (b_fifo_ready),
      .s_data   (b_push_data),
      .m_valid  (b_valid),
      .m_ready  (s_axi_bready),
      .m_data   (b_data)
  );

  // Gating with rst_n keeps every handshake low in all reset cycles, the
  // first included, and lets the port accept in the first cycle after reset.
  assign s_axi_awready = aw_fifo_ready && rst_n;
  assign s_axi_wready  = w_fifo_ready && rst_n;
  assign s_axi_bvalid  = b_valid && rst_n;
  assign s_axi_bid     = b_data[B_W-1:2];
  assign s_axi_bresp   = b_data[1:0];

  // Burst walk
  wire                       burst_active;
  wire [`RQC_AXI_ADDR_W-1:0] beat_addr;
  wire [                1:0] beat_size;
  wire                       beat_last;
  reg  [           ID_W-1:0] burst_id_reg;

  assign aw_pop = aw_valid && (!burst_active || (beat_done && beat_last));

  rqc_axi_burst #(
      .ADDR_W(`RQC_AXI_ADDR_W)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (aw_pop),
      .load_addr (aw_data[13+:`RQC_AXI_ADDR_W]),
      .load_len  (aw_data[5+:8]),
      .load_size (aw_data[2+:3]),
      .load_burst(aw_data[1:0]),
      .step      (beat_done),
      .active    (burst_active),
      .addr      (beat_addr),
      .size      (beat_size),
      .last      (beat_last)
  );

  always @(posedge clk) begin
    if (aw_pop) begin
      burst_id_reg <= aw_data[AW_W-1-:ID_W];
    end
  end

  // Beat decode
  wire [  `RQC_HP_KIND_W-1:0] kind;
  wire [                 1:0] target;
  wire [ `RQC_LMEM_SEL_W-1:0] dec_lmem_sel;
  wire [`RQC_LMEM_ADDR_W-1:0] dec_lmem_addr;
  wire                        dec_lmem_half;

  rqc_host_decode u_decode (
      .addr     (beat_addr[`RQC_AXI_ADDR_W-1:3]),
      .kind     (kind),
      .rb_target(target),
      .lmem_sel (dec_lmem_sel),
      .lmem_addr(dec_lmem_addr),
      .lmem_half(dec_lmem_half)
  );

  // Byte lanes of a narrow beat
  reg [7:0] lane_window;
  reg [2:0] lane_base;

  always @(*) begin
    case (beat_size)
      2'd0: begin
        lane_window = 8'h01;
        lane_base   = beat_addr[2:0];
      end
      2'd1: begin
        lane_window = 8'h03;
        lane_base   = {beat_addr[2:1], 1'b0};
      end
      2'd2: begin
        lane_window = 8'h0f;
        lane_base   = {beat_addr[2], 2'b00};
      end
      default: begin
        lane_window = 8'hff;
        lane_base   = 3'd0;
      end
    endcase
  end

  wire [7:0] lane_mask = lane_window << lane_base;
  wire [63:0] beat_wdata = w_data[63:0];
  wire [7:0] beat_strb = w_data[71:64] & lane_mask[7:0];

  // The last beat of a burst waits for room in the B FIFO before it acts
  wire beat_go = burst_active && w_valid && (!beat_last || b_fifo_ready);

  wire is_csr = (kind == `RQC_HP_KIND_CSR)
      || (kind == `RQC_HP_KIND_REGBUS && (target == `RQC_HP_RB_TL || target == `RQC_HP_RB_PWR));
  wire is_regbus = (kind == `RQC_HP_KIND_REGBUS) && !is_csr;
  wire is_lmem = (kind == `RQC_HP_KIND_LMEM);
  wire is_mem = (kind == `RQC_HP_KIND_PROG) || (kind == `RQC_HP_KIND_SPAD);
  wire is_spad = (kind == `RQC_HP_KIND_SPAD);
  wire refused = (is_lmem && !drained) || ((kind == `RQC_HP_KIND_PROG) && core_running);

  // Word-wide RAM writes
  reg [1:0] phase_reg;
  reg word0_done_reg;
  reg [31:0] rmw_data_reg;

  wire need_lo = |beat_strb[3:0];
  wire need_hi = |beat_strb[7:4];
  wire word_sel = !(need_lo && !word0_done_reg);
  wire [3:0] word_strb = word_sel ? beat_strb[7:4] : beat_strb[3:0];
  wire [31:0] word_data = word_sel ? beat_wdata[63:32] : beat_wdata[31:0];
  wire word_full = (word_strb == 4'hf);
  wire [31:0] ram_word = is_spad ? host_spad_rdata : host_prog_rdata;

  reg [31:0] merged_word;
  integer b;

  always @(*) begin
    merged_word = ram_word;
    for (b = 0; b < 4; b = b + 1) begin
      if (word_strb[b]) begin
        merged_word[8*b+:8] = word_data[8*b+:8];
      end
    end
  end

  assign mem_addr = {beat_addr[`RQC_PROG_ADDR_W+1:3], word_sel};
  assign mem_spad = is_spad;

  // A pipeline store to the word between our read and our write would be
  // lost, so we start the merge again from the read.
  wire pipe_hit = is_spad && spad_req && spad_we && (spad_addr == mem_addr[`RQC_SPAD_ADDR_W-1:0]);

  wire mem_active = beat_go && is_mem && !refused && (need_lo || need_hi);
  wire word_written = mem_active && mem_req && mem_we && mem_gnt;
  wire mem_beat_done = word_written && !(word_sel == 1'b0 && need_hi);

  always @(*) begin
    mem_req   = 1'b0;
    mem_we    = 1'b0;
    mem_wdata = word_data;
    if (mem_active) begin
      case (phase_reg)
        PHASE_IDLE: begin
          mem_req = 1'b1;
          mem_we  = word_full;
        end
        PHASE_RMW_WRITE: begin
          mem_req   = 1'b1;
          mem_we    = 1'b1;
          mem_wdata = rmw_data_reg;
        end
        default: begin
          mem_req = 1'b0;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg      <= PHASE_IDLE;
      word0_done_reg <= 1'b0;
    end else if (beat_done) begin
      phase_reg      <= PHASE_IDLE;
      word0_done_reg <= 1'b0;
    end else if (mem_active) begin
      case (phase_reg)
        PHASE_IDLE: begin
          if (mem_gnt && !word_full) begin
            phase_reg <= PHASE_RMW_WAIT;
          end
        end
        PHASE_RMW_WAIT: begin
          phase_reg <= pipe_hit ? PHASE_IDLE : PHASE_RMW_WRITE;
        end
        default: begin
          if (mem_gnt) begin
            phase_reg <= PHASE_IDLE;
          end else if (pipe_hit) begin
            phase_reg <= PHASE_IDLE;
          end
        end
      endcase
      if (word_written) begin
        word0_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_active && phase_reg == PHASE_RMW_WAIT) begin
      rmw_data_reg <= merged_word;
    end
  end

  // Beat outcome
  reg beat_finish;
  reg [1:0] beat_resp;

  always @(*) begin
    beat_finish = 1'b0;
    beat_resp   = `RQC_AXI_RESP_OKAY;
    if (beat_go) begin
      if (kind == `RQC_HP_KIND_DECERR) begin
        beat_finish = 1'b1;
        beat_resp   = `RQC_AXI_RESP_DECERR;
      end else if (refused) begin
        beat_finish = 1'b1;
        beat_resp   = `RQC_AXI_RESP_SLVERR;
      end else if (is_regbus) begin
        beat_finish = rb_done;
      end else if (is_mem) begin
        beat_finish = !(need_lo || need_hi) || mem_beat_done;
      end else begin
        beat_finish = 1'b1;
      end
    end
  end

  assign beat_done = beat_finish;

  // Worst response so far in the burst; DECERR > SLVERR > OKAY by encoding
  reg  [1:0] resp_acc_reg;
  wire [1:0] resp_worst = (beat_resp > resp_acc_reg) ? beat_resp : resp_acc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_acc_reg <= `RQC_AXI_RESP_OKAY;
    end else if (beat_done) begin
      resp_acc_reg <= beat_last ? `RQC_AXI_RESP_OKAY : resp_worst;
    end
  end

  assign b_push           = beat_done && beat_last;
  assign b_push_data      = {burst_id_reg, resp_worst};
  assign busy_write_pulse = beat_go && refused;

  // Target ports
  assign csr_wr_en        = beat_go && is_csr;
  assign csr_wr_addr      = beat_addr[11:3];
  assign csr_wr_data      = beat_wdata[47:0];
  assign csr_wr_strb      = beat_strb[5:0];

  assign rb_req           = beat_go && is_regbus;
  assign rb_target        = target;
  assign rb_addr          = beat_addr[`RQC_AXI_ADDR_W-1:3];
  assign rb_wdata         = beat_wdata;
  assign rb_wstrb         = beat_strb;

  assign lm_valid         = beat_go && is_lmem && !refused;
  assign lm_sel           = dec_lmem_sel;
  assign lm_addr          = dec_lmem_addr;
  assign lm_half          = dec_lmem_half;
  assign lm_data          = beat_wdata;
  assign lm_strb          = beat_strb;

endmodule
