// ============================================================================
// tnx_dtf_twiddle.v
// Butterfly twiddle at the exact phase
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_twiddle #(
    parameter INDEX_W = `TNX_DTF_ADDR_W - 1,
    parameter SHIFT_W = 5
) (
    input wire clk,

    input wire [INDEX_W-1:0] i_index,
    input wire [INDEX_W-1:0] i_mask,
    input wire [SHIFT_W-1:0] i_shift,

    output wire signed [`TNX_SC_AMP_W-1:0] o_cos,
    output wire signed [`TNX_SC_AMP_W-1:0] o_sin
);

    localparam PHASE_W = `TNX_SC_PHASE_W;

    // ------------------------------------------------------------------------
    // Phase in turns
    // ------------------------------------------------------------------------
    // The butterfly at offset j of a span 2^k takes j / 2^(k+1) turns, and
    // the stage gives the shift 23 - k. The forward sign is applied by the
    // multiplier.
    wire [INDEX_W-1:0] offset = i_index & i_mask;
    wire [PHASE_W-1:0] phase = {{(PHASE_W - INDEX_W) {1'b0}}, offset} << i_shift;

    tnx_sincos u_sincos (
        .clk    (clk),
        .i_phase(phase),
        .o_cos  (o_cos),
        .o_sin  (o_sin)
    );

endmodule
