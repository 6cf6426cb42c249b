`include "rqc_defs.vh"

// AXI read engine of the host port
//
// We walk each read burst and issue one access a cycle to the beat's target.
// CSR and RAM data come back one cycle after issue and lane memory data four
// cycles after, and a short slot pipeline carries each access's tag until its
// data arrives. An access only issues when it cannot overtake an earlier one,
// so R beats leave in order, and R FIFO credits are taken at issue so the
// FIFO never overflows under backpressure. A 64-bit program or scratchpad beat
// takes two RAM reads. Register bus reads wait for the slots to drain first.
module rqc_axi_read #(
    parameter ID_W = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        test_mode,
    // AXI read channels
    input  wire [            ID_W-1:0] s_axi_arid,
    input  wire [ `RQC_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                 7:0] s_axi_arlen,
    input  wire [                 2:0] s_axi_arsize,
    input  wire [                 1:0] s_axi_arburst,
    input  wire                        s_axi_arvalid,
    output wire                        s_axi_arready,
    output wire [            ID_W-1:0] s_axi_rid,
    output wire [                63:0] s_axi_rdata,
    output wire [                 1:0] s_axi_rresp,
    output wire                        s_axi_rlast,
    output wire                        s_axi_rvalid,
    input  wire                        s_axi_rready,
    // Access rules
    input  wire                        core_running,
    input  wire                        drained,
    output wire                        busy_read_pulse,
    // CSR read port
    output wire [                11:3] csr_rd_addr,
    input  wire [                63:0] csr_rd_data,
    // Program and scratchpad RAM port
    output wire                        mem_req,
    output wire                        mem_spad,
    output wire [`RQC_PROG_ADDR_W-1:0] mem_addr,
    input  wire                        mem_gnt,
    input  wire [                31:0] host_prog_rdata,
    input  wire [                31:0] host_spad_rdata,
    // Register bus port
    output wire                        rb_req,
    output wire [                 1:0] rb_target,
    output wire [ `RQC_AXI_ADDR_W-1:3] rb_addr,
    input  wire                        rb_done,
    input  wire [                63:0] rb_rdata,
    // Lane memory port
    output wire                        lm_req,
    output wire [ `RQC_LMEM_SEL_W-1:0] lm_sel,
    output wire [`RQC_LMEM_ADDR_W-1:0] lm_addr,
    input  wire                        lm_gnt,
    input  wire [`RQC_LMEM_DATA_W-1:0] lm_rdata
);

  localparam AR_W = ID_W + `RQC_AXI_ADDR_W + 8 + 3 + 2;
  localparam R_W = ID_W + 64 + 2 + 1;
  localparam R_DEPTH = 6;
  localparam CREDIT_W = 3;
  localparam SLOTS = 4;
  localparam FAR = SLOTS - 1;

  // Access sources
  localparam SRC_NONE = 3'd0;
  localparam SRC_CSR = 3'd1;
  localparam SRC_PROG = 3'd2;
  localparam SRC_SPAD = 3'd3;
  localparam SRC_LMEM = 3'd4;

  // Parts of a 64-bit RAM beat
  localparam PART_WHOLE = 2'd0;
  localparam PART_LO = 2'd1;
  localparam PART_HI = 2'd2;

  // AR FIFO
  wire            ar_fifo_ready;
  wire            ar_valid;
  wire [AR_W-1:0] ar_data;
  wire            ar_pop;

  rqc_host_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .s_valid  (s_axi_arvalid),
      .s_ready  (ar_fifo_ready),
      .s_data   ({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}),
      .m_valid  (ar_valid),
      .m_ready  (ar_pop),
      .m_data   (ar_data)
  );

  // Gated with rst_n like the write channels
  assign s_axi_arready = ar_fifo_ready && rst_n;

  // Burst walk
  wire                       burst_active;
  wire [`RQC_AXI_ADDR_W-1:0] beat_addr;
  wire [                1:0] beat_size;
  wire                       beat_last;
  wire                       beat_step;
  reg  [           ID_W-1:0] burst_id_reg;

  assign ar_pop = ar_valid && (!burst_active || (beat_step && beat_last));

  rqc_axi_burst #(
      .ADDR_W(`RQC_AXI_ADDR_W)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (ar_pop),
      .load_addr (ar_data[13+:`RQC_AXI_ADDR_W]),
      .load_len  (ar_data[5+:8]),
      .load_size (ar_data[2+:3]),
      .load_burst(ar_data[1:0]),
      .step      (beat_step),
      .active    (burst_active),
      .addr      (beat_addr),
      .size      (beat_size),
      .last      (beat_last)
  );

  always @(posedge clk) begin
    if (ar_pop) begin
      burst_id_reg <= ar_data[AR_W-1-:ID_W];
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

  wire refused = ((kind == `RQC_HP_KIND_LMEM) && !drained)
      || ((kind == `RQC_HP_KIND_PROG) && core_running);
  wire is_decerr = (kind == `RQC_HP_KIND_DECERR);
  wire is_ram = !refused && ((kind == `RQC_HP_KIND_PROG) || (kind == `RQC_HP_KIND_SPAD));
  wire is_lmem = !refused && (kind == `RQC_HP_KIND_LMEM);
  wire is_regbus = (kind == `RQC_HP_KIND_REGBUS);
  wire is_csr = (kind == `RQC_HP_KIND_CSR);

  reg [2:0] src;
  always @(*) begin
    if (is_csr) begin
      src = SRC_CSR;
    end else if (is_lmem) begin
      src = SRC_LMEM;
    end else if (is_ram) begin
      src = (kind == `RQC_HP_KIND_SPAD) ? SRC_SPAD : SRC_PROG;
    end else begin
      src = SRC_NONE;
    end
  end

  // Two RAM reads for a 64-bit beat, one for a narrow beat
  reg sub_reg;
  wire two_reads = is_ram && (beat_size == 2'd3);
  wire final_read = !two_reads || sub_reg;
  wire [1:0] part = !two_reads ? PART_WHOLE : (sub_reg ? PART_HI : PART_LO);
  wire word_sel = two_reads ? sub_reg : beat_addr[2];

  // Slot pipeline: slot 0 is collected this cycle, and a lane memory access
  // enters at the far slot
  reg [SLOTS-1:0] slot_valid_reg;
  reg [2:0] slot_src_reg[0:FAR];
  reg [1:0] slot_part_reg[0:FAR];
  reg slot_half_reg[0:FAR];
  reg [ID_W-1:0] slot_id_reg[0:FAR];
  reg slot_last_reg[0:FAR];
  reg [1:0] slot_resp_reg[0:FAR];
  reg [11:3] csr_addr_reg;

  reg [CREDIT_W-1:0] credits_reg;
  wire r_pop = s_axi_rvalid && s_axi_rready;

  wire order_ok = (src == SRC_LMEM) || (slot_valid_reg[FAR:1] == {FAR{1'b0}});
  wire credit_ok = !final_read || (credits_reg != {CREDIT_W{1'b0}});
  wire issue_try = burst_active && order_ok && credit_ok;

  assign mem_req   = issue_try && is_ram;
  assign mem_spad  = (kind == `RQC_HP_KIND_SPAD);
  assign mem_addr  = {beat_addr[`RQC_PROG_ADDR_W+1:3], word_sel};

  assign lm_req    = issue_try && is_lmem;
  assign lm_sel    = dec_lmem_sel;
  assign lm_addr   = dec_lmem_addr;

  assign rb_req    = issue_try && is_regbus;
  assign rb_target = target;
  assign rb_addr   = beat_addr[`RQC_AXI_ADDR_W-1:3];

  reg issued;
  always @(*) begin
    if (is_regbus) begin
      issued = rb_req && rb_done;
    end else if (is_ram) begin
      issued = mem_req && mem_gnt;
    end else if (is_lmem) begin
      issued = lm_req && lm_gnt;
    end else begin
      issued = issue_try;
    end
  end

  assign beat_step       = issued && final_read;
  assign busy_read_pulse = issued && refused;

  wire [1:0] issue_resp = is_decerr ?
  `RQC_AXI_RESP_DECERR
  : refused ? `RQC_AXI_RESP_SLVERR : `RQC_AXI_RESP_OKAY;
  wire slot_issue = issued && !is_regbus;
  wire slot_issue_far = slot_issue && (src == SRC_LMEM);
  wire slot_issue_near = slot_issue && (src != SRC_LMEM);

  always @(posedge clk) begin
    if (!rst_n) begin
      sub_reg <= 1'b0;
    end else if (issued) begin
      sub_reg <= !final_read;
    end
  end

  // Slot valid bits
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
    end else begin
      slot_valid_reg[0]       <= slot_issue_near || slot_valid_reg[1];
      slot_valid_reg[FAR-1:1] <= slot_valid_reg[FAR:2];
      slot_valid_reg[FAR]     <= slot_issue_far;
    end
  end

  // Slot tags
  integer slot;

  always @(posedge clk) begin
    if (slot_issue_near) begin
      slot_src_reg[0]  <= src;
      slot_part_reg[0] <= part;
      slot_half_reg[0] <= dec_lmem_half;
      slot_id_reg[0]   <= burst_id_reg;
      slot_last_reg[0] <= beat_last && final_read;
      slot_resp_reg[0] <= issue_resp;
      csr_addr_reg     <= beat_addr[11:3];
    end else begin
      slot_src_reg[0]  <= slot_src_reg[1];
      slot_part_reg[0] <= slot_part_reg[1];
      slot_half_reg[0] <= slot_half_reg[1];
      slot_id_reg[0]   <= slot_id_reg[1];
      slot_last_reg[0] <= slot_last_reg[1];
      slot_resp_reg[0] <= slot_resp_reg[1];
    end
    for (slot = 1; slot < FAR; slot = slot + 1) begin
      slot_src_reg[slot]  <= slot_src_reg[slot+1];
      slot_part_reg[slot] <= slot_part_reg[slot+1];
      slot_half_reg[slot] <= slot_half_reg[slot+1];
      slot_id_reg[slot]   <= slot_id_reg[slot+1];
      slot_last_reg[slot] <= slot_last_reg[slot+1];
      slot_resp_reg[slot] <= slot_resp_reg[slot+1];
    end
    if (slot_issue_far) begin
      slot_src_reg[FAR]  <= src;
      slot_part_reg[FAR] <= part;
      slot_half_reg[FAR] <= dec_lmem_half;
      slot_id_reg[FAR]   <= burst_id_reg;
      slot_last_reg[FAR] <= beat_last;
      slot_resp_reg[FAR] <= issue_resp;
    end
  end

  // Collect
  reg  [63:0] collect_data;
  reg  [31:0] low_word_reg;
  wire [31:0] ram_word = (slot_src_reg[0] == SRC_SPAD) ? host_spad_rdata : host_prog_rdata;
  wire        collect_rb = rb_req && rb_done;
  wire        collect_slot = slot_valid_reg[0];

  always @(*) begin
    case (slot_src_reg[0])
      SRC_CSR:  collect_data = csr_rd_data;
      SRC_LMEM: collect_data = slot_half_reg[0] ? lm_rdata[127:64] : lm_rdata[63:0];
      SRC_PROG, SRC_SPAD: begin
        if (slot_part_reg[0] == PART_HI) begin
          collect_data = {ram_word, low_word_reg};
        end else begin
          collect_data = {ram_word, ram_word};
        end
      end
      default:  collect_data = 64'd0;
    endcase
  end

  always @(posedge clk) begin
    if (collect_slot && slot_part_reg[0] == PART_LO) begin
      low_word_reg <= ram_word;
    end
  end

  assign csr_rd_addr = csr_addr_reg;

  wire r_push = collect_rb || (collect_slot && slot_part_reg[0] != PART_LO);
  wire [R_W-1:0] r_push_data = collect_rb
      ? {burst_id_reg, rb_rdata, `RQC_AXI_RESP_OKAY, beat_last}
      : {slot_id_reg[0], collect_data, slot_resp_reg[0], slot_last_reg[0]};

  // Credits: one R FIFO entry is reserved for every beat in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      credits_reg <= R_DEPTH[CREDIT_W-1:0];
    end else begin
      credits_reg <= credits_reg - {{(CREDIT_W - 1) {1'b0}}, beat_step}
          + {{(CREDIT_W - 1) {1'b0}}, r_pop};
    end
  end

  // The credits guarantee room, so the ready is only watched by the checker
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-net"
  wire           r_fifo_ready;
`pragma diagnostic pop
  wire [R_W-1:0] r_data;
  wire           r_valid;

  rqc_host_fifo #(
      .WIDTH(R_W),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .s_valid  (r_push),
      .s_ready  (r_fifo_ready),
      .s_data   (r_push_data),
      .m_valid  (r_valid),
      .m_ready  (s_axi_rready),
      .m_data   (r_data)
  );

  assign s_axi_rvalid = r_valid && rst_n;
  assign s_axi_rid = r_data[R_W-1-:ID_W];
  assign s_axi_rdata = r_data[66:3];
  assign s_axi_rresp = r_data[2:1];
  assign s_axi_rlast = r_data[0];

endmodule
