// ============================================================================
// tnx_sched_checker.sv
// Scheduler and sideband assertions
// ============================================================================

`include "tnx_defs.vh"

// ----------------------------------------------------------------------------
// Scheduler ports and claim control
// ----------------------------------------------------------------------------
module tnx_sched_checker (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               i_enable,
    input wire [`TNX_CTX_N-1:0]              i_head_valid,
    input wire [`TNX_CTX_N-1:0]              o_take,
    input wire [`TNX_CTX_N-1:0]              o_defer_inc,
    input wire [`TNX_CTX_N-1:0]              o_ovf_inc,
    input wire                               o_busy,
    input wire                               i_abort_valid,
    input wire [`TNX_CTX_W-1:0]              i_abort_ctx,
    input wire                               o_ring_take_valid,
    input wire [`TNX_CTX_W-1:0]              o_ring_take_ctx,
    input wire                               o_ring_return_valid,
    input wire                               i_credit_return,
    input wire                               m_point_valid,
    input wire                               m_point_ready,
    input wire [`TNX_PT_W-1:0]               m_point_data,
    input wire                               i_point_start,
    input wire                               i_withdraw_valid,
    input wire [`TNX_SLOT_W-1:0]             i_withdraw_slot,
    input wire [`TNX_CTX_W-1:0]              i_withdraw_ctx,
    input wire                               m_tone_claim_valid,
    input wire [`TNX_TONE_W-1:0]             m_tone_claim_word,
    input wire [`TNX_GUARD_W-1:0]            m_tone_claim_guard,
    input wire [2:0]                         state_reg,
    input wire [`TNX_CTX_N-1:0]              claim_ctx_reg,
    input wire                               claim_live,
    input wire                               slots_full,
    input wire [`TNX_SLOT_W-1:0]             alloc_slot,
    input wire [`TNX_CTX_W-1:0]              withdraw_ctx,
    input wire [`TNX_SLOT_N-1:0]             held,
    input wire [`TNX_CTX_N-1:0]              joined,
    input wire [`TNX_CTX_N-1:0]              head_ready,
    input wire [`TNX_CTX_N-1:0]              conflict_fresh
);

    localparam [2:0] ST_HOLD = 3'd3;

    wire handshake = m_point_valid && m_point_ready;

    // Issue handshake
    a_valid_hold: assert property (@(posedge clk) disable iff (!rst_n)
        m_point_valid && !m_point_ready |=> m_point_valid || !claim_live || i_withdraw_valid);
    a_data_hold: assert property (@(posedge clk) disable iff (!rst_n)
        m_point_valid && !m_point_ready |=> $stable(m_point_data));
    a_take_onehot: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(o_take));
    a_take_is_issue: assert property (@(posedge clk) disable iff (!rst_n)
        (o_take != 0) == handshake);
    a_ring_take_is_issue: assert property (@(posedge clk) disable iff (!rst_n)
        o_ring_take_valid == handshake);
    a_take_ctx: assert property (@(posedge clk) disable iff (!rst_n)
        handshake |-> o_take[o_ring_take_ctx] && (m_point_data[`TNX_PT_CTX] == o_ring_take_ctx));
    a_take_not_aborted: assert property (@(posedge clk) disable iff (!rst_n)
        i_abort_valid |-> !o_take[i_abort_ctx]);
    a_take_head_valid: assert property (@(posedge clk) disable iff (!rst_n)
        (o_take & ~i_head_valid) == 0);
    a_issue_guard: assert property (@(posedge clk) disable iff (!rst_n)
        handshake |-> m_tone_claim_valid && (m_point_data[`TNX_PT_GUARD] == m_tone_claim_guard)
                     && (m_point_data[`TNX_PT_FCW] >> 16 == {16'd0, m_tone_claim_word}));
    a_issue_slot: assert property (@(posedge clk) disable iff (!rst_n)
        handshake |-> !slots_full && (m_point_data[`TNX_PT_SLOT] == alloc_slot));

    // Pipeline credits
    a_return_held: assert property (@(posedge clk) disable iff (!rst_n)
        i_credit_return |-> o_busy);
    a_withdraw_youngest: assert property (@(posedge clk) disable iff (!rst_n)
        i_withdraw_valid |-> (i_withdraw_slot == alloc_slot - 1'b1) && held[i_withdraw_slot]);
    a_withdraw_ctx: assert property (@(posedge clk) disable iff (!rst_n)
        i_withdraw_valid |-> withdraw_ctx == i_withdraw_ctx);
    a_withdraw_not_issue: assert property (@(posedge clk) disable iff (!rst_n)
        i_withdraw_valid |-> !handshake);
    a_withdraw_return: assert property (@(posedge clk) disable iff (!rst_n)
        i_withdraw_valid |=> o_ring_return_valid);
    a_return_withdraw: assert property (@(posedge clk) disable iff (!rst_n)
        o_ring_return_valid |-> $past(i_withdraw_valid));
    a_full_held: assert property (@(posedge clk) disable iff (!rst_n)
        slots_full == (held == {`TNX_SLOT_N{1'b1}}));

    // Claim
    a_claim_stable: assert property (@(posedge clk) disable iff (!rst_n)
        m_tone_claim_valid && $past(m_tone_claim_valid)
        |-> $stable(m_tone_claim_word) && $stable(m_tone_claim_guard) && $stable(claim_ctx_reg));
    a_claim_gap: assert property (@(posedge clk) disable iff (!rst_n)
        $fell(m_tone_claim_valid) |=> !m_tone_claim_valid);
    a_claim_rise: assert property (@(posedge clk) disable iff (!rst_n)
        $rose(m_tone_claim_valid) |-> $past(i_enable && m_point_ready && !slots_full));
    a_claim_one_ctx: assert property (@(posedge clk) disable iff (!rst_n)
        m_tone_claim_valid |-> $onehot(claim_ctx_reg));
    a_claim_falls_at_start: assert property (@(posedge clk) disable iff (!rst_n)
        state_reg == ST_HOLD && i_point_start |=> !m_tone_claim_valid);
    a_claim_drop_abort: assert property (@(posedge clk) disable iff (!rst_n)
        m_tone_claim_valid && i_abort_valid && claim_ctx_reg[i_abort_ctx] |=> !m_tone_claim_valid);
    a_claim_drop_enable: assert property (@(posedge clk) disable iff (!rst_n)
        m_tone_claim_valid && !i_enable && state_reg == 3'd1 |=> !m_tone_claim_valid);
    a_start_needs_claim: assert property (@(posedge clk) disable iff (!rst_n)
        i_point_start && state_reg == ST_HOLD |-> m_tone_claim_valid);

    // A context joins the choices only with its head scanned
    a_joined_scanned: assert property (@(posedge clk) disable iff (!rst_n)
        (joined & ~(head_ready & conflict_fresh)) == 0);

    // Count pulses
    a_defer_head: assert property (@(posedge clk) disable iff (!rst_n)
        (o_defer_inc & ~$past(i_head_valid)) == 0);
    a_ovf_head: assert property (@(posedge clk) disable iff (!rst_n)
        (o_ovf_inc & ~$past(i_head_valid)) == 0);

endmodule

// ----------------------------------------------------------------------------
// Deficits, urgency and choices
// ----------------------------------------------------------------------------
module tnx_sched_select_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire [`TNX_CTX_N-1:0]            i_head_valid,
    input wire [`TNX_CTX_N-1:0]            i_backlog,
    input wire                             i_issue,
    input wire [`TNX_CTX_N-1:0]            i_issue_ctx,
    input wire                             i_raise,
    input wire [`TNX_CTX_N-1:0]            o_cand,
    input wire [`TNX_CTX_N-1:0]            o_pick,
    input wire [`TNX_CTX_N-1:0]            eligible_reg,
    input wire [`TNX_CTX_N-1:0]            urgent_reg,
    input wire [`TNX_CTX_N-1:0]            skip_reg,
    input wire [`TNX_CTX_N-1:0]            defer_event,
    input wire [`TNX_CTX_N-1:0]            ahead_of_issue,
    input wire [`TNX_CTX_N*2-1:0]          defer_counts,
    input wire [`TNX_CTX_N*10-1:0]         deficits
);

    localparam CN = `TNX_CTX_N;

    a_cand_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_cand));
    a_pick_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_pick));
    a_urgent_head: assert property (@(posedge clk) disable iff (!rst_n)
        (urgent_reg & ~$past(i_head_valid)) == 0);
    a_skip_backlog: assert property (@(posedge clk) disable iff (!rst_n)
        (skip_reg & ~$past(i_backlog)) == 0);

    // Contexts in the backlog from the choice of the claim to its issue. The
    // pick that rises was made from the view one cycle before the rise.
    logic [CN-1:0] eligible_last;
    logic [CN-1:0] stayed;

    always @(posedge clk) begin
        eligible_last <= eligible_reg;
        if (i_raise) begin
            stayed <= eligible_last & eligible_reg;
        end else begin
            stayed <= stayed & eligible_reg;
        end
    end

    // Deferral bound: an urgent point in the backlog when a claim is chosen
    // is never passed over by it, and a point turns urgent no later than its
    // third deferral
    a_urgent_not_passed: assert property (@(posedge clk) disable iff (!rst_n)
        i_issue |-> (stayed & eligible_reg & urgent_reg & ahead_of_issue & ~i_issue_ctx) == 0);
    a_urgent_not_deferred: assert property (@(posedge clk) disable iff (!rst_n)
        (defer_event & urgent_reg) == 0);

    genvar i;
    generate
        for (i = 0; i < CN; i = i + 1) begin : g_ctx
            // Clamp bound with every weight at its maximum of 15
            wire signed [9:0] deficit = deficits[i*10+:10];
            a_deficit_clamp: assert property (@(posedge clk) disable iff (!rst_n)
                deficit <= 10'sd240 && deficit >= -10'sd240);
            a_urgent_at_three: assert property (@(posedge clk) disable iff (!rst_n)
                defer_counts[i*2+:2] == 2'd3 |-> urgent_reg[i]);
        end
    endgenerate

endmodule

// ----------------------------------------------------------------------------
// Pipeline credit slots
// ----------------------------------------------------------------------------
module tnx_sched_slots_checker (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     i_alloc,
    input wire                     i_free_oldest,
    input wire                     i_free_youngest,
    input wire [`TNX_SLOT_W-1:0]   i_free_slot,
    input wire                     o_full,
    input wire                     o_busy,
    input wire [`TNX_SLOT_W-1:0]   alloc_ptr_reg,
    input wire [`TNX_SLOT_W-1:0]   free_ptr_reg,
    input wire [`TNX_SLOT_N-1:0]   held_reg
);

    localparam SN = `TNX_SLOT_N;
    localparam SW = `TNX_SLOT_W;

    // Allocated minus freed. A withdrawal in an allocation cycle is ignored
    // by the unit and refused by a_withdraw_not_issue.
    logic [SW:0]   count;
    logic [SN-1:0] window;

    always @(posedge clk) begin
        if (!rst_n) begin
            count <= '0;
        end else begin
            count <= count + (SW+1)'(i_alloc) - (SW+1)'(i_free_oldest) - (SW+1)'(i_free_youngest && !i_alloc);
        end
    end

    always @(*) begin
        window = '0;
        for (int s = 0; s < SN; s++) begin
            if (s < int'(count)) window[SW'(free_ptr_reg + SW'(s))] = 1'b1;
        end
    end

    a_slots_count: assert property (@(posedge clk) disable iff (!rst_n)
        $countones(held_reg) == int'(count));
    a_slots_in_order: assert property (@(posedge clk) disable iff (!rst_n)
        held_reg == window);
    a_slots_next: assert property (@(posedge clk) disable iff (!rst_n)
        alloc_ptr_reg == SW'(free_ptr_reg + count[SW-1:0]));
    a_slots_full: assert property (@(posedge clk) disable iff (!rst_n)
        o_full == (count == SN));
    a_slots_busy: assert property (@(posedge clk) disable iff (!rst_n)
        o_busy == (count != 0));
    a_slots_alloc_free: assert property (@(posedge clk) disable iff (!rst_n)
        i_alloc |-> !o_full);
    a_slots_oldest_held: assert property (@(posedge clk) disable iff (!rst_n)
        i_free_oldest |-> count > (SW+1)'(i_free_youngest && !i_alloc));
    a_slots_youngest: assert property (@(posedge clk) disable iff (!rst_n)
        i_free_youngest |-> count != 0 && i_free_slot == SW'(alloc_ptr_reg - 1'b1));

endmodule

// ----------------------------------------------------------------------------
// Sideband of up to four instances
// ----------------------------------------------------------------------------
// Placed in a multi-instance harness. WAIT_LIMIT bounds how long the oldest
// of a set of conflicting claims may stay up with no conflicting tone active
// and its own synthesizer idle. It covers the sideband latency, the verdict
// and the minimum start gap of the synthesizer.
module tnx_sched_sideband_checker #(
    parameter WAIT_LIMIT = 128
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [`TNX_INST_N-1:0]              active_valid,
    input wire [`TNX_INST_N*`TNX_TONE_W-1:0]  active_word,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0] active_guard,
    input wire [`TNX_INST_N-1:0]              claim_valid,
    input wire [`TNX_INST_N*`TNX_TONE_W-1:0]  claim_word,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0] claim_guard
);

    localparam IN = `TNX_INST_N;
    localparam TW = `TNX_TONE_W;

    function automatic bit conflicts(input [31:0] wa, input [31:0] ga, input [31:0] wb, input [31:0] gb);
        logic [31:0] distance;
        logic [31:0] gmax;
        distance = (wa > wb) ? wa - wb : wb - wa;
        gmax = (ga > gb) ? ga : gb;
        return distance < gmax;
    endfunction

    // Claim age
    longint unsigned cycle;
    longint unsigned rise_cycle [IN];
    int unsigned     wait_count [IN];
    logic [IN-1:0]   claim_prev;
    longint unsigned rise_now [IN];

    always @(*) begin
        for (int n = 0; n < IN; n++) begin
            rise_now[n] = (claim_valid[n] && !claim_prev[n]) ? cycle : rise_cycle[n];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            cycle      <= 0;
            claim_prev <= '0;
        end else begin
            cycle      <= cycle + 1;
            claim_prev <= claim_valid;
        end
    end

    genvar i;
    genvar k;
    generate
        for (i = 0; i < IN; i = i + 1) begin : g_inst
            // Sampled functions take the bus slices directly, because $past of
            // a local generate wire returns wrong values in the simulator.
            wire [31:0] aw = active_word[i*TW+:TW];
            wire [31:0] ag = active_guard[i*TW+:TW];
            wire [31:0] cw = claim_word[i*TW+:TW];
            wire [31:0] cg = claim_guard[i*TW+:TW];

            a_claim_stable: assert property (@(posedge clk) disable iff (!rst_n)
                claim_valid[i] && $past(claim_valid[i])
                |-> $stable(claim_word[i*TW+:TW]) && $stable(claim_guard[i*TW+:TW]));
            a_claim_gap: assert property (@(posedge clk) disable iff (!rst_n)
                $fell(claim_valid[i]) |=> !claim_valid[i]);

            for (k = i + 1; k < IN; k = k + 1) begin : g_pair
                a_no_conflicting_active: assert property (@(posedge clk) disable iff (!rst_n)
                    !(active_valid[i] && active_valid[k] &&
                      conflicts(aw, ag, active_word[k*TW+:TW], active_guard[k*TW+:TW])));
            end

            // Oldest conflicting claim with nothing in its way
            logic blocked;
            always @(*) begin
                blocked = active_valid[i];
                for (int j = 0; j < IN; j++) begin
                    if (j != i) begin
                        if (active_valid[j] && conflicts(cw, cg, active_word[j*TW+:TW], active_guard[j*TW+:TW])) begin
                            blocked = 1'b1;
                        end
                        if (claim_valid[j] && conflicts(cw, cg, claim_word[j*TW+:TW], claim_guard[j*TW+:TW]) &&
                            ((rise_now[j] < rise_now[i]) || ((rise_now[j] == rise_now[i]) && (j < i)))) begin
                            blocked = 1'b1;
                        end
                    end
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    rise_cycle[i] <= 0;
                    wait_count[i] <= 0;
                end else begin
                    if (claim_valid[i] && !claim_prev[i]) begin
                        rise_cycle[i] <= cycle;
                    end
                    if (claim_valid[i] && !blocked) begin
                        wait_count[i] <= wait_count[i] + 1;
                    end else begin
                        wait_count[i] <= 0;
                    end
                end
            end

            a_no_deferral_cycle: assert property (@(posedge clk) disable iff (!rst_n)
                wait_count[i] < WAIT_LIMIT);
        end
    endgenerate

endmodule

// ----------------------------------------------------------------------------
// Head tone words and guards
// ----------------------------------------------------------------------------
// A ready head must show the word of the point presented now and the guard of
// its window increment under the settings presented now. The guard follows
// the tone definition, so it is computed here and not taken from the unit.
module tnx_sched_info_checker (
    input wire                               clk,
    input wire                               rst_n,
    input wire [`TNX_GUARD_W-1:0]            i_guard_min,
    input wire [7:0]                         i_guard_bins,
    input wire                               i_guard_write,
    input wire [`TNX_CTX_N*`TNX_PT_W-1:0]    i_head_point,
    input wire [`TNX_CTX_N*`TNX_TONE_W-1:0]  o_word,
    input wire [`TNX_CTX_N*`TNX_GUARD_W-1:0] o_guard,
    input wire [`TNX_CTX_N-1:0]              o_ready
);

    localparam CN  = `TNX_CTX_N;
    localparam PTW = `TNX_PT_W;
    localparam TW  = `TNX_TONE_W;
    localparam GW  = `TNX_GUARD_W;

    function automatic logic [TW-1:0] tone_word(input logic [PTW-1:0] point);
        logic [`TNX_FCW_W-1:0] fcw;
        fcw = point[`TNX_PT_FCW];
        return fcw[`TNX_FCW_W-1-:TW];
    endfunction

    // Larger of the minimum and the bins guard, saturated to the guard width
    function automatic logic [GW-1:0] tone_guard(input logic [PTW-1:0] point, input logic [GW-1:0] minimum,
                                                 input logic [7:0] bin_count);
        longint unsigned increment;
        longint unsigned by_bins;
        longint unsigned largest;
        increment = longint'(point[`TNX_PT_INC]);
        by_bins   = increment * longint'(bin_count);
        largest   = (longint'(minimum) > by_bins) ? longint'(minimum) : by_bins;
        return (largest > 64'hFFFF_FFFF) ? {GW{1'b1}} : largest[GW-1:0];
    endfunction

    // Settings change flagged in its first cycle. A change made under reset
    // is exempt, because the history restarts with the reset.
    a_settings_write: assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && ($changed(i_guard_min) || $changed(i_guard_bins)) |-> i_guard_write);

    genvar c;
    generate
        for (c = 0; c < CN; c = c + 1) begin : g_ctx
            a_ready_word: assert property (@(posedge clk) disable iff (!rst_n)
                o_ready[c] |-> o_word[c*TW+:TW] == tone_word(i_head_point[c*PTW+:PTW]));
            a_ready_guard: assert property (@(posedge clk) disable iff (!rst_n)
                o_ready[c] |-> o_guard[c*GW+:GW] == tone_guard(i_head_point[c*PTW+:PTW], i_guard_min, i_guard_bins));
        end
    endgenerate

endmodule

// ----------------------------------------------------------------------------
// Binding
// ----------------------------------------------------------------------------
bind tnx_sched tnx_sched_checker u_tnx_sched_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .i_enable            (i_enable),
    .i_head_valid        (i_head_valid),
    .o_take              (o_take),
    .o_defer_inc         (o_defer_inc),
    .o_ovf_inc           (o_ovf_inc),
    .o_busy              (o_busy),
    .i_abort_valid       (i_abort_valid),
    .i_abort_ctx         (i_abort_ctx),
    .o_ring_take_valid   (o_ring_take_valid),
    .o_ring_take_ctx     (o_ring_take_ctx),
    .o_ring_return_valid (o_ring_return_valid),
    .i_credit_return     (i_credit_return),
    .m_point_valid       (m_point_valid),
    .m_point_ready       (m_point_ready),
    .m_point_data        (m_point_data),
    .i_point_start       (i_point_start),
    .i_withdraw_valid    (i_withdraw_valid),
    .i_withdraw_slot     (i_withdraw_slot),
    .i_withdraw_ctx      (i_withdraw_ctx),
    .m_tone_claim_valid  (m_tone_claim_valid),
    .m_tone_claim_word   (m_tone_claim_word),
    .m_tone_claim_guard  (m_tone_claim_guard),
    .state_reg           (state_reg),
    .claim_ctx_reg       (claim_ctx_reg),
    .claim_live          (claim_live),
    .slots_full          (slots_full),
    .alloc_slot          (alloc_slot),
    .withdraw_ctx        (withdraw_ctx),
    .held                (u_slots.held_reg),
    .joined              (joined),
    .head_ready          (head_ready),
    .conflict_fresh      (conflict_fresh)
);

bind tnx_sched_select tnx_sched_select_checker u_tnx_sched_select_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_head_valid   (i_head_valid),
    .i_backlog      (i_backlog),
    .i_issue        (i_issue),
    .i_issue_ctx    (i_issue_ctx),
    .i_raise        (i_raise),
    .o_cand         (o_cand),
    .o_pick         (o_pick),
    .eligible_reg   (eligible_reg),
    .urgent_reg     (urgent_reg),
    .skip_reg       (skip_reg),
    .defer_event    (defer_event),
    .ahead_of_issue (ahead_of_issue),
    .defer_counts   ({defer_count_reg[7], defer_count_reg[6], defer_count_reg[5], defer_count_reg[4],
                      defer_count_reg[3], defer_count_reg[2], defer_count_reg[1], defer_count_reg[0]}),
    .deficits       ({deficit_reg[7], deficit_reg[6], deficit_reg[5], deficit_reg[4],
                      deficit_reg[3], deficit_reg[2], deficit_reg[1], deficit_reg[0]})
);

bind tnx_sched_slots tnx_sched_slots_checker u_tnx_sched_slots_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_alloc         (i_alloc),
    .i_free_oldest   (i_free_oldest),
    .i_free_youngest (i_free_youngest),
    .i_free_slot     (i_free_slot),
    .o_full          (o_full),
    .o_busy          (o_busy),
    .alloc_ptr_reg   (alloc_ptr_reg),
    .free_ptr_reg    (free_ptr_reg),
    .held_reg        (held_reg)
);

bind tnx_sched_info tnx_sched_info_checker u_tnx_sched_info_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_guard_min  (i_guard_min),
    .i_guard_bins (i_guard_bins),
    .i_guard_write(i_guard_write),
    .i_head_point (i_head_point),
    .o_word       (o_word),
    .o_guard      (o_guard),
    .o_ready      (o_ready)
);
