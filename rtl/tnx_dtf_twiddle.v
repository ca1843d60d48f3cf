// ============================================================================
// tnx_dtf_twiddle.v
// Butterfly twiddle from a quarter-wave table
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

    output wire signed [`TNX_DTF_TWIDDLE_W-1:0] o_cos,
    output wire signed [`TNX_DTF_TWIDDLE_W-1:0] o_sin
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam PHASE_W   = `TNX_SC_PHASE_W;
    localparam TW_W      = `TNX_DTF_TWIDDLE_W;
    localparam ANGLE_W   = `TNX_DTF_ADDR_W;
    localparam RESID_W   = ANGLE_W - 2;
    localparam MAG_W     = TW_W - 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Phase in turns
    // ------------------------------------------------------------------------
    // The butterfly at offset j of a span 2^k takes j / 2^(k+1) turns, and
    // the stage gives the shift 23 - k. With k below 12 the phase is a whole
    // multiple of 1/4,096 turn, so only its top 12 bits are read. The
    // forward sign is applied by the multiplier.
    wire [INDEX_W-1:0] offset = i_index & i_mask;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [PHASE_W-1:0] phase = {{(PHASE_W - INDEX_W) {1'b0}}, offset} << i_shift;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ANGLE_W-1:0] angle = phase[PHASE_W-1-:ANGLE_W];
    wire [RESID_W-1:0] residual = angle[RESID_W-1:0];

    // ------------------------------------------------------------------------
    // Stage 1: table addresses
    // ------------------------------------------------------------------------
    // The table stops short of a quarter turn, so that it infers as 1,024
    // rows. The far read of a zero residual, cos(pi/2), is forced to zero.
    reg  [RESID_W-1:0] near_addr_reg;
    reg  [RESID_W-1:0] far_addr_reg;
    reg                far_zero_reg;
    reg  [        1:0] quadrant_reg;

    always @(posedge clk) begin
        near_addr_reg <= residual;
        far_addr_reg  <= -residual;
        far_zero_reg  <= residual == {RESID_W{1'b0}};
        quadrant_reg  <= angle[ANGLE_W-1-:2];
    end

    // ------------------------------------------------------------------------
    // Stage 2: table reads
    // ------------------------------------------------------------------------
    wire [MAG_W-1:0] near_entry;
    wire [MAG_W-1:0] far_entry;

    tnx_dtf_twiddle_rom u_near_rom (
        .i_addr(near_addr_reg),
        .o_data(near_entry)
    );

    tnx_dtf_twiddle_rom u_far_rom (
        .i_addr(far_addr_reg),
        .o_data(far_entry)
    );

    reg [MAG_W-1:0] near_reg;
    reg [MAG_W-1:0] far_reg;
    reg [      1:0] fold_quadrant_reg;

    always @(posedge clk) begin
        near_reg          <= near_entry;
        far_reg           <= far_zero_reg ? {MAG_W{1'b0}} : far_entry;
        fold_quadrant_reg <= quadrant_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: quadrant folding
    // ------------------------------------------------------------------------
    wire                   swap = fold_quadrant_reg[0];
    wire                   cos_negative = fold_quadrant_reg[1] ^ fold_quadrant_reg[0];
    wire                   sin_negative = fold_quadrant_reg[1];

    wire signed [TW_W-1:0] cos_magnitude = $signed({1'b0, swap ? far_reg : near_reg});
    wire signed [TW_W-1:0] sin_magnitude = $signed({1'b0, swap ? near_reg : far_reg});

    reg signed  [TW_W-1:0] cos_reg;
    reg signed  [TW_W-1:0] sin_reg;

    always @(posedge clk) begin
        cos_reg <= cos_negative ? -cos_magnitude : cos_magnitude;
        sin_reg <= sin_negative ? -sin_magnitude : sin_magnitude;
    end

    // ------------------------------------------------------------------------
    // Latency padding
    // ------------------------------------------------------------------------
    // The butterfly multiplier registers the twiddle a cycle before it
    // multiplies, so the table path takes four cycles from the index, one
    // less than the latency of the sine generator (TNX_SC_LAT).
    reg signed [TW_W-1:0] cos_out_reg;
    reg signed [TW_W-1:0] sin_out_reg;

    always @(posedge clk) begin
        cos_out_reg <= cos_reg;
        sin_out_reg <= sin_reg;
    end

    assign o_cos = cos_out_reg;
    assign o_sin = sin_out_reg;

endmodule
