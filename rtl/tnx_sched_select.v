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
    input wire [`TNX_CTX_N-1:0] i_raise_ctx,
    input wire                  i_promote,
    input wire [`TNX_CTX_N-1:0] i_promote_ctx,

    // Choices, one-hot or zero
    output wire [`TNX_CTX_N-1:0] o_cand,
    output wire                  o_cand_blocked,
    output wire [`TNX_CTX_N-1:0] o_alt,
    output wire [`TNX_CTX_N-1:0] o_urgent,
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
    reg [  CN*CN-1:0] older_reg;
    reg [     CN-1:0] defer_inc_reg;

    // ------------------------------------------------------------------------
    // Choices
    // ------------------------------------------------------------------------
    reg [     CN-1:0] cand;
    reg [     CN-1:0] alt;
    reg [     CN-1:0] urgent_pick;
    reg [     CN-1:0] open_set;
    reg [     CN-1:0] urgent_set;

    always @(*) begin
        open_set   = eligible_reg & ~conflict_reg & ~skip_reg;
        urgent_set = eligible_reg & urgent_reg;
        for (i = 0; i < CN; i = i + 1) begin
            cand[i]        = eligible_reg[i];
            alt[i]         = open_set[i];
            urgent_pick[i] = urgent_set[i];
            for (k = 0; k < CN; k = k + 1) begin
                if (k != i) begin
                    if (eligible_reg[k] && !rank_reg[i*CN+k]) begin
                        cand[i] = 1'b0;
                    end
                    if (open_set[k] && !rank_reg[i*CN+k]) begin
                        alt[i] = 1'b0;
                    end
                    if (urgent_set[k] && !older_reg[i*CN+k]) begin
                        urgent_pick[i] = 1'b0;
                    end
                end
            end
        end
    end

    reg [CN-1:0] cand_reg;
    reg          cand_blocked_reg;
    reg [CN-1:0] alt_reg;
    reg [CN-1:0] urgent_pick_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            cand_reg         <= {CN{1'b0}};
            cand_blocked_reg <= 1'b0;
            alt_reg          <= {CN{1'b0}};
            urgent_pick_reg  <= {CN{1'b0}};
        end else begin
            cand_reg         <= cand;
            cand_blocked_reg <= |(cand & (conflict_reg | skip_reg));
            alt_reg          <= alt;
            urgent_pick_reg  <= urgent_pick;
        end
    end

    assign o_cand         = cand_reg;
    assign o_cand_blocked = cand_blocked_reg;
    assign o_alt          = alt_reg;
    assign o_urgent       = urgent_pick_reg;

    // ------------------------------------------------------------------------
    // Deferrals
    // ------------------------------------------------------------------------
    // When a claim rises, every eligible context that ranks before it and
    // conflicts is marked as skipped. At the issue every skipped context that
    // still ranks before the issued one counts one deferral. The mark is kept
    // because the conflict may have cleared by the time the claim wins.
    reg [CN-1:0] ahead_of_raise;
    reg [CN-1:0] ahead_of_issue;
    reg [CN-1:0] defer_event;
    reg [CN-1:0] new_urgent;

    always @(*) begin
        for (i = 0; i < CN; i = i + 1) begin
            ahead_of_raise[i] = |(rank_reg[i*CN+:CN] & i_raise_ctx);
            ahead_of_issue[i] = |(rank_reg[i*CN+:CN] & i_issue_ctx);
        end

        defer_event = {CN{1'b0}};
        if (i_issue) begin
            defer_event = eligible_reg & skip_reg & ahead_of_issue & ~i_issue_ctx;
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

                if (!i_head_valid[i] || !i_enable || i_issue) begin
                    skip_reg[i] <= 1'b0;
                end else if (i_skip && i_skip_ctx[i]) begin
                    skip_reg[i] <= 1'b1;
                end else if (i_raise && ahead_of_raise[i] && eligible_reg[i] && conflict_reg[i]) begin
                    skip_reg[i] <= 1'b1;
                end
            end
        end
    end

    // Urgency order. A context that turns urgent goes behind every urgent
    // one. Several turning urgent together are ordered by index.
    always @(posedge clk) begin
        if (!rst_n) begin
            older_reg <= {CN * CN{1'b0}};
        end else begin
            for (i = 0; i < CN; i = i + 1) begin
                for (k = 0; k < CN; k = k + 1) begin
                    if (i != k) begin
                        if (new_urgent[i] && !new_urgent[k]) begin
                            older_reg[i*CN+k] <= !urgent_reg[k];
                        end else if (new_urgent[k] && !new_urgent[i]) begin
                            older_reg[i*CN+k] <= urgent_reg[i];
                        end else if (new_urgent[i] && new_urgent[k]) begin
                            older_reg[i*CN+k] <= (i < k);
                        end
                    end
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
