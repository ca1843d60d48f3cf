// ============================================================================
// tnx_defs.vh
// Shared widths, field positions and codes
// ============================================================================

`ifndef TNX_DEFS_VH
`define TNX_DEFS_VH

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
`define TNX_INST_N        4
`define TNX_CTX_N         8
`define TNX_CTX_W         3
`define TNX_LANES         4
`define TNX_STREAMS       8
`define TNX_CHAN_N        5
`define TNX_PAIR_N        4
`define TNX_ADC_W         12
`define TNX_DAC_W         14
`define TNX_SLOT_N        8
`define TNX_SLOT_W        3
`define TNX_QUEUE_DEPTH   4
`define TNX_FCW_W         48
`define TNX_TONE_W        32
`define TNX_GUARD_W       32
`define TNX_PHASE0_W      16
`define TNX_DWELL_W       21
`define TNX_SETTLE_W      21
`define TNX_INC_W         25
`define TNX_POINTS_W      16
`define TNX_WEIGHT_W      4
`define TNX_LAT_W         10
`define TNX_RAMP_W        4
`define TNX_ACC_W         56
`define TNX_HEAD_W        16
`define TNX_RSIZE_W       5
`define TNX_SEQ_W         32
`define TNX_ERR_W         8

// ADC stream s, lane l sits at bits [(s*4+l)*12 +: 12]
`define TNX_ADC_BUS_W     384
// DAC lane l sits at bits [l*14 +: 14], lane 0 first in time
`define TNX_DAC_BUS_W     56

// ----------------------------------------------------------------------------
// Limits
// ----------------------------------------------------------------------------
// 800 MHz as a tuning word: floor(2^48 * 800 / 1800)
`define TNX_FCW_MAX       48'h71C7_1C71_C71C
`define TNX_DWELL_MIN     21'd256
`define TNX_DWELL_MAX     21'd1048576
`define TNX_SETTLE_MIN    21'd64
`define TNX_SETTLE_MAX    21'd1048576
`define TNX_RAMP_LOG2_MIN 4'd4
`define TNX_RAMP_LOG2_MAX 4'd10
`define TNX_RSIZE_MIN     5'd4
`define TNX_RSIZE_MAX     5'd16
`define TNX_CAL_POINTS_W  11
`define TNX_CAL_POINTS_MAX 11'd1024
`define TNX_MIN_START_GAP 64

// Shared sine/cosine generator: phase in, two signed amplitudes out
`define TNX_SC_PHASE_W    24
`define TNX_SC_AMP_W      18
`define TNX_SC_LAT        5

// Channel 0 full-scale reference per dwell sample:
// round(2047 * 131071 * CG / 2), CG = 0.31080880 for the Kaiser window (beta 16)
`define TNX_KFS           32'd41695364

// ----------------------------------------------------------------------------
// Codes
// ----------------------------------------------------------------------------
`define TNX_KIND_RL       2'd0
`define TNX_KIND_NEXT     2'd1

`define TNX_STD_NONE      3'd0
`define TNX_STD_OPEN      3'd1
`define TNX_STD_SHORT     3'd2
`define TNX_STD_LOAD      3'd3
`define TNX_STD_THROUGH   3'd4

`define TNX_ERR_NONE        8'd0
`define TNX_ERR_QUEUE_FULL  8'd1
`define TNX_ERR_KIND        8'd2
`define TNX_ERR_STD         8'd3
`define TNX_ERR_POINTS      8'd4
`define TNX_ERR_DWELL       8'd5
`define TNX_ERR_SETTLE      8'd6
`define TNX_ERR_WEIGHT      8'd7
`define TNX_ERR_FREQ        8'd8
`define TNX_ERR_LIST_ALIGN  8'd9
`define TNX_ERR_MASK        8'd10
`define TNX_ERR_LINE_BUSY   8'd11
`define TNX_ERR_LIST_ENTRY  8'd12
`define TNX_ERR_LIST_READ   8'd13
`define TNX_ERR_REC_WRITE   8'd14

`define TNX_RESP_OKAY     2'b00
`define TNX_RESP_SLVERR   2'b10

// ----------------------------------------------------------------------------
// Descriptor words (staging DESC0..DESC7)
// ----------------------------------------------------------------------------
// DESC0
`define TNX_D0_KIND       1:0
`define TNX_D0_STD        4:2
`define TNX_D0_MASK       11:8
`define TNX_D0_LIST       12
`define TNX_D0_IRQ        13
`define TNX_D0_LIM_EN     14
`define TNX_D0_LINE       19:16
`define TNX_D0_WEIGHT     27:24
// DESC1
`define TNX_D1_PHASE      15:0
`define TNX_D1_POINTS     31:16
// DESC2, DESC3: f_start[31:0], f_start[47:32] (list address in list mode)
// DESC4, DESC5: f_stop[31:0], f_stop[47:32]
`define TNX_D3_FHI        15:0
// DESC6
`define TNX_D6_DWELL      20:0
// DESC7 (a write submits)
`define TNX_D7_SETTLE     20:0

// ----------------------------------------------------------------------------
// Point bundle carried from tnx_sched to tnx_dma
// ----------------------------------------------------------------------------
`define TNX_PT_CTX        2:0
`define TNX_PT_SLOT       5:3
`define TNX_PT_FCW        53:6
`define TNX_PT_PHASE      69:54
`define TNX_PT_DWELL      90:70
`define TNX_PT_SETTLE     111:91
`define TNX_PT_INC        136:112
`define TNX_PT_GUARD      168:137
`define TNX_PT_KIND       170:169
`define TNX_PT_STD        173:171
`define TNX_PT_MASK       177:174
`define TNX_PT_LIM_EN     178
`define TNX_PT_LINE       182:179
`define TNX_PT_INDEX      198:183
`define TNX_PT_DEFERRED   199
`define TNX_PT_LAST       200
`define TNX_PT_IRQ        201
`define TNX_PT_BANK       202
`define TNX_PT_BANK_VALID 203
`define TNX_PT_W          204

// ----------------------------------------------------------------------------
// Block floating point complex value: (re + j im) * 2^exp
// ----------------------------------------------------------------------------
`define TNX_BFP_MANT_W    24
`define TNX_BFP_RE        23:0
`define TNX_BFP_IM        47:24
`define TNX_BFP_EXP       55:48
`define TNX_BFP_W         56

// ----------------------------------------------------------------------------
// Record channel entry (8 bytes) and flags
// ----------------------------------------------------------------------------
`define TNX_MAG_W         20
`define TNX_PHS_W         16
`define TNX_MARGIN_W      20
`define TNX_CH_MAG        19:0
`define TNX_CH_PHASE      35:20
`define TNX_CH_MARGIN     55:36
`define TNX_CH_FLAGS      63:56
`define TNX_CH_W          64

`define TNX_CHF_OVR       0
`define TNX_CHF_DEFERRED  1
`define TNX_CHF_ABORTED   2
`define TNX_CHF_NOLIMIT   3
`define TNX_CHF_CLAMPED   4
`define TNX_CHF_UNCORR    5
`define TNX_CHF_ZERO      6

`define TNX_MAG_MIN       20'h80000
`define TNX_MARGIN_MAX    20'h7FFFF

// Record header, beat 0
`define TNX_RH_SEQ        31:0
`define TNX_RH_FCW        79:32
`define TNX_RH_INDEX      95:80
`define TNX_RH_CTX        98:96
`define TNX_RH_KIND       105:104
`define TNX_RH_STD        110:108
`define TNX_RH_FLAGS      127:112

`define TNX_PF_DEFERRED   0
`define TNX_PF_ABORTED    1
`define TNX_PF_LAST       2
`define TNX_PF_CLAMPED    3
`define TNX_PF_UNCORR     4
`define TNX_PF_W          16

// ----------------------------------------------------------------------------
// Register map (byte addresses)
// ----------------------------------------------------------------------------
`define TNX_REG_ID          16'h0000
`define TNX_REG_CTRL        16'h0004
`define TNX_REG_STATUS      16'h0008
`define TNX_REG_RAMP        16'h000C
`define TNX_REG_LATENCY     16'h0010
`define TNX_REG_GUARD_MIN   16'h0014
`define TNX_REG_GUARD_BINS  16'h0018
`define TNX_REG_IRQ_STATUS  16'h0020
`define TNX_REG_IRQ_ENABLE  16'h0024
`define TNX_REG_CAL_ADDR_LO 16'h0040
`define TNX_REG_CAL_ADDR_HI 16'h0044
`define TNX_REG_CAL_F0_LO   16'h0048
`define TNX_REG_CAL_F0_HI   16'h004C
`define TNX_REG_CAL_STEP_LO 16'h0050
`define TNX_REG_CAL_STEP_HI 16'h0054
`define TNX_REG_CAL_POINTS  16'h0058
`define TNX_REG_CAL_CTRL    16'h005C
`define TNX_REG_CAL_STATUS  16'h0060
`define TNX_REG_LIM_ADDR_LO 16'h0080
`define TNX_REG_LIM_ADDR_HI 16'h0084
`define TNX_REG_LIM_CTRL    16'h0088
`define TNX_REG_LIM_STATUS  16'h008C
`define TNX_REG_LIM_INUSE   16'h0090

// Context c registers sit at TNX_CTX_BASE + c * TNX_CTX_STRIDE + offset
`define TNX_CTX_BASE        16'h1000
`define TNX_CTX_STRIDE      16'h0100
`define TNX_CR_DESC0        8'h00
`define TNX_CR_DESC7        8'h1C
`define TNX_CR_RING_BASE_LO 8'h20
`define TNX_CR_RING_BASE_HI 8'h24
`define TNX_CR_RING_SIZE    8'h28
`define TNX_CR_RING_HEAD    8'h2C
`define TNX_CR_RING_TAIL    8'h30
`define TNX_CR_CTRL         8'h34
`define TNX_CR_STATUS       8'h38
`define TNX_CR_POINTS_DONE  8'h40
`define TNX_CR_DEFERRALS    8'h44
`define TNX_CR_OVERFLOWS    8'h48
`define TNX_CR_WORST_MARGIN 8'h4C

`define TNX_ID_VALUE        32'h544E_5801

// IRQ_STATUS bits
`define TNX_IRQ_DONE        7:0
`define TNX_IRQ_ERROR       15:8
`define TNX_IRQ_CAL_DONE    16
`define TNX_IRQ_CAL_ERROR   17
`define TNX_IRQ_LIM_DONE    18
`define TNX_IRQ_LIM_ERROR   19

// ----------------------------------------------------------------------------
// Memory layouts read by tnx_dma
// ----------------------------------------------------------------------------
// Frequency list entry: 64 bits, tuning word in [47:0], [63:48] ignored
// Calibration point: 64 bytes, term t in bits [t*64 +: 38] of the 512-bit point
//   term word: [15:0] re, [31:16] im, [37:32] exponent (two's complement)
// Limit line: 128 breakpoints of 32 bits, signed 1/1024 dB in [19:0]
`define TNX_CAL_TERM_W      38
`define TNX_CAL_TERMS       7
`define TNX_CAL_BEATS_PT    4
`define TNX_LIM_BP_N        128
`define TNX_LIM_BEATS_LINE  32
`define TNX_LIM_LINES       16

`endif
