`include "rqc_defs.vh"

// Proof harness for the host port's clock gates: channel FIFO storage, lane
// memory words and read data, register bus fields and the program and
// scratchpad read paths
//
// The blocks are proved alone with every input free, so the result holds for
// each instance in the port.
module rqc_gate_host_formal (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        test_mode,
    // FIFOs
    input logic                        w_valid,
    input logic [                71:0] w_data,
    input logic                        w_pop,
    input logic                        r_valid,
    input logic [                70:0] r_data,
    input logic                        r_pop,
    // Lane memory
    input logic                        lm_wr_valid,
    input logic [ `RQC_LMEM_SEL_W-1:0] lm_wr_sel,
    input logic [`RQC_LMEM_ADDR_W-1:0] lm_wr_addr,
    input logic                        lm_wr_half,
    input logic [                63:0] lm_wr_data,
    input logic [                 7:0] lm_wr_strb,
    input logic                        lm_rd_req,
    input logic [ `RQC_LMEM_SEL_W-1:0] lm_rd_sel,
    input logic [`RQC_LMEM_ADDR_W-1:0] lm_rd_addr,
    // Register bus
    input logic                        rb_wr_req,
    input logic [                 1:0] rb_wr_target,
    input logic [ `RQC_AXI_ADDR_W-1:3] rb_wr_addr,
    input logic [                63:0] rb_wr_wdata,
    input logic [                 7:0] rb_wr_wstrb,
    input logic                        rb_rd_req,
    input logic [                 1:0] rb_rd_target,
    input logic [ `RQC_AXI_ADDR_W-1:3] rb_rd_addr,
    input logic [                 3:0] rb_acks,
    // Program and scratchpad
    input logic                        prog_rd_en,
    input logic [`RQC_PROG_ADDR_W-1:0] prog_rd_addr,
    input logic                        spad_req,
    input logic                        spad_we,
    input logic [`RQC_SPAD_ADDR_W-1:0] spad_addr,
    input logic [                31:0] spad_wdata,
    input logic                        mem_wr_req,
    input logic                        mem_wr_spad,
    input logic                        mem_wr_we,
    input logic [`RQC_PROG_ADDR_W-1:0] mem_wr_addr,
    input logic [                31:0] mem_wr_wdata,
    input logic                        mem_rd_req,
    input logic                        mem_rd_spad,
    input logic [`RQC_PROG_ADDR_W-1:0] mem_rd_addr,
    // Control and status registers, status and events left free
    input logic                        csr_wr_en,
    input logic [                11:3] csr_wr_addr,
    input logic [                47:0] csr_wr_data,
    input logic [                 5:0] csr_wr_strb,
    input logic [                11:3] csr_rd_addr,
    input logic [               511:0] csr_status
);

  // Blocks under proof
  // verilator lint_off UNUSEDSIGNAL
  logic                        w_ready;
  logic                        w_out_valid;
  logic [                71:0] w_out;
  logic                        r_ready;
  logic                        r_out_valid;
  logic [                70:0] r_out;
  logic                        lm_rd_gnt;
  logic [`RQC_LMEM_DATA_W-1:0] lm_rd_data;
  logic                        lmem_req;
  logic                        lmem_we;
  logic [ `RQC_LMEM_SEL_W-1:0] lmem_sel;
  logic [`RQC_LMEM_ADDR_W-1:0] lmem_addr;
  logic [`RQC_LMEM_DATA_W-1:0] lmem_wdata;
  logic                        rb_wr_done;
  logic                        rb_rd_done;
  logic [                63:0] rb_rd_rdata;
  logic [                 3:0] rb_reqs;
  logic                        rb_we;
  logic [ `RQC_AXI_ADDR_W-1:0] rb_addr;
  logic [                63:0] rb_wdata;
  logic [                 7:0] rb_wstrb;
  logic [                31:0] prog_rd_data;
  logic [                31:0] spad_rdata;
  logic                        mem_wr_gnt;
  logic                        mem_rd_gnt;
  logic [                31:0] host_prog_rdata;
  logic [                31:0] host_spad_rdata;
  logic [                63:0] csr_rd_data;
  logic [                15:0] csr_outputs;
  logic [`RQC_PROG_ADDR_W-1:0] csr_start_pc;
  logic [     `RQC_TIME_W-1:0] csr_epoch;
  logic [                 5:0] csr_record_reserve;
  // verilator lint_on UNUSEDSIGNAL

  rqc_host_fifo #(
      .WIDTH(72),
      .DEPTH(2)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .s_valid  (w_valid),
      .s_ready  (w_ready),
      .s_data   (w_data),
      .m_valid  (w_out_valid),
      .m_ready  (w_pop),
      .m_data   (w_out)
  );

  rqc_host_fifo #(
      .WIDTH(71),
      .DEPTH(6)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .s_valid  (r_valid),
      .s_ready  (r_ready),
      .s_data   (r_data),
      .m_valid  (r_out_valid),
      .m_ready  (r_pop),
      .m_data   (r_out)
  );

  rqc_host_lmem u_lmem (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode         (test_mode),
      .wr_valid          (lm_wr_valid),
      .wr_sel            (lm_wr_sel),
      .wr_addr           (lm_wr_addr),
      .wr_half           (lm_wr_half),
      .wr_data           (lm_wr_data),
      .wr_strb           (lm_wr_strb),
      .rd_req            (lm_rd_req),
      .rd_sel            (lm_rd_sel),
      .rd_addr           (lm_rd_addr),
      .rd_gnt            (lm_rd_gnt),
      .rd_data           (lm_rd_data),
      .lmem_req          (lmem_req),
      .lmem_we           (lmem_we),
      .lmem_sel          (lmem_sel),
      .lmem_addr         (lmem_addr),
      .lmem_wdata        (lmem_wdata),
      .lmem_rdata_tone   ('0),
      .lmem_rdata_flux   ('0),
      .lmem_rdata_readout('0)
  );

  rqc_host_regbus u_regbus (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_mode   (test_mode),
      .wr_req      (rb_wr_req),
      .wr_target   (rb_wr_target),
      .wr_addr     (rb_wr_addr),
      .wr_wdata    (rb_wr_wdata),
      .wr_wstrb    (rb_wr_wstrb),
      .wr_done     (rb_wr_done),
      .rd_req      (rb_rd_req),
      .rd_target   (rb_rd_target),
      .rd_addr     (rb_rd_addr),
      .rd_done     (rb_rd_done),
      .rd_rdata    (rb_rd_rdata),
      .rb_cal_req  (rb_reqs[0]),
      .rb_res_req  (rb_reqs[1]),
      .rb_tl_req   (rb_reqs[2]),
      .rb_pwr_req  (rb_reqs[3]),
      .rb_we       (rb_we),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_wstrb    (rb_wstrb),
      .rb_cal_ack  (rb_acks[0]),
      .rb_cal_rdata('0),
      .rb_res_ack  (rb_acks[1]),
      .rb_res_rdata('0),
      .rb_tl_ack   (rb_acks[2]),
      .rb_tl_rdata ('0),
      .rb_pwr_ack  (rb_acks[3]),
      .rb_pwr_rdata('0)
  );

  rqc_host_mem u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_mode      (test_mode),
      .prog_rd_en     (prog_rd_en),
      .prog_rd_addr   (prog_rd_addr),
      .prog_rd_data   (prog_rd_data),
      .spad_req       (spad_req),
      .spad_we        (spad_we),
      .spad_addr      (spad_addr),
      .spad_wdata     (spad_wdata),
      .spad_rdata     (spad_rdata),
      .wr_req         (mem_wr_req),
      .wr_spad        (mem_wr_spad),
      .wr_we          (mem_wr_we),
      .wr_addr        (mem_wr_addr),
      .wr_wdata       (mem_wr_wdata),
      .wr_gnt         (mem_wr_gnt),
      .rd_req         (mem_rd_req),
      .rd_spad        (mem_rd_spad),
      .rd_addr        (mem_rd_addr),
      .rd_gnt         (mem_rd_gnt),
      .host_prog_rdata(host_prog_rdata),
      .host_spad_rdata(host_spad_rdata)
  );

  // The status and event inputs are slices of one free word
  rqc_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_mode        (test_mode),
      .wr_en            (csr_wr_en),
      .wr_addr          (csr_wr_addr),
      .wr_data          (csr_wr_data),
      .wr_strb          (csr_wr_strb),
      .rd_addr          (csr_rd_addr),
      .rd_data          (csr_rd_data),
      .busy_write_pulse (csr_status[0]),
      .core_running     (csr_outputs[0]),
      .run_pulse        (csr_outputs[1]),
      .stop_pulse       (csr_outputs[2]),
      .start_pc         (csr_start_pc),
      .core_rst_n       (csr_outputs[3]),
      .commit_pending   (csr_outputs[4]),
      .sync_arm         (csr_outputs[5]),
      .epoch            (csr_epoch),
      .gate_force       (csr_outputs[6]),
      .record_reserve   (csr_record_reserve),
      .drained          (csr_outputs[7]),
      .late_clear       (csr_outputs[8]),
      .irq              (csr_outputs[9]),
      .core_state       (csr_status[2:1]),
      .halt_pc          (csr_status[16:3]),
      .halt_cause       (csr_status[20:17]),
      .issue_idle       (csr_status[21]),
      .timeline_empty   (csr_status[22]),
      .lane_busy        (csr_status[46:23]),
      .results_busy     (csr_status[47]),
      .copy_busy        (csr_status[48]),
      .commit_done_pulse(csr_status[49]),
      .sync_done_pulse  (csr_status[50]),
      .timebase         (csr_status[98:51]),
      .cursor_start     (csr_status[146:99]),
      .rebase           (csr_status[210:147]),
      .version          (csr_status[226:211]),
      .late_info        (csr_status[279:227]),
      .err_set_classical(csr_status[279+`RQC_ERR_W:280]),
      .err_set_issue    (csr_status[335+`RQC_ERR_W:336]),
      .err_set_timeline (csr_status[351+`RQC_ERR_W:352]),
      .cut_set          (csr_status[374:368]),
      .err_info_pulse   (csr_status[300]),
      .err_info         (csr_status[313:301]),
      .sat_set          (csr_status[335:314])
  );

  assign csr_outputs[15:10] = '0;

  // Start in reset
  logic started_reg;

  initial started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Everything behind each gate
  // The clock-gate cell of this proof passes every edge, so a register whose
  // gate was shut must come out of that edge unchanged by itself. The macros
  // are black boxes: they may change only in a cycle with their chip select.
  wire [2*72-1:0] w_entries = {u_w_fifo.entry_reg[1], u_w_fifo.entry_reg[0]};
  wire [6*71-1:0] r_entries = {
    u_r_fifo.entry_reg[5],
    u_r_fifo.entry_reg[4],
    u_r_fifo.entry_reg[3],
    u_r_fifo.entry_reg[2],
    u_r_fifo.entry_reg[1],
    u_r_fifo.entry_reg[0]
  };
  wire [4*`RQC_LMEM_DATA_W+`RQC_LMEM_SEL_W+`RQC_LMEM_ADDR_W-1:0] words = {
    u_lmem.hold_tone_reg,
    u_lmem.hold_flux_reg,
    u_lmem.hold_weight_reg,
    u_lmem.sel_reg,
    u_lmem.addr_reg,
    u_lmem.wdata_reg
  };
  wire [`RQC_AXI_ADDR_W-4+64+8:0] fields = {
    u_regbus.addr_reg, u_regbus.wdata_reg, u_regbus.wstrb_reg
  };
  wire [67:0] prog_path = {
    u_mem.u_prog_ram.g_macros.read_reg,
    u_mem.u_prog_ram.g_macros.g_rows.row_reg,
    u_mem.u_prog_ram.g_macros.hold_reg,
    u_mem.fetch_hold_reg
  };
  wire [66:0] spad_path = {
    u_mem.u_spad_ram.g_macros.read_reg,
    u_mem.u_spad_ram.g_macros.g_rows.row_reg,
    u_mem.u_spad_ram.g_macros.hold_reg,
    u_mem.spad_hold_reg
  };

  wire [`RQC_PROG_ADDR_W+`RQC_ERR_W+`RQC_TIME_W+5:0] settings = {
    u_csr.start_pc_reg, u_csr.irq_en_reg, u_csr.epoch_reg, u_csr.record_cfg_reg
  };

  logic [5:0] pass_reg;
  logic rdata_pass_reg;
  logic settings_pass_reg;
  logic [$bits(settings)-1:0] settings_reg;
  logic [2*72-1:0] w_entries_reg;
  logic [6*71-1:0] r_entries_reg;
  logic [$bits(words)-1:0] words_reg;
  logic [`RQC_LMEM_DATA_W-1:0] rdata_reg;
  logic [$bits(fields)-1:0] fields_reg;
  logic [67:0] prog_path_reg;
  logic [66:0] spad_path_reg;

  always @(posedge clk) begin
    pass_reg <= {
      u_w_fifo.storage_en,
      u_r_fifo.storage_en,
      u_lmem.word_en,
      u_regbus.field_en,
      u_mem.u_prog_gate.en,
      u_mem.u_spad_gate.en
    } | {6{test_mode}};
    w_entries_reg <= w_entries;
    r_entries_reg <= r_entries;
    words_reg <= words;
    rdata_pass_reg <= u_lmem.rdata_en || test_mode;
    rdata_reg <= u_lmem.rdata_reg;
    fields_reg <= fields;
    prog_path_reg <= prog_path;
    spad_path_reg <= spad_path;
    settings_pass_reg <= u_csr.settings_en || test_mode;
    settings_reg <= settings;
  end

  // Properties
  always @(posedge clk) begin
    if (started_reg) begin
      a_w_push : assert (!u_w_fifo.push || u_w_fifo.storage_en);
      a_r_push : assert (!u_r_fifo.push || u_r_fifo.storage_en);
      a_lmem_write : assert (!lm_wr_valid || u_lmem.word_en);
      a_lmem_read : assert (!lm_rd_gnt || u_lmem.word_en);
      a_lmem_rdata : assert (!u_lmem.read_due_reg || u_lmem.rdata_en);
      a_regbus_launch : assert (!(u_regbus.launch_wr || u_regbus.launch_rd) || u_regbus.field_en);
      a_prog_select : assert (!u_mem.prog_cs || u_mem.u_prog_gate.en);
      a_spad_select : assert (!u_mem.spad_cs || u_mem.u_spad_gate.en);

      a_w_held : assert (pass_reg[5] || w_entries == w_entries_reg);
      a_r_held : assert (pass_reg[4] || r_entries == r_entries_reg);
      a_words_held : assert (pass_reg[3] || words == words_reg);
      a_rdata_held : assert (rdata_pass_reg || u_lmem.rdata_reg == rdata_reg);
      a_fields_held : assert (pass_reg[2] || fields == fields_reg);
      a_prog_held : assert (pass_reg[1] || prog_path == prog_path_reg);
      a_spad_held : assert (pass_reg[0] || spad_path == spad_path_reg);
      a_settings_write :
      assert (!(u_csr.wr_start_pc || u_csr.wr_irq_en || u_csr.wr_epoch || u_csr.wr_record_cfg) ||
              u_csr.settings_en);
      a_settings_reset : assert (rst_n || u_csr.settings_en);
      a_settings_held : assert (settings_pass_reg || settings == settings_reg);

      c_r_waiting : cover (rst_n && !test_mode && r_out_valid && !r_pop && !u_r_fifo.storage_en);
      c_prog_shut : cover (rst_n && !test_mode && prog_path_reg[67] && !u_mem.u_prog_gate.en);
      c_rdata_load : cover (rst_n && !test_mode && u_lmem.read_due_reg);
    end
  end

endmodule
