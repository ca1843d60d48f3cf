// ============================================================================
// m34_miter.sv
// Interpolator against its m34 mutant
// ============================================================================

`include "tnx_defs.vh"

`define SAME(name) (gold.name == gate.name)

module tnx_m34_miter #(
    parameter SLOT_W = 2
) (
    input wire clk,
    input wire rst_n,

    input wire                                      i_valid,
    input wire [`TNX_CAL_TERMS*`TNX_CAL_TERM_W-1:0] i_low,
    input wire [`TNX_CAL_TERMS*`TNX_CAL_TERM_W-1:0] i_high,
    input wire [                               7:0] i_frac,
    input wire [                        SLOT_W-1:0] i_slot,
    input wire                                      i_rl,
    input wire [                               3:0] i_mask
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
    wire                  gold_busy, gate_busy;
    wire                  gold_valid, gate_valid;
    wire                  gold_write, gate_write;
    wire                  gold_last, gate_last;
    wire [    SLOT_W-1:0] gold_slot, gate_slot;
    wire [           1:0] gold_position, gate_position;
    wire [`TNX_BFP_W-1:0] gold_value, gate_value;

    tnx_vec_interp #(
        .SLOT_W(SLOT_W)
    ) gold (
        .clk       (clk),
        .rst_n     (rst_n),
        .i_valid   (i_valid),
        .i_low     (i_low),
        .i_high    (i_high),
        .i_frac    (i_frac),
        .i_slot    (i_slot),
        .i_rl      (i_rl),
        .i_mask    (i_mask),
        .o_busy    (gold_busy),
        .o_valid   (gold_valid),
        .o_write   (gold_write),
        .o_last    (gold_last),
        .o_slot    (gold_slot),
        .o_position(gold_position),
        .o_value   (gold_value)
    );

    tnx_vec_interp_mutant #(
        .SLOT_W(SLOT_W)
    ) gate (
        .clk       (clk),
        .rst_n     (rst_n),
        .i_valid   (i_valid),
        .i_low     (i_low),
        .i_high    (i_high),
        .i_frac    (i_frac),
        .i_slot    (i_slot),
        .i_rl      (i_rl),
        .i_mask    (i_mask),
        .o_busy    (gate_busy),
        .o_valid   (gate_valid),
        .o_write   (gate_write),
        .o_last    (gate_last),
        .o_slot    (gate_slot),
        .o_position(gate_position),
        .o_value   (gate_value)
    );

    // ------------------------------------------------------------------------
    // Multiplier cut
    // ------------------------------------------------------------------------
    // The proof script replaces the four slope products with free values.
    // They are tied here only where both copies multiply the same operands,
    // which every multiplier satisfies. Without the cut the solver must show
    // two 29 by 9 bit multipliers equal bit by bit and does not finish.
    reg same_re_reg = 1'b0;
    reg same_im_reg = 1'b0;

    always @(posedge clk) begin
        same_re_reg <= `SAME(slope_re_reg) && `SAME(slope_frac_reg);
        same_im_reg <= `SAME(slope_im_reg) && `SAME(slope_frac_reg);
    end

    always @(*) begin
        if (same_re_reg) assume (`SAME(step_re_reg));
        if (same_im_reg) assume (`SAME(step_im_reg));
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    // The tag and value outputs carry the pipeline contents on every cycle
    // and are compared only with o_valid, which is the only way the vector
    // unit reads them.
    always @(*) begin
        if (started_reg) begin
            assert (gold_busy == gate_busy);
            assert (gold_valid == gate_valid);
            if (gold_valid) begin
                assert (gold_write == gate_write);
                assert (gold_last == gate_last);
                assert (gold_slot == gate_slot);
                assert (gold_position == gate_position);
                assert (gold_value == gate_value);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Induction lemmas
    // ------------------------------------------------------------------------
    // Registers without a reset start from independent values in the two
    // copies, so every stage is tied only while its valid bit is set.
    always @(*) begin
        if (started_reg) begin
            assert (`SAME(busy_reg));
            if (gold.busy_reg) begin
                assert (`SAME(position_reg));
                assert (`SAME(low_reg) && `SAME(high_reg) && `SAME(frac_reg));
                assert (`SAME(slot_reg) && `SAME(rl_reg) && `SAME(mask_reg));
            end

            // Interpolation stages
            assert (`SAME(count_valid_reg));
            if (gold.count_valid_reg) begin
                assert (`SAME(count_tag_reg) && `SAME(count_frac_reg));
                assert (`SAME(count_low_re_reg) && `SAME(count_low_im_reg));
                assert (`SAME(count_high_re_reg) && `SAME(count_high_im_reg));
                assert (`SAME(count_exp_low_reg) && `SAME(count_exp_high_reg));
                assert (`SAME(count_run_low_reg) && `SAME(count_run_high_reg));
                assert (`SAME(count_zero_low_reg) && `SAME(count_zero_high_reg));
            end

            assert (`SAME(align_valid_reg));
            if (gold.align_valid_reg) begin
                assert (`SAME(align_tag_reg) && `SAME(align_exp_reg) && `SAME(align_frac_reg));
                assert (`SAME(align_low_re_reg) && `SAME(align_low_im_reg));
                assert (`SAME(align_high_re_reg) && `SAME(align_high_im_reg));
                assert (`SAME(align_gap_low_reg) && `SAME(align_gap_high_reg));
            end

            assert (`SAME(fine_valid_reg));
            if (gold.fine_valid_reg) begin
                assert (`SAME(fine_tag_reg) && `SAME(fine_exp_reg) && `SAME(fine_frac_reg));
                assert (`SAME(fine_low_re_reg) && `SAME(fine_low_im_reg));
                assert (`SAME(fine_high_re_reg) && `SAME(fine_high_im_reg));
            end

            assert (`SAME(slope_valid_reg));
            if (gold.slope_valid_reg) begin
                assert (`SAME(slope_tag_reg) && `SAME(slope_exp_reg) && `SAME(slope_frac_reg));
                assert (`SAME(slope_base_re_reg) && `SAME(slope_base_im_reg));
                assert (`SAME(slope_re_reg) && `SAME(slope_im_reg));
            end

            assert (`SAME(step_valid_reg));
            if (gold.step_valid_reg) begin
                assert (`SAME(step_tag_reg) && `SAME(step_exp_reg));
                assert (`SAME(step_base_re_reg) && `SAME(step_base_im_reg));
                assert (`SAME(step_re_reg) && `SAME(step_im_reg));
            end

            assert (`SAME(sum_valid_reg));
            if (gold.sum_valid_reg) begin
                assert (`SAME(sum_tag_reg) && `SAME(sum_exp_reg));
                assert (`SAME(sum_re_reg) && `SAME(sum_im_reg));
            end

            // Normalizer stages
            assert (`SAME(u_norm.count_valid_reg));
            if (gold.u_norm.count_valid_reg) begin
                assert (`SAME(u_norm.count_re_reg) && `SAME(u_norm.count_im_reg));
                assert (`SAME(u_norm.count_exp_reg) && `SAME(u_norm.count_tag_reg));
                assert (`SAME(u_norm.count_zero_reg));
                assert (`SAME(u_norm.count_run_re_reg) && `SAME(u_norm.count_run_im_reg));
            end

            assert (`SAME(u_norm.share_valid_reg));
            if (gold.u_norm.share_valid_reg) begin
                assert (`SAME(u_norm.share_re_reg) && `SAME(u_norm.share_im_reg));
                assert (`SAME(u_norm.share_shift_reg) && `SAME(u_norm.share_exp_reg));
                assert (`SAME(u_norm.share_tag_reg) && `SAME(u_norm.share_zero_reg));
            end

            assert (`SAME(u_norm.coarse_valid_reg));
            if (gold.u_norm.coarse_valid_reg) begin
                assert (`SAME(u_norm.coarse_re_reg) && `SAME(u_norm.coarse_im_reg));
                assert (`SAME(u_norm.coarse_shift_reg) && `SAME(u_norm.coarse_exp_reg));
                assert (`SAME(u_norm.coarse_tag_reg) && `SAME(u_norm.coarse_zero_reg));
            end
        end
    end

endmodule
