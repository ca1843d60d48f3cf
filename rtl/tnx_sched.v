// ============================================================================
// tnx_sched.v
// Point selection, pipeline credits and tone claims
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched #(
    parameter SB_LAT = 2
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] i_instance_id,

    // Global settings
    input wire                    i_enable,
    input wire [`TNX_GUARD_W-1:0] i_guard_min,
    input wire [             7:0] i_guard_bins,
    input wire                    i_guard_write,

    // Head points
    input  wire [              `TNX_CTX_N-1:0] i_head_valid,
    input  wire [    `TNX_CTX_N*`TNX_PT_W-1:0] i_head_point,
    input  wire [`TNX_CTX_N*`TNX_WEIGHT_W-1:0] i_head_weight,
    output wire [              `TNX_CTX_N-1:0] o_take,
    output wire [              `TNX_CTX_N-1:0] o_defer_inc,
    output wire [              `TNX_CTX_N-1:0] o_ovf_inc,
    output wire                                o_busy,
    output wire [                         1:0] o_bank_busy,
    output wire [          `TNX_LIM_LINES-1:0] o_line_busy,

    // Abort
    input wire                  i_abort_valid,
    input wire [`TNX_CTX_W-1:0] i_abort_ctx,

    // Ring and pipeline credits
    input  wire [`TNX_CTX_N-1:0] i_ring_credit,
    output wire                  o_ring_take_valid,
    output wire [`TNX_CTX_W-1:0] o_ring_take_ctx,
    output wire                  o_ring_return_valid,
    output wire [`TNX_CTX_W-1:0] o_ring_return_ctx,
    input  wire                  i_credit_return,

    // Synthesizer
    output wire                   m_point_valid,
    input  wire                   m_point_ready,
    output wire [  `TNX_PT_W-1:0] m_point_data,
    input  wire                   i_point_start,
    input  wire                   i_withdraw_valid,
    input  wire [`TNX_SLOT_W-1:0] i_withdraw_slot,
    // The context is cross-checked against the slot table by the bound
    // checker. The ring credit is returned to the context of the slot.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `TNX_CTX_W-1:0] i_withdraw_ctx,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sideband
    output wire                                m_tone_claim_valid,
    output wire [             `TNX_TONE_W-1:0] m_tone_claim_word,
    output wire [            `TNX_GUARD_W-1:0] m_tone_claim_guard,
    input  wire [             `TNX_INST_N-1:0] s_tone_active_valid,
    input  wire [ `TNX_INST_N*`TNX_TONE_W-1:0] s_tone_active_word,
    input  wire [`TNX_INST_N*`TNX_GUARD_W-1:0] s_tone_active_guard,
    input  wire [             `TNX_INST_N-1:0] s_tone_claim_valid,
    input  wire [ `TNX_INST_N*`TNX_TONE_W-1:0] s_tone_claim_word,
    input  wire [`TNX_INST_N*`TNX_GUARD_W-1:0] s_tone_claim_guard
);

    // ------------------------------------------------------------------------
    // Sizes and states
    // ------------------------------------------------------------------------
    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam IN = `TNX_INST_N;
    localparam PTW = `TNX_PT_W;
    localparam TW = `TNX_TONE_W;
    localparam GW = `TNX_GUARD_W;
    localparam SW = `TNX_SLOT_W;

    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_CLAIM = 3'd1;
    localparam [2:0] ST_ISSUE = 3'd2;
    localparam [2:0] ST_HOLD = 3'd3;
    localparam [2:0] ST_GAP = 3'd4;

    localparam [1:0] GAP_CYCLES = 2'd1;

    integer          c;

    // ------------------------------------------------------------------------
    // Backlog
    // ------------------------------------------------------------------------
    reg     [CN-1:0] abort_hit;

    always @(*) begin
        abort_hit              = {CN{1'b0}};
        abort_hit[i_abort_ctx] = i_abort_valid;
    end

    wire [   CN-1:0] backlog = i_head_valid & i_ring_credit & ~abort_hit;

    // ------------------------------------------------------------------------
    // Head tones
    // ------------------------------------------------------------------------
    wire [CN*TW-1:0] head_word;
    wire [CN*GW-1:0] head_guard;
    wire [   CN-1:0] head_ready;

    tnx_sched_info u_info (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_guard_min  (i_guard_min),
        .i_guard_bins (i_guard_bins),
        .i_guard_write(i_guard_write),
        .i_head_valid (i_head_valid),
        .i_head_point (i_head_point),
        .o_word       (head_word),
        .o_guard      (head_guard),
        .o_ready      (head_ready)
    );

    // ------------------------------------------------------------------------
    // Claim register and sideband view
    // ------------------------------------------------------------------------
    wire             claim_raise;
    wire             claim_lower;
    wire             claim_win;
    wire             claim_lose;
    reg  [   TW-1:0] raise_word;
    reg  [   GW-1:0] raise_guard;
    wire             raise_urgent;

    wire [   IN-1:0] view_active_valid;
    wire [IN*TW-1:0] view_active_word;
    wire [IN*GW-1:0] view_active_guard;
    wire [   IN-1:0] view_claim_valid;
    wire [IN*TW-1:0] view_claim_word;
    wire [IN*GW-1:0] view_claim_guard;

    tnx_sched_claim #(
        .SB_LAT(SB_LAT)
    ) u_claim (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_instance_id      (i_instance_id),
        .i_raise            (claim_raise),
        .i_raise_word       (raise_word),
        .i_raise_guard      (raise_guard),
        .i_raise_urgent     (raise_urgent),
        .i_lower            (claim_lower),
        .o_win              (claim_win),
        .o_lose             (claim_lose),
        .m_tone_claim_valid (m_tone_claim_valid),
        .m_tone_claim_word  (m_tone_claim_word),
        .m_tone_claim_guard (m_tone_claim_guard),
        .s_tone_active_valid(s_tone_active_valid),
        .s_tone_active_word (s_tone_active_word),
        .s_tone_active_guard(s_tone_active_guard),
        .s_tone_claim_valid (s_tone_claim_valid),
        .s_tone_claim_word  (s_tone_claim_word),
        .s_tone_claim_guard (s_tone_claim_guard),
        .o_view_active_valid(view_active_valid),
        .o_view_active_word (view_active_word),
        .o_view_active_guard(view_active_guard),
        .o_view_claim_valid (view_claim_valid),
        .o_view_claim_word  (view_claim_word),
        .o_view_claim_guard (view_claim_guard)
    );

    // ------------------------------------------------------------------------
    // Conflict scan
    // ------------------------------------------------------------------------
    wire [CN-1:0] conflict;
    wire [CN-1:0] conflict_fresh;

    tnx_sched_scan u_scan (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_word             (head_word),
        .i_guard            (head_guard),
        .i_ready            (head_ready),
        .i_view_active_valid(view_active_valid),
        .i_view_active_word (view_active_word),
        .i_view_active_guard(view_active_guard),
        .i_view_claim_valid (view_claim_valid),
        .i_view_claim_word  (view_claim_word),
        .i_view_claim_guard (view_claim_guard),
        .o_conflict         (conflict),
        .o_fresh            (conflict_fresh)
    );

    // ------------------------------------------------------------------------
    // Time in the backlog
    // ------------------------------------------------------------------------
    // A context joins the choices in its fourteenth cycle in the backlog, the
    // latest cycle in which the scan can have marked its head fresh. A fixed
    // count keeps the choice independent of the scan position. A guard write
    // restarts the count, because the head is then scanned again.
    localparam [3:0] JOIN_AGE = 4'd13;

    wire [CN-1:0] backlog_live = backlog & {CN{!i_guard_write}};
    reg  [   3:0] backlog_age_reg[0:CN-1];
    reg  [CN-1:0] joined;

    always @(posedge clk) begin
        for (c = 0; c < CN; c = c + 1) begin
            if (!rst_n || !backlog_live[c]) begin
                backlog_age_reg[c] <= 4'd0;
            end else if (backlog_age_reg[c] != JOIN_AGE) begin
                backlog_age_reg[c] <= backlog_age_reg[c] + 1'b1;
            end
        end
    end

    always @(*) begin
        for (c = 0; c < CN; c = c + 1) begin
            joined[c] = backlog_live[c] && (backlog_age_reg[c] == JOIN_AGE);
        end
    end

    wire [CN-1:0] eligible = joined & head_ready & conflict_fresh;

    // ------------------------------------------------------------------------
    // Selection
    // ------------------------------------------------------------------------
    reg  [CN-1:0] target;
    wire          issue;
    reg  [CN-1:0] claim_ctx_reg;
    wire          skip;
    wire          promote;
    wire [CN-1:0] cand;
    wire [CN-1:0] pick;
    wire          pick_urgent;
    wire          settled;
    wire [CN-1:0] deferred;

    tnx_sched_select u_select (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_enable     (i_enable),
        .i_head_valid (i_head_valid),
        .i_weight     (i_head_weight),
        .i_backlog    (backlog),
        .i_eligible   (eligible),
        .i_conflict   (conflict),
        .i_issue      (issue),
        .i_issue_ctx  (claim_ctx_reg),
        .i_skip       (skip),
        .i_skip_ctx   (claim_ctx_reg),
        .i_raise      (claim_raise),
        .i_promote    (promote),
        .i_promote_ctx(cand),
        .o_cand       (cand),
        .o_pick       (pick),
        .o_pick_urgent(pick_urgent),
        .o_settled    (settled),
        .o_deferred   (deferred),
        .o_defer_inc  (o_defer_inc)
    );

    // ------------------------------------------------------------------------
    // Pipeline credit slots
    // ------------------------------------------------------------------------
    reg  [PTW-1:0] bundle_reg;
    wire [ SW-1:0] alloc_slot;
    wire           slots_full;
    wire [ CW-1:0] withdraw_ctx;

    tnx_sched_slots u_slots (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_alloc           (issue),
        .i_alloc_ctx       (bundle_reg[`TNX_PT_CTX]),
        .i_alloc_bank      (bundle_reg[`TNX_PT_BANK]),
        .i_alloc_bank_valid(bundle_reg[`TNX_PT_BANK_VALID]),
        .i_alloc_lim_en    (bundle_reg[`TNX_PT_LIM_EN]),
        .i_alloc_line      (bundle_reg[`TNX_PT_LINE]),
        .o_alloc_slot      (alloc_slot),
        .o_full            (slots_full),
        .i_free_oldest     (i_credit_return),
        .i_free_youngest   (i_withdraw_valid),
        .i_free_slot       (i_withdraw_slot),
        .o_free_ctx        (withdraw_ctx),
        .o_busy            (o_busy),
        .o_bank_busy       (o_bank_busy),
        .o_line_busy       (o_line_busy)
    );

    // ------------------------------------------------------------------------
    // Choice of the next claim
    // ------------------------------------------------------------------------
    reg [2:0] state_reg;
    reg [1:0] gap_reg;
    reg       target_urgent;
    reg       target_promotes;

    // With nothing free and nothing urgent, the candidate is claimed at once
    // as an urgent claim, so a lone conflicting context still makes progress.
    always @(*) begin
        target          = {CN{1'b0}};
        target_urgent   = 1'b0;
        target_promotes = 1'b0;
        if (pick != {CN{1'b0}}) begin
            target        = pick;
            target_urgent = pick_urgent;
        end else if (cand != {CN{1'b0}}) begin
            target          = cand;
            target_urgent   = 1'b1;
            target_promotes = 1'b1;
        end
    end

    // A promotion waits until every backlogged head has joined. An urgent
    // claim holds the DAC idle, so it must not be raised while a newcomer
    // that may be free is still counting in.
    wire       heads_waiting = ((backlog & ~eligible) != {CN{1'b0}});
    reg  [1:0] waiting_history_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            waiting_history_reg <= 2'b11;
        end else begin
            waiting_history_reg <= {waiting_history_reg[0], heads_waiting};
        end
    end

    wire heads_joined = !heads_waiting && (waiting_history_reg == 2'b00);
    wire decide_ok    = (pick != {CN{1'b0}}) || heads_joined;
    wire decide       = (state_reg == ST_IDLE) && i_enable && m_point_ready && !slots_full && settled && decide_ok;

    assign claim_raise  = decide && ((target & eligible) != {CN{1'b0}});
    assign raise_urgent = target_urgent;
    assign promote      = claim_raise && target_promotes;

    always @(*) begin
        raise_word  = {TW{1'b0}};
        raise_guard = {GW{1'b0}};
        for (c = 0; c < CN; c = c + 1) begin
            if (target[c]) begin
                raise_word  = raise_word | head_word[c*TW+:TW];
                raise_guard = raise_guard | head_guard[c*GW+:GW];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Claim and issue control
    // ------------------------------------------------------------------------
    wire claim_live = ((claim_ctx_reg & backlog) != {CN{1'b0}});
    wire issue_ok = claim_live && !i_withdraw_valid;

    assign m_point_valid = (state_reg == ST_ISSUE) && issue_ok;
    assign issue         = m_point_valid && m_point_ready;

    wire claim_drop = (state_reg == ST_CLAIM) && (!i_enable || !claim_live);
    wire issue_drop = (state_reg == ST_ISSUE) && !claim_live;
    wire claim_lost = (state_reg == ST_CLAIM) && !claim_drop && claim_lose;
    wire hold_end   = (state_reg == ST_HOLD) &&
        (i_point_start || i_withdraw_valid || ((claim_ctx_reg & abort_hit) != {CN{1'b0}}));

    assign claim_lower = claim_drop || issue_drop || claim_lost || hold_end;
    assign skip        = claim_lost;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg     <= ST_IDLE;
            gap_reg       <= 2'd0;
            claim_ctx_reg <= {CN{1'b0}};
        end else begin
            case (state_reg)
                ST_IDLE: begin
                    if (claim_raise) begin
                        state_reg     <= ST_CLAIM;
                        claim_ctx_reg <= target;
                    end
                end

                ST_CLAIM: begin
                    if (claim_lower) begin
                        state_reg <= ST_GAP;
                        gap_reg   <= GAP_CYCLES;
                    end else if (claim_win) begin
                        state_reg <= ST_ISSUE;
                    end
                end

                ST_ISSUE: begin
                    if (issue) begin
                        state_reg <= ST_HOLD;
                    end else if (claim_lower) begin
                        state_reg <= ST_GAP;
                        gap_reg   <= GAP_CYCLES;
                    end
                end

                ST_HOLD: begin
                    if (claim_lower) begin
                        state_reg <= ST_GAP;
                        gap_reg   <= GAP_CYCLES;
                    end
                end

                ST_GAP: begin
                    if (gap_reg != 2'd0) begin
                        gap_reg <= gap_reg - 1'b1;
                    end else begin
                        state_reg <= ST_IDLE;
                    end
                end

                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
        end
    end

    // Point bundle of the claimed context, taken when the claim rises
    reg [PTW-1:0] target_point;

    always @(*) begin
        target_point = {PTW{1'b0}};
        for (c = 0; c < CN; c = c + 1) begin
            if (target[c]) begin
                target_point = target_point | i_head_point[c*PTW+:PTW];
            end
        end
    end

    always @(posedge clk) begin
        if (claim_raise) begin
            bundle_reg <= target_point;
        end
    end

    // ------------------------------------------------------------------------
    // Issue outputs
    // ------------------------------------------------------------------------
    reg [PTW-1:0] point_out;
    reg [ CW-1:0] claim_index;

    always @(*) begin
        point_out                   = bundle_reg;
        point_out[`TNX_PT_SLOT]     = alloc_slot;
        point_out[`TNX_PT_GUARD]    = m_tone_claim_guard;
        point_out[`TNX_PT_DEFERRED] = |(deferred & claim_ctx_reg);

        claim_index                 = {CW{1'b0}};
        for (c = 0; c < CN; c = c + 1) begin
            if (claim_ctx_reg[c]) begin
                claim_index = claim_index | c[CW-1:0];
            end
        end
    end

    assign m_point_data      = point_out;
    assign o_take            = issue ? claim_ctx_reg : {CN{1'b0}};
    assign o_ring_take_valid = issue;
    assign o_ring_take_ctx   = claim_index;

    // ------------------------------------------------------------------------
    // Withdrawn points
    // ------------------------------------------------------------------------
    reg          ring_return_valid_reg;
    reg [CW-1:0] ring_return_ctx_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ring_return_valid_reg <= 1'b0;
        end else begin
            ring_return_valid_reg <= i_withdraw_valid;
        end
    end

    always @(posedge clk) begin
        if (i_withdraw_valid) begin
            ring_return_ctx_reg <= withdraw_ctx;
        end
    end

    assign o_ring_return_valid = ring_return_valid_reg;
    assign o_ring_return_ctx   = ring_return_ctx_reg;

    // ------------------------------------------------------------------------
    // Ring overflow count
    // ------------------------------------------------------------------------
    reg [CN-1:0] ovf_seen_reg;
    reg [CN-1:0] ovf_inc_reg;

    wire [CN-1:0] ovf_event = i_head_valid & ~i_ring_credit & ~abort_hit & ~ovf_seen_reg & {CN{i_enable}};

    always @(posedge clk) begin
        if (!rst_n) begin
            ovf_seen_reg <= {CN{1'b0}};
            ovf_inc_reg  <= {CN{1'b0}};
        end else begin
            ovf_seen_reg <= (ovf_seen_reg | ovf_event) & i_head_valid;
            ovf_inc_reg  <= ovf_event;
        end
    end

    assign o_ovf_inc = ovf_inc_reg;

endmodule
