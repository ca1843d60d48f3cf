// ============================================================================
// tnx_sched_issue_formal.sv
// Issue state of one scheduler against the synthesizer, formal harness
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_issue_formal (
    input wire clk,

    // Free choices of the environment. Every input of the scheduler is left
    // free after reset except the synthesizer ready and withdraw, which are
    // held to the rules of tnx_dds_ctrl below.
    input wire                                 enable_in,
    input wire [           `TNX_GUARD_W-1:0]   guard_min_in,
    input wire [                      7:0]     guard_bins_in,
    input wire                                 guard_write_in,
    input wire [             `TNX_CTX_N-1:0]   head_valid_in,
    input wire [   `TNX_CTX_N*`TNX_PT_W-1:0]   head_point_in,
    input wire [`TNX_CTX_N*`TNX_WEIGHT_W-1:0]  head_weight_in,
    input wire                                 abort_valid_in,
    input wire [             `TNX_CTX_W-1:0]   abort_ctx_in,
    input wire [             `TNX_CTX_N-1:0]   ring_credit_in,
    input wire                                 credit_return_in,
    input wire                                 point_ready_in,
    input wire                                 point_start_in,
    input wire                                 withdraw_valid_in,
    input wire [            `TNX_SLOT_W-1:0]   withdraw_slot_in,
    input wire [             `TNX_CTX_W-1:0]   withdraw_ctx_in,
    input wire [            `TNX_INST_N-1:0]   active_valid_in,
    input wire [`TNX_INST_N*`TNX_TONE_W-1:0]   active_word_in,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0]  active_guard_in,
    input wire [            `TNX_INST_N-1:0]   claim_valid_in,
    input wire [`TNX_INST_N*`TNX_TONE_W-1:0]   claim_word_in,
    input wire [`TNX_INST_N*`TNX_GUARD_W-1:0]  claim_guard_in
);

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Scheduler
    // ------------------------------------------------------------------------
    wire point_valid;

    tnx_sched #(
        .SB_LAT(2)
    ) u_sched (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_instance_id      (2'd0),
        .i_enable           (enable_in),
        .i_guard_min        (guard_min_in),
        .i_guard_bins       (guard_bins_in),
        .i_guard_write      (guard_write_in),
        .i_head_valid       (head_valid_in),
        .i_head_point       (head_point_in),
        .i_head_weight      (head_weight_in),
        .o_take             (),
        .o_defer_inc        (),
        .o_ovf_inc          (),
        .o_busy             (),
        .o_bank_busy        (),
        .o_line_busy        (),
        .i_abort_valid      (abort_valid_in),
        .i_abort_ctx        (abort_ctx_in),
        .i_ring_credit      (ring_credit_in),
        .o_ring_take_valid  (),
        .o_ring_take_ctx    (),
        .o_ring_return_valid(),
        .o_ring_return_ctx  (),
        .i_credit_return    (credit_return_in),
        .m_point_valid      (point_valid),
        .m_point_ready      (point_ready_in),
        .m_point_data       (),
        .i_point_start      (point_start_in),
        .i_withdraw_valid   (withdraw_valid_in),
        .i_withdraw_slot    (withdraw_slot_in),
        .i_withdraw_ctx     (withdraw_ctx_in),
        .m_tone_claim_valid (),
        .m_tone_claim_word  (),
        .m_tone_claim_guard (),
        .s_tone_active_valid(active_valid_in),
        .s_tone_active_word (active_word_in),
        .s_tone_active_guard(active_guard_in),
        .s_tone_claim_valid (claim_valid_in),
        .s_tone_claim_word  (claim_word_in),
        .s_tone_claim_guard (claim_guard_in)
    );

    // ------------------------------------------------------------------------
    // Synthesizer rules
    // ------------------------------------------------------------------------
    // tnx_dds_ctrl drives both inputs: its ready is the empty pending register
    // and stays up until a point is taken, and a withdraw reports a pending
    // point dropped in the cycle before. Both rules are proven on tnx_dds_ctrl
    // by its own harness. They apply from the second cycle after reset.
    reg live_reg   = 1'b0;
    reg ready_prev = 1'b0;
    reg taken_prev = 1'b0;

    always @(posedge clk) begin
        live_reg   <= rst_n;
        ready_prev <= point_ready_in;
        taken_prev <= point_valid && point_ready_in;
    end

    always @(*) begin
        if (live_reg) begin
            ready_held: assume (!ready_prev || taken_prev || point_ready_in);
            withdraw_pending: assume (!withdraw_valid_in || !ready_prev);
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    localparam [2:0] ST_ISSUE = 3'd2;
    localparam [2:0] ST_GAP   = 3'd4;

    wire [2:0] state = u_sched.state_reg;

    always @(posedge clk) begin
        if (rst_n) begin
            state_known: assert (state <= ST_GAP);
            issue_or_drop: assert ((state != ST_ISSUE) || u_sched.issue || u_sched.claim_lower);

            // A context that has joined the choices has its head scanned
            joined_scanned: assert ((u_sched.joined & ~(u_sched.head_ready & u_sched.conflict_fresh)) == {`TNX_CTX_N{1'b0}});

            // Both ways out of the issue state, so the claims are not vacuous
            issue_taken: cover ((state == ST_ISSUE) && u_sched.issue);
            issue_dropped: cover ((state == ST_ISSUE) && u_sched.claim_lower);
        end
    end

endmodule
