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
    // Head presence history
    // ------------------------------------------------------------------------
    // The head is low for at least one cycle between two points, so three
    // valid cycles in a row mean the registered word and guard belong to the
    // head that is presented now.
    reg [CN-1:0] valid_d1_reg;
    reg [CN-1:0] valid_d2_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_d1_reg <= {CN{1'b0}};
            valid_d2_reg <= {CN{1'b0}};
        end else begin
            valid_d1_reg <= i_head_valid;
            valid_d2_reg <= valid_d1_reg;
        end
    end

    assign o_ready = i_head_valid & valid_d1_reg & valid_d2_reg;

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

            reg [TW-1:0] word_s1_reg;
            reg [PROD_W-1:0] product_reg;
            reg [TW-1:0] word_s2_reg;
            reg [GW-1:0] guard_s2_reg;

            wire [GW-1:0] bins_guard = product_reg[PROD_W-1:GW] != 0 ? {GW{1'b1}} : product_reg[GW-1:0];

            always @(posedge clk) begin
                word_s1_reg  <= fcw[FCW_W-1-:TW];
                product_reg  <= increment * i_guard_bins;
                word_s2_reg  <= word_s1_reg;
                guard_s2_reg <= (bins_guard > i_guard_min) ? bins_guard : i_guard_min;
            end

            assign o_word[c*TW+:TW]  = word_s2_reg;
            assign o_guard[c*GW+:GW] = guard_s2_reg;
        end
    endgenerate

endmodule
