// ============================================================================
// tnx_ctx_formal.vh
// Reduced context count for the queue proofs
// ============================================================================

// Read ahead of the RTL in one compilation unit, so the include guard keeps
// these values. Two contexts keep every choice between the aborted context
// and one other.
`include "tnx_defs.vh"

`undef TNX_CTX_N
`undef TNX_CTX_W

`define TNX_CTX_N 2
`define TNX_CTX_W 1
