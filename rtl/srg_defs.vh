// Srirangam-FTN shared definitions

`ifndef SRG_DEFS_VH
`define SRG_DEFS_VH

// Build size
`ifdef SRG_REDUCED
`define SRG_ISI_MEM          2
`define SRG_LANES            8
`define SRG_LANES_LOG2       3
`define SRG_NMAX             2048
`define SRG_NMAX_LOG2        11
`else
`define SRG_ISI_MEM          3
`define SRG_LANES            32
`define SRG_LANES_LOG2       5
`define SRG_NMAX             16384
`define SRG_NMAX_LOG2        14
`endif

// Trellis
`define SRG_STATES           (1 << (2 * `SRG_ISI_MEM))
`define SRG_STATE_W          (2 * `SRG_ISI_MEM)
`define SRG_BRANCHES         (1 << (2 * `SRG_ISI_MEM + 2))
`define SRG_BRANCH_W         (2 * `SRG_ISI_MEM + 2)
`define SRG_TAPS             (`SRG_ISI_MEM + 1)
`define SRG_SYMBOLS_MAX      (`SRG_NMAX / 2)

// Metric widths and fixed point
`define SRG_SAMPLE_W         8
`define SRG_TAP_W            8
`define SRG_SCALE_W          8
`define SRG_BM_W             9
`define SRG_BM_MAX           511
`define SRG_SM_W             12
`define SRG_LLR_W            6
`define SRG_LLR_MAX          31
`define SRG_ENERGY_SHIFT     12
`define SRG_CORR_SHIFT       10

// Interference cancellation: soft symbols in sixteenths, cancelled sample limits
`define SRG_SOFT_FRAC        4
`define SRG_SOFT_W           6
`define SRG_SOFT_TABLE       32
`define SRG_CANCEL_W         16
`define SRG_SAMPLE_MIN       (-128)
`define SRG_SAMPLE_MAX       127

// 8PSK: rotated taps, soft symbol constants, modulation codes
`define SRG_MOD_QPSK         1'b0
`define SRG_MOD_8PSK         1'b1
`define SRG_ROT_TAP_W        9
`define SRG_ROT_FRAC         8
`define SRG_ROT_COS          237
`define SRG_ROT_SIN          98
`define SRG_PSK8_SOFT_FRAC   7
`define SRG_PSK8_SOFT_C      118
`define SRG_PSK8_SOFT_D      49
`define SRG_PSK8_CANCEL_TAPS 5

// Pilot preamble and tap estimation
`define SRG_PILOT_PREFIX     8
`define SRG_PILOT_PERIOD     16
`define SRG_PILOT_SEQ_W      32
`define SRG_PILOT_SEQ_RESET  32'h78CC_B400
`define SRG_PILOT_LEN_W      8
`define SRG_EST_TAPS         (`SRG_TAPS + `SRG_EXTRA_TAPS)
`define SRG_EST_ACC_W        17
`define SRG_EST_CTRL_W       5
`define SRG_EST_MODE         1:0
`define SRG_EST_PERIODS      3:2
`define SRG_EST_MOD          4
`define SRG_EST_OFF          2'd0
`define SRG_EST_PUBLISH      2'd1
`define SRG_EST_MAIN         2'd2
`define SRG_EST_ALL          2'd3

// Windows
`define SRG_WIN              128
`define SRG_WIN_LOG2         7
`define SRG_WARMUP           16
`define SRG_SYMS_PER_WORD    16
`define SRG_SLOT_WORDS       (`SRG_SYMBOLS_MAX / `SRG_SYMS_PER_WORD)
`define SRG_SLOT_ADDR_W      (`SRG_NMAX_LOG2 - 5)
`define SRG_SLOT_DATA_W      (`SRG_SYMS_PER_WORD * 16)

// Exchange codes: a sign bit over a magnitude index
//
// A code stands for plus or minus one of the magnitudes of its table. Entry q
// of a table sits at bits [5q+4:5q], entry 0 is zero and the entries rise.
// Both tables hold 16 entries, so SRG_XCODE_IDX_W must stay 4 unless they are
// written again for the new width.
`define SRG_XCODE_IDX_W      4
`define SRG_XCODE_W          (`SRG_XCODE_IDX_W + 1)
`define SRG_XCODE_SIGN       (`SRG_XCODE_IDX_W)
`define SRG_XCODE_LEVELS     (1 << `SRG_XCODE_IDX_W)
`define SRG_XCODE_MAG_W      (`SRG_LLR_W - 1)
`define SRG_XCODE_TABLE_W    (`SRG_XCODE_LEVELS * `SRG_XCODE_MAG_W)
`define SRG_LAMBDA_E         {5'd31, 5'd25, 5'd21, 5'd18, 5'd15, 5'd13, 5'd11, 5'd9, 5'd7, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1, 5'd0}
`define SRG_LAMBDA_D         {5'd31, 5'd28, 5'd26, 5'd24, 5'd22, 5'd20, 5'd18, 5'd16, 5'd14, 5'd12, 5'd10, 5'd8, 5'd6, 5'd4, 5'd2, 5'd0}

// Exchange context, 32 codes (16 symbols) a word
`define SRG_XC_LLRS          32
`define SRG_XC_DATA_W        (`SRG_XC_LLRS * `SRG_XCODE_W)
`define SRG_XC_WORDS         (`SRG_NMAX / `SRG_XC_LLRS)
`define SRG_XC_ADDR_W        (`SRG_NMAX_LOG2 - 5)

// Decoder fixed point
`define SRG_POST_W           8
`define SRG_POST_MAX         127
`define SRG_MIN_W            5
`define SRG_MIN_MAX          31
`define SRG_EDGE_IDX_W       5
`define SRG_CHK_ROW_W        (2 * `SRG_MIN_W + `SRG_EDGE_IDX_W + 1)
`define SRG_Q_W              8
`define SRG_ROW_BLOCKS_MAX   32

// Code profile limits
`define SRG_ZDIV_MAX         8
`define SRG_NB_MAX           64
`define SRG_MB_MAX           16
`define SRG_NENT_MAX         256
`define SRG_ENT_ADDR_W       8
`define SRG_ENT_W            15
`define SRG_UNSAT_W          13

// Frame slots and loop contexts
`define SRG_SLOTS            3
`define SRG_SLOT_ID_W        2
`define SRG_CTXS             2

// Descriptor fields
`define SRG_DESC_W           64
`define SRG_DESC_TAG         15:0
`define SRG_DESC_CODE        17:16
`define SRG_DESC_ISI         21:20
`define SRG_DESC_SCALE       31:24
`define SRG_DESC_OUTER       34:32
`define SRG_DESC_INNER       37:36

// Status fields
`define SRG_STAT_W           64
`define SRG_STAT_TAG         15:0
`define SRG_STAT_RESULT      18:16
`define SRG_STAT_CONVERGED   19
`define SRG_STAT_OUTER       23:20
`define SRG_STAT_INNER       26:24
`define SRG_STAT_UNSAT       44:32

// Result codes
`define SRG_RES_W            3
`define SRG_RES_DECODED      3'd0
`define SRG_RES_BAD_CODE     3'd1
`define SRG_RES_BAD_ISI      3'd2
`define SRG_RES_SHORT        3'd3
`define SRG_RES_LONG         3'd4
`define SRG_RES_ABORTED      3'd5

// Code profile header word
`define SRG_HDR_ZDIV         3:0
`define SRG_HDR_NB           10:4
`define SRG_HDR_MB           15:11
`define SRG_HDR_ILV          17:16
`define SRG_HDR_SCALE        22:18
`define SRG_HDR_NENT         31:23

// Code profile entry
`define SRG_ENT_COL          5:0
`define SRG_ENT_SHIFT        13:6
`define SRG_ENT_LAST         14

// Interleaver column multiplier codes
`define SRG_ILV_M1           2'd0
`define SRG_ILV_M2           2'd1
`define SRG_ILV_M4           2'd2

// Read latencies of the shared memory ports, in cycles
`define SRG_SLOT_RD_LAT      2
`define SRG_XC_RD_LAT        2
`define SRG_DM_RD_LAT        2
`define SRG_SNAP_RD_LAT      1
`define SRG_PROF_RD_LAT      1

// Packed per-frame parameters
`define SRG_HDR_W            32
`define SRG_TAPS_W           64
`define SRG_EXTRA_TAPS       4
`define SRG_EXTRA_W          64
`define SRG_NSYM_W           (`SRG_NMAX_LOG2)
`define SRG_DM_ADDR_W        (`SRG_NMAX_LOG2 - `SRG_LANES_LOG2)

// Register offsets
`define SRG_APB_ADDR_W       13
`define SRG_REG_ID           13'h000
`define SRG_REG_CTRL         13'h004
`define SRG_REG_STATUS       13'h008
`define SRG_REG_IRQ_STATUS   13'h00C
`define SRG_REG_IRQ_ENABLE   13'h010
`define SRG_REG_PROF_VALID   13'h014
`define SRG_REG_CHECK_ERR    13'h018
`define SRG_REG_CNT_ADMITTED 13'h020
`define SRG_REG_CNT_DECODED  13'h024
`define SRG_REG_CNT_CONVERGED 13'h028
`define SRG_REG_CNT_REJECTED 13'h02C
`define SRG_REG_CNT_ABORTED  13'h030
`define SRG_REG_CNT_ITERS    13'h034
`define SRG_REG_CODE_HDR     13'h040
`define SRG_REG_ISI_TAPS     13'h060
`define SRG_REG_ISI_EXTRA    13'h080
`define SRG_REG_ISI_EST      13'h0A0
`define SRG_REG_PILOT_SEQ    13'h0B0
`define SRG_REG_EST_TAPS     13'h0C0
`define SRG_REG_EST_EXTRA    13'h0C8
`define SRG_REG_EST_INFO     13'h0D0
`define SRG_REG_EST_COUNT    13'h0D4
`define SRG_REG_CODE_ENT     13'h400
`define SRG_ID_VALUE         32'h5352_4701

// ISI_EST register fields (PERIODS at [5:4] on the bus, [3:2] in the packed control,
// MODULATION at 8 on the bus, 4 in the packed control)
`define SRG_ISI_EST_MODE     1:0
`define SRG_ISI_EST_PERIODS  5:4
`define SRG_ISI_EST_MOD      8

// EST_INFO register fields
`define SRG_EST_INFO_TAG     15:0
`define SRG_EST_INFO_SAT     16

// Control and interrupt bits
`define SRG_CTRL_ENABLE      0
`define SRG_CTRL_ABORT       1
`define SRG_CTRL_FLUSH       2
`define SRG_IRQ_FRAME_DONE   0
`define SRG_IRQ_REJECT       1
`define SRG_IRQ_EMPTY        2
`define SRG_IRQ_W            3

// Profile check failures (bit positions in CHECK_ERR)
`define SRG_CHK_ZDIV         0
`define SRG_CHK_NB           1
`define SRG_CHK_MB           2
`define SRG_CHK_NMAX         3
`define SRG_CHK_NENT         4
`define SRG_CHK_ILV          5
`define SRG_CHK_SCALE        6
`define SRG_CHK_COL          7
`define SRG_CHK_SHIFT        8
`define SRG_CHK_ROW_DEG      9
`define SRG_CHK_LAYERS       10
`define SRG_CHK_REPEAT       11
`define SRG_CHK_UNUSED       12
`define SRG_CHK_W            13

`endif
