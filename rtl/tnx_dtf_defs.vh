// ============================================================================
// tnx_dtf_defs.vh
// Distance-to-fault widths, registers and codes
// ============================================================================

`ifndef TNX_DTF_DEFS_VH
`define TNX_DTF_DEFS_VH

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
`define TNX_DTF_COUNT_W      12
`define TNX_DTF_BIN_W        11
`define TNX_DTF_MAX_COUNT    2048
`define TNX_DTF_LOG2_LEN_W   4
`define TNX_DTF_MIN_LOG2_LEN 6
`define TNX_DTF_MAX_LOG2_LEN 12
`define TNX_DTF_ADDR_W       12
`define TNX_DTF_BANK_DEPTH   2048
`define TNX_DTF_BANK_ADDR_W  11

// ----------------------------------------------------------------------------
// Entry fields
// ----------------------------------------------------------------------------
`define TNX_DTF_ENTRY_W      64
`define TNX_DTF_MAG_W        20
`define TNX_DTF_PHASE_W      16
`define TNX_DTF_FLAGS_W      8
`define TNX_DTF_ENTRY_MAG    19:0
`define TNX_DTF_ENTRY_PHASE  35:20
`define TNX_DTF_ENTRY_FLAGS  63:56
`define TNX_DTF_FLAG_ABOVE   0
`define TNX_DTF_FLAG_ZERO    1
`define TNX_DTF_MAG_CLIP     20'sd6144
`define TNX_DTF_MAG_ZERO     20'h80000
`define TNX_DTF_MAG_MAX      20'sd524287
`define TNX_DTF_MAG_MIN      -20'sd524287
// Shift of the input codes, full scale less the job's largest code
`define TNX_DTF_LEVEL_W      21

// ----------------------------------------------------------------------------
// Job fields
// ----------------------------------------------------------------------------
`define TNX_DTF_STRIDE_W     13
`define TNX_DTF_RING_W       5
`define TNX_DTF_START_W      16
`define TNX_DTF_MASK_W       8
`define TNX_DTF_WINDOW_W     2
`define TNX_DTF_CHIRP_W      32
`define TNX_DTF_LOSS_W       20
`define TNX_DTF_STEP_W       16
`define TNX_DTF_WSTEP_W      32
`define TNX_DTF_MAX_RING     16

`define TNX_DTF_WIN_RECT     2'd0
`define TNX_DTF_WIN_HANN     2'd1
`define TNX_DTF_WIN_KAISER6  2'd2
`define TNX_DTF_WIN_KAISER13 2'd3

// ----------------------------------------------------------------------------
// Datapath words
// ----------------------------------------------------------------------------
// A component is signed with 1.0 at 2^22, so full scale is +6 dB
`define TNX_DTF_COMP_W       24
`define TNX_DTF_ONE          24'sd4194304
`define TNX_DTF_COMPLEX_W    48
`define TNX_DTF_EXP_W        8
// A transform buffer component holds the stream component in its top 24
// bits and twelve bits below it
`define TNX_DTF_BUF_COMP_W   36
`define TNX_DTF_BUF_WORD_W   72
`define TNX_DTF_BUF_EXTRA_W  12
// A sample component is a buffer component, 1.0 at 2^34, and the load pass
// writes the sample word whole
`define TNX_DTF_SAMPLE_COMP_W `TNX_DTF_BUF_COMP_W
`define TNX_DTF_SAMPLE_W     `TNX_DTF_BUF_WORD_W
// Window values are unsigned with 1.0 at 2^17
`define TNX_DTF_WIN_W        18
`define TNX_DTF_WSUM_W       29
// Butterfly twiddles are signed with 1.0 at 2^20
`define TNX_DTF_TWIDDLE_W    22

// ----------------------------------------------------------------------------
// Passes, end codes and submit errors
// ----------------------------------------------------------------------------
`define TNX_DTF_PASS_W       3
`define TNX_DTF_PASS_IDLE    3'd0
`define TNX_DTF_PASS_KERNEL  3'd1
`define TNX_DTF_PASS_INPUT   3'd2
`define TNX_DTF_PASS_INVERSE 3'd3
`define TNX_DTF_PASS_OUTPUT  3'd4
`define TNX_DTF_PASS_ENDING  3'd5

`define TNX_DTF_END_W        3
`define TNX_DTF_END_NONE     3'd0
`define TNX_DTF_END_DONE     3'd1
`define TNX_DTF_END_ABORTED  3'd2
`define TNX_DTF_END_READ     3'd3
`define TNX_DTF_END_WRITE    3'd4

`define TNX_DTF_ERR_W        4
`define TNX_DTF_ERR_NONE     4'd0
`define TNX_DTF_ERR_FULL     4'd1
`define TNX_DTF_ERR_ABORT    4'd2
`define TNX_DTF_ERR_N        4'd3
`define TNX_DTF_ERR_M        4'd4
`define TNX_DTF_ERR_IN_ALIGN 4'd5
`define TNX_DTF_ERR_OUT_ALIGN 4'd6
`define TNX_DTF_ERR_STRIDE   4'd7
`define TNX_DTF_ERR_RING     4'd8
`define TNX_DTF_ERR_START    4'd9
`define TNX_DTF_ERR_WINDOW   4'd10

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
`define TNX_DTF_REG_ID          12'h000
`define TNX_DTF_REG_CTRL        12'h004
`define TNX_DTF_REG_STATUS      12'h008
`define TNX_DTF_REG_SUBMIT_ERR  12'h00C
`define TNX_DTF_REG_IRQ_STATUS  12'h010
`define TNX_DTF_REG_IRQ_ENABLE  12'h014
`define TNX_DTF_REG_JOB_COUNT   12'h018
`define TNX_DTF_REG_IN_ADDR_LO  12'h040
`define TNX_DTF_REG_IN_ADDR_HI  12'h044
`define TNX_DTF_REG_IN_STRIDE   12'h048
`define TNX_DTF_REG_IN_RING     12'h04C
`define TNX_DTF_REG_IN_START    12'h050
`define TNX_DTF_REG_IN_COUNT    12'h054
`define TNX_DTF_REG_IN_MASK     12'h058
`define TNX_DTF_REG_JOB_CTRL    12'h05C
`define TNX_DTF_REG_CHIRP_A     12'h060
`define TNX_DTF_REG_CHIRP_B     12'h064
`define TNX_DTF_REG_PHASE_G0    12'h068
`define TNX_DTF_REG_PHASE_G1    12'h06C
`define TNX_DTF_REG_OUT_ADDR_LO 12'h070
`define TNX_DTF_REG_OUT_ADDR_HI 12'h074
`define TNX_DTF_REG_OUT_COUNT   12'h078
`define TNX_DTF_REG_LOSS_START  12'h07C
`define TNX_DTF_REG_LOSS_STEP   12'h080
`define TNX_DTF_REG_THRESHOLD   12'h084
`define TNX_DTF_REG_RESULT_CODE 12'h0C0
`define TNX_DTF_REG_RESULT_PEAK 12'h0C4
`define TNX_DTF_REG_RESULT_PEAK_MAG 12'h0C8
`define TNX_DTF_REG_RESULT_FIRST 12'h0CC
`define TNX_DTF_REG_RESULT_SUBST 12'h0D0
`define TNX_DTF_REG_RESULT_CLIP 12'h0D4
`define TNX_DTF_REG_RESULT_WRITTEN 12'h0D8
`define TNX_DTF_REG_RESULT_CYCLES 12'h0DC

`define TNX_DTF_ID_VALUE     32'h54444601

// ----------------------------------------------------------------------------
// AXI4 master
// ----------------------------------------------------------------------------
`define TNX_DTF_AXI_DATA_W   128
`define TNX_DTF_AXI_ID_W     4
`define TNX_DTF_AXI_CACHE    4'b0011
`define TNX_DTF_AXI_PROT     3'b000
`define TNX_DTF_READS_MAX    16
`define TNX_DTF_BURSTS_MAX   4
`define TNX_DTF_BURST_ENTRIES 32

`endif
