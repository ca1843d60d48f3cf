// ============================================================================
// tnx_dma_formal.vh
// Reduced sizes for the DMA proofs
// ============================================================================

// Read ahead of the RTL in one compilation unit, so the include guard keeps
// these values. Two contexts keep every case of one ring beside another, and
// 5-bit heads are the smallest that hold the 5-bit in-flight count.
`include "tnx_defs.vh"

`undef TNX_CTX_N
`undef TNX_CTX_W
`undef TNX_HEAD_W
`undef TNX_SEQ_W

`define TNX_CTX_N  2
`define TNX_CTX_W  1
`define TNX_HEAD_W 5
`define TNX_SEQ_W  4
