`verilator_config

// The enable latch of the clock gate is the one intended latch of the design
lint_off -rule LATCH -file "*rtl/rqc_clock_gate.v" -match "*enable_latch*"

// The ICG cell model holds the same latch when the gate cell is linted in
lint_off -rule LATCH -file "*dv/macros/ICGx1_ASAP7_75t_R.sv" -match "*enable_latch*"

// Quantum issue reads only the defined fields of an opcode-table entry, the
// reserved bits between them are left unread on purpose
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_quantum_issue.v" -match "*op_rd_data*"

// The host port ignores AXI lock, cache, prot and qos as the specification
// says, and counts write beats from AWLEN; the AXI checker compares WLAST
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_host_port.v" -match "*s_axi_*lock*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_host_port.v" -match "*s_axi_*cache*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_host_port.v" -match "*s_axi_*prot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_host_port.v" -match "*s_axi_*qos*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_host_port.v" -match "*s_axi_wlast*"

// Bits [7:4] of err_info carry no field of ERR_INFO
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_csr.v" -match "*err_info*"

// R FIFO room is guaranteed by the read engine's credits; the AXI checker
// asserts it instead of the RTL
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_axi_read.v" -match "*r_fifo_ready*"

// Tone synthesis and sine/cosine: low bits dropped by the specified rounding
// shifts and high bits dropped by modulo-2^32 phase arithmetic
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_sincos.v" -match "*'phase'[3:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_sincos.v" -match "*'sine_product'[19:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_sincos.v" -match "*'cosine_product'[19:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_phase_acc.v" -match "*'freq'[31:30]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_tone_player.v" -match "*'play_gain_product'[15:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_tone_player.v" -match "*'product_*'[32,11:0]*"

// Tone player: envelope offsets are taken modulo 2,048 samples
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_flat_top.vh" -match "*'after'[13:12]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_tone_player.v" -match "*'sample_offset'[11]*"

// Read beats return the whole 64-bit word, so the byte offset is not used
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_axi_read.v" -match "*beat_addr*"

// Register bus addresses are 64-bit aligned, so targets ignore the low bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_calib_bank.v" -match "*rb_addr*"

// Timeline: payload bits 54:53 of a queue entry are reserved, and a tone
// line of four tones reads only the low half of the tone mask
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_arm_stage.v" -match "*rel_payload*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_arm_stage.v" -match "*rel_tones*"

// Timeline: the phase and window merges read only their own payload fields
// of the shared group copy
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_phase_merge.v" -match "*payload*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_window_merge.v" -match "*payload*"

// Readout: low bits dropped by the specified kernel and rotation shifts, and
// the timebase low bits, which are always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_acq_sample.v" -match "*'kernel_*_sum'[16:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_discriminator.v" -match "*'rotated_full'[14:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_feedline.v" -match "*'timebase'[1:0]*"

// Flux channel: low bits dropped by the specified scale and rounding shifts,
// and envelope offsets taken modulo 2,048 samples
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_flux_channel.v" -match "*'gain_product'[15:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_flux_channel.v" -match "*'product'[32,14:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_flux_channel.v" -match "*'sample_offset'[11]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_flux_channel.v" -match "*'step'[11]*"

// Timeline: conditions read only the state bits and sequence number of a
// result register, not its late and gap flags
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_arm_stage.v" -match "*result_reg*"

// Top level: outputs with no reader are left open. The XY accumulators are
// only for readout, which uses the readout-drive ones, halt_pulse duplicates
// ERR.HALT, lane_en serves lanes that gate their chip selects from their
// own state, and the power manager registers the timeline's lane_wake_next
// itself in place of the registered lane_wake
lint_off -rule PINCONNECTEMPTY -file "*rtl/rqc_top.v" -match "*acc_out*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rqc_top.v" -match "*halt_pulse*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rqc_top.v" -match "*lane_en*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rqc_top.v" -match "*'lane_wake'*"

// The readout's shot parities stay open until the results unit takes them
lint_off -rule PINCONNECTEMPTY -file "*rtl/rqc_top.v" -match "*res_*shot*"

// Results: the widest writable results register (HIST_CFG) has fields up to
// bit 48, so the write data of its reserved bits and the top strobe are not
// taken
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_results.v" -match "*'rb_wdata'[63:49,47:44]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_results.v" -match "*'rb_wstrb'[7]*"

// Filter derivation: the low bits dropped by the rounding shifts of A and B,
// and the two top bits, which only copy the sign for every operand range
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_calib_derive.v" -match "*'rounded'*"

// Flux filter: low bits dropped by the specified rounding shifts of the state
// loop, the section terms and the settled value
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_flux_section.v" -match "*'decay'[31:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_flux_section.v" -match "*'term_sum'[15:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rqc_flux_filter.v" -match "*'settle_product'[13:0]*"
