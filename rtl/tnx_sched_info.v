// ============================================================================
// tnx_sched_info.v
// Head point tone words and guards per context
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_info (
    input wire clk,
    input wire rst_n,

    input wire [        `TNX_GUARD_W-1:0] i_guard_min,
    input wire [                     7:0] i_guard_bins,
    input wire                            i_guard_write,
    input wire [          `TNX_CTX_N-1:0] i_head_valid,
    input wire [`TNX_CTX_N*`TNX_PT_W-1:0] i_head_point,

    output wire [ `TNX_CTX_N*`TNX_TONE_W-1:0] o_word,
    output wire [`TNX_CTX_N*`TNX_GUARD_W-1:0] o_guard,
    output wire [             `TNX_CTX_N-1:0] o_ready
);

    localparam CN = `TNX_CTX_N;
    localparam PTW = `TNX_PT_W;
    localparam TW = `TNX_TONE_W;
    localparam GW = `TNX_GUARD_W;
    localparam INC_W = `TNX_INC_W;
    localparam FCW_W = `TNX_FCW_W;
    localparam PROD_W = INC_W + 8;

    genvar c;

    // ------------------------------------------------------------------------
    // Settings stage
    // ------------------------------------------------------------------------
    // The guard settings are registered beside the increments, so that no
    // port feeds the multiply or the guard compare.
    reg [GW-1:0] guard_min_s1_reg;
    reg [   7:0] guard_bins_s1_reg;
    reg [GW-1:0] guard_min_s2_reg;

    always @(posedge clk) begin
        guard_min_s1_reg  <= i_guard_min;
        guard_bins_s1_reg <= i_guard_bins;
        guard_min_s2_reg  <= guard_min_s1_reg;
    end

    // ------------------------------------------------------------------------
    // Head presence history
    // ------------------------------------------------------------------------
    // The head is low for at least one cycle between two points, so four
    // unchanged cycles in a row mean the registered word and guard belong to
    // the head and the settings presented now. Every settings change must
    // come with i_guard_write in its first cycle, which restarts the history
    // in that cycle.
    wire [CN-1:0] head_live = i_head_valid & {CN{!i_guard_write}};

    reg  [CN-1:0] live_d1_reg;
    reg  [CN-1:0] live_d2_reg;
    reg  [CN-1:0] live_d3_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            live_d1_reg <= {CN{1'b0}};
            live_d2_reg <= {CN{1'b0}};
            live_d3_reg <= {CN{1'b0}};
        end else begin
            live_d1_reg <= head_live;
            live_d2_reg <= live_d1_reg;
            live_d3_reg <= live_d2_reg;
        end
    end

    assign o_ready = head_live & live_d1_reg & live_d2_reg & live_d3_reg;

    // ------------------------------------------------------------------------
    // Word and guard pipeline
    // ------------------------------------------------------------------------
    generate
        for (c = 0; c < CN; c = c + 1) begin : g_ctx
            // Only the upper tuning word and the window increment are read
            /* verilator lint_off UNUSEDSIGNAL */
            wire [PTW-1:0] point = i_head_point[c*PTW+:PTW];
            wire [FCW_W-1:0] fcw = point[`TNX_PT_FCW];
            /* verilator lint_on UNUSEDSIGNAL */
            wire [INC_W-1:0] increment = point[`TNX_PT_INC];

            reg [INC_W-1:0] increment_s1_reg;
            reg [TW-1:0] word_s1_reg;
            reg [PROD_W-1:0] product_s2_reg;
            reg [TW-1:0] word_s2_reg;
            reg [GW-1:0] guard_s3_reg;
            reg [TW-1:0] word_s3_reg;

            wire [GW-1:0] bins_guard = product_s2_reg[PROD_W-1:GW] != 0 ? {GW{1'b1}} : product_s2_reg[GW-1:0];

            always @(posedge clk) begin
                increment_s1_reg <= increment;
                word_s1_reg      <= fcw[FCW_W-1-:TW];
                product_s2_reg   <= increment_s1_reg * guard_bins_s1_reg;
                word_s2_reg      <= word_s1_reg;
                guard_s3_reg     <= (bins_guard > guard_min_s2_reg) ? bins_guard : guard_min_s2_reg;
                word_s3_reg      <= word_s2_reg;
            end

            assign o_word[c*TW+:TW]  = word_s3_reg;
            assign o_guard[c*GW+:GW] = guard_s3_reg;
        end
    endgenerate

endmodule
