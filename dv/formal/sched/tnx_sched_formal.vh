// ============================================================================
// tnx_sched_formal.vh
// Reduced sizes for the scheduler proofs
// ============================================================================

// Read ahead of the RTL in one compilation unit, so the include guard keeps
// these values. Tones and guards of six bits keep every order of two
// distances and two guards, and two contexts and four slots keep every
// choice between a free and a blocked context.
`include "tnx_defs.vh"

`undef TNX_TONE_W
`undef TNX_GUARD_W
`undef TNX_CTX_N
`undef TNX_CTX_W
`undef TNX_SLOT_N
`undef TNX_SLOT_W

`define TNX_TONE_W  6
`define TNX_GUARD_W 6
`define TNX_CTX_N   2
`define TNX_CTX_W   1
`define TNX_SLOT_N  4
`define TNX_SLOT_W  2
