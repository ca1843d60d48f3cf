// ============================================================================
// m52_miter.sv
// Conflict scan against its m52 mutant
// ============================================================================

`include "tnx_defs.vh"

`define SAME(name) (gold.name == gate.name)

module tnx_m52_miter (
    input wire clk,
    input wire rst_n,

    input wire [ `TNX_CTX_N*`TNX_TONE_W-1:0] i_word,
    input wire [`TNX_CTX_N*`TNX_GUARD_W-1:0] i_guard,
    input wire [             `TNX_CTX_N-1:0] i_ready,

    input wire [             `TNX_INST_N-1:0] i_view_active_valid,
    input wire [ `TNX_INST_N*`TNX_TONE_W-1:0] i_view_active_word,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0] i_view_active_guard,
    input wire [             `TNX_INST_N-1:0] i_view_claim_valid,
    input wire [ `TNX_INST_N*`TNX_TONE_W-1:0] i_view_claim_word,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0] i_view_claim_guard
);

    localparam CN = `TNX_CTX_N;
    localparam IN = `TNX_INST_N;

    genvar j;

    // ------------------------------------------------------------------------
    // Reset in the first cycle
    // ------------------------------------------------------------------------
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    always @(*) begin
        if (!started_reg) assume (!rst_n);
    end

    // ------------------------------------------------------------------------
    // Both copies
    // ------------------------------------------------------------------------
    wire [CN-1:0] gold_conflict, gate_conflict;
    wire [CN-1:0] gold_fresh, gate_fresh;

    tnx_sched_scan gold (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_word             (i_word),
        .i_guard            (i_guard),
        .i_ready            (i_ready),
        .i_view_active_valid(i_view_active_valid),
        .i_view_active_word (i_view_active_word),
        .i_view_active_guard(i_view_active_guard),
        .i_view_claim_valid (i_view_claim_valid),
        .i_view_claim_word  (i_view_claim_word),
        .i_view_claim_guard (i_view_claim_guard),
        .o_conflict         (gold_conflict),
        .o_fresh            (gold_fresh)
    );

    tnx_sched_scan_mutant gate (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_word             (i_word),
        .i_guard            (i_guard),
        .i_ready            (i_ready),
        .i_view_active_valid(i_view_active_valid),
        .i_view_active_word (i_view_active_word),
        .i_view_active_guard(i_view_active_guard),
        .i_view_claim_valid (i_view_claim_valid),
        .i_view_claim_word  (i_view_claim_word),
        .i_view_claim_guard (i_view_claim_guard),
        .o_conflict         (gate_conflict),
        .o_fresh            (gate_fresh)
    );

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    // A conflict bit is compared only while its fresh bit is set, because the
    // scheduler masks every conflict bit with its fresh bit.
    always @(*) begin
        if (started_reg) begin
            assert (gold_fresh == gate_fresh);
            assert (((gold_conflict ^ gate_conflict) & gold_fresh) == {CN{1'b0}});
        end
    end

    // ------------------------------------------------------------------------
    // Induction lemmas
    // ------------------------------------------------------------------------
    // Registers without a reset start from independent values in the two
    // copies. The selected head is tied while its ready bit is set, and the
    // compare stage while its ready bit is set.
    always @(*) begin
        if (started_reg) begin
            assert (`SAME(scan_ctx_reg) && `SAME(sel_ctx_reg) && `SAME(sel_ready_reg));
            assert (`SAME(cmp_ctx_reg) && `SAME(cmp_ready_reg) && `SAME(cmp_act_valid_reg));
            if (gold.sel_ready_reg) begin
                assert (`SAME(sel_word_reg) && `SAME(sel_guard_reg));
            end
            if (gold.cmp_ready_reg) begin
                assert (`SAME(cmp_clm_valid_reg));
            end
        end
    end

    generate
        for (j = 0; j < IN; j = j + 1) begin : g_lemma
            always @(*) begin
                if (started_reg && gold.cmp_ready_reg) begin
                    assert (`SAME(g_cmp[j].u_active.diff_ab_reg) && `SAME(g_cmp[j].u_active.diff_ba_reg));
                    assert (`SAME(g_cmp[j].u_active.guard_max_reg));
                    assert (`SAME(g_cmp[j].u_claim.diff_ab_reg) && `SAME(g_cmp[j].u_claim.diff_ba_reg));
                    assert (`SAME(g_cmp[j].u_claim.guard_max_reg));
                end
            end
        end
    endgenerate

endmodule
