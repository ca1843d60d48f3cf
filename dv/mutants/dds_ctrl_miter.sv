// ============================================================================
// dds_ctrl_miter.sv
// Synthesizer control against its m05 or m08 mutant
// ============================================================================

`include "tnx_defs.vh"

`define SAME(name) (gold.name == gate.name)

module tnx_dds_ctrl_miter #(
    // Mutant row, 5 or 8
    parameter MUTANT       = 5,
    parameter PIPE_LAT     = 1 + `TNX_SC_LAT + 3,
    parameter DITHER_STAGE = 1 + `TNX_SC_LAT - 1
) (
    input wire clk,
    input wire rst_n,

    input wire [`TNX_RAMP_W-1:0] i_ramp_log2,
    input wire                   s_point_valid,
    input wire [  `TNX_PT_W-1:0] s_point_data,
    input wire                   i_abort_valid,
    input wire [ `TNX_CTX_W-1:0] i_abort_ctx
);

    // ------------------------------------------------------------------------
    // Reset in the first cycle
    // ------------------------------------------------------------------------
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    always @(*) begin
        if (!started_reg) assume (!rst_n);
    end

    // ------------------------------------------------------------------------
    // Both copies
    // ------------------------------------------------------------------------
    wire                     gold_ready, gate_ready;
    wire                     gold_start, gate_start;
    wire                     gold_withdraw_valid, gate_withdraw_valid;
    wire [`TNX_SLOT_W-1:0]   gold_withdraw_slot, gate_withdraw_slot;
    wire [ `TNX_CTX_W-1:0]   gold_withdraw_ctx, gate_withdraw_ctx;
    wire                     gold_cap_start_valid, gate_cap_start_valid;
    wire [  `TNX_PT_W-1:0]   gold_cap_start_point, gate_cap_start_point;
    wire                     gold_cap_cut_valid, gate_cap_cut_valid;
    wire [`TNX_SLOT_W-1:0]   gold_cap_cut_slot, gate_cap_cut_slot;
    wire                     gold_tone_valid, gate_tone_valid;
    wire [ `TNX_TONE_W-1:0]  gold_tone_word, gate_tone_word;
    wire [`TNX_GUARD_W-1:0]  gold_tone_guard, gate_tone_guard;
    wire                     gold_acc_load, gate_acc_load;
    wire [`TNX_LANES*24-1:0] gold_acc_init_low, gate_acc_init_low;
    wire                     gold_gen_first, gate_gen_first;
    wire [   `TNX_FCW_W-1:0] gold_play_fcw, gate_play_fcw;
    wire [ `TNX_FCW_W/2-1:0] gold_play_fcw3_high, gate_play_fcw3_high;
    wire [`TNX_PHASE0_W-1:0] gold_play_phase, gate_play_phase;
    wire                     gold_gen_valid, gate_gen_valid;
    wire                     gold_gen_tail, gate_gen_tail;
    wire                     gold_gen_up, gate_gen_up;
    wire [              7:0] gold_gen_up_cycle, gate_gen_up_cycle;
    wire signed [      11:0] gold_gen_k0, gate_gen_k0;
    wire [              9:0] gold_gen_hold, gate_gen_hold;
    wire [  `TNX_RAMP_W-1:0] gold_gen_ramp_log2, gate_gen_ramp_log2;
    wire                     gold_dither_restart, gate_dither_restart;

    tnx_dds_ctrl #(
        .PIPE_LAT    (PIPE_LAT),
        .DITHER_STAGE(DITHER_STAGE)
    ) gold (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_ramp_log2        (i_ramp_log2),
        .s_point_valid      (s_point_valid),
        .s_point_ready      (gold_ready),
        .s_point_data       (s_point_data),
        .o_point_start      (gold_start),
        .i_abort_valid      (i_abort_valid),
        .i_abort_ctx        (i_abort_ctx),
        .o_withdraw_valid   (gold_withdraw_valid),
        .o_withdraw_slot    (gold_withdraw_slot),
        .o_withdraw_ctx     (gold_withdraw_ctx),
        .o_cap_start_valid  (gold_cap_start_valid),
        .o_cap_start_point  (gold_cap_start_point),
        .o_cap_cut_valid    (gold_cap_cut_valid),
        .o_cap_cut_slot     (gold_cap_cut_slot),
        .m_tone_active_valid(gold_tone_valid),
        .m_tone_active_word (gold_tone_word),
        .m_tone_active_guard(gold_tone_guard),
        .o_acc_load         (gold_acc_load),
        .o_acc_init_low     (gold_acc_init_low),
        .o_gen_first        (gold_gen_first),
        .o_play_fcw         (gold_play_fcw),
        .o_play_fcw3_high   (gold_play_fcw3_high),
        .o_play_phase       (gold_play_phase),
        .o_gen_valid        (gold_gen_valid),
        .o_gen_tail         (gold_gen_tail),
        .o_gen_up           (gold_gen_up),
        .o_gen_up_cycle     (gold_gen_up_cycle),
        .o_gen_k0           (gold_gen_k0),
        .o_gen_hold         (gold_gen_hold),
        .o_gen_ramp_log2    (gold_gen_ramp_log2),
        .o_dither_restart   (gold_dither_restart)
    );

    tnx_dds_ctrl_mutant #(
        .PIPE_LAT    (PIPE_LAT),
        .DITHER_STAGE(DITHER_STAGE)
    ) gate (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_ramp_log2        (i_ramp_log2),
        .s_point_valid      (s_point_valid),
        .s_point_ready      (gate_ready),
        .s_point_data       (s_point_data),
        .o_point_start      (gate_start),
        .i_abort_valid      (i_abort_valid),
        .i_abort_ctx        (i_abort_ctx),
        .o_withdraw_valid   (gate_withdraw_valid),
        .o_withdraw_slot    (gate_withdraw_slot),
        .o_withdraw_ctx     (gate_withdraw_ctx),
        .o_cap_start_valid  (gate_cap_start_valid),
        .o_cap_start_point  (gate_cap_start_point),
        .o_cap_cut_valid    (gate_cap_cut_valid),
        .o_cap_cut_slot     (gate_cap_cut_slot),
        .m_tone_active_valid(gate_tone_valid),
        .m_tone_active_word (gate_tone_word),
        .m_tone_active_guard(gate_tone_guard),
        .o_acc_load         (gate_acc_load),
        .o_acc_init_low     (gate_acc_init_low),
        .o_gen_first        (gate_gen_first),
        .o_play_fcw         (gate_play_fcw),
        .o_play_fcw3_high   (gate_play_fcw3_high),
        .o_play_phase       (gate_play_phase),
        .o_gen_valid        (gate_gen_valid),
        .o_gen_tail         (gate_gen_tail),
        .o_gen_up           (gate_gen_up),
        .o_gen_up_cycle     (gate_gen_up_cycle),
        .o_gen_k0           (gate_gen_k0),
        .o_gen_hold         (gate_gen_hold),
        .o_gen_ramp_log2    (gate_gen_ramp_log2),
        .o_dither_restart   (gate_dither_restart)
    );

    // ------------------------------------------------------------------------
    // Loaded registers
    // ------------------------------------------------------------------------
    // The point and withdraw registers have no reset and hold independent
    // values in the two copies until their first load after reset. These
    // flags mark that load, and nothing in the unit reads the registers
    // before it.
    reg played_reg    = 1'b0;
    reg withdrawn_reg = 1'b0;

    always @(posedge clk) begin
        if (started_reg && gold.start_fire) played_reg <= 1'b1;
        if (started_reg && gold.abort_pend) withdrawn_reg <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    // The phase start values are compared only with o_acc_load, which is the
    // only cycle in which the phase accumulators take them.
    always @(*) begin
        if (started_reg) begin
            assert (gold_ready == gate_ready);
            assert (gold_start == gate_start);
            assert (gold_withdraw_valid == gate_withdraw_valid);
            assert (gold_cap_start_valid == gate_cap_start_valid);
            assert (gold_cap_cut_valid == gate_cap_cut_valid);
            assert (gold_tone_valid == gate_tone_valid);
            assert (gold_tone_word == gate_tone_word);
            assert (gold_tone_guard == gate_tone_guard);
            assert (gold_acc_load == gate_acc_load);
            assert (gold_gen_first == gate_gen_first);
            assert (gold_gen_valid == gate_gen_valid);
            assert (gold_gen_tail == gate_gen_tail);
            assert (gold_gen_up == gate_gen_up);
            assert (gold_gen_up_cycle == gate_gen_up_cycle);
            assert (gold_gen_k0 == gate_gen_k0);
            assert (gold_gen_hold == gate_gen_hold);
            assert (gold_gen_ramp_log2 == gate_gen_ramp_log2);
            assert (gold_dither_restart == gate_dither_restart);
            if (gold_acc_load) begin
                assert (gold_acc_init_low == gate_acc_init_low);
            end
            if (withdrawn_reg) begin
                assert (gold_withdraw_slot == gate_withdraw_slot);
                assert (gold_withdraw_ctx == gate_withdraw_ctx);
            end
            if (played_reg) begin
                assert (gold_cap_start_point == gate_cap_start_point);
                assert (gold_cap_cut_slot == gate_cap_cut_slot);
                assert (gold_play_fcw == gate_play_fcw);
                assert (gold_play_fcw3_high == gate_play_fcw3_high);
                assert (gold_play_phase == gate_play_phase);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Induction lemmas
    // ------------------------------------------------------------------------
    always @(*) begin
        if (!started_reg) begin
            assert (!played_reg && !withdrawn_reg);
        end

        if (started_reg) begin
            assert (!gold.play_valid_reg || played_reg);
            assert (!gold.withdraw_valid_reg || withdrawn_reg);
            assert (`SAME(active_reg));

            // Pending register
            // The mutated register agrees only while it is in use
            assert (`SAME(pend_valid_reg));
            if (MUTANT != 5 || gold.pend_valid_reg) begin
                assert (`SAME(pend_age_reg));
            end
            if (gold.pend_valid_reg) begin
                assert (`SAME(pend_point_reg) && `SAME(pend_ramp_reg));
                if (gold.pend_age_reg != 2'd0) begin
                    assert (`SAME(pend_fcw3_low_reg) && `SAME(pend_fcw3_carry_reg));
                    assert (`SAME(pend_dwell_end_reg));
                    assert (`SAME(pend_ramp_last_reg) && `SAME(pend_k0_last_reg));
                end
                if (gold.pend_age_reg == 2'd2) begin
                    assert (`SAME(pend_fcw3_high_reg));
                end
            end

            // Point timer
            assert (`SAME(play_valid_reg) && `SAME(play_tail_reg) && `SAME(play_up_reg));
            assert (`SAME(play_up_cycle_reg) && `SAME(play_body_reg));
            if (MUTANT != 8 || gold.play_valid_reg) begin
                assert (`SAME(play_end_lane_reg));
            end
            assert (`SAME(play_k0_reg) && `SAME(play_hold_reg) && `SAME(play_ending_reg));
            assert (`SAME(play_ramp_reg) && `SAME(play_up_last_reg) && `SAME(play_k0_last_reg));
            if (played_reg) begin
                assert (`SAME(play_point_reg) && `SAME(play_fcw3_high_reg));
            end

            // Spacing, markers and reports
            assert (`SAME(start_reg) && `SAME(since_start_reg) && `SAME(start_pipe_reg));
            assert (`SAME(cap_sent_reg) && `SAME(cut_wait_reg) && `SAME(withdraw_valid_reg));
            if (withdrawn_reg) begin
                assert (`SAME(withdraw_slot_reg) && `SAME(withdraw_ctx_reg));
            end
            assert (`SAME(tone_valid_reg) && `SAME(tone_word_reg) && `SAME(tone_guard_reg));
            assert (`SAME(drain_reg));
        end
    end

endmodule
