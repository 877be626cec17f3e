// =============================================================================
// slec_defs.vh
// Shared widths, formats and field encodings
// =============================================================================

`ifndef SLEC_DEFS_VH
`define SLEC_DEFS_VH

// -----------------------------------------------------------------------------
// Fixed widths
// -----------------------------------------------------------------------------
`define SLEC_SAMPLE_W        16
`define SLEC_FRAME_SAMPLES   8
`define SLEC_FRAME_W         128
`define SLEC_AXIS_W          32
`define SLEC_TUSER_W         9
`define SLEC_FG_COEF_W       16
`define SLEC_BG_COEF_W       24
`define SLEC_WORD_TAPS       16
`define SLEC_FG_WORD_W       256
`define SLEC_BG_WORD_W       384
`define SLEC_HIST_WORD_W     128
`define SLEC_HIST_EXTRA      1
`define SLEC_ACC_W           48
`define SLEC_LEVEL_W         19
`define SLEC_TAIL_BLOCK      64
`define SLEC_TAIL_W          5
`define SLEC_LAG_W           8
`define SLEC_BANK_W          2
`define SLEC_NUM_BANKS       3
`define SLEC_APB_ADDR_W      18
`define SLEC_FRAME_CYCLES_W  20
`define SLEC_QUANTUM_W       16
`define SLEC_RB_DATA_W       24
`define SLEC_FG_RD_LAT       5
`define SLEC_BG_RD_LAT       5
`define SLEC_FRAME_CYCLES_MIN 2048

// -----------------------------------------------------------------------------
// Sample laws
// -----------------------------------------------------------------------------
`define SLEC_LAW_W           2
`define SLEC_LAW_LINEAR      2'd0
`define SLEC_LAW_ALAW        2'd1
`define SLEC_LAW_ULAW        2'd2
`define SLEC_ALAW_SILENCE    8'hD5
`define SLEC_ULAW_SILENCE    8'hFF

// -----------------------------------------------------------------------------
// Frame flags (send-in frame, cancelled frame)
// -----------------------------------------------------------------------------
`define SLEC_FLAGS_W         4
`define SLEC_FLAG_SIN_MISSING  0
`define SLEC_FLAG_SIN_LATE     1
`define SLEC_FLAG_RIN_MISSING  2
`define SLEC_FLAG_RIN_LATE     3

// -----------------------------------------------------------------------------
// Frame statistics sources
// -----------------------------------------------------------------------------
`define SLEC_SRC_W           2
`define SLEC_SRC_X           2'd0
`define SLEC_SRC_Z           2'd1
`define SLEC_SRC_EF          2'd2
`define SLEC_SRC_EB          2'd3

// -----------------------------------------------------------------------------
// Event codes (event FIFO and ingress event stream)
// -----------------------------------------------------------------------------
`define SLEC_EV_W            4
`define SLEC_EV_LATE         4'd1
`define SLEC_EV_MISSING      4'd2
`define SLEC_EV_MALFORMED    4'd3
`define SLEC_EV_OVERFLOW     4'd4
`define SLEC_EV_RANGE        4'd5
`define SLEC_EV_TRANSFER     4'd6
`define SLEC_EV_PATH_CHANGE  4'd7
`define SLEC_EV_TONE         4'd8
`define SLEC_EV_NEAR_END     4'd9
`define SLEC_STREAM_RIN      1'b0
`define SLEC_STREAM_SIN      1'b1

// -----------------------------------------------------------------------------
// Interrupt status bits
// -----------------------------------------------------------------------------
`define SLEC_IRQ_W              14
`define SLEC_IRQ_OVERRUN        0
`define SLEC_IRQ_FRAME_LOST     1
`define SLEC_IRQ_LATE           2
`define SLEC_IRQ_MISSING        3
`define SLEC_IRQ_MALFORMED      4
`define SLEC_IRQ_OVERFLOW       5
`define SLEC_IRQ_RANGE          6
`define SLEC_IRQ_EVENT_OVERFLOW 7
`define SLEC_IRQ_TRANSFER       8
`define SLEC_IRQ_PATH_CHANGE    9
`define SLEC_IRQ_TONE           10
`define SLEC_IRQ_NEAR_END       11
`define SLEC_IRQ_ECC_CORRECTED  12
`define SLEC_IRQ_ECC_UNCORRECT  13

// -----------------------------------------------------------------------------
// Phases
// -----------------------------------------------------------------------------
`define SLEC_PHASE_W         2
`define SLEC_PHASE_IDLE      2'd0
`define SLEC_PHASE_COMMIT    2'd1
`define SLEC_PHASE_PROCESS   2'd2
`define SLEC_PHASE_BOUNDARY  2'd3

// -----------------------------------------------------------------------------
// History commit kinds
// -----------------------------------------------------------------------------
`define SLEC_HKIND_W         2
`define SLEC_HKIND_FRAME     2'd0
`define SLEC_HKIND_LOST      2'd1
`define SLEC_HKIND_SILENT    2'd2

// -----------------------------------------------------------------------------
// Copy commands
// -----------------------------------------------------------------------------
`define SLEC_COPY_W          2
`define SLEC_COPY_TRANSFER   2'd0
`define SLEC_COPY_CLEAR      2'd1

// -----------------------------------------------------------------------------
// Request classes
// -----------------------------------------------------------------------------
`define SLEC_CLASS_W         2
`define SLEC_CLASS_IDLE      2'd0
`define SLEC_CLASS_TRACKING  2'd1
`define SLEC_CLASS_URGENT    2'd2

// -----------------------------------------------------------------------------
// Class update sources
// -----------------------------------------------------------------------------
`define SLEC_CLS_SRC_W       2
`define SLEC_CLS_XFER        2'd0
`define SLEC_CLS_DTD         2'd1
`define SLEC_CLS_TONE        2'd2

// -----------------------------------------------------------------------------
// Readback kinds
// -----------------------------------------------------------------------------
`define SLEC_RB_KIND_W       2
`define SLEC_RB_FG           2'd0
`define SLEC_RB_BG           2'd1
`define SLEC_RB_HIST         2'd2
`define SLEC_RB_PARK         2'd3
`define SLEC_RB_ELEM_W       11

// -----------------------------------------------------------------------------
// Error correction: Hsiao (39,32) codewords in stored words
// -----------------------------------------------------------------------------
// Codeword g of a stored word holds data bits 32g+31:32g in stored bits
// 39g+31:39g and check bits 6:0 in stored bits 39g+38:39g+32.
`define SLEC_ECC_DATA_W      32
`define SLEC_ECC_CHECK_W     7
`define SLEC_ECC_CODE_W      39
`define SLEC_FG_CODES        8
`define SLEC_HIST_CODES      4
`define SLEC_BG_CODES        12
`define SLEC_FG_STORED_W     312
`define SLEC_HIST_STORED_W   156
`define SLEC_BG_STORED_W     468
`define SLEC_ECC_BIT_W       9
`define SLEC_ECC_CW_W        4

// Memories of the error log, injection and readback (readback kind order)
`define SLEC_ECC_MEM_W       2
`define SLEC_ECC_MEM_FG      2'd0
`define SLEC_ECC_MEM_BG      2'd1
`define SLEC_ECC_MEM_HIST    2'd2
`define SLEC_ECC_MEM_PARK    2'd3
`define SLEC_ECC_MEMS        4

// Error log fields
`define SLEC_ECC_COUNT_W     16
`define SLEC_ECC_WORD_W      8
`define SLEC_ECC_SCRUB_W     10
`define SLEC_ECC_SCRUB_RESET 10'd32
`define SLEC_CAP_VALID       31
`define SLEC_CAP_UNCORR      30
`define SLEC_CAP_INDEX_LSB   20
`define SLEC_CAP_INDEX_MSB   28
`define SLEC_CAP_WORD_LSB    12
`define SLEC_CAP_WORD_MSB    19
`define SLEC_CAP_CW_LSB      8
`define SLEC_CAP_CW_MSB      11
`define SLEC_CAP_SYN_LSB     0
`define SLEC_CAP_SYN_MSB     6

// -----------------------------------------------------------------------------
// Channel configuration bus (apply broadcast payload)
// -----------------------------------------------------------------------------
`define SLEC_CFG_ENABLE      0
`define SLEC_CFG_LAW_LSB     1
`define SLEC_CFG_LAW_MSB     2
`define SLEC_CFG_BYPASS      3
`define SLEC_CFG_MUTE        4
`define SLEC_CFG_HPF         5
`define SLEC_CFG_NLP         6
`define SLEC_CFG_CNG         7
`define SLEC_CFG_TONE        8
`define SLEC_CFG_IPNLMS      9
`define SLEC_CFG_INHIBIT     10
`define SLEC_CFG_GROUP_LSB   11
`define SLEC_CFG_GROUP_MSB   13
`define SLEC_CFG_TAIL_LSB    14
`define SLEC_CFG_TAIL_MSB    18
`define SLEC_CFG_MU_LSB      19
`define SLEC_CFG_MU_MSB      26
`define SLEC_CFG_A_LSB       27
`define SLEC_CFG_A_MSB       30
`define SLEC_CFG_FLOOR_LSB   31
`define SLEC_CFG_FLOOR_MSB   46
`define SLEC_CFG_THETA_LSB   47
`define SLEC_CFG_THETA_MSB   54
`define SLEC_CFG_GAMMA_LSB   55
`define SLEC_CFG_GAMMA_MSB   62
`define SLEC_CFG_MSEL_LSB    63
`define SLEC_CFG_MSEL_MSB    64
`define SLEC_CFG_D_LSB       65
`define SLEC_CFG_D_MSB       68
`define SLEC_CFG_HANG_LSB    69
`define SLEC_CFG_HANG_MSB    78
`define SLEC_CFG_ERLE_LSB    79
`define SLEC_CFG_ERLE_MSB    86
`define SLEC_CFG_NEAR_MARGIN_LSB   87
`define SLEC_CFG_NEAR_MARGIN_MSB   94
`define SLEC_CFG_NEAR_HOLD_LSB     95
`define SLEC_CFG_NEAR_HOLD_MSB     102
`define SLEC_CFG_PATH_MARGIN_LSB   103
`define SLEC_CFG_PATH_MARGIN_MSB   110
`define SLEC_CFG_NEAR_GATE         111
`define SLEC_CFG_NLP_MARGIN_LSB    112
`define SLEC_CFG_NLP_MARGIN_MSB    119
`define SLEC_CFG_NLP_ATTACK_LSB    120
`define SLEC_CFG_NLP_ATTACK_MSB    123
`define SLEC_CFG_NLP_RELEASE_LSB   124
`define SLEC_CFG_NLP_RELEASE_MSB   131
`define SLEC_CFG_TONE_LEVEL_LSB    132
`define SLEC_CFG_TONE_LEVEL_MSB    139
`define SLEC_CFG_TONE_PURITY_LSB   140
`define SLEC_CFG_TONE_PURITY_MSB   147
`define SLEC_CFG_TONE_REVERSAL     148
`define SLEC_CFG_TONE_MIN_LSB      149
`define SLEC_CFG_TONE_MIN_MSB      156
`define SLEC_CFG_PATH_HANG         157
`define SLEC_CFG_W                 158

// -----------------------------------------------------------------------------
// Register map: global block
// -----------------------------------------------------------------------------
`define SLEC_REG_ID            18'h00000
`define SLEC_REG_BUILD         18'h00004
`define SLEC_REG_SLOTS         18'h00008
`define SLEC_REG_FRAME_CYCLES  18'h0000C
`define SLEC_REG_QUANTUM       18'h00010
`define SLEC_REG_STATUS        18'h00014
`define SLEC_REG_IRQ_STATUS    18'h00018
`define SLEC_REG_IRQ_ENABLE    18'h0001C
`define SLEC_REG_EVENT         18'h00020
`define SLEC_REG_EVENT_STATUS  18'h00024
`define SLEC_REG_OVERRUN_COUNT 18'h00028
`define SLEC_REG_LOST_COUNT    18'h0002C
`define SLEC_REG_RANGE_COUNT   18'h00030
`define SLEC_REG_TONE_FREQ     18'h00034
`define SLEC_REG_TONE_RELEASE  18'h00038
`define SLEC_REG_GROUP_BASE    18'h00040
`define SLEC_REG_RB_ADDR       18'h00080
`define SLEC_REG_RB_DATA       18'h00084
`define SLEC_REG_ECC_SCRUB     18'h00088
`define SLEC_REG_ECC_CLEAR     18'h0008C
`define SLEC_REG_INJECT_ADDR   18'h00090
`define SLEC_REG_INJECT_BITS   18'h00094
`define SLEC_REG_INJECT_CTRL   18'h00098
`define SLEC_REG_ECC_COUNT     18'h000A0
`define SLEC_REG_ECC_CAPTURE   18'h000B0

`define SLEC_ID_VALUE          32'h534C_4543
`define SLEC_TONE_FREQ_RESET    32'h0000_4333
`define SLEC_TONE_RELEASE_RESET 32'h00FA_0708

// -----------------------------------------------------------------------------
// Register map: per-channel blocks (base + channel * 32)
// -----------------------------------------------------------------------------
`define SLEC_CH_CFG_BASE       18'h10000
`define SLEC_CH_STAT_BASE      18'h20000
`define SLEC_CH_STRIDE_LOG2    5
`define SLEC_CH_CTRL           5'h00
`define SLEC_CH_ADAPT          5'h04
`define SLEC_CH_XFER           5'h08
`define SLEC_CH_TIMING         5'h0C
`define SLEC_CH_CMD            5'h10
`define SLEC_CH_DETECT         5'h14
`define SLEC_CH_NLP            5'h18
`define SLEC_CH_TONE           5'h1C
`define SLEC_ST_STATE          5'h00
`define SLEC_ST_ERL            5'h04
`define SLEC_ST_ERLE           5'h08
`define SLEC_ST_SLOT_TIME      5'h0C
`define SLEC_ST_XFER_COUNT     5'h10
`define SLEC_ST_FRAME_COUNTS   5'h14
`define SLEC_ST_ERROR_COUNTS   5'h18
`define SLEC_CH_STAT2_BASE     18'h30000
`define SLEC_ST_NOISE          5'h00
`define SLEC_ST_NEAR_FRAMES    5'h04
`define SLEC_ST_NEAR_CLIPPED   5'h08

// -----------------------------------------------------------------------------
// Reset values of the detector, NLP and tone registers, in register layout
// -----------------------------------------------------------------------------
`define SLEC_CH_DETECT_RESET   32'h0118_200C
`define SLEC_CH_NLP_RESET      32'h0020_0240
`define SLEC_CH_TONE_RESET     32'h4B01_805A

// -----------------------------------------------------------------------------
// ST_STATE fields, each owned by one reporting unit
// -----------------------------------------------------------------------------
`define SLEC_STATE_CLASS_LSB     0
`define SLEC_STATE_CLASS_MSB     1
`define SLEC_STATE_HOLDING       2
`define SLEC_STATE_FG_VALID      3
`define SLEC_STATE_PARK_VALID    4
`define SLEC_STATE_HANGOVER      5
`define SLEC_STATE_NEAR_END      6
`define SLEC_STATE_PATH_CHANGE   7
`define SLEC_STATE_SLOT_LSB      8
`define SLEC_STATE_SLOT_MSB      15
`define SLEC_STATE_SUPPRESS      16
`define SLEC_STATE_TONE_PRESENT  17
`define SLEC_STATE_TONE_DISABLED 18
`define SLEC_STATE_MASK_SCHED    32'h0000_FF07
`define SLEC_STATE_MASK_MEM      32'h0000_0018
`define SLEC_STATE_MASK_XFER     32'h0000_0020
`define SLEC_STATE_MASK_DETECT   32'h0000_00C0
`define SLEC_STATE_MASK_NLP      32'h0001_0000
`define SLEC_STATE_MASK_TONE     32'h0006_0000

// -----------------------------------------------------------------------------
// Statistics update identifiers (stat stream into csr)
// -----------------------------------------------------------------------------
`define SLEC_STAT_ID_W         3
`define SLEC_STAT_STATE        3'd0
`define SLEC_STAT_ERL          3'd1
`define SLEC_STAT_ERLE         3'd2
`define SLEC_STAT_SLOT_TIME    3'd3
`define SLEC_STAT_XFER_COUNT   3'd4
`define SLEC_STAT_NOISE        3'd5
`define SLEC_STAT_NEAR_FRAMES  3'd6
`define SLEC_STAT_NEAR_CLIPPED 3'd7

`endif
