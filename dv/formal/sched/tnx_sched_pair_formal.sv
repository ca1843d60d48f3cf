// ============================================================================
// tnx_sched_pair_formal.sv
// Two schedulers on one sideband, formal harness
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_pair_formal #(
    parameter SB_LAT     = 2,
    parameter PLAY_MAX   = 6,
    parameter WAIT_LIMIT = 12
) (
    input wire clk,

    // Free choices of the environment, instance i at slice i. A head tone is
    // one of four words a guard apart, each instance with its own guard.
    input wire [  3:0] head_arrive_in,
    input wire [  7:0] head_tone_in,
    input wire [  1:0] guard_wide_in,
    input wire [  1:0] abort_in,
    input wire [  1:0] abort_ctx_in,
    input wire [  1:0] play_stop_in,
    input wire [  1:0] credit_return_in
);

    localparam CN  = `TNX_CTX_N;
    localparam IN  = `TNX_INST_N;
    localparam PTW = `TNX_PT_W;
    localparam TW  = `TNX_TONE_W;
    localparam GW  = `TNX_GUARD_W;
    localparam SW  = `TNX_SLOT_W;

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Sideband
    // ------------------------------------------------------------------------
    wire [     1:0] claim_valid;
    wire [  TW-1:0] claim_word  [0:1];
    wire [  GW-1:0] claim_guard [0:1];
    reg  [     1:0] active_valid;
    reg  [  TW-1:0] active_word [0:1];
    reg  [  GW-1:0] active_guard[0:1];

    wire [   IN-1:0] sb_active_valid = {2'b00, active_valid};
    wire [IN*TW-1:0] sb_active_word  = {{(2 * TW) {1'b0}}, active_word[1], active_word[0]};
    wire [IN*GW-1:0] sb_active_guard = {{(2 * GW) {1'b0}}, active_guard[1], active_guard[0]};
    wire [   IN-1:0] sb_claim_valid  = {2'b00, claim_valid};
    wire [IN*TW-1:0] sb_claim_word   = {{(2 * TW) {1'b0}}, claim_word[1], claim_word[0]};
    wire [IN*GW-1:0] sb_claim_guard  = {{(2 * GW) {1'b0}}, claim_guard[1], claim_guard[0]};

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
    // Instances with their context and synthesizer models
    // ------------------------------------------------------------------------
    wire [1:0] own_ready;
    wire [1:0] own_start;

    genvar gi;
    generate
        for (gi = 0; gi < 2; gi = gi + 1) begin : g_inst
            // Global settings, fixed after reset. The dwell guard stays below
            // the guard minimum, which is one or two tone steps.
            reg [GW-1:0] guard_min_reg;
            reg [   7:0] guard_bins_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    guard_min_reg  <= guard_wide_in[gi] ? 8 : 4;
                    guard_bins_reg <= 8'd1;
                end
            end

            // Heads of the two contexts
            wire [     CN-1:0] take;
            reg  [        1:0] head_valid_reg;
            reg  [    PTW-1:0] head_point_reg[0:1];
            wire [     CN-1:0] head_valid = head_valid_reg;
            wire [ CN*PTW-1:0] head_point = {head_point_reg[1], head_point_reg[0]};
            wire [CN*4-1:0]    head_weight = {CN{4'd1}};
            wire               abort_valid = abort_in[gi];
            wire [`TNX_CTX_W-1:0] abort_ctx = abort_ctx_in[gi];

            // A head holds its point until taken or aborted, then is empty
            // for at least one cycle
            reg [PTW-1:0] arriving[0:1];
            integer c;

            always @(*) begin
                for (c = 0; c < 2; c = c + 1) begin
                    arriving[c]              = {PTW{1'b0}};
                    arriving[c][`TNX_PT_CTX] = c[2:0];
                    arriving[c][`TNX_PT_FCW] = {2'b00, head_tone_in[(gi*2+c)*2+:2], 44'd0};
                    arriving[c][`TNX_PT_INC] = 25'd1;
                end
            end

            always @(posedge clk) begin
                for (c = 0; c < 2; c = c + 1) begin
                    if (!rst_n) begin
                        head_valid_reg[c] <= 1'b0;
                    end else if (take[c] || (abort_valid && abort_ctx_in[gi] == c[0])) begin
                        head_valid_reg[c] <= 1'b0;
                    end else if (!head_valid_reg[c] && head_arrive_in[gi*2+c]) begin
                        head_valid_reg[c] <= 1'b1;
                        head_point_reg[c] <= arriving[c];
                    end
                end
            end

            // Scheduler
            wire           point_valid;
            wire           point_ready;
            wire [PTW-1:0] point_data;
            reg            point_start_reg;
            reg            withdraw_valid_reg;
            reg  [ SW-1:0] withdraw_slot_reg;
            reg  [ `TNX_CTX_W-1:0] withdraw_ctx_reg;
            wire           busy;
            wire           ring_take_valid;
            wire           credit_return;

            tnx_sched #(
                .SB_LAT(SB_LAT)
            ) u_sched (
                .clk                (clk),
                .rst_n              (rst_n),
                .i_instance_id      (gi[1:0]),
                .i_enable           (1'b1),
                .i_guard_min        (guard_min_reg),
                .i_guard_bins       (guard_bins_reg),
                .i_guard_write      (1'b0),
                .i_head_valid       (head_valid),
                .i_head_point       (head_point),
                .i_head_weight      (head_weight),
                .o_take             (take),
                .o_defer_inc        (),
                .o_ovf_inc          (),
                .o_busy             (busy),
                .o_bank_busy        (),
                .o_line_busy        (),
                .i_abort_valid      (abort_valid),
                .i_abort_ctx        (abort_ctx),
                .i_ring_credit      ({CN{1'b1}}),
                .o_ring_take_valid  (ring_take_valid),
                .o_ring_take_ctx    (),
                .o_ring_return_valid(),
                .o_ring_return_ctx  (),
                .i_credit_return    (credit_return),
                .m_point_valid      (point_valid),
                .m_point_ready      (point_ready),
                .m_point_data       (point_data),
                .i_point_start      (point_start_reg),
                .i_withdraw_valid   (withdraw_valid_reg),
                .i_withdraw_slot    (withdraw_slot_reg),
                .i_withdraw_ctx     (withdraw_ctx_reg),
                .m_tone_claim_valid (claim_valid[gi]),
                .m_tone_claim_word  (claim_word[gi]),
                .m_tone_claim_guard (claim_guard[gi]),
                .s_tone_active_valid(sb_active_valid),
                .s_tone_active_word (sb_active_word),
                .s_tone_active_guard(sb_active_guard),
                .s_tone_claim_valid (sb_claim_valid),
                .s_tone_claim_word  (sb_claim_word),
                .s_tone_claim_guard (sb_claim_guard)
            );

            // Synthesizer: one pending point, one playing point of at most
            // PLAY_MAX cycles, ready again once the playing point may end
            reg           pend_valid_reg;
            reg [PTW-1:0] pend_data_reg;
            reg [    3:0] play_count_reg;
            reg [    3:0] done_count_reg;

            wire pend_hit  = abort_valid && pend_valid_reg && (pend_data_reg[`TNX_CTX_W-1:0] == abort_ctx);
            wire pend_now  = pend_valid_reg && !pend_hit;
            wire play_end  = active_valid[gi] && (play_stop_in[gi] || (play_count_reg == PLAY_MAX[3:0]));
            wire start     = pend_now && (!active_valid[gi] || play_end);

            assign point_ready   = !pend_valid_reg && (!active_valid[gi] || play_stop_in[gi]);
            assign credit_return = credit_return_in[gi] && (done_count_reg != 4'd0);
            assign own_ready[gi] = point_ready;
            assign own_start[gi] = point_start_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    pend_valid_reg     <= 1'b0;
                    point_start_reg    <= 1'b0;
                    withdraw_valid_reg <= 1'b0;
                    active_valid[gi]   <= 1'b0;
                    play_count_reg     <= 4'd0;
                    done_count_reg     <= 4'd0;
                end else begin
                    point_start_reg    <= 1'b0;
                    withdraw_valid_reg <= pend_hit;
                    if (pend_hit) begin
                        pend_valid_reg    <= 1'b0;
                        withdraw_slot_reg <= pend_data_reg[`TNX_PT_SLOT];
                        withdraw_ctx_reg  <= pend_data_reg[`TNX_CTX_W-1:0];
                    end
                    if (point_valid && point_ready) begin
                        pend_valid_reg <= 1'b1;
                        pend_data_reg  <= point_data;
                    end

                    if (start) begin
                        pend_valid_reg   <= 1'b0;
                        point_start_reg  <= 1'b1;
                        active_valid[gi] <= 1'b1;
                        active_word[gi]  <= pend_data_reg[`TNX_PT_FCW] >> (`TNX_FCW_W - TW);
                        active_guard[gi] <= pend_data_reg[`TNX_PT_GUARD];
                        play_count_reg   <= 4'd0;
                    end else if (play_end) begin
                        active_valid[gi] <= 1'b0;
                    end else if (active_valid[gi]) begin
                        play_count_reg <= play_count_reg + 1'b1;
                    end

                    done_count_reg <= done_count_reg + (play_end ? 4'd1 : 4'd0) - (credit_return ? 4'd1 : 4'd0);
                end
            end

            // Deferral bound: an urgent point is never passed over and never
            // deferred again
            wire [CN-1:0] urgent = u_sched.u_select.urgent_reg;
            wire [CN-1:0] passed_urgent = u_sched.u_select.eligible_reg & urgent & u_sched.u_select.ahead_of_issue &
                ~u_sched.u_select.i_issue_ctx;

            always @(posedge clk) begin
                if (rst_n) begin
                    urgent_not_passed: assert (!u_sched.issue || (passed_urgent == {CN{1'b0}}));
                    urgent_not_deferred: assert ((u_sched.u_select.defer_event & urgent) == {CN{1'b0}});
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Claim history
    // ------------------------------------------------------------------------
    reg [   1:0] claim_prev_reg;
    reg [   1:0] claim_fell_reg;
    reg [TW-1:0] claim_word_prev [0:1];
    reg [GW-1:0] claim_guard_prev[0:1];
    reg          first_older_reg;
    reg [   7:0] wait_count_reg  [0:1];

    // Order of the two claims now up: instance 0 is older when it rose
    // earlier, or in the same cycle
    wire         rise0 = claim_valid[0] && !claim_prev_reg[0];
    wire         rise1 = claim_valid[1] && !claim_prev_reg[1];
    wire         first_older = (rise0 && claim_valid[1] && !rise1) ? 1'b0 :
                               (rise1 && claim_valid[0]) ? 1'b1 : first_older_reg;

    wire         claims_conflict = conflicts(claim_word[0], claim_guard[0], claim_word[1], claim_guard[1]);
    wire [1:0]   active_blocks;
    wire [1:0]   older_blocks;

    assign active_blocks[0] = active_valid[1] && conflicts(claim_word[0], claim_guard[0], active_word[1], active_guard[1]);
    assign active_blocks[1] = active_valid[0] && conflicts(claim_word[1], claim_guard[1], active_word[0], active_guard[0]);
    assign older_blocks[0]  = claim_valid[1] && claims_conflict && !first_older;
    assign older_blocks[1]  = claim_valid[0] && claims_conflict && first_older;

    integer n;
    always @(posedge clk) begin
        if (!rst_n) begin
            claim_prev_reg  <= 2'b00;
            claim_fell_reg  <= 2'b00;
            first_older_reg <= 1'b1;
            wait_count_reg[0] <= 8'd0;
            wait_count_reg[1] <= 8'd0;
        end else begin
            claim_prev_reg  <= claim_valid;
            claim_fell_reg  <= claim_prev_reg & ~claim_valid;
            first_older_reg <= first_older;
            for (n = 0; n < 2; n = n + 1) begin
                claim_word_prev[n]  <= claim_word[n];
                claim_guard_prev[n] <= claim_guard[n];
                if (claim_valid[n] && own_ready[n] && !active_valid[n] && !active_blocks[n] && !older_blocks[n]) begin
                    wait_count_reg[n] <= wait_count_reg[n] + 1'b1;
                end else begin
                    wait_count_reg[n] <= 8'd0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            // Exclusive tones
            no_conflicting_active: assert (!(active_valid[0] && active_valid[1] &&
                conflicts(active_word[0], active_guard[0], active_word[1], active_guard[1])));

            // Word and guard fixed while up, two low cycles after a fall,
            // and a start only under the claim
            claim_stable_0: assert (!(claim_valid[0] && claim_prev_reg[0]) ||
                ((claim_word[0] == claim_word_prev[0]) && (claim_guard[0] == claim_guard_prev[0])));
            claim_stable_1: assert (!(claim_valid[1] && claim_prev_reg[1]) ||
                ((claim_word[1] == claim_word_prev[1]) && (claim_guard[1] == claim_guard_prev[1])));
            claim_gap_0: assert (!(claim_fell_reg[0] && claim_valid[0]));
            claim_gap_1: assert (!(claim_fell_reg[1] && claim_valid[1]));
            start_claimed_0: assert (!own_start[0] || claim_valid[0]);
            start_claimed_1: assert (!own_start[1] || claim_valid[1]);

            // Bounded progress of the older claim
            progress_0: assert (wait_count_reg[0] < WAIT_LIMIT);
            progress_1: assert (wait_count_reg[1] < WAIT_LIMIT);
        end
    end

endmodule
