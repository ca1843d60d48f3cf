// ============================================================================
// tnx_sched_claim_formal.sv
// Claim verdicts of two instances, formal harness
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_claim_formal #(
    parameter SB_LAT     = 2,
    parameter PLAY_MAX   = 7,
    parameter GO_MAX     = 3,
    parameter WAIT_LIMIT = 8
) (
    input wire clk,

    // Free choices of the environment, instance i at slice i. A claim takes
    // one of four words eight apart and a guard of 4 or 12, so two tones
    // conflict when equal, or when adjacent and either guard is wide.
    input wire [  1:0] raise_in,
    input wire [  3:0] raise_tone_in,
    input wire [  1:0] raise_wide_in,
    input wire [  1:0] raise_urgent_in,
    input wire [  1:0] go_in,
    input wire [  1:0] withdraw_in,
    input wire [  1:0] stop_in
);

    localparam IN = `TNX_INST_N;
    localparam TW = `TNX_TONE_W;
    localparam GW = `TNX_GUARD_W;

    localparam [1:0] CS_IDLE = 2'd0;
    localparam [1:0] CS_CLAIM = 2'd1;
    localparam [1:0] CS_WON = 2'd2;

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
    end

    function automatic conflicts(input [TW-1:0] wa, input [GW-1:0] ga, input [TW-1:0] wb,
                                 input [GW-1:0] gb);
        reg [TW-1:0] distance;
        reg [GW-1:0] widest;
        begin
            distance  = (wa > wb) ? wa - wb : wb - wa;
            widest    = (ga > gb) ? ga : gb;
            conflicts = (distance < widest);
        end
    endfunction

    // ------------------------------------------------------------------------
    // Sideband
    // ------------------------------------------------------------------------
    wire [     1:0] claim_valid;
    wire [  TW-1:0] claim_word  [0:1];
    wire [  GW-1:0] claim_guard [0:1];
    reg  [     1:0] active_valid;
    reg  [  TW-1:0] active_word [0:1];
    reg  [  GW-1:0] active_guard[0:1];
    wire [     1:0] ended;

    wire [   IN-1:0] sb_active_valid = {2'b00, active_valid};
    wire [IN*TW-1:0] sb_active_word  = {{(2 * TW) {1'b0}}, active_word[1], active_word[0]};
    wire [IN*GW-1:0] sb_active_guard = {{(2 * GW) {1'b0}}, active_guard[1], active_guard[0]};
    wire [   IN-1:0] sb_claim_valid  = {2'b00, claim_valid};
    wire [IN*TW-1:0] sb_claim_word   = {{(2 * TW) {1'b0}}, claim_word[1], claim_word[0]};
    wire [IN*GW-1:0] sb_claim_guard  = {{(2 * GW) {1'b0}}, claim_guard[1], claim_guard[0]};

    // ------------------------------------------------------------------------
    // Claim units with the claim control of the scheduler
    // ------------------------------------------------------------------------
    // A won claim starts its tone within GO_MAX cycles once its own previous
    // tone may end, and the claim falls in the cycle the tone rises. A tone
    // plays for at most PLAY_MAX cycles.
    genvar gi;
    generate
        for (gi = 0; gi < 2; gi = gi + 1) begin : g_inst
            reg  [1:0] state_reg;
            reg  [3:0] won_count_reg;
            reg  [3:0] play_count_reg;
            wire       win;
            wire       lose;
            reg        lower_prev_reg;

            wire play_end = active_valid[gi] && (stop_in[gi] || (play_count_reg == PLAY_MAX[3:0]));
            wire go = (state_reg == CS_WON) && (!active_valid[gi] || play_end) &&
                (go_in[gi] || (won_count_reg == GO_MAX[3:0]));
            wire drop = (state_reg != CS_IDLE) && withdraw_in[gi] && !go;
            wire lower = ((state_reg == CS_CLAIM) && lose) || drop || go;
            wire raise = (state_reg == CS_IDLE) && raise_in[gi] && !claim_valid[gi];

            tnx_sched_claim #(
                .SB_LAT(SB_LAT)
            ) u_claim (
                .clk                (clk),
                .rst_n              (rst_n),
                .i_instance_id      (gi[1:0]),
                .i_raise            (raise),
                .i_raise_word       ({{(TW - 5) {1'b0}}, raise_tone_in[gi*2+:2], 3'b000}),
                .i_raise_guard      (raise_wide_in[gi] ? 12 : 4),
                .i_raise_urgent     (raise_urgent_in[gi]),
                .i_lower            (lower),
                .o_win              (win),
                .o_lose             (lose),
                .m_tone_claim_valid (claim_valid[gi]),
                .m_tone_claim_word  (claim_word[gi]),
                .m_tone_claim_guard (claim_guard[gi]),
                .s_tone_active_valid(sb_active_valid),
                .s_tone_active_word (sb_active_word),
                .s_tone_active_guard(sb_active_guard),
                .s_tone_claim_valid (sb_claim_valid),
                .s_tone_claim_word  (sb_claim_word),
                .s_tone_claim_guard (sb_claim_guard),
                .o_view_active_valid(),
                .o_view_active_word (),
                .o_view_active_guard(),
                .o_view_claim_valid (),
                .o_view_claim_word  (),
                .o_view_claim_guard ()
            );

            assign ended[gi] = lower_prev_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    lower_prev_reg <= 1'b0;
                end else begin
                    lower_prev_reg <= lower;
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    state_reg        <= CS_IDLE;
                    won_count_reg    <= 4'd0;
                    play_count_reg   <= 4'd0;
                    active_valid[gi] <= 1'b0;
                end else begin
                    case (state_reg)
                        CS_IDLE: begin
                            if (raise) begin
                                state_reg <= CS_CLAIM;
                            end
                        end
                        CS_CLAIM: begin
                            if (lower) begin
                                state_reg <= CS_IDLE;
                            end else if (win) begin
                                state_reg     <= CS_WON;
                                won_count_reg <= 4'd0;
                            end
                        end
                        default: begin
                            if (lower) begin
                                state_reg <= CS_IDLE;
                            end else if (won_count_reg != GO_MAX[3:0]) begin
                                won_count_reg <= won_count_reg + 1'b1;
                            end
                        end
                    endcase

                    if (go) begin
                        active_valid[gi] <= 1'b1;
                        active_word[gi]  <= claim_word[gi];
                        active_guard[gi] <= claim_guard[gi];
                        play_count_reg   <= 4'd0;
                    end else if (play_end) begin
                        active_valid[gi] <= 1'b0;
                    end else if (active_valid[gi]) begin
                        play_count_reg <= play_count_reg + 1'b1;
                    end
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Claim history and age order
    // ------------------------------------------------------------------------
    reg  [   1:0] claim_prev_reg;
    reg  [TW-1:0] claim_word_prev [0:1];
    reg  [GW-1:0] claim_guard_prev[0:1];
    reg           first_older_reg;
    reg  [   4:0] wait_count_reg  [0:1];

    wire          rise0 = claim_valid[0] && !claim_prev_reg[0];
    wire          rise1 = claim_valid[1] && !claim_prev_reg[1];
    wire          first_older = (rise0 && claim_valid[1] && !rise1) ? 1'b0 :
                                (rise1 && claim_valid[0]) ? 1'b1 : first_older_reg;

    wire          claims_conflict = conflicts(claim_word[0], claim_guard[0], claim_word[1], claim_guard[1]);
    wire [   1:0] blocked;

    assign blocked[0] = active_valid[0] ||
        (active_valid[1] && conflicts(claim_word[0], claim_guard[0], active_word[1], active_guard[1])) ||
        (claim_valid[1] && claims_conflict && !first_older);
    assign blocked[1] = active_valid[1] ||
        (active_valid[0] && conflicts(claim_word[1], claim_guard[1], active_word[0], active_guard[0])) ||
        (claim_valid[0] && claims_conflict && first_older);

    integer n;
    always @(posedge clk) begin
        if (!rst_n) begin
            claim_prev_reg    <= 2'b00;
            first_older_reg   <= 1'b1;
            wait_count_reg[0] <= 5'd0;
            wait_count_reg[1] <= 5'd0;
        end else begin
            claim_prev_reg  <= claim_valid;
            first_older_reg <= first_older;
            for (n = 0; n < 2; n = n + 1) begin
                claim_word_prev[n]  <= claim_word[n];
                claim_guard_prev[n] <= claim_guard[n];
                if (claim_valid[n] && !blocked[n] && (wait_count_reg[n] != 5'd31)) begin
                    wait_count_reg[n] <= wait_count_reg[n] + 1'b1;
                end else if (!claim_valid[n] || blocked[n]) begin
                    wait_count_reg[n] <= 5'd0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    // Safety and progress are proved as separate tasks
    always @(posedge clk) begin
        if (rst_n) begin
`ifdef SAFETY
            // Exclusive tones
            no_conflicting_active: assert (!(active_valid[0] && active_valid[1] &&
                conflicts(active_word[0], active_guard[0], active_word[1], active_guard[1])));

            // Word and guard fixed while up, and a claim that ends is low in
            // the next cycle
            claim_stable_0: assert (!(claim_valid[0] && claim_prev_reg[0]) ||
                ((claim_word[0] == claim_word_prev[0]) && (claim_guard[0] == claim_guard_prev[0])));
            claim_stable_1: assert (!(claim_valid[1] && claim_prev_reg[1]) ||
                ((claim_word[1] == claim_word_prev[1]) && (claim_guard[1] == claim_guard_prev[1])));
            claim_ends_low_0: assert (!(ended[0] && claim_valid[0]));
            claim_ends_low_1: assert (!(ended[1] && claim_valid[1]));
`endif
`ifdef PROGRESS
            // The oldest conflicting claim goes ahead within WAIT_LIMIT cycles
            progress_0: assert (wait_count_reg[0] < WAIT_LIMIT);
            progress_1: assert (wait_count_reg[1] < WAIT_LIMIT);
`endif
        end
    end

endmodule
