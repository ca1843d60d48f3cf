// ============================================================================
// tnx_vec_bfp.v
// Accumulator pair to block floating point
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_bfp (
    input wire clk,
    input wire rst_n,

    input wire                  i_valid,
    input wire [`TNX_ACC_W-1:0] i_re,
    input wire [`TNX_ACC_W-1:0] i_im,

    output wire                  o_valid,
    output wire [`TNX_BFP_W-1:0] o_value
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam ACC_W = `TNX_ACC_W;
    localparam MANT_W = `TNX_BFP_MANT_W;
    localparam EXP_W = `TNX_BFP_W - 2 * `TNX_BFP_MANT_W;
    localparam GROUPS = ACC_W / 8;
    localparam SHIFT_W = 6;

    // With r redundant sign bits the mantissa is bits [55:32] of the pair
    // shifted left by r, so the exponent is 32 - r.
    localparam [EXP_W-1:0] EXP_BIAS = ACC_W - MANT_W;
    localparam [2:0] GROUP_LAST = 3'd6;
    localparam [SHIFT_W-1:0] ACC_TOP = ACC_W - 1;

    // ------------------------------------------------------------------------
    // Redundant sign bits of a 56-bit accumulator
    // ------------------------------------------------------------------------
    // A sentinel one below bit 0 caps the count at 55 for 0 and -1.
    function [SHIFT_W-1:0] sign_run;
        input [ACC_W-1:0] value;
        reg     [ACC_W-1:0] diff;
        reg     [      7:0] group;
        reg     [      2:0] group_index;
        reg     [      2:0] bit_index;
        reg                 found;
        integer             j;
        integer             k;
        begin
            diff        = {value[ACC_W-2:0] ^ {(ACC_W - 1) {value[ACC_W-1]}}, 1'b1};
            group_index = GROUP_LAST;
            found       = 1'b0;
            for (j = 0; j < GROUPS; j = j + 1) begin
                if (!found && (diff[ACC_W-1-8*j-:8] != 8'd0)) begin
                    group_index = j[2:0];
                    found       = 1'b1;
                end
            end
            group     = diff[ACC_W-1-8*group_index-:8];
            bit_index = 3'd7;
            found     = 1'b0;
            for (k = 0; k < 8; k = k + 1) begin
                if (!found && group[7-k]) begin
                    bit_index = k[2:0];
                    found     = 1'b1;
                end
            end
            sign_run = {group_index, bit_index};
        end
    endfunction

    // ------------------------------------------------------------------------
    // Stage 1: count redundant sign bits
    // ------------------------------------------------------------------------
    reg               count_valid_reg;
    reg               count_zero_reg;
    reg [  ACC_W-1:0] count_re_reg;
    reg [  ACC_W-1:0] count_im_reg;
    reg [SHIFT_W-1:0] count_run_re_reg;
    reg [SHIFT_W-1:0] count_run_im_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            count_valid_reg <= 1'b0;
        end else begin
            count_valid_reg <= i_valid;
        end
    end

    always @(posedge clk) begin
        count_zero_reg   <= (i_re == {ACC_W{1'b0}}) && (i_im == {ACC_W{1'b0}});
        count_re_reg     <= i_re;
        count_im_reg     <= i_im;
        count_run_re_reg <= sign_run(i_re);
        count_run_im_reg <= sign_run(i_im);
    end

    // ------------------------------------------------------------------------
    // Stage 2: shared shift and exponent
    // ------------------------------------------------------------------------
    wire [SHIFT_W-1:0] run = (count_run_re_reg < count_run_im_reg) ? count_run_re_reg : count_run_im_reg;

    reg share_valid_reg;
    reg [ACC_W-1:0] share_re_reg;
    reg [ACC_W-1:0] share_im_reg;
    reg [SHIFT_W-1:0] share_shift_reg;
    reg [EXP_W-1:0] share_exp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            share_valid_reg <= 1'b0;
        end else begin
            share_valid_reg <= count_valid_reg;
        end
    end

    always @(posedge clk) begin
        share_re_reg <= count_re_reg;
        share_im_reg <= count_im_reg;
        share_shift_reg <= run;
        share_exp_reg   <= count_zero_reg ? {EXP_W{1'b0}} : EXP_BIAS - {{(EXP_W - SHIFT_W) {1'b0}}, run};
    end

    // ------------------------------------------------------------------------
    // Stage 3: shift by whole bytes
    // ------------------------------------------------------------------------
    reg             coarse_valid_reg;
    reg [ACC_W-1:0] coarse_re_reg;
    reg [ACC_W-1:0] coarse_im_reg;
    reg [      2:0] coarse_shift_reg;
    reg [EXP_W-1:0] coarse_exp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            coarse_valid_reg <= 1'b0;
        end else begin
            coarse_valid_reg <= share_valid_reg;
        end
    end

    always @(posedge clk) begin
        coarse_re_reg    <= share_re_reg << {share_shift_reg[SHIFT_W-1:3], 3'b000};
        coarse_im_reg    <= share_im_reg << {share_shift_reg[SHIFT_W-1:3], 3'b000};
        coarse_shift_reg <= share_shift_reg[2:0];
        coarse_exp_reg   <= share_exp_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: shift by bits, truncate to 24 bits
    // ------------------------------------------------------------------------
    wire [   SHIFT_W-1:0] fine_top = ACC_TOP - {3'b000, coarse_shift_reg};
    wire [    MANT_W-1:0] fine_re = coarse_re_reg[fine_top-:MANT_W];
    wire [    MANT_W-1:0] fine_im = coarse_im_reg[fine_top-:MANT_W];

    reg                   out_valid_reg;
    reg  [`TNX_BFP_W-1:0] out_value_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
        end else begin
            out_valid_reg <= coarse_valid_reg;
        end
    end

    always @(posedge clk) begin
        out_value_reg[`TNX_BFP_RE]  <= fine_re;
        out_value_reg[`TNX_BFP_IM]  <= fine_im;
        out_value_reg[`TNX_BFP_EXP] <= coarse_exp_reg;
    end

    assign o_valid = out_valid_reg;
    assign o_value = out_value_reg;

endmodule
