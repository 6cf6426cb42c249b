/* Roanoke-QCP host register map */
#ifndef RQC_REGS_H
#define RQC_REGS_H

/*
 * Byte addresses on the AXI port. A field is read as
 * (value >> NAME_SHIFT) & NAME_MASK; record and opcode-table fields count bits
 * from bit 0 of the whole 128-bit record or 256-bit entry.
 */

/* Windows */
#define RQC_BASE_CSR                0x00000u
#define RQC_BASE_CAL_SHADOW         0x01000u
#define RQC_BASE_CAL_ACTIVE         0x01800u
#define RQC_BASE_OPTABLE            0x02000u
#define RQC_BASE_RESULTS            0x04000u
#define RQC_BASE_HIST               0x06000u
#define RQC_BASE_SPAD               0x08000u
#define RQC_BASE_PROG               0x10000u
#define RQC_BASE_FLUX_ENV           0x20000u
#define RQC_BASE_WEIGHT             0x30000u
#define RQC_BASE_TONE_ENV           0x40000u

/* Strides inside the windows */
#define RQC_TONE_ENV_STRIDE         0x02000u
#define RQC_FLUX_ENV_STRIDE         0x01000u
#define RQC_WEIGHT_STRIDE           0x01000u
#define RQC_OP_ENTRY_STRIDE         0x020u
#define RQC_CSR_LANE_STRIDE         0x008u

/* Control and status registers */
#define RQC_CSR_ID                  0x000u
#define RQC_CSR_CTRL                0x008u
#define RQC_CSR_START_PC            0x010u
#define RQC_CSR_STATUS              0x018u
#define RQC_CSR_ERR                 0x020u
#define RQC_CSR_IRQ_EN              0x028u
#define RQC_CSR_HALT_INFO           0x030u
#define RQC_CSR_EPOCH               0x038u
#define RQC_CSR_TIMEBASE            0x040u
#define RQC_CSR_CURSOR_START        0x048u
#define RQC_CSR_LATE_INFO           0x050u
#define RQC_CSR_SAT                 0x058u
#define RQC_CSR_RECORD_CFG          0x060u
#define RQC_CSR_VERSION             0x068u
#define RQC_CSR_ERR_INFO            0x070u
#define RQC_CSR_REBASE              0x078u
#define RQC_CSR_LANE_CNT            0x100u
#define RQC_CSR_ACTIVITY            0x200u
#define RQC_CSR_ID_VALUE            0x52514350u

/* CTRL */
#define RQC_CTRL_RUN_SHIFT          0
#define RQC_CTRL_RUN_MASK           0x1ull
#define RQC_CTRL_STOP_SHIFT         1
#define RQC_CTRL_STOP_MASK          0x1ull
#define RQC_CTRL_CORE_RESET_SHIFT   2
#define RQC_CTRL_CORE_RESET_MASK    0x1ull
#define RQC_CTRL_COMMIT_SHIFT       3
#define RQC_CTRL_COMMIT_MASK        0x1ull
#define RQC_CTRL_SYNC_ARM_SHIFT     4
#define RQC_CTRL_SYNC_ARM_MASK      0x1ull
#define RQC_CTRL_GATE_FORCE_SHIFT   8
#define RQC_CTRL_GATE_FORCE_MASK    0x1ull

/* START_PC */
#define RQC_START_PC_PC_SHIFT       0
#define RQC_START_PC_PC_MASK        0x3fffull

/* STATUS */
#define RQC_STAT_CORE_SHIFT         0
#define RQC_STAT_CORE_MASK          0x3ull
#define RQC_STAT_DRAINED_SHIFT      2
#define RQC_STAT_DRAINED_MASK       0x1ull
#define RQC_STAT_COMMIT_PEND_SHIFT  3
#define RQC_STAT_COMMIT_PEND_MASK   0x1ull
#define RQC_STAT_SYNC_ARMED_SHIFT   4
#define RQC_STAT_SYNC_ARMED_MASK    0x1ull
#define RQC_STAT_COPY_BUSY_SHIFT    5
#define RQC_STAT_COPY_BUSY_MASK     0x1ull
#define RQC_STAT_CORE_RESET_SHIFT   6
#define RQC_STAT_CORE_RESET_MASK    0x1ull

/* Core states (STATUS.CORE) */
#define RQC_CORE_STOPPED            0u
#define RQC_CORE_RUNNING            1u
#define RQC_CORE_HALTED             2u

/* ERR and IRQ_EN, one bit per event */
#define RQC_ERR_HALT_SHIFT          0
#define RQC_ERR_HALT_MASK           0x1ull
#define RQC_ERR_ILLEGAL_SHIFT       1
#define RQC_ERR_ILLEGAL_MASK        0x1ull
#define RQC_ERR_SPAD_SHIFT          2
#define RQC_ERR_SPAD_MASK           0x1ull
#define RQC_ERR_LATE_SHIFT          3
#define RQC_ERR_LATE_MASK           0x1ull
#define RQC_ERR_UNRESOLVED_SHIFT    4
#define RQC_ERR_UNRESOLVED_MASK     0x1ull
#define RQC_ERR_DUP_QUBIT_SHIFT     5
#define RQC_ERR_DUP_QUBIT_MASK      0x1ull
#define RQC_ERR_CUT_SHIFT           6
#define RQC_ERR_CUT_MASK            0x1ull
#define RQC_ERR_REPLACED_SHIFT      7
#define RQC_ERR_REPLACED_MASK       0x1ull
#define RQC_ERR_RECORD_DROP_SHIFT   8
#define RQC_ERR_RECORD_DROP_MASK    0x1ull
#define RQC_ERR_SAT_SHIFT           9
#define RQC_ERR_SAT_MASK            0x1ull
#define RQC_ERR_SYNC_IGNORED_SHIFT  10
#define RQC_ERR_SYNC_IGNORED_MASK   0x1ull
#define RQC_ERR_BUSY_WRITE_SHIFT    11
#define RQC_ERR_BUSY_WRITE_MASK     0x1ull
#define RQC_ERR_WINDOW_GAP_SHIFT    12
#define RQC_ERR_WINDOW_GAP_MASK     0x1ull
#define RQC_ERR_SYNC_DONE_SHIFT     13
#define RQC_ERR_SYNC_DONE_MASK      0x1ull
#define RQC_ERR_COMMIT_DONE_SHIFT   14
#define RQC_ERR_COMMIT_DONE_MASK    0x1ull

/* HALT_INFO */
#define RQC_HALT_INFO_PC_SHIFT      0
#define RQC_HALT_INFO_PC_MASK       0x3fffull
#define RQC_HALT_INFO_CAUSE_SHIFT   16
#define RQC_HALT_INFO_CAUSE_MASK    0xfull
#define RQC_HALT_INSN               1u
#define RQC_HALT_ILLEGAL            2u
#define RQC_HALT_SPAD               3u

/* EPOCH, TIMEBASE, CURSOR_START */
#define RQC_EPOCH_TIME_SHIFT        0
#define RQC_EPOCH_TIME_MASK         0xffffffffffffull
#define RQC_TIMEBASE_TIME_SHIFT     0
#define RQC_TIMEBASE_TIME_MASK      0xffffffffffffull
#define RQC_CURSOR_TIME_SHIFT       0
#define RQC_CURSOR_TIME_MASK        0xffffffffffffull

/* LATE_INFO */
#define RQC_LATE_INFO_TIME_SHIFT    0
#define RQC_LATE_INFO_TIME_MASK     0xffffffffffffull
#define RQC_LATE_INFO_LANE_SHIFT    48
#define RQC_LATE_INFO_LANE_MASK     0x1full

/* SAT */
#define RQC_SAT_TONE_LINE_SHIFT     0
#define RQC_SAT_TONE_LINE_MASK      0x3full
#define RQC_SAT_FLUX_SHIFT          6
#define RQC_SAT_FLUX_MASK           0xffffull

/* RECORD_CFG, VERSION, ERR_INFO */
#define RQC_RECORD_CFG_RESERVE_SHIFT 0
#define RQC_RECORD_CFG_RESERVE_MASK 0x3full
#define RQC_VERSION_VALUE_SHIFT     0
#define RQC_VERSION_VALUE_MASK      0xffffull
#define RQC_ERR_INFO_QUBIT_SHIFT    0
#define RQC_ERR_INFO_QUBIT_MASK     0xfull
#define RQC_ERR_INFO_LANE_SHIFT     8
#define RQC_ERR_INFO_LANE_MASK      0x1full

/* REBASE */
#define RQC_REBASE_CURSOR_SHIFT     0
#define RQC_REBASE_CURSOR_MASK      0xffffffffffffull
#define RQC_REBASE_COUNT_SHIFT      48
#define RQC_REBASE_COUNT_MASK       0xffffull

/* LANE_CNT[n] and ACTIVITY[n] */
#define RQC_LANE_CNT_LATE_SHIFT     0
#define RQC_LANE_CNT_LATE_MASK      0xffffffffull
#define RQC_LANE_CNT_UNRESOLVED_SHIFT 32
#define RQC_LANE_CNT_UNRESOLVED_MASK 0xffffffffull
#define RQC_ACTIVITY_CYCLES_SHIFT   0
#define RQC_ACTIVITY_CYCLES_MASK    0xffffffffull
#define RQC_ACTIVITY_STARTS_SHIFT   32
#define RQC_ACTIVITY_STARTS_MASK    0xffffffffull

/* Results window; IQ_I, IQ_Q and IQ_WINDOWS are offsets within a tone's
   IQ_STRIDE block at IQ_SUM */
#define RQC_RES_RESULT              0x000u
#define RQC_RES_RECORD_LO           0x100u
#define RQC_RES_RECORD_HI           0x108u
#define RQC_RES_RECORD_COUNT        0x110u
#define RQC_RES_SHOT_COUNT          0x118u
#define RQC_RES_HIST_CFG            0x120u
#define RQC_RES_SNAPSHOT            0x128u
#define RQC_RES_SNAP_SHOTS          0x130u
#define RQC_RES_RECORD_DROPS        0x138u
#define RQC_RES_EXCITED             0x200u
#define RQC_RES_EXCITED_STRIDE      0x008u
#define RQC_RES_LEAKED              0x300u
#define RQC_RES_LEAKED_STRIDE       0x008u
#define RQC_RES_IQ_SUM              0x400u
#define RQC_RES_IQ_STRIDE           0x020u
#define RQC_RES_IQ_I                0x000u
#define RQC_RES_IQ_Q                0x008u
#define RQC_RES_IQ_WINDOWS          0x010u
#define RQC_RES_COUNT_HELD_SHIFT    0
#define RQC_RES_COUNT_HELD_MASK     0x3full
#define RQC_RES_COUNT_FREE_SHIFT    8
#define RQC_RES_COUNT_FREE_MASK     0x3full
#define RQC_SHOT_COUNT_VALUE_SHIFT  0
#define RQC_SHOT_COUNT_VALUE_MASK   0xffffffffull

/* HIST_CFG: SEL[k] is the 4-bit qubit number at bit 4k of SEL */
#define RQC_RES_HIST_SEL_SHIFT      0
#define RQC_RES_HIST_SEL_MASK       0xffffffffffull
#define RQC_RES_HIST_COUNT_SHIFT    40
#define RQC_RES_HIST_COUNT_MASK     0xfull
#define RQC_RES_HIST_TERNARY_SHIFT  48
#define RQC_RES_HIST_TERNARY_MASK   0x1ull

/* SNAPSHOT: TAKE and CLEAR written, READY, BUSY and END read */
#define RQC_RES_SNAP_TAKE_SHIFT     0
#define RQC_RES_SNAP_TAKE_MASK      0x1ull
#define RQC_RES_SNAP_CLEAR_SHIFT    1
#define RQC_RES_SNAP_CLEAR_MASK     0x1ull
#define RQC_RES_SNAP_READY_SHIFT    0
#define RQC_RES_SNAP_READY_MASK     0x1ull
#define RQC_RES_SNAP_BUSY_SHIFT     1
#define RQC_RES_SNAP_BUSY_MASK      0x1ull
#define RQC_RES_SNAP_END_SHIFT      32
#define RQC_RES_SNAP_END_MASK       0xffffffffull

/* SNAP_SHOTS, EXCITED[q], LEAKED[q] and IQ_WINDOWS[q] */
#define RQC_RES_SNAP_COUNTED_SHIFT  0
#define RQC_RES_SNAP_COUNTED_MASK   0xffffffffull
#define RQC_RES_SNAP_LOST_SHIFT     32
#define RQC_RES_SNAP_LOST_MASK      0xffffffffull
#define RQC_RES_EXCITED_COUNT_SHIFT 0
#define RQC_RES_EXCITED_COUNT_MASK  0xffffffffull
#define RQC_RES_LEAKED_COUNT_SHIFT  0
#define RQC_RES_LEAKED_COUNT_MASK   0xffffffffull
#define RQC_RES_IQ_WINDOWS_COUNT_SHIFT 0
#define RQC_RES_IQ_WINDOWS_COUNT_MASK 0xffffffffull

/* RESULT[q] */
#define RQC_RR_BIT_SHIFT            0
#define RQC_RR_BIT_MASK             0x1ull
#define RQC_RR_LATE_SHIFT           1
#define RQC_RR_LATE_MASK            0x1ull
#define RQC_RR_GAP_SHIFT            2
#define RQC_RR_GAP_MASK             0x1ull
#define RQC_RR_LEAKED_SHIFT         3
#define RQC_RR_LEAKED_MASK          0x1ull
#define RQC_RR_SEQ_SHIFT            8
#define RQC_RR_SEQ_MASK             0xffull

/* Record, RECORD_HI:RECORD_LO */
#define RQC_REC_TIME_SHIFT          0
#define RQC_REC_TIME_MASK           0xffffffffffffull
#define RQC_REC_VERSION_SHIFT       48
#define RQC_REC_VERSION_MASK        0xffffull
#define RQC_REC_TONES_SHIFT         64
#define RQC_REC_TONES_MASK          0xffull
#define RQC_REC_BITS_SHIFT          72
#define RQC_REC_BITS_MASK           0xffull
#define RQC_REC_LATE_SHIFT          80
#define RQC_REC_LATE_MASK           0x1ull
#define RQC_REC_GAP_SHIFT           81
#define RQC_REC_GAP_MASK            0x1ull
#define RQC_REC_LINE_SHIFT          82
#define RQC_REC_LINE_MASK           0x1ull
#define RQC_REC_LEAKED_SHIFT        88
#define RQC_REC_LEAKED_MASK         0xffull
#define RQC_REC_SHOT_SHIFT          96
#define RQC_REC_SHOT_MASK           0x7fffffffull
#define RQC_REC_VALID_SHIFT         127
#define RQC_REC_VALID_MASK          0x1ull

/* Calibration registers, same layout in the shadow and active windows */
#define RQC_CAL_TONE                0x000u
#define RQC_CAL_FLUX                0x100u
#define RQC_CAL_DISC                0x180u
/* Flux channel c's filter rows at + c * RQC_CAL_FILTER_STRIDE, section k at
 * + k * RQC_CAL_SECTION_STRIDE */
#define RQC_CAL_FILTER              0x200u
#define RQC_CAL_TAPS_LO             0x208u
#define RQC_CAL_TAPS_HI             0x210u
#define RQC_CAL_SECTION             0x218u
#define RQC_CAL_FILTER_STRIDE       0x040u
#define RQC_CAL_SECTION_STRIDE      0x008u
#define RQC_CAL_FILTER_DIRTY        0x600u
#define RQC_CAL_FILTER_SETTLING     0x608u
#define RQC_CAL_DISC_MODE           0x610u
#define RQC_CAL_DISC2               0x680u
#define RQC_CAL_FILTER_EN_SHIFT     0
#define RQC_CAL_FILTER_EN_MASK      0x1ull
#define RQC_CAL_SECTION_POLE_SHIFT  0
#define RQC_CAL_SECTION_POLE_MASK   0xffffffull
#define RQC_CAL_SECTION_GAIN_SHIFT  32
#define RQC_CAL_SECTION_GAIN_MASK   0xffffull
#define RQC_CAL_SECTION_POLE_MAX    0xfffe00u
#define RQC_CAL_TONE_FREQ_SHIFT     0
#define RQC_CAL_TONE_FREQ_MASK      0xffffffffull
#define RQC_CAL_TONE_AMP_SHIFT      32
#define RQC_CAL_TONE_AMP_MASK       0xffffull
#define RQC_CAL_FLUX_SCALE_SHIFT    0
#define RQC_CAL_FLUX_SCALE_MASK     0xffffull
#define RQC_CAL_FLUX_OFFSET_SHIFT   16
#define RQC_CAL_FLUX_OFFSET_MASK    0xffffull
#define RQC_CAL_DISC_COS_SHIFT      0
#define RQC_CAL_DISC_COS_MASK       0xffffull
#define RQC_CAL_DISC_SIN_SHIFT      16
#define RQC_CAL_DISC_SIN_MASK       0xffffull
#define RQC_CAL_DISC_THR_SHIFT      32
#define RQC_CAL_DISC_THR_MASK       0xffffffffull
#define RQC_CAL_DISC_MODE_BITS_SHIFT 0
#define RQC_CAL_DISC_MODE_BITS_MASK 0xffffull
#define RQC_CAL_DISC2_COS_SHIFT     0
#define RQC_CAL_DISC2_COS_MASK      0xffffull
#define RQC_CAL_DISC2_SIN_SHIFT     16
#define RQC_CAL_DISC2_SIN_MASK      0xffffull
#define RQC_CAL_DISC2_THR_SHIFT     32
#define RQC_CAL_DISC2_THR_MASK      0xffffffffull

/* Opcode table entry (256 bits) */
#define RQC_OP_XY_PULSE_EN_SHIFT    0
#define RQC_OP_XY_PULSE_EN_MASK     0x1ull
#define RQC_OP_XY_PHASE_EN_SHIFT    1
#define RQC_OP_XY_PHASE_EN_MASK     0x1ull
#define RQC_OP_FLUX_EN_SHIFT        2
#define RQC_OP_FLUX_EN_MASK         0x1ull
#define RQC_OP_RO_EN_SHIFT          3
#define RQC_OP_RO_EN_MASK           0x1ull
#define RQC_OP_ACQ_EN_SHIFT         4
#define RQC_OP_ACQ_EN_MASK          0x1ull
/* COND_SET: 0 {1}, 1 {2}, 2 {1, 2}, 3 reserved ({1}) */
#define RQC_OP_COND_SET_SHIFT       5
#define RQC_OP_COND_SET_MASK        0x3ull
#define RQC_OP_COND_SET_1           0x0u
#define RQC_OP_COND_SET_2           0x1u
#define RQC_OP_COND_SET_12          0x2u
#define RQC_OP_XY_PHASE_SHIFT       16
#define RQC_OP_XY_PHASE_MASK        0xffffull
#define RQC_OP_XY_START_SHIFT       32
#define RQC_OP_XY_START_MASK        0x7ffull
#define RQC_OP_XY_LEN_SHIFT         48
#define RQC_OP_XY_LEN_MASK          0xfffull
#define RQC_OP_XY_AMP_SHIFT         64
#define RQC_OP_XY_AMP_MASK          0xffffull
#define RQC_OP_XY_FLAT_SHIFT        80
#define RQC_OP_XY_FLAT_MASK         0xfffull
#define RQC_OP_FLUX_START_SHIFT     96
#define RQC_OP_FLUX_START_MASK      0x7ffull
#define RQC_OP_FLUX_LEN_SHIFT       112
#define RQC_OP_FLUX_LEN_MASK        0xfffull
#define RQC_OP_FLUX_AMP_SHIFT       128
#define RQC_OP_FLUX_AMP_MASK        0xffffull
#define RQC_OP_FLUX_FLAT_SHIFT      144
#define RQC_OP_FLUX_FLAT_MASK       0xfffull
#define RQC_OP_RO_START_SHIFT       160
#define RQC_OP_RO_START_MASK        0x7ffull
#define RQC_OP_RO_LEN_SHIFT         176
#define RQC_OP_RO_LEN_MASK          0xfffull
#define RQC_OP_RO_AMP_SHIFT         192
#define RQC_OP_RO_AMP_MASK          0xffffull
#define RQC_OP_RO_FLAT_SHIFT        208
#define RQC_OP_RO_FLAT_MASK         0xfffull
#define RQC_OP_ACQ_LEN_SHIFT        224
#define RQC_OP_ACQ_LEN_MASK         0xfffull
#define RQC_OP_ACQ_WSTART_SHIFT     236
#define RQC_OP_ACQ_WSTART_MASK      0x3ffull
#define RQC_OP_ACQ_DELAY_SHIFT      246
#define RQC_OP_ACQ_DELAY_MASK       0x3ffull

#endif
