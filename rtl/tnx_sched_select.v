// ============================================================================
// tnx_sched_select.v
// Deficit round robin, deferral counts and urgency order
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_select (
    input wire clk,
    input wire rst_n,

    input wire                                i_enable,
    input wire [              `TNX_CTX_N-1:0] i_head_valid,
    input wire [`TNX_CTX_N*`TNX_WEIGHT_W-1:0] i_weight,
    input wire [              `TNX_CTX_N-1:0] i_backlog,
    input wire [              `TNX_CTX_N-1:0] i_eligible,
    input wire [              `TNX_CTX_N-1:0] i_conflict,

    // Events from the claim control
    input wire                  i_issue,
    input wire [`TNX_CTX_N-1:0] i_issue_ctx,
    input wire                  i_skip,
    input wire [`TNX_CTX_N-1:0] i_skip_ctx,
    input wire                  i_raise,
    input wire                  i_promote,
    input wire [`TNX_CTX_N-1:0] i_promote_ctx,

    // Choices, one-hot or zero
    output wire [`TNX_CTX_N-1:0] o_cand,
    output wire [`TNX_CTX_N-1:0] o_pick,
    output wire                  o_pick_urgent,
    output wire                  o_settled,

    output wire [`TNX_CTX_N-1:0] o_deferred,
    output wire [`TNX_CTX_N-1:0] o_defer_inc
);

    localparam CN = `TNX_CTX_N;
    localparam WW = `TNX_WEIGHT_W;
    localparam DEF_W = 10;
    localparam SUM_W = 7;
    localparam COUNT_W = 2;
    localparam URGENT_AFTER = 2'd3;
    localparam SETTLE_CYCLES = 3'd6;

    integer                i;
    integer                k;

    // ------------------------------------------------------------------------
    // Deficit update pipeline
    // ------------------------------------------------------------------------
    // Membership is sampled at the issue. A context that is not backlogged at
    // an issue has left the backlog and restarts from zero. Sampling only at
    // issues keeps the one-cycle head gap after every take from clearing the
    // deficit of the context that was just served.
    reg signed [DEF_W-1:0] deficit_reg      [0:CN-1];
    reg signed [DEF_W-1:0] credited_reg     [0:CN-1];

    reg                    upd1_valid_reg;
    reg        [   CN-1:0] upd1_member_reg;
    reg        [   CN-1:0] upd1_issue_reg;
    reg        [CN*WW-1:0] upd1_weight_reg;
    reg                    upd2_valid_reg;
    reg        [   CN-1:0] upd2_member_reg;
    reg        [   CN-1:0] upd2_issue_reg;
    reg        [SUM_W-1:0] upd2_sum_reg;
    reg        [SUM_W-1:0] weight_total_reg;

    // Stage 1, snapshot at the issue
    always @(posedge clk) begin
        if (!rst_n) begin
            upd1_valid_reg <= 1'b0;
        end else begin
            upd1_valid_reg <= i_issue;
        end
    end

    always @(posedge clk) begin
        if (i_issue) begin
            upd1_member_reg <= i_backlog;
            upd1_issue_reg  <= i_issue_ctx;
            upd1_weight_reg <= i_weight;
        end
    end

    // Stage 2, credit and sum the backlogged weights
    reg [   WW-1:0] member_weight[0:CN-1];
    reg [SUM_W-1:0] member_sum;

    always @(*) begin
        member_sum = {SUM_W{1'b0}};
        for (i = 0; i < CN; i = i + 1) begin
            member_weight[i] = upd1_member_reg[i] ? upd1_weight_reg[i*WW+:WW] : {WW{1'b0}};
            member_sum       = member_sum + {{(SUM_W - WW) {1'b0}}, member_weight[i]};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            upd2_valid_reg <= 1'b0;
        end else begin
            upd2_valid_reg <= upd1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (upd1_valid_reg) begin
            upd2_member_reg <= upd1_member_reg;
            upd2_issue_reg  <= upd1_issue_reg;
            upd2_sum_reg    <= member_sum;
            for (i = 0; i < CN; i = i + 1) begin
                credited_reg[i] <= deficit_reg[i] +
                    $signed({{(DEF_W - WW) {1'b0}}, member_weight[i]});
            end
        end
    end

    // Clamp limit, twice the sum of all weights
    reg [SUM_W-1:0] weight_total;

    always @(*) begin
        weight_total = {SUM_W{1'b0}};
        for (i = 0; i < CN; i = i + 1) begin
            weight_total = weight_total + {{(SUM_W - WW) {1'b0}}, i_weight[i*WW+:WW]};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            weight_total_reg <= {SUM_W{1'b0}};
        end else begin
            weight_total_reg <= weight_total;
        end
    end

    wire signed [DEF_W-1:0] clamp_high = $signed(
        {{(DEF_W - SUM_W - 1) {1'b0}}, weight_total_reg, 1'b0}
    );
    wire signed [DEF_W-1:0] clamp_low = -clamp_high;

    // Stage 3, charge the issued context and clamp
    reg signed [DEF_W-1:0] charged[0:CN-1];

    always @(*) begin
        for (i = 0; i < CN; i = i + 1) begin
            charged[i] = credited_reg[i];
            if (upd2_issue_reg[i]) begin
                charged[i] = credited_reg[i] - $signed({{(DEF_W - SUM_W) {1'b0}}, upd2_sum_reg});
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < CN; i = i + 1) begin
                deficit_reg[i] <= {DEF_W{1'b0}};
            end
        end else if (upd2_valid_reg) begin
            for (i = 0; i < CN; i = i + 1) begin
                if (!upd2_member_reg[i]) begin
                    deficit_reg[i] <= {DEF_W{1'b0}};
                end else if (charged[i] > clamp_high) begin
                    deficit_reg[i] <= clamp_high;
                end else if (charged[i] < clamp_low) begin
                    deficit_reg[i] <= clamp_low;
                end else begin
                    deficit_reg[i] <= charged[i];
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Rank matrix
    // ------------------------------------------------------------------------
    // rank[i*CN+j] is set when context i goes before context j: a larger
    // deficit, or an equal one and the lower index.
    reg [CN*CN-1:0] rank;
    reg [CN*CN-1:0] rank_reg;
    reg [   CN-1:0] eligible_reg;
    reg [   CN-1:0] conflict_reg;

    always @(*) begin
        rank = {CN * CN{1'b0}};
        for (i = 0; i < CN; i = i + 1) begin
            for (k = i + 1; k < CN; k = k + 1) begin
                rank[i*CN+k] = (deficit_reg[i] >= deficit_reg[k]);
                rank[k*CN+i] = !(deficit_reg[i] >= deficit_reg[k]);
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rank_reg     <= {CN * CN{1'b0}};
            eligible_reg <= {CN{1'b0}};
            conflict_reg <= {CN{1'b0}};
        end else begin
            rank_reg     <= rank;
            eligible_reg <= i_eligible;
            conflict_reg <= i_conflict;
        end
    end

    // ------------------------------------------------------------------------
    // Round and urgency state
    // ------------------------------------------------------------------------
    reg [     CN-1:0] skip_reg;
    reg [     CN-1:0] urgent_reg;
    reg [     CN-1:0] deferred_reg;
    reg [COUNT_W-1:0] defer_count_reg[0:CN-1];
    reg [     CN-1:0] defer_inc_reg;

    // ------------------------------------------------------------------------
    // Choices
    // ------------------------------------------------------------------------
    // The pick is the largest deficit among the urgent contexts and those
    // that are free to claim. Urgent contexts are never passed over, and
    // every context ranked ahead of the pick is blocked and not yet urgent,
    // so one more deferral takes it to three at most.
    reg [     CN-1:0] cand;
    reg [     CN-1:0] pick;
    reg [     CN-1:0] open_set;

    always @(*) begin
        open_set = eligible_reg & (urgent_reg | ~(conflict_reg | skip_reg));
        for (i = 0; i < CN; i = i + 1) begin
            cand[i] = eligible_reg[i];
            pick[i] = open_set[i];
            for (k = 0; k < CN; k = k + 1) begin
                if (k != i) begin
                    if (eligible_reg[k] && !rank_reg[i*CN+k]) begin
                        cand[i] = 1'b0;
                    end
                    if (open_set[k] && !rank_reg[i*CN+k]) begin
                        pick[i] = 1'b0;
                    end
                end
            end
        end
    end

    // Contexts that the pick passes over, kept beside it so that the marks
    // made when its claim rises match the view that chose it. A blocked
    // context that ranks before every open one ranks before the pick, which
    // keeps this term as shallow as the pick itself.
    reg [CN-1:0] passed;

    always @(*) begin
        for (i = 0; i < CN; i = i + 1) begin
            passed[i] = eligible_reg[i] && !open_set[i] && (open_set != {CN{1'b0}});
            for (k = 0; k < CN; k = k + 1) begin
                if ((k != i) && open_set[k] && !rank_reg[i*CN+k]) begin
                    passed[i] = 1'b0;
                end
            end
        end
    end

    reg [CN-1:0] cand_reg;
    reg [CN-1:0] pick_reg;
    reg          pick_urgent_reg;
    reg [CN-1:0] passed_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            cand_reg        <= {CN{1'b0}};
            pick_reg        <= {CN{1'b0}};
            pick_urgent_reg <= 1'b0;
            passed_reg      <= {CN{1'b0}};
        end else begin
            cand_reg        <= cand;
            pick_reg        <= pick;
            pick_urgent_reg <= |(pick & urgent_reg);
            passed_reg      <= passed;
        end
    end

    assign o_cand        = cand_reg;
    assign o_pick        = pick_reg;
    assign o_pick_urgent = pick_urgent_reg;

    // ------------------------------------------------------------------------
    // Deferrals
    // ------------------------------------------------------------------------
    // When the pick's claim rises, every context it passes over is marked as
    // skipped. At the issue every skipped context that still ranks before the
    // issued one counts one deferral. The mark is kept because the conflict
    // may have cleared by the time the claim wins. A marked context counts
    // even when a guard write has made it count in again, because otherwise
    // repeated writes could keep it from ever turning urgent.
    reg [CN-1:0] ahead_of_issue;
    reg [CN-1:0] defer_event;
    reg [CN-1:0] new_urgent;

    always @(*) begin
        for (i = 0; i < CN; i = i + 1) begin
            ahead_of_issue[i] = |(rank_reg[i*CN+:CN] & i_issue_ctx);
        end

        defer_event = {CN{1'b0}};
        if (i_issue) begin
            defer_event = skip_reg & ahead_of_issue & ~i_issue_ctx;
        end
        if (i_promote) begin
            defer_event = defer_event | i_promote_ctx;
        end
        defer_event = defer_event & i_head_valid;

        for (i = 0; i < CN; i = i + 1) begin
            new_urgent[i] = !urgent_reg[i] && i_head_valid[i] &&
                ((i_promote && i_promote_ctx[i]) ||
                 (defer_event[i] && (defer_count_reg[i] == URGENT_AFTER - 1'b1)));
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            skip_reg      <= {CN{1'b0}};
            urgent_reg    <= {CN{1'b0}};
            deferred_reg  <= {CN{1'b0}};
            defer_inc_reg <= {CN{1'b0}};
            for (i = 0; i < CN; i = i + 1) begin
                defer_count_reg[i] <= {COUNT_W{1'b0}};
            end
        end else begin
            defer_inc_reg <= defer_event;

            for (i = 0; i < CN; i = i + 1) begin
                if (!i_head_valid[i]) begin
                    defer_count_reg[i] <= {COUNT_W{1'b0}};
                    deferred_reg[i]    <= 1'b0;
                    urgent_reg[i]      <= 1'b0;
                end else begin
                    if (defer_event[i]) begin
                        deferred_reg[i] <= 1'b1;
                        if (defer_count_reg[i] != URGENT_AFTER) begin
                            defer_count_reg[i] <= defer_count_reg[i] + 1'b1;
                        end
                    end
                    if (new_urgent[i]) begin
                        urgent_reg[i] <= 1'b1;
                    end
                end

                // The mark is cleared when the context leaves the backlog,
                // because it is then no longer passed over. Its head and its
                // urgency are kept.
                if (!i_backlog[i] || !i_enable || i_issue) begin
                    skip_reg[i] <= 1'b0;
                end else if (i_skip && i_skip_ctx[i]) begin
                    skip_reg[i] <= 1'b1;
                end else if (i_raise && !i_promote && passed_reg[i]) begin
                    skip_reg[i] <= 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Settle time
    // ------------------------------------------------------------------------
    // Choices are held off after any event until the deficit update and the
    // two choice stages have caught up.
    reg [2:0] settle_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            settle_reg <= SETTLE_CYCLES;
        end else if (i_issue || i_skip || i_raise || i_promote || (defer_event != {CN{1'b0}})) begin
            settle_reg <= SETTLE_CYCLES;
        end else if (settle_reg != 3'd0) begin
            settle_reg <= settle_reg - 1'b1;
        end
    end

    assign o_settled   = (settle_reg == 3'd0);
    assign o_deferred  = deferred_reg;
    assign o_defer_inc = defer_inc_reg;

endmodule
