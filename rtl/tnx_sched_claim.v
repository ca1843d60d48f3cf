// ============================================================================
// tnx_sched_claim.v
// Sideband view, claim register and claim verdict
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_claim #(
    parameter SB_LAT = 2
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] i_instance_id,

    // Claim control
    input  wire                    i_raise,
    input  wire [ `TNX_TONE_W-1:0] i_raise_word,
    input  wire [`TNX_GUARD_W-1:0] i_raise_guard,
    input  wire                    i_raise_urgent,
    input  wire                    i_lower,
    output wire                    o_win,
    output wire                    o_lose,

    // Own claim
    output wire                    m_tone_claim_valid,
    output wire [ `TNX_TONE_W-1:0] m_tone_claim_word,
    output wire [`TNX_GUARD_W-1:0] m_tone_claim_guard,

    // All instances
    input wire [             `TNX_INST_N-1:0] s_tone_active_valid,
    input wire [ `TNX_INST_N*`TNX_TONE_W-1:0] s_tone_active_word,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0] s_tone_active_guard,
    input wire [             `TNX_INST_N-1:0] s_tone_claim_valid,
    input wire [ `TNX_INST_N*`TNX_TONE_W-1:0] s_tone_claim_word,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0] s_tone_claim_guard,

    // Registered view of the other instances
    output wire [             `TNX_INST_N-1:0] o_view_active_valid,
    output wire [ `TNX_INST_N*`TNX_TONE_W-1:0] o_view_active_word,
    output wire [`TNX_INST_N*`TNX_GUARD_W-1:0] o_view_active_guard,
    output wire [             `TNX_INST_N-1:0] o_view_claim_valid,
    output wire [ `TNX_INST_N*`TNX_TONE_W-1:0] o_view_claim_word,
    output wire [`TNX_INST_N*`TNX_GUARD_W-1:0] o_view_claim_guard
);

    localparam IN = `TNX_INST_N;
    localparam TW = `TNX_TONE_W;
    localparam GW = `TNX_GUARD_W;
    localparam STAGES = (SB_LAT > 2) ? SB_LAT - 1 : 1;
    localparam TONES_W = IN * (TW + GW);
    localparam AGE_W = 4;

    genvar j;
    genvar k;

    // ------------------------------------------------------------------------
    // Sideband input stages
    // ------------------------------------------------------------------------
    // One register by default. The own slot is masked on entry, so every
    // later stage sees only the other instances.
    reg [IN-1:0] own_mask;

    always @(*) begin
        own_mask                = {IN{1'b1}};
        own_mask[i_instance_id] = 1'b0;
    end

    reg [     IN-1:0] act_valid_pipe[0:STAGES-1];
    reg [     IN-1:0] clm_valid_pipe[0:STAGES-1];
    reg [TONES_W-1:0] act_tone_pipe [0:STAGES-1];
    reg [TONES_W-1:0] clm_tone_pipe [0:STAGES-1];

    always @(posedge clk) begin
        if (!rst_n) begin
            act_valid_pipe[0] <= {IN{1'b0}};
            clm_valid_pipe[0] <= {IN{1'b0}};
        end else begin
            act_valid_pipe[0] <= s_tone_active_valid & own_mask;
            clm_valid_pipe[0] <= s_tone_claim_valid & own_mask;
        end
    end

    always @(posedge clk) begin
        act_tone_pipe[0] <= {s_tone_active_guard, s_tone_active_word};
        clm_tone_pipe[0] <= {s_tone_claim_guard, s_tone_claim_word};
    end

    generate
        for (k = 1; k < STAGES; k = k + 1) begin : g_stage
            always @(posedge clk) begin
                if (!rst_n) begin
                    act_valid_pipe[k] <= {IN{1'b0}};
                    clm_valid_pipe[k] <= {IN{1'b0}};
                end else begin
                    act_valid_pipe[k] <= act_valid_pipe[k-1];
                    clm_valid_pipe[k] <= clm_valid_pipe[k-1];
                end
            end

            always @(posedge clk) begin
                act_tone_pipe[k] <= act_tone_pipe[k-1];
                clm_tone_pipe[k] <= clm_tone_pipe[k-1];
            end
        end
    endgenerate

    wire [     IN-1:0] view_act_valid = act_valid_pipe[STAGES-1];
    wire [     IN-1:0] view_clm_valid = clm_valid_pipe[STAGES-1];
    wire [TONES_W-1:0] view_act_tone = act_tone_pipe[STAGES-1];
    wire [TONES_W-1:0] view_clm_tone = clm_tone_pipe[STAGES-1];

    assign o_view_active_valid = view_act_valid;
    assign o_view_active_word  = view_act_tone[IN*TW-1:0];
    assign o_view_active_guard = view_act_tone[TONES_W-1:IN*TW];
    assign o_view_claim_valid  = view_clm_valid;
    assign o_view_claim_word   = view_clm_tone[IN*TW-1:0];
    assign o_view_claim_guard  = view_clm_tone[TONES_W-1:IN*TW];

    // Claims one cycle older than the view
    reg [IN-1:0] view_clm_prev_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            view_clm_prev_reg <= {IN{1'b0}};
        end else begin
            view_clm_prev_reg <= view_clm_valid;
        end
    end

    // ------------------------------------------------------------------------
    // Own claim
    // ------------------------------------------------------------------------
    reg             claim_valid_reg;
    reg [   TW-1:0] claim_word_reg;
    reg [   GW-1:0] claim_guard_reg;
    reg             claim_urgent_reg;
    reg [AGE_W-1:0] claim_age_reg;
    reg             claim_evaluated_reg;
    reg             claim_decided_reg;
    reg [   IN-1:0] ahead_reg;

    assign m_tone_claim_valid = claim_valid_reg;
    assign m_tone_claim_word  = claim_word_reg;
    assign m_tone_claim_guard = claim_guard_reg;

    // ------------------------------------------------------------------------
    // Compare against the view
    // ------------------------------------------------------------------------
    wire [IN-1:0] act_conflict;
    wire [IN-1:0] clm_conflict;

    generate
        for (j = 0; j < IN; j = j + 1) begin : g_cmp
            tnx_sched_tone_cmp u_active (
                .clk       (clk),
                .i_word_a  (claim_word_reg),
                .i_guard_a (claim_guard_reg),
                .i_word_b  (o_view_active_word[j*TW+:TW]),
                .i_guard_b (o_view_active_guard[j*GW+:GW]),
                .o_conflict(act_conflict[j])
            );

            tnx_sched_tone_cmp u_claim (
                .clk       (clk),
                .i_word_a  (claim_word_reg),
                .i_guard_a (claim_guard_reg),
                .i_word_b  (o_view_claim_word[j*TW+:TW]),
                .i_guard_b (o_view_claim_guard[j*GW+:GW]),
                .o_conflict(clm_conflict[j])
            );
        end
    endgenerate

    // Valid bits travel beside the compare stage
    reg [IN-1:0] eval_act_valid_reg;
    reg [IN-1:0] eval_clm_valid_reg;
    reg [IN-1:0] eval_clm_prev_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            eval_act_valid_reg <= {IN{1'b0}};
            eval_clm_valid_reg <= {IN{1'b0}};
            eval_clm_prev_reg  <= {IN{1'b0}};
        end else begin
            eval_act_valid_reg <= view_act_valid;
            eval_clm_valid_reg <= view_clm_valid;
            eval_clm_prev_reg  <= view_clm_prev_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Verdict
    // ------------------------------------------------------------------------
    // The compare output in the cycle SB_LAT after the rise shows the other
    // instances as they were in the rise cycle. Earlier cycles of a claim
    // still show the sideband from before it rose and are not evaluated.
    reg [IN-1:0] lower_index;

    always @(*) begin
        lower_index = {IN{1'b0}};
        case (i_instance_id)
            2'd1:    lower_index = 4'b0001;
            2'd2:    lower_index = 4'b0011;
            2'd3:    lower_index = 4'b0111;
            default: lower_index = 4'b0000;
        endcase
    end

    wire evaluate = claim_valid_reg && !claim_decided_reg && (claim_age_reg == SB_LAT[AGE_W-1:0]);
    wire active_hit = |(eval_act_valid_reg & act_conflict);
    wire [IN-1:0] claim_hit = eval_clm_valid_reg & clm_conflict;
    wire [IN-1:0] ahead_first = claim_hit & (eval_clm_prev_reg | lower_index);
    wire [IN-1:0] ahead_now = claim_evaluated_reg ? (ahead_reg & eval_clm_valid_reg) : ahead_first;
    wire clear = !active_hit && (ahead_now == {IN{1'b0}});

    assign o_win  = evaluate && clear;
    assign o_lose = evaluate && !clear && !claim_urgent_reg;

    // ------------------------------------------------------------------------
    // Claim state
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            claim_valid_reg     <= 1'b0;
            claim_urgent_reg    <= 1'b0;
            claim_age_reg       <= {AGE_W{1'b0}};
            claim_evaluated_reg <= 1'b0;
            claim_decided_reg   <= 1'b0;
            ahead_reg           <= {IN{1'b0}};
        end else if (i_lower) begin
            claim_valid_reg     <= 1'b0;
            claim_evaluated_reg <= 1'b0;
            claim_decided_reg   <= 1'b0;
            ahead_reg           <= {IN{1'b0}};
        end else if (i_raise && !claim_valid_reg) begin
            claim_valid_reg     <= 1'b1;
            claim_urgent_reg    <= i_raise_urgent;
            claim_age_reg       <= {AGE_W{1'b0}};
            claim_evaluated_reg <= 1'b0;
            claim_decided_reg   <= 1'b0;
            ahead_reg           <= {IN{1'b0}};
        end else if (claim_valid_reg) begin
            if (claim_age_reg != SB_LAT[AGE_W-1:0]) begin
                claim_age_reg <= claim_age_reg + 1'b1;
            end
            if (evaluate) begin
                claim_evaluated_reg <= 1'b1;
                ahead_reg           <= ahead_now;
                claim_decided_reg   <= clear || !claim_urgent_reg;
            end
        end
    end

    // Word and guard load only on a rise, so they never move while up
    always @(posedge clk) begin
        if (i_raise && !claim_valid_reg && !i_lower) begin
            claim_word_reg  <= i_raise_word;
            claim_guard_reg <= i_raise_guard;
        end
    end

endmodule
