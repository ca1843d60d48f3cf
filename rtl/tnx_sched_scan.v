// ============================================================================
// tnx_sched_scan.v
// Rolling conflict scan of the head tones
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_scan (
    input wire clk,
    input wire rst_n,

    // Head tones
    input wire [ `TNX_CTX_N*`TNX_TONE_W-1:0] i_word,
    input wire [`TNX_CTX_N*`TNX_GUARD_W-1:0] i_guard,
    input wire [             `TNX_CTX_N-1:0] i_ready,

    // Other instances
    input wire [             `TNX_INST_N-1:0] i_view_active_valid,
    input wire [ `TNX_INST_N*`TNX_TONE_W-1:0] i_view_active_word,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0] i_view_active_guard,
    input wire [             `TNX_INST_N-1:0] i_view_claim_valid,
    input wire [ `TNX_INST_N*`TNX_TONE_W-1:0] i_view_claim_word,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0] i_view_claim_guard,

    output wire [`TNX_CTX_N-1:0] o_conflict,
    output wire [`TNX_CTX_N-1:0] o_fresh
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam IN = `TNX_INST_N;
    localparam TW = `TNX_TONE_W;
    localparam GW = `TNX_GUARD_W;

    genvar j;
    integer          c;

    // ------------------------------------------------------------------------
    // Context pointer
    // ------------------------------------------------------------------------
    // One context per cycle is compared against every tone of the view, so a
    // conflict bit is at most CN + 2 cycles older than the sideband view.
    reg     [CW-1:0] scan_ctx_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            scan_ctx_reg <= {CW{1'b0}};
        end else begin
            scan_ctx_reg <= scan_ctx_reg + 1'b1;
        end
    end

    // Selected head, registered ahead of the compare
    reg [CW-1:0] sel_ctx_reg;
    reg          sel_ready_reg;
    reg [TW-1:0] sel_word_reg;
    reg [GW-1:0] sel_guard_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sel_ctx_reg   <= {CW{1'b0}};
            sel_ready_reg <= 1'b0;
        end else begin
            sel_ctx_reg   <= scan_ctx_reg;
            sel_ready_reg <= i_ready[scan_ctx_reg];
        end
    end

    always @(posedge clk) begin
        sel_word_reg  <= i_word[scan_ctx_reg*TW+:TW];
        sel_guard_reg <= i_guard[scan_ctx_reg*GW+:GW];
    end

    // ------------------------------------------------------------------------
    // Compare
    // ------------------------------------------------------------------------
    wire [IN-1:0] act_conflict;
    wire [IN-1:0] clm_conflict;

    generate
        for (j = 0; j < IN; j = j + 1) begin : g_cmp
            tnx_sched_tone_cmp u_active (
                .clk       (clk),
                .i_word_a  (sel_word_reg),
                .i_guard_a (sel_guard_reg),
                .i_word_b  (i_view_active_word[j*TW+:TW]),
                .i_guard_b (i_view_active_guard[j*GW+:GW]),
                .o_conflict(act_conflict[j])
            );

            tnx_sched_tone_cmp u_claim (
                .clk       (clk),
                .i_word_a  (sel_word_reg),
                .i_guard_a (sel_guard_reg),
                .i_word_b  (i_view_claim_word[j*TW+:TW]),
                .i_guard_b (i_view_claim_guard[j*GW+:GW]),
                .o_conflict(clm_conflict[j])
            );
        end
    endgenerate

    reg [CW-1:0] cmp_ctx_reg;
    reg          cmp_ready_reg;
    reg [IN-1:0] cmp_act_valid_reg;
    reg [IN-1:0] cmp_clm_valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            cmp_ctx_reg       <= {CW{1'b0}};
            cmp_ready_reg     <= 1'b0;
            cmp_act_valid_reg <= {IN{1'b0}};
            cmp_clm_valid_reg <= {IN{1'b0}};
        end else begin
            cmp_ctx_reg       <= sel_ctx_reg;
            cmp_ready_reg     <= sel_ready_reg;
            cmp_act_valid_reg <= i_view_active_valid;
            cmp_clm_valid_reg <= i_view_claim_valid;
        end
    end

    wire          hit = |(cmp_act_valid_reg & act_conflict) || |(cmp_clm_valid_reg & clm_conflict);

    // ------------------------------------------------------------------------
    // Conflict and freshness per context
    // ------------------------------------------------------------------------
    // A bit is fresh once the scan has compared the head that is presented
    // now. A head change drops i_ready for at least three cycles, which
    // covers the select and compare stages.
    reg  [CN-1:0] conflict_reg;
    reg  [CN-1:0] fresh_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            conflict_reg <= {CN{1'b0}};
            fresh_reg    <= {CN{1'b0}};
        end else begin
            for (c = 0; c < CN; c = c + 1) begin
                if (!i_ready[c]) begin
                    fresh_reg[c] <= 1'b0;
                end else if (cmp_ctx_reg == c[CW-1:0]) begin
                    fresh_reg[c] <= cmp_ready_reg;
                end
                if (cmp_ctx_reg == c[CW-1:0]) begin
                    conflict_reg[c] <= hit;
                end
            end
        end
    end

    assign o_conflict = conflict_reg;
    assign o_fresh    = fresh_reg;

endmodule
