// ============================================================================
// tnx_sched_tone_cmp.v
// Two-tone guard band conflict compare
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_tone_cmp (
    input wire clk,

    input wire [ `TNX_TONE_W-1:0] i_word_a,
    input wire [`TNX_GUARD_W-1:0] i_guard_a,
    input wire [ `TNX_TONE_W-1:0] i_word_b,
    input wire [`TNX_GUARD_W-1:0] i_guard_b,

    output wire o_conflict
);

    localparam TW = `TNX_TONE_W;
    localparam GW = `TNX_GUARD_W;

    // ------------------------------------------------------------------------
    // Distances both ways and the wider guard
    // ------------------------------------------------------------------------
    reg [  TW:0] diff_ab_reg;
    reg [TW-1:0] diff_ba_reg;
    reg [GW-1:0] guard_max_reg;

    always @(posedge clk) begin
        diff_ab_reg   <= {1'b0, i_word_a} - {1'b0, i_word_b};
        diff_ba_reg   <= i_word_b - i_word_a;
        guard_max_reg <= (i_guard_a > i_guard_b) ? i_guard_a : i_guard_b;
    end

    // ------------------------------------------------------------------------
    // Verdict
    // ------------------------------------------------------------------------
    // The result is left combinational so that callers can fold it into
    // their own registered decision in the same cycle.
    wire [TW-1:0] distance = diff_ab_reg[TW] ? diff_ba_reg : diff_ab_reg[TW-1:0];

    assign o_conflict = (distance < guard_max_reg);

endmodule
