// Cover points of the host port, and the commit request seen by its CSRs
`include "rqc_defs.vh"
module rqc_host_port_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [19:0] s_axi_awaddr,
    input logic [ 7:0] s_axi_awlen,
    input logic [ 2:0] s_axi_awsize,
    input logic [ 1:0] s_axi_awburst,
    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic [19:0] s_axi_araddr,
    input logic [ 7:0] s_axi_arlen,
    input logic [ 2:0] s_axi_arsize,
    input logic [ 1:0] s_axi_arburst,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [ 1:0] s_axi_rresp,
    input logic        s_axi_rlast,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic        copy_busy,
    input logic        commit_request,
    input logic        beat_go,
    input logic [ 1:0] beat_size,
    input logic [ 7:0] beat_strb,
    input logic [ 7:0] lane_mask,
    input logic [ 2:0] write_kind,
    input logic        busy_write_pulse,
    input logic        merge_active,
    input logic        word_full,
    input logic        pipe_hit
);

  localparam logic [1:0] BURST_WRAP = 2'd2;

  // Offset of a WRAP start inside its wrap boundary
  function automatic logic wraps(logic [19:0] addr, logic [7:0] len, logic [2:0] size,
                                 logic [1:0] burst);
    logic [19:0] span = ({12'd0, len} + 20'd1) << size;
    return burst == BURST_WRAP && (addr & (span - 20'd1)) != 20'd0;
  endfunction

  wire        aw_go = s_axi_awvalid && s_axi_awready;
  wire        ar_go = s_axi_arvalid && s_axi_arready;
  wire        r_go = s_axi_rvalid && s_axi_rready;

  // Read burst history and the cycle after rst_n
  logic       r_inside;
  logic [1:0] r_resp_before;
  logic       in_reset_before;

  always_ff @(posedge clk) begin
    in_reset_before <= !rst_n;
    if (!rst_n) begin
      r_inside <= 1'b0;
    end else if (r_go) begin
      r_inside      <= !s_axi_rlast;
      r_resp_before <= s_axi_rresp;
    end
  end

  cp_host_wrap_burst :
  cover property (@(posedge clk) rst_n && (aw_go && wraps(
      s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst
  ) || ar_go && wraps(
      s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst
  )));

  cp_host_narrow_strobe :
  cover property (@(posedge clk) rst_n && beat_go && beat_size != 2'd3 && beat_strb != 8'd0 &&
      beat_strb != lane_mask);

  cp_host_window_crossing :
  cover property (@(posedge clk) rst_n && r_go && r_inside && s_axi_rresp != r_resp_before);

  cp_host_busy_write :
  cover property (@(posedge clk) rst_n && busy_write_pulse && write_kind == `RQC_HP_KIND_PROG);

  cp_host_read_meets_write :
  cover property (@(posedge clk) rst_n && aw_go && ar_go && s_axi_awaddr[19:3] == s_axi_araddr[19:3]);

  cp_host_spad_collision :
  cover property (@(posedge clk) rst_n && merge_active && !word_full && pipe_hit);

  cp_host_first_cycle :
  cover property (@(posedge clk) rst_n && in_reset_before && (aw_go || ar_go));

  // Listed with the calibration bank, seen here because COMMIT is a CSR
  cp_calib_commit_during_copy :
  cover property (@(posedge clk) rst_n && commit_request && copy_busy);

endmodule

bind rqc_host_port rqc_host_port_cover u_host_port_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axi_awaddr    (s_axi_awaddr),
    .s_axi_awlen     (s_axi_awlen),
    .s_axi_awsize    (s_axi_awsize),
    .s_axi_awburst   (s_axi_awburst),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_araddr    (s_axi_araddr),
    .s_axi_arlen     (s_axi_arlen),
    .s_axi_arsize    (s_axi_arsize),
    .s_axi_arburst   (s_axi_arburst),
    .s_axi_arvalid   (s_axi_arvalid),
    .s_axi_arready   (s_axi_arready),
    .s_axi_rresp     (s_axi_rresp),
    .s_axi_rlast     (s_axi_rlast),
    .s_axi_rvalid    (s_axi_rvalid),
    .s_axi_rready    (s_axi_rready),
    .copy_busy       (copy_busy),
    .commit_request  (u_csr.commit_req),
    .beat_go         (u_write.beat_go),
    .beat_size       (u_write.beat_size),
    .beat_strb       (u_write.beat_strb),
    .lane_mask       (u_write.lane_mask),
    .write_kind      (u_write.kind),
    .busy_write_pulse(u_write.busy_write_pulse),
    .merge_active    (u_write.mem_active),
    .word_full       (u_write.word_full),
    .pipe_hit        (u_write.pipe_hit)
);
