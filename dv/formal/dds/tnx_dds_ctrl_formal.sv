// ============================================================================
// tnx_dds_ctrl_formal.sv
// Synthesizer ready and withdraw rules, formal harness
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds_ctrl_formal (
    input wire clk,

    // Free choices of the environment in every cycle after reset
    input wire [`TNX_RAMP_W-1:0] ramp_log2_in,
    input wire                   point_valid_in,
    input wire [  `TNX_PT_W-1:0] point_data_in,
    input wire                   abort_valid_in,
    input wire [ `TNX_CTX_W-1:0] abort_ctx_in
);

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Unit
    // ------------------------------------------------------------------------
    wire point_ready;
    wire withdraw_valid;

    tnx_dds_ctrl u_ctrl (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_ramp_log2        (ramp_log2_in),
        .s_point_valid      (point_valid_in),
        .s_point_ready      (point_ready),
        .s_point_data       (point_data_in),
        .o_point_start      (),
        .i_abort_valid      (abort_valid_in),
        .i_abort_ctx        (abort_ctx_in),
        .o_withdraw_valid   (withdraw_valid),
        .o_withdraw_slot    (),
        .o_withdraw_ctx     (),
        .o_cap_start_valid  (),
        .o_cap_start_point  (),
        .o_cap_cut_valid    (),
        .o_cap_cut_slot     (),
        .m_tone_active_valid(),
        .m_tone_active_word (),
        .m_tone_active_guard(),
        .o_acc_load         (),
        .o_acc_init_low     (),
        .o_gen_first        (),
        .o_play_fcw         (),
        .o_play_fcw3_high   (),
        .o_play_phase       (),
        .o_gen_valid        (),
        .o_gen_tail         (),
        .o_gen_up           (),
        .o_gen_up_cycle     (),
        .o_gen_k0           (),
        .o_gen_hold         (),
        .o_dither_restart   ()
    );

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    // The two rules the scheduler issue proof assumes, checked from the
    // second cycle after reset as there
    reg live_reg   = 1'b0;
    reg ready_prev = 1'b0;
    reg taken_prev = 1'b0;

    always @(posedge clk) begin
        live_reg   <= rst_n;
        ready_prev <= point_ready;
        taken_prev <= point_valid_in && point_ready;
    end

    always @(posedge clk) begin
        if (live_reg) begin
            ready_held: assert (!ready_prev || taken_prev || point_ready);
            withdraw_pending: assert (!withdraw_valid || !ready_prev);
        end
    end

endmodule
