// ============================================================================
// tnx_sched_defer_formal.sv
// Deferral count saturation of one scheduler, formal harness
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_defer_formal (
    input wire clk,

    // Free choices of the environment. Every input of the scheduler is left
    // free in every cycle after reset, which covers any driver.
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

    localparam CN = `TNX_CTX_N;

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
        .m_point_valid      (),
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
    // Properties
    // ------------------------------------------------------------------------
    wire [CN-1:0] head_valid  = u_sched.u_select.i_head_valid;
    wire [CN-1:0] urgent      = u_sched.u_select.urgent_reg;
    wire [CN-1:0] defer_event = u_sched.u_select.defer_event;
    wire [CN-1:0] at_three;
    wire [CN-1:0] at_two;

    genvar gc;
    generate
        for (gc = 0; gc < CN; gc = gc + 1) begin : g_count
            assign at_three[gc] = (u_sched.u_select.defer_count_reg[gc] == 2'd3);
            assign at_two[gc]   = (u_sched.u_select.defer_count_reg[gc] == 2'd2);
        end
    endgenerate

    always @(posedge clk) begin
        if (rst_n) begin
            // Deferral bound, then the saturated count itself
            urgent_at_three: assert ((at_three & ~urgent) == {CN{1'b0}});
            urgent_not_deferred: assert ((defer_event & urgent) == {CN{1'b0}});
            count_not_saturated: assert ((defer_event & head_valid & at_three) == {CN{1'b0}});

            // Reach of the third deferral, so the claims above are not vacuous
            third_deferral: cover ((defer_event & head_valid & at_two & ~urgent) != {CN{1'b0}});
        end
    end

endmodule
