// Roanoke-QCP shared widths, fields and constants
`ifndef RQC_DEFS_VH
`define RQC_DEFS_VH

// Sizes
`define RQC_NUM_QUBITS        16
`define RQC_NUM_XY_LINES      4
`define RQC_NUM_RO_LINES      2
`define RQC_NUM_FLUX          16
`define RQC_NUM_ACQ_LINES     2
`define RQC_NUM_LANES         24
`define RQC_NUM_TONES         32
`define RQC_XY_TONES          4
`define RQC_RO_TONES          8
`define RQC_SAMPLES           4

// Lane numbers
`define RQC_LANE_XY0          0
`define RQC_LANE_RO0          4
`define RQC_LANE_FLUX0        6
`define RQC_LANE_ACQ0         22

// Time
`define RQC_TIME_W            48
// A remembered time is forgotten once the timebase's bits from this one up
// run two or more ahead of its own
`define RQC_FORGET_LSB        32
`define RQC_SEQ_W             8
`define RQC_VERSION_W         16

// Lane timing, in cycles before an event's cycle C = time >> 2
`define RQC_RELEASE_LEAD      20
`define RQC_MIN_LEAD          12
`define RQC_WAKE_LEAD         8
`define RQC_LANE_LEAD         8
`define RQC_ENTRY_LEAD        10
`define RQC_RESULT_LATENCY    10
`define RQC_REBASE_LEAD       48
`define RQC_WINDOW_GAP        16

// Queue and arm stage
`define RQC_QUEUE_DEPTH       32
`define RQC_ARM_DEPTH         8
`define RQC_ISSUE_FIFO_DEPTH  16
`define RQC_RECORD_DEPTH      32

// Queue entry: {time, payload}
`define RQC_PAYLOAD_W         80
`define RQC_ENTRY_W           128
`define RQC_EV_TYPE           79:78
`define RQC_EV_TONES          77:70
`define RQC_EV_COND           69:55
`define RQC_EV_COND_EN        69
`define RQC_EV_COND_OWN       68
`define RQC_EV_COND_POL       67
`define RQC_EV_COND_QUBIT     66:63
`define RQC_EV_COND_SEQ       62:55
`define RQC_EV_COND_SET       52:51
// pulse
`define RQC_EV_ENV_START      10:0
`define RQC_EV_ENV_LEN        22:11
`define RQC_EV_AMP            38:23
`define RQC_EV_FLAT           50:39
// phase
`define RQC_EV_PHASE          15:0
// window
`define RQC_EV_WIN_LEN        11:0
`define RQC_EV_WIN_WSTART     21:12
`define RQC_EV_WIN_CREDIT     22

`define RQC_EV_PULSE          2'd0
`define RQC_EV_PHASEUPD       2'd1
`define RQC_EV_WINDOW         2'd2
`define RQC_EV_MARKER         2'd3

// Opcode table entry (256 bits)
`define RQC_OP_ENTRY_W        256
`define RQC_OP_XY_PULSE_EN    0
`define RQC_OP_XY_PHASE_EN    1
`define RQC_OP_FLUX_EN        2
`define RQC_OP_RO_EN          3
`define RQC_OP_ACQ_EN         4
`define RQC_OP_COND_SET       6:5
`define RQC_OP_COND_SET_1     2'd0
`define RQC_OP_COND_SET_2     2'd1
`define RQC_OP_COND_SET_12    2'd2
`define RQC_OP_XY_PHASE       31:16
`define RQC_OP_XY_START       42:32
`define RQC_OP_XY_LEN         59:48
`define RQC_OP_XY_AMP         79:64
`define RQC_OP_XY_FLAT        91:80
`define RQC_OP_FLUX_START     106:96
`define RQC_OP_FLUX_LEN       123:112
`define RQC_OP_FLUX_AMP       143:128
`define RQC_OP_FLUX_FLAT      155:144
`define RQC_OP_RO_START       170:160
`define RQC_OP_RO_LEN         187:176
`define RQC_OP_RO_AMP         207:192
`define RQC_OP_RO_FLAT        219:208
`define RQC_OP_ACQ_LEN        235:224
`define RQC_OP_ACQ_WSTART     245:236
`define RQC_OP_ACQ_DELAY      255:246

// Instruction word
`define RQC_INSN_W            32
`define RQC_I_MAJOR           31:26
`define RQC_I_RD              25:21
`define RQC_I_RS1             20:16
`define RQC_I_RS2             15:11
`define RQC_I_FUNCT           3:0
`define RQC_I_IMM16           15:0
`define RQC_I_IMM21           20:0

`define RQC_MAJ_ALU           6'h00
`define RQC_MAJ_ADDI          6'h01
`define RQC_MAJ_ANDI          6'h02
`define RQC_MAJ_ORI           6'h03
`define RQC_MAJ_XORI          6'h04
`define RQC_MAJ_SLTI          6'h05
`define RQC_MAJ_SLTIU         6'h06
`define RQC_MAJ_SLLI          6'h07
`define RQC_MAJ_SRLI          6'h08
`define RQC_MAJ_SRAI          6'h09
`define RQC_MAJ_LUI           6'h0a
`define RQC_MAJ_LW            6'h10
`define RQC_MAJ_SW            6'h11
`define RQC_MAJ_BEQ           6'h18
`define RQC_MAJ_BNE           6'h19
`define RQC_MAJ_BLT           6'h1a
`define RQC_MAJ_BGE           6'h1b
`define RQC_MAJ_BLTU          6'h1c
`define RQC_MAJ_BGEU          6'h1d
`define RQC_MAJ_JAL           6'h1e
`define RQC_MAJ_JALR          6'h1f
`define RQC_MAJ_LSET          6'h20
`define RQC_MAJ_LSETR         6'h21
`define RQC_MAJ_LOOP          6'h22
`define RQC_MAJ_LGET          6'h23
`define RQC_MAJ_FMR           6'h28
`define RQC_MAJ_QBUNDLE       6'h30
`define RQC_MAJ_QWAITR        6'h31
`define RQC_MAJ_QMASK         6'h32
`define RQC_MAJ_QMASKR        6'h33
`define RQC_MAJ_QSHOT         6'h34
`define RQC_MAJ_HALT          6'h3f

`define RQC_ALU_ADD           4'h0
`define RQC_ALU_SUB           4'h1
`define RQC_ALU_AND           4'h2
`define RQC_ALU_OR            4'h3
`define RQC_ALU_XOR           4'h4
`define RQC_ALU_SLT           4'h5
`define RQC_ALU_SLTU          4'h6
`define RQC_ALU_SLL           4'h7
`define RQC_ALU_SRL           4'h8
`define RQC_ALU_SRA           4'h9

// Bundle header and operation word
`define RQC_QB_NOPS           25:24
`define RQC_QB_WAIT           23:0
`define RQC_QO_OPCODE         31:24
`define RQC_QO_MIMM           23
`define RQC_QO_MASK           22:7
`define RQC_QO_MREG           9:7
`define RQC_QO_COND_EN        6
`define RQC_QO_COND_OWN       5
`define RQC_QO_COND_POL       4
`define RQC_QO_COND_QUBIT     3:0

// Issue FIFO entry
`define RQC_IF_KIND_ADVANCE   3'd0
`define RQC_IF_KIND_OP        3'd1
`define RQC_IF_KIND_MASK      3'd2
`define RQC_IF_KIND_SHOT      3'd3
`define RQC_IF_KIND_HALT      3'd4

// Halt causes
`define RQC_HALT_INSN         4'd1
`define RQC_HALT_ILLEGAL      4'd2
`define RQC_HALT_SPAD         4'd3

// Core state
`define RQC_CORE_STOPPED      2'd0
`define RQC_CORE_RUNNING      2'd1
`define RQC_CORE_HALTED       2'd2

// Host address map (byte addresses)
`define RQC_AXI_ADDR_W        20
`define RQC_BASE_CSR          20'h00000
`define RQC_BASE_CAL_SHADOW   20'h01000
`define RQC_BASE_CAL_ACTIVE   20'h01800
`define RQC_BASE_OPTABLE      20'h02000
`define RQC_BASE_RESULTS      20'h04000
`define RQC_BASE_HIST         20'h06000
`define RQC_BASE_SPAD         20'h08000
`define RQC_BASE_PROG         20'h10000
`define RQC_BASE_FLUX_ENV     20'h20000
`define RQC_BASE_WEIGHT       20'h30000
`define RQC_BASE_TONE_ENV     20'h40000

// Control and status registers (offsets in the CSR window)
`define RQC_CSR_ID            12'h000
`define RQC_CSR_CTRL          12'h008
`define RQC_CSR_START_PC      12'h010
`define RQC_CSR_STATUS        12'h018
`define RQC_CSR_ERR           12'h020
`define RQC_CSR_IRQ_EN        12'h028
`define RQC_CSR_HALT_INFO     12'h030
`define RQC_CSR_EPOCH         12'h038
`define RQC_CSR_TIMEBASE      12'h040
`define RQC_CSR_CURSOR_START  12'h048
`define RQC_CSR_LATE_INFO     12'h050
`define RQC_CSR_SAT           12'h058
`define RQC_CSR_RECORD_CFG    12'h060
`define RQC_CSR_VERSION       12'h068
`define RQC_CSR_ERR_INFO      12'h070
`define RQC_CSR_REBASE        12'h078
`define RQC_CSR_LANE_CNT      12'h100
`define RQC_CSR_ACTIVITY      12'h200
`define RQC_CSR_ID_VALUE      32'h5251_4350

// CTRL bits
`define RQC_CTRL_RUN          0
`define RQC_CTRL_STOP         1
`define RQC_CTRL_CORE_RESET   2
`define RQC_CTRL_COMMIT       3
`define RQC_CTRL_SYNC_ARM     4
`define RQC_CTRL_GATE_FORCE   8

// STATUS bits
`define RQC_STAT_CORE         1:0
`define RQC_STAT_DRAINED      2
`define RQC_STAT_COMMIT_PEND  3
`define RQC_STAT_SYNC_ARMED   4
`define RQC_STAT_COPY_BUSY    5
`define RQC_STAT_CORE_RESET   6

// ERR bits (sticky, write one to clear)
`define RQC_ERR_W             16
`define RQC_ERR_HALT          0
`define RQC_ERR_ILLEGAL       1
`define RQC_ERR_SPAD          2
`define RQC_ERR_LATE          3
`define RQC_ERR_UNRESOLVED    4
`define RQC_ERR_DUP_QUBIT     5
`define RQC_ERR_CUT           6
`define RQC_ERR_REPLACED      7
`define RQC_ERR_RECORD_DROP   8
`define RQC_ERR_SAT           9
`define RQC_ERR_SYNC_IGNORED  10
`define RQC_ERR_BUSY_WRITE    11
`define RQC_ERR_WINDOW_GAP    12
`define RQC_ERR_SYNC_DONE     13
`define RQC_ERR_COMMIT_DONE   14

// Results window offsets
`define RQC_RES_RESULT        12'h000
`define RQC_RES_RECORD_LO     12'h100
`define RQC_RES_RECORD_HI     12'h108
`define RQC_RES_RECORD_COUNT  12'h110
`define RQC_RES_SHOT_COUNT    12'h118
`define RQC_RES_HIST_CFG      12'h120
`define RQC_RES_SNAPSHOT      12'h128
`define RQC_RES_EXCITED       12'h200
`define RQC_RES_LEAKED        12'h300
`define RQC_RES_IQ_SUM        12'h400

// Result register fields (per qubit); the state of a window is 0, 1 or 2
`define RQC_STATE_W           2
`define RQC_RR_BIT            0
`define RQC_RR_LATE           1
`define RQC_RR_GAP            2
`define RQC_RR_LEAKED         3
`define RQC_RR_SEQ            15:8

// Record fields (128 bits)
`define RQC_REC_W             128
`define RQC_REC_TIME          47:0
`define RQC_REC_VERSION       63:48
`define RQC_REC_TONES         71:64
`define RQC_REC_BITS          79:72
`define RQC_REC_LATE          80
`define RQC_REC_GAP           81
`define RQC_REC_LINE          82
`define RQC_REC_LEAKED        95:88
`define RQC_REC_SHOT          126:96
`define RQC_REC_VALID         127

// DSP formats
`define RQC_DAC_W             16
`define RQC_ADC_W             12
`define RQC_TRIG_W            18
`define RQC_ENV_SCALED_W      20
`define RQC_SINCOS_INDEX_W    10
`define RQC_SINCOS_FRAC_W     16

// ---------------------------------------------------------------------------
// Host port and calibration bank
// ---------------------------------------------------------------------------

// AXI responses and burst types
`define RQC_AXI_RESP_OKAY     2'b00
`define RQC_AXI_RESP_SLVERR   2'b10
`define RQC_AXI_RESP_DECERR   2'b11
`define RQC_AXI_BURST_FIXED   2'b00
`define RQC_AXI_BURST_INCR    2'b01
`define RQC_AXI_BURST_WRAP    2'b10

// Host port access kinds and register bus targets
`define RQC_HP_KIND_W         3
`define RQC_HP_KIND_CSR       3'd0
`define RQC_HP_KIND_REGBUS    3'd1
`define RQC_HP_KIND_PROG      3'd2
`define RQC_HP_KIND_SPAD      3'd3
`define RQC_HP_KIND_LMEM      3'd4
`define RQC_HP_KIND_DECERR    3'd5
`define RQC_HP_RB_CAL         2'd0
`define RQC_HP_RB_RES         2'd1
`define RQC_HP_RB_TL          2'd2
`define RQC_HP_RB_PWR         2'd3

// Memory sizes behind the host port
`define RQC_PROG_DEPTH        16384
`define RQC_PROG_ADDR_W       14
`define RQC_SPAD_DEPTH        1024
`define RQC_SPAD_ADDR_W       10
`define RQC_OP_DEPTH          256

// Lane memory bus selects
`define RQC_LMEM_SEL_W        7
`define RQC_LMEM_ADDR_W       8
`define RQC_LMEM_DATA_W       128
`define RQC_LMEM_SEL_FLUX     7'd64
`define RQC_LMEM_SEL_WEIGHT   7'd80

// Calibration window offsets
`define RQC_CAL_TONE          11'h000
`define RQC_CAL_FLUX          11'h100
`define RQC_CAL_DISC          11'h180
`define RQC_CAL_TONE_FREQ     31:0
`define RQC_CAL_TONE_AMP      47:32
`define RQC_CAL_FLUX_SCALE    15:0
`define RQC_CAL_FLUX_OFFSET   31:16
`define RQC_CAL_DISC_COS      15:0
`define RQC_CAL_DISC_SIN      31:16
`define RQC_CAL_DISC_THR      63:32
`define RQC_CAL_FILTER        11'h200
`define RQC_CAL_TAPS_LO       11'h208
`define RQC_CAL_TAPS_HI       11'h210
`define RQC_CAL_SECTION       11'h218
`define RQC_CAL_FILTER_STRIDE 11'h040
`define RQC_CAL_SECTION_STRIDE 11'h008
`define RQC_CAL_FILTER_DIRTY  11'h600
`define RQC_CAL_FILTER_SETTLING 11'h608
`define RQC_CAL_DISC_MODE     11'h610
`define RQC_CAL_DISC2         11'h680
`define RQC_CAL_DISC_MODE_BITS 15:0
`define RQC_CAL_DISC2_COS     15:0
`define RQC_CAL_DISC2_SIN     31:16
`define RQC_CAL_DISC2_THR     63:32
`define RQC_CAL_FILTER_EN     0
`define RQC_CAL_SECTION_POLE  23:0
`define RQC_CAL_SECTION_GAIN  47:32
`define RQC_CAL_SECTION_POLE_MAX 24'hFFFE00

// Flux predistortion filter
`define RQC_FILTER_TAPS       8
`define RQC_FILTER_SECTIONS   4
`define RQC_FILTER_TAP_W      16
`define RQC_FILTER_POLE_W     24
`define RQC_FILTER_GAIN_W     16
`define RQC_FILTER_A_COUNT    8
`define RQC_FILTER_A_W        32
`define RQC_FILTER_B_COUNT    4
`define RQC_FILTER_B_W        25
`define RQC_FILTER_SECTION_STORE_W 364
`define RQC_FILTER_TAP_SUM_W  19

// Register fields without a define above
`define RQC_START_PC_PC       13:0
`define RQC_HALT_INFO_PC      13:0
`define RQC_HALT_INFO_CAUSE   19:16
`define RQC_EPOCH_TIME        47:0
`define RQC_TIMEBASE_TIME     47:0
`define RQC_CURSOR_TIME       47:0
`define RQC_LATE_INFO_TIME    47:0
`define RQC_LATE_INFO_LANE    52:48
`define RQC_SAT_TONE_LINE     5:0
`define RQC_SAT_FLUX          21:6
`define RQC_RECORD_CFG_RESERVE 5:0
`define RQC_VERSION_VALUE     15:0
`define RQC_ERR_INFO_QUBIT    3:0
`define RQC_ERR_INFO_LANE     12:8
`define RQC_REBASE_CURSOR     47:0
`define RQC_REBASE_COUNT      63:48
`define RQC_LANE_CNT_LATE     31:0
`define RQC_LANE_CNT_UNRESOLVED 63:32
`define RQC_ACTIVITY_CYCLES   31:0
`define RQC_ACTIVITY_STARTS   63:32
`define RQC_SHOT_COUNT_VALUE  31:0

// Window strides
`define RQC_CSR_LANE_STRIDE   12'h008
`define RQC_TONE_ENV_STRIDE   20'h02000
`define RQC_FLUX_ENV_STRIDE   20'h01000
`define RQC_WEIGHT_STRIDE     20'h01000
`define RQC_OP_ENTRY_STRIDE   12'h020

// ---------------------------------------------------------------------------
// Readout and results
// ---------------------------------------------------------------------------

// Acquisition datapath widths
`define RQC_WEIGHT_W          16
`define RQC_WEIGHT_DEPTH      256
`define RQC_WEIGHT_LAST       1023
`define RQC_ACQ_KERNEL_W      18
`define RQC_ACQ_PRODUCT_W     31
`define RQC_ACQ_SUM_SHIFT     9
`define RQC_ACQ_ACC_W         32
`define RQC_DISC_W            16
`define RQC_DISC_THR_W        32
`define RQC_DISC_SHIFT        15
`define RQC_WIN_LEN_W         12
`define RQC_WIN_LEN_MIN       31
`define RQC_WIN_WSTART_W      10
`define RQC_WIN_CYCLES_W      11

// Result register and record FIFO
`define RQC_RR_W              16
`define RQC_REC_COUNT_W       6
`define RQC_REC_SHOT_W        31
`define RQC_SHOT_COUNT_W      32
`define RQC_RES_COUNT_HELD    5:0
`define RQC_RES_COUNT_FREE    13:8


// ---------------------------------------------------------------------------
// Timeline
// ---------------------------------------------------------------------------

// Class of an event leaving an arm stage
`define RQC_TL_CLASS_W        3
`define RQC_TL_CLASS_NONE     3'd0
`define RQC_TL_CLASS_PULSE    3'd1
`define RQC_TL_CLASS_PHASE    3'd2
`define RQC_TL_CLASS_WINDOW   3'd3
`define RQC_TL_CLASS_LATE_WIN 3'd4
`define RQC_TL_CLASS_MARKER   3'd5
`define RQC_TL_CLASS_MUTED    3'd6

// Slot copy of an entry's payload, up to the pulse's flat top
`define RQC_TL_PAYLOAD_W      51

// Slot copy on an acquisition lane: the window fields, then the gap tones and
// shot parity decided at release and the queued cycle
`define RQC_TL_ACQ_PAYLOAD_W  78
`define RQC_TL_WIN_GAP        30:23
`define RQC_TL_WIN_SHOT       31
`define RQC_TL_WIN_CYCLE      77:32
`define RQC_TL_WIN_CYCLE_LSB  32

// ---------------------------------------------------------------------------
// Results statistics
// ---------------------------------------------------------------------------

// Results window offsets of the statistics
`define RQC_RES_SNAP_SHOTS    12'h130
`define RQC_RES_RECORD_DROPS  12'h138
`define RQC_RES_DROPS_W       32
`define RQC_RES_EXCITED_STRIDE 12'h008
`define RQC_RES_LEAKED_STRIDE 12'h008
`define RQC_RES_IQ_STRIDE     12'h020
`define RQC_RES_IQ_I          12'h000
`define RQC_RES_IQ_Q          12'h008
`define RQC_RES_IQ_WINDOWS    12'h010

// HIST_CFG: ten 4-bit qubit numbers, bin bit k from [4k+3:4k], and the count
`define RQC_RES_HIST_SEL      39:0
`define RQC_RES_HIST_COUNT    43:40
`define RQC_RES_HIST_TERNARY  48

// SNAPSHOT: TAKE and CLEAR are written, READY, BUSY and END are read
`define RQC_RES_SNAP_TAKE     0
`define RQC_RES_SNAP_CLEAR    1
`define RQC_RES_SNAP_READY    0
`define RQC_RES_SNAP_BUSY     1
`define RQC_RES_SNAP_END      63:32

// SNAP_SHOTS, EXCITED[q] and IQ windows
`define RQC_RES_SNAP_COUNTED  31:0
`define RQC_RES_SNAP_LOST     63:32
`define RQC_RES_EXCITED_COUNT 31:0
`define RQC_RES_LEAKED_COUNT  31:0
`define RQC_RES_IQ_WINDOWS_COUNT 31:0

// Sizes and widths
`define RQC_HIST_BINS         1024
`define RQC_HIST_BIN_W        10
`define RQC_HIST_MAX_QUBITS   10
`define RQC_HIST_BANK_DEPTH   512
`define RQC_HIST_TERNARY_MAX_QUBITS 6
`define RQC_HIST_TERNARY_BINS 729
`define RQC_STATS_LAG_DEPTH   16
`define RQC_STATS_COUNT_W     32
`define RQC_STATS_IQ_SUM_W    64

`endif
