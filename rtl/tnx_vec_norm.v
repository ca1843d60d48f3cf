// ============================================================================
// tnx_vec_norm.v
// Complex pair to 24-bit block floating point
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_norm #(
    parameter IN_W  = 35,
    parameter EXP_W = 11,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire             i_valid,
    input wire [ IN_W-1:0] i_re,
    input wire [ IN_W-1:0] i_im,
    input wire [EXP_W-1:0] i_exp,
    input wire [TAG_W-1:0] i_tag,

    output wire                       o_valid,
    output wire [`TNX_BFP_MANT_W-1:0] o_re,
    output wire [`TNX_BFP_MANT_W-1:0] o_im,
    output wire [          EXP_W-1:0] o_exp,
    output wire                       o_zero,
    output wire [          TAG_W-1:0] o_tag
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam MANT_W = `TNX_BFP_MANT_W;
    localparam SHIFT_W = 6;

    // The value is (re + j im) * 2^exp, and the mantissa keeps the top 24
    // bits after the shift, so the exponent grows by IN_W - 24 less the shift.
    localparam integer BIAS = IN_W - MANT_W;
    localparam integer RUN_TOP = IN_W - 1;
    localparam [EXP_W-1:0] EXP_BIAS = BIAS[EXP_W-1:0];
    localparam [SHIFT_W-1:0] RUN_MAX = RUN_TOP[SHIFT_W-1:0];

    // ------------------------------------------------------------------------
    // Redundant sign bits
    // ------------------------------------------------------------------------
    // The highest bit that differs from the sign wins, so the count never
    // needs an adder. Zero and minus one give IN_W - 1.
    function [SHIFT_W-1:0] sign_run;
        input [IN_W-1:0] value;
        reg     [IN_W-2:0] diff;
        integer            j;
        begin
            diff     = value[IN_W-2:0] ^ {(IN_W - 1) {value[IN_W-1]}};
            sign_run = RUN_MAX;
            for (j = 0; j < IN_W - 1; j = j + 1) begin
                if (diff[j]) begin
                    sign_run = RUN_MAX - 1'b1 - j[SHIFT_W-1:0];
                end
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Stage 1: count
    // ------------------------------------------------------------------------
    reg               count_valid_reg;
    reg [   IN_W-1:0] count_re_reg;
    reg [   IN_W-1:0] count_im_reg;
    reg [  EXP_W-1:0] count_exp_reg;
    reg [  TAG_W-1:0] count_tag_reg;
    reg               count_zero_reg;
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
        count_re_reg     <= i_re;
        count_im_reg     <= i_im;
        count_exp_reg    <= i_exp;
        count_tag_reg    <= i_tag;
        count_zero_reg   <= (i_re == {IN_W{1'b0}}) && (i_im == {IN_W{1'b0}});
        count_run_re_reg <= sign_run(i_re);
        count_run_im_reg <= sign_run(i_im);
    end

    // ------------------------------------------------------------------------
    // Stage 2: shared shift and exponent
    // ------------------------------------------------------------------------
    wire [SHIFT_W-1:0] run = (count_run_re_reg < count_run_im_reg) ? count_run_re_reg : count_run_im_reg;

    reg share_valid_reg;
    reg [IN_W-1:0] share_re_reg;
    reg [IN_W-1:0] share_im_reg;
    reg [SHIFT_W-1:0] share_shift_reg;
    reg [EXP_W-1:0] share_exp_reg;
    reg [TAG_W-1:0] share_tag_reg;
    reg share_zero_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            share_valid_reg <= 1'b0;
        end else begin
            share_valid_reg <= count_valid_reg;
        end
    end

    always @(posedge clk) begin
        share_re_reg    <= count_re_reg;
        share_im_reg    <= count_im_reg;
        share_shift_reg <= run;
        share_exp_reg   <= count_exp_reg + EXP_BIAS - {{(EXP_W - SHIFT_W) {1'b0}}, run};
        share_tag_reg   <= count_tag_reg;
        share_zero_reg  <= count_zero_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: shift by whole bytes
    // ------------------------------------------------------------------------
    reg             coarse_valid_reg;
    reg [ IN_W-1:0] coarse_re_reg;
    reg [ IN_W-1:0] coarse_im_reg;
    reg [      2:0] coarse_shift_reg;
    reg [EXP_W-1:0] coarse_exp_reg;
    reg [TAG_W-1:0] coarse_tag_reg;
    reg             coarse_zero_reg;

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
        coarse_tag_reg   <= share_tag_reg;
        coarse_zero_reg  <= share_zero_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: shift by bits, keep the top 24 bits
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    // Bits below the mantissa are dropped, which truncates toward minus
    // infinity.
    wire [  IN_W-1:0] fine_re = coarse_re_reg << coarse_shift_reg;
    wire [  IN_W-1:0] fine_im = coarse_im_reg << coarse_shift_reg;
    // verilator lint_on UNUSEDSIGNAL

    reg               out_valid_reg;
    reg  [MANT_W-1:0] out_re_reg;
    reg  [MANT_W-1:0] out_im_reg;
    reg  [ EXP_W-1:0] out_exp_reg;
    reg  [ TAG_W-1:0] out_tag_reg;
    reg               out_zero_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
        end else begin
            out_valid_reg <= coarse_valid_reg;
        end
    end

    always @(posedge clk) begin
        out_re_reg   <= fine_re[IN_W-1-:MANT_W];
        out_im_reg   <= fine_im[IN_W-1-:MANT_W];
        out_exp_reg  <= coarse_zero_reg ? {EXP_W{1'b0}} : coarse_exp_reg;
        out_tag_reg  <= coarse_tag_reg;
        out_zero_reg <= coarse_zero_reg;
    end

    assign o_valid = out_valid_reg;
    assign o_re    = out_re_reg;
    assign o_im    = out_im_reg;
    assign o_exp   = out_exp_reg;
    assign o_zero  = out_zero_reg;
    assign o_tag   = out_tag_reg;

endmodule
