`include "rqc_defs.vh"

// Host port: AXI4 slave, control and status registers, program RAM and scratchpad
//
// Independent write and read engines share the targets behind the port: the
// CSRs, the program and scratchpad RAMs, the register bus to the calibration
// bank, results, timeline and power manager, and the lane memory bus to the
// envelope and weight RAMs. Wherever both engines meet on one resource in one
// cycle the write goes first.
module rqc_host_port #(
    parameter AXI_ID_WIDTH = 4,
    parameter TONE_LINES   = 6
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   test_mode,
    // AXI write address
    input  wire [               AXI_ID_WIDTH-1:0] s_axi_awid,
    input  wire [            `RQC_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                            7:0] s_axi_awlen,
    input  wire [                            2:0] s_axi_awsize,
    input  wire [                            1:0] s_axi_awburst,
    // Lock, cache, prot and qos are ignored and write beats are counted from
    // AWLEN, so these inputs carry a lint waiver
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
    input  wire                                   s_axi_awlock,
    input  wire [                            3:0] s_axi_awcache,
    input  wire [                            2:0] s_axi_awprot,
    input  wire [                            3:0] s_axi_awqos,
`pragma diagnostic pop
    input  wire                                   s_axi_awvalid,
    output wire                                   s_axi_awready,
    // AXI write data
    input  wire [                           63:0] s_axi_wdata,
    input  wire [                            7:0] s_axi_wstrb,
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
    input  wire                                   s_axi_wlast,
`pragma diagnostic pop
    input  wire                                   s_axi_wvalid,
    output wire                                   s_axi_wready,
    // AXI write response
    output wire [               AXI_ID_WIDTH-1:0] s_axi_bid,
    output wire [                            1:0] s_axi_bresp,
    output wire                                   s_axi_bvalid,
    input  wire                                   s_axi_bready,
    // AXI read address
    input  wire [               AXI_ID_WIDTH-1:0] s_axi_arid,
    input  wire [            `RQC_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                            7:0] s_axi_arlen,
    input  wire [                            2:0] s_axi_arsize,
    input  wire [                            1:0] s_axi_arburst,
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
    input  wire                                   s_axi_arlock,
    input  wire [                            3:0] s_axi_arcache,
    input  wire [                            2:0] s_axi_arprot,
    input  wire [                            3:0] s_axi_arqos,
`pragma diagnostic pop
    input  wire                                   s_axi_arvalid,
    output wire                                   s_axi_arready,
    // AXI read data
    output wire [               AXI_ID_WIDTH-1:0] s_axi_rid,
    output wire [                           63:0] s_axi_rdata,
    output wire [                            1:0] s_axi_rresp,
    output wire                                   s_axi_rlast,
    output wire                                   s_axi_rvalid,
    input  wire                                   s_axi_rready,
    output wire                                   irq,
    // Program fetch
    input  wire                                   prog_rd_en,
    input  wire [           `RQC_PROG_ADDR_W-1:0] prog_rd_addr,
    output wire [                           31:0] prog_rd_data,
    // Scratchpad
    input  wire                                   spad_req,
    input  wire                                   spad_we,
    input  wire [           `RQC_SPAD_ADDR_W-1:0] spad_addr,
    input  wire [                           31:0] spad_wdata,
    output wire [                           31:0] spad_rdata,
    // Control out
    output wire                                   run_pulse,
    output wire                                   stop_pulse,
    output wire [           `RQC_PROG_ADDR_W-1:0] start_pc,
    output wire                                   core_rst_n,
    output wire                                   commit_pending,
    output wire                                   sync_arm,
    output wire [                `RQC_TIME_W-1:0] epoch,
    output wire                                   gate_force,
    output wire [                            5:0] record_reserve,
    output wire                                   drained,
    output wire                                   late_clear,
    // Status in
    input  wire [                            1:0] core_state,
    input  wire [           `RQC_PROG_ADDR_W-1:0] halt_pc,
    input  wire [                            3:0] halt_cause,
    input  wire                                   issue_idle,
    input  wire                                   timeline_empty,
    input  wire [             `RQC_NUM_LANES-1:0] lane_busy,
    input  wire                                   results_busy,
    input  wire                                   copy_busy,
    input  wire                                   commit_done_pulse,
    input  wire                                   sync_done_pulse,
    input  wire [                `RQC_TIME_W-1:0] timebase,
    input  wire [                `RQC_TIME_W-1:0] cursor_start,
    input  wire [                             63:0] rebase,
    input  wire [             `RQC_VERSION_W-1:0] version,
    input  wire [                           52:0] late_info,
    // Events in
    input  wire [                 `RQC_ERR_W-1:0] err_set_classical,
    input  wire [                 `RQC_ERR_W-1:0] err_set_issue,
    input  wire [                 `RQC_ERR_W-1:0] err_set_timeline,
    input  wire [                            6:0] cut_set,
    input  wire                                   err_info_pulse,
    input  wire [                           12:0] err_info,
    input  wire [                           21:0] sat_set,
    // Register bus
    output wire                                   rb_cal_req,
    output wire                                   rb_res_req,
    output wire                                   rb_tl_req,
    output wire                                   rb_pwr_req,
    output wire                                   rb_we,
    output wire [            `RQC_AXI_ADDR_W-1:0] rb_addr,
    output wire [                           63:0] rb_wdata,
    output wire [                            7:0] rb_wstrb,
    input  wire                                   rb_cal_ack,
    input  wire [                           63:0] rb_cal_rdata,
    input  wire                                   rb_res_ack,
    input  wire [                           63:0] rb_res_rdata,
    input  wire                                   rb_tl_ack,
    input  wire [                           63:0] rb_tl_rdata,
    input  wire                                   rb_pwr_ack,
    input  wire [                           63:0] rb_pwr_rdata,
    // Lane memory bus
    output wire                                   lmem_req,
    output wire                                   lmem_we,
    output wire [            `RQC_LMEM_SEL_W-1:0] lmem_sel,
    output wire [           `RQC_LMEM_ADDR_W-1:0] lmem_addr,
    output wire [           `RQC_LMEM_DATA_W-1:0] lmem_wdata,
    input  wire [TONE_LINES*`RQC_LMEM_DATA_W-1:0] lmem_rdata_tone,
    input  wire [           `RQC_LMEM_DATA_W-1:0] lmem_rdata_flux,
    input  wire [           `RQC_LMEM_DATA_W-1:0] lmem_rdata_readout
);

  wire                        core_running;
  wire                        busy_write_pulse;
  wire                        busy_read_pulse;

  // CSR ports
  wire                        csr_wr_en;
  wire [                11:3] csr_wr_addr;
  wire [                47:0] csr_wr_data;
  wire [                 5:0] csr_wr_strb;
  wire [                11:3] csr_rd_addr;
  wire [                63:0] csr_rd_data;

  // RAM ports
  wire                        wr_mem_req;
  wire                        wr_mem_spad;
  wire                        wr_mem_we;
  wire [`RQC_PROG_ADDR_W-1:0] wr_mem_addr;
  wire [                31:0] wr_mem_wdata;
  wire                        wr_mem_gnt;
  wire                        rd_mem_req;
  wire                        rd_mem_spad;
  wire [`RQC_PROG_ADDR_W-1:0] rd_mem_addr;
  wire                        rd_mem_gnt;
  wire [                31:0] host_prog_rdata;
  wire [                31:0] host_spad_rdata;

  // Register bus ports
  wire                        wr_rb_req;
  wire [                 1:0] wr_rb_target;
  wire [ `RQC_AXI_ADDR_W-1:3] wr_rb_addr;
  wire [                63:0] wr_rb_wdata;
  wire [                 7:0] wr_rb_wstrb;
  wire                        wr_rb_done;
  wire                        rd_rb_req;
  wire [                 1:0] rd_rb_target;
  wire [ `RQC_AXI_ADDR_W-1:3] rd_rb_addr;
  wire                        rd_rb_done;
  wire [                63:0] rd_rb_rdata;

  // Lane memory ports
  wire                        wr_lm_valid;
  wire [ `RQC_LMEM_SEL_W-1:0] wr_lm_sel;
  wire [`RQC_LMEM_ADDR_W-1:0] wr_lm_addr;
  wire                        wr_lm_half;
  wire [                63:0] wr_lm_data;
  wire [                 7:0] wr_lm_strb;
  wire                        rd_lm_req;
  wire [ `RQC_LMEM_SEL_W-1:0] rd_lm_sel;
  wire [`RQC_LMEM_ADDR_W-1:0] rd_lm_addr;
  wire                        rd_lm_gnt;
  wire [`RQC_LMEM_DATA_W-1:0] rd_lm_data;

  // Write engine
  rqc_axi_write #(
      .ID_W(AXI_ID_WIDTH)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_mode       (test_mode),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .core_running    (core_running),
      .drained         (drained),
      .busy_write_pulse(busy_write_pulse),
      .csr_wr_en       (csr_wr_en),
      .csr_wr_addr     (csr_wr_addr),
      .csr_wr_data     (csr_wr_data),
      .csr_wr_strb     (csr_wr_strb),
      .mem_req         (wr_mem_req),
      .mem_spad        (wr_mem_spad),
      .mem_we          (wr_mem_we),
      .mem_addr        (wr_mem_addr),
      .mem_wdata       (wr_mem_wdata),
      .mem_gnt         (wr_mem_gnt),
      .host_prog_rdata (host_prog_rdata),
      .host_spad_rdata (host_spad_rdata),
      .spad_req        (spad_req),
      .spad_we         (spad_we),
      .spad_addr       (spad_addr),
      .rb_req          (wr_rb_req),
      .rb_target       (wr_rb_target),
      .rb_addr         (wr_rb_addr),
      .rb_wdata        (wr_rb_wdata),
      .rb_wstrb        (wr_rb_wstrb),
      .rb_done         (wr_rb_done),
      .lm_valid        (wr_lm_valid),
      .lm_sel          (wr_lm_sel),
      .lm_addr         (wr_lm_addr),
      .lm_half         (wr_lm_half),
      .lm_data         (wr_lm_data),
      .lm_strb         (wr_lm_strb)
  );

  // Read engine
  rqc_axi_read #(
      .ID_W(AXI_ID_WIDTH)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_mode      (test_mode),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .core_running   (core_running),
      .drained        (drained),
      .busy_read_pulse(busy_read_pulse),
      .csr_rd_addr    (csr_rd_addr),
      .csr_rd_data    (csr_rd_data),
      .mem_req        (rd_mem_req),
      .mem_spad       (rd_mem_spad),
      .mem_addr       (rd_mem_addr),
      .mem_gnt        (rd_mem_gnt),
      .host_prog_rdata(host_prog_rdata),
      .host_spad_rdata(host_spad_rdata),
      .rb_req         (rd_rb_req),
      .rb_target      (rd_rb_target),
      .rb_addr        (rd_rb_addr),
      .rb_done        (rd_rb_done),
      .rb_rdata       (rd_rb_rdata),
      .lm_req         (rd_lm_req),
      .lm_sel         (rd_lm_sel),
      .lm_addr        (rd_lm_addr),
      .lm_gnt         (rd_lm_gnt),
      .lm_rdata       (rd_lm_data)
  );

  // Registers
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
      .busy_write_pulse (busy_write_pulse || busy_read_pulse),
      .core_running     (core_running),
      .run_pulse        (run_pulse),
      .stop_pulse       (stop_pulse),
      .start_pc         (start_pc),
      .core_rst_n       (core_rst_n),
      .commit_pending   (commit_pending),
      .sync_arm         (sync_arm),
      .epoch            (epoch),
      .gate_force       (gate_force),
      .record_reserve   (record_reserve),
      .drained          (drained),
      .late_clear       (late_clear),
      .irq              (irq),
      .core_state       (core_state),
      .halt_pc          (halt_pc),
      .halt_cause       (halt_cause),
      .issue_idle       (issue_idle),
      .timeline_empty   (timeline_empty),
      .lane_busy        (lane_busy),
      .results_busy     (results_busy),
      .copy_busy        (copy_busy),
      .commit_done_pulse(commit_done_pulse),
      .sync_done_pulse  (sync_done_pulse),
      .timebase         (timebase),
      .cursor_start     (cursor_start),
      .rebase           (rebase),
      .version          (version),
      .late_info        (late_info),
      .err_set_classical(err_set_classical),
      .err_set_issue    (err_set_issue),
      .err_set_timeline (err_set_timeline),
      .cut_set          (cut_set),
      .err_info_pulse   (err_info_pulse),
      .err_info         (err_info),
      .sat_set          (sat_set)
  );

  // Program RAM and scratchpad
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
      .wr_req         (wr_mem_req),
      .wr_spad        (wr_mem_spad),
      .wr_we          (wr_mem_we),
      .wr_addr        (wr_mem_addr),
      .wr_wdata       (wr_mem_wdata),
      .wr_gnt         (wr_mem_gnt),
      .rd_req         (rd_mem_req),
      .rd_spad        (rd_mem_spad),
      .rd_addr        (rd_mem_addr),
      .rd_gnt         (rd_mem_gnt),
      .host_prog_rdata(host_prog_rdata),
      .host_spad_rdata(host_spad_rdata)
  );

  // Register bus master
  rqc_host_regbus u_regbus (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_mode   (test_mode),
      .wr_req      (wr_rb_req),
      .wr_target   (wr_rb_target),
      .wr_addr     (wr_rb_addr),
      .wr_wdata    (wr_rb_wdata),
      .wr_wstrb    (wr_rb_wstrb),
      .wr_done     (wr_rb_done),
      .rd_req      (rd_rb_req),
      .rd_target   (rd_rb_target),
      .rd_addr     (rd_rb_addr),
      .rd_done     (rd_rb_done),
      .rd_rdata    (rd_rb_rdata),
      .rb_cal_req  (rb_cal_req),
      .rb_res_req  (rb_res_req),
      .rb_tl_req   (rb_tl_req),
      .rb_pwr_req  (rb_pwr_req),
      .rb_we       (rb_we),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_wstrb    (rb_wstrb),
      .rb_cal_ack  (rb_cal_ack),
      .rb_cal_rdata(rb_cal_rdata),
      .rb_res_ack  (rb_res_ack),
      .rb_res_rdata(rb_res_rdata),
      .rb_tl_ack   (rb_tl_ack),
      .rb_tl_rdata (rb_tl_rdata),
      .rb_pwr_ack  (rb_pwr_ack),
      .rb_pwr_rdata(rb_pwr_rdata)
  );

  // Lane memory bus master
  rqc_host_lmem #(
      .TONE_LINES(TONE_LINES)
  ) u_lmem (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode         (test_mode),
      .wr_valid          (wr_lm_valid),
      .wr_sel            (wr_lm_sel),
      .wr_addr           (wr_lm_addr),
      .wr_half           (wr_lm_half),
      .wr_data           (wr_lm_data),
      .wr_strb           (wr_lm_strb),
      .rd_req            (rd_lm_req),
      .rd_sel            (rd_lm_sel),
      .rd_addr           (rd_lm_addr),
      .rd_gnt            (rd_lm_gnt),
      .rd_data           (rd_lm_data),
      .lmem_req          (lmem_req),
      .lmem_we           (lmem_we),
      .lmem_sel          (lmem_sel),
      .lmem_addr         (lmem_addr),
      .lmem_wdata        (lmem_wdata),
      .lmem_rdata_tone   (lmem_rdata_tone),
      .lmem_rdata_flux   (lmem_rdata_flux),
      .lmem_rdata_readout(lmem_rdata_readout)
  );

endmodule
