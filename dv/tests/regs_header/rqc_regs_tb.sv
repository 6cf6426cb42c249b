// Sample values of the shared include, as the simulator evaluates them
`include "rqc_defs.vh"

module rqc_regs_tb;

  logic [`RQC_REC_SHOT] rec_shot_field;
  logic [`RQC_OP_ACQ_DELAY] acq_delay_field;
  logic [`RQC_LATE_INFO_LANE] late_lane_field;

  wire [31:0] base_tone_env = `RQC_BASE_TONE_ENV;
  wire [31:0] csr_err_info = `RQC_CSR_ERR_INFO;
  wire [31:0] id_value = `RQC_CSR_ID_VALUE;
  wire [31:0] ctrl_gate_force = `RQC_CTRL_GATE_FORCE;
  wire [31:0] halt_spad = `RQC_HALT_SPAD;
  wire [31:0] rec_shot_lo = $right(rec_shot_field);
  wire [31:0] rec_shot_hi = $left(rec_shot_field);
  wire [31:0] acq_delay_lo = $right(acq_delay_field);
  wire [31:0] acq_delay_hi = $left(acq_delay_field);
  wire [31:0] late_lane_lo = $right(late_lane_field);
  wire [31:0] late_lane_hi = $left(late_lane_field);

endmodule
