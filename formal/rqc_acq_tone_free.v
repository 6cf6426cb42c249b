`include "rqc_defs.vh"

// Acquisition tone as the readout gate proof sees it: every output may be
// anything in any cycle
//
// The muted slot payload is written from the window inputs alone, so the
// proof needs nothing of the tone's datapath.
module rqc_acq_tone (
    // verilator lint_off UNUSEDSIGNAL
    input  wire                         clk,
    input  wire                         core_rst_n,
    input  wire                         start,
    input  wire [                  1:0] win_pos,
    input  wire [                  1:0] win_last_pos,
    input  wire [`RQC_WIN_CYCLES_W-1:0] win_cycles,
    input  wire [`RQC_WIN_WSTART_W-1:0] win_wstart,
    input  wire                         win_record,
    input  wire                         win_record_gap,
    input  wire [                  7:0] win_mask,
    input  wire                         win_credit,
    input  wire                         win_shot,
    input  wire [                 31:0] acc,
    input  wire [                 31:0] freq,
    input  wire [   4*2*`RQC_ADC_W-1:0] adc,
    input  wire                         three_state,
    input  wire [      `RQC_DISC_W-1:0] rot_cos,
    input  wire [      `RQC_DISC_W-1:0] rot_sin,
    input  wire [  `RQC_DISC_THR_W-1:0] threshold,
    input  wire [      `RQC_DISC_W-1:0] rot2_cos,
    input  wire [      `RQC_DISC_W-1:0] rot2_sin,
    input  wire [  `RQC_DISC_THR_W-1:0] threshold2,
    input  wire                         host_req,
    input  wire                         host_we,
    input  wire [ `RQC_LMEM_ADDR_W-1:0] host_addr,
    input  wire [ `RQC_LMEM_DATA_W-1:0] host_wdata,
    // verilator lint_on UNUSEDSIGNAL
    output wire                         kernel_active,
    output wire [ `RQC_LMEM_DATA_W-1:0] host_rdata,
    output wire                         result_load,
    output wire                         result_bit,
    output wire                         result_leaked,
    output wire [   `RQC_ACQ_ACC_W-1:0] result_i,
    output wire [   `RQC_ACQ_ACC_W-1:0] result_q,
    output wire                         result_record,
    output wire                         result_record_gap,
    output wire [                  7:0] result_mask,
    output wire                         result_credit,
    output wire                         result_shot,
    output wire [`RQC_WIN_CYCLES_W-1:0] result_cycles,
    output wire [                  1:0] result_pos,
    output wire                         busy
);

  (* anyseq *) wire any_kernel_active;
  (* anyseq *) wire [`RQC_LMEM_DATA_W-1:0] any_host_rdata;
  (* anyseq *) wire any_result_load;
  (* anyseq *) wire any_result_bit;
  (* anyseq *) wire any_result_leaked;
  (* anyseq *) wire [`RQC_ACQ_ACC_W-1:0] any_result_i;
  (* anyseq *) wire [`RQC_ACQ_ACC_W-1:0] any_result_q;
  (* anyseq *) wire any_result_record;
  (* anyseq *) wire any_result_record_gap;
  (* anyseq *) wire [7:0] any_result_mask;
  (* anyseq *) wire any_result_credit;
  (* anyseq *) wire any_result_shot;
  (* anyseq *) wire [`RQC_WIN_CYCLES_W-1:0] any_result_cycles;
  (* anyseq *) wire [1:0] any_result_pos;
  (* anyseq *) wire any_busy;

  assign kernel_active = any_kernel_active;
  assign host_rdata = any_host_rdata;
  assign result_load = any_result_load;
  assign result_bit = any_result_bit;
  assign result_leaked = any_result_leaked;
  assign result_i = any_result_i;
  assign result_q = any_result_q;
  assign result_record = any_result_record;
  assign result_record_gap = any_result_record_gap;
  assign result_mask = any_result_mask;
  assign result_credit = any_result_credit;
  assign result_shot = any_result_shot;
  assign result_cycles = any_result_cycles;
  assign result_pos = any_result_pos;
  assign busy = any_busy;

endmodule
