// ============================================================================
// tnx_vec_cmac.v
// Complex multiply-add in block floating point
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_cmac #(
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                  i_valid,
    input wire [`TNX_BFP_W-1:0] i_x,
    input wire [`TNX_BFP_W-1:0] i_y,
    input wire [`TNX_BFP_W-1:0] i_z,
    input wire                  i_subtract,
    input wire [     TAG_W-1:0] i_tag,

    output wire                  o_valid,
    output wire [`TNX_BFP_W-1:0] o_value,
    output wire [     TAG_W-1:0] o_tag
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam MANT_W = `TNX_BFP_MANT_W;
    localparam BEXP_W = `TNX_BFP_W - 2 * MANT_W;
    localparam HIGH_W = 16;
    localparam LOW_W = MANT_W - HIGH_W;
    localparam HH_W = 2 * HIGH_W;
    localparam CROSS_W = HIGH_W + LOW_W + 1;
    localparam REAL_W = HH_W + 1;
    localparam PROD_W = REAL_W + 1;
    localparam SUM_W = PROD_W + 1;
    localparam EXP_W = 11;
    localparam SHIFT_W = 6;

    // The product is kept in units of 2^16 of the mantissa product, and Z is
    // widened to the same 34 bits.
    localparam [EXP_W-1:0] PROD_EXP = HIGH_W;
    localparam [EXP_W-1:0] Z_WIDEN = PROD_W - MANT_W;
    localparam [SHIFT_W-1:0] SHIFT_MAX = PROD_W;

    localparam signed [EXP_W-1:0] EXP_TOP = 127;
    localparam signed [EXP_W-1:0] EXP_BOTTOM = -128;

    // ------------------------------------------------------------------------
    // Operands
    // ------------------------------------------------------------------------
    wire signed [MANT_W-1:0] x_re = i_x[`TNX_BFP_RE];
    wire signed [MANT_W-1:0] x_im = i_x[`TNX_BFP_IM];
    wire signed [MANT_W-1:0] y_re = i_y[`TNX_BFP_RE];
    wire signed [MANT_W-1:0] y_im = i_y[`TNX_BFP_IM];
    wire signed [BEXP_W-1:0] x_exp = i_x[`TNX_BFP_EXP];
    wire signed [BEXP_W-1:0] y_exp = i_y[`TNX_BFP_EXP];

    // Each mantissa splits into a signed high part and an unsigned low part
    wire signed [HIGH_W-1:0] x_re_high = x_re[MANT_W-1:LOW_W];
    wire signed [HIGH_W-1:0] x_im_high = x_im[MANT_W-1:LOW_W];
    wire signed [HIGH_W-1:0] y_re_high = y_re[MANT_W-1:LOW_W];
    wire signed [HIGH_W-1:0] y_im_high = y_im[MANT_W-1:LOW_W];
    wire signed [   LOW_W:0] x_re_low = {1'b0, x_re[LOW_W-1:0]};
    wire signed [   LOW_W:0] x_im_low = {1'b0, x_im[LOW_W-1:0]};
    wire signed [   LOW_W:0] y_re_low = {1'b0, y_re[LOW_W-1:0]};
    wire signed [   LOW_W:0] y_im_low = {1'b0, y_im[LOW_W-1:0]};

    // A cross sum in units of 2^16, rounded toward minus infinity
    function signed [REAL_W-1:0] cross_units;
        input [CROSS_W:0] value;
        begin
            cross_units = {{(REAL_W - CROSS_W - 1 + LOW_W) {value[CROSS_W]}}, value[CROSS_W:LOW_W]};
        end
    endfunction

    function signed [REAL_W-1:0] hh_units;
        input [HH_W-1:0] value;
        begin
            hh_units = {value[HH_W-1], value};
        end
    endfunction

    // ------------------------------------------------------------------------
    // Stage 1: partial products
    // ------------------------------------------------------------------------
    // The low-by-low products are dropped. They are below one unit of the
    // kept product, far under the accuracy budget.
    reg                         part_valid_reg;
    reg        [     TAG_W-1:0] part_tag_reg;
    reg                         part_subtract_reg;
    reg                         part_zero_reg;
    reg        [`TNX_BFP_W-1:0] part_z_reg;
    reg        [     EXP_W-1:0] part_exp_reg;
    reg signed [      HH_W-1:0] part_rr_hh_reg;
    reg signed [      HH_W-1:0] part_ii_hh_reg;
    reg signed [      HH_W-1:0] part_ri_hh_reg;
    reg signed [      HH_W-1:0] part_ir_hh_reg;
    reg signed [   CROSS_W-1:0] part_rr_hl_reg;
    reg signed [   CROSS_W-1:0] part_rr_lh_reg;
    reg signed [   CROSS_W-1:0] part_ii_hl_reg;
    reg signed [   CROSS_W-1:0] part_ii_lh_reg;
    reg signed [   CROSS_W-1:0] part_ri_hl_reg;
    reg signed [   CROSS_W-1:0] part_ri_lh_reg;
    reg signed [   CROSS_W-1:0] part_ir_hl_reg;
    reg signed [   CROSS_W-1:0] part_ir_lh_reg;

    wire                        x_zero = (x_re == {MANT_W{1'b0}}) && (x_im == {MANT_W{1'b0}});
    wire                        y_zero = (y_re == {MANT_W{1'b0}}) && (y_im == {MANT_W{1'b0}});

    always @(posedge clk) begin
        if (!rst_n) begin
            part_valid_reg <= 1'b0;
        end else begin
            part_valid_reg <= i_valid;
        end
    end

    always @(posedge clk) begin
        part_tag_reg <= i_tag;
        part_subtract_reg <= i_subtract;
        part_zero_reg <= x_zero || y_zero;
        part_z_reg <= i_z;
        part_exp_reg      <= {{(EXP_W - BEXP_W) {x_exp[BEXP_W-1]}}, x_exp} + {{(EXP_W - BEXP_W) {y_exp[BEXP_W-1]}}, y_exp} + PROD_EXP;
        part_rr_hh_reg <= x_re_high * y_re_high;
        part_ii_hh_reg <= x_im_high * y_im_high;
        part_ri_hh_reg <= x_re_high * y_im_high;
        part_ir_hh_reg <= x_im_high * y_re_high;
        part_rr_hl_reg <= x_re_high * y_re_low;
        part_rr_lh_reg <= x_re_low * y_re_high;
        part_ii_hl_reg <= x_im_high * y_im_low;
        part_ii_lh_reg <= x_im_low * y_im_high;
        part_ri_hl_reg <= x_re_high * y_im_low;
        part_ri_lh_reg <= x_re_low * y_im_high;
        part_ir_hl_reg <= x_im_high * y_re_low;
        part_ir_lh_reg <= x_im_low * y_re_high;
    end

    // ------------------------------------------------------------------------
    // Stage 2: cross sums
    // ------------------------------------------------------------------------
    reg                         cross_valid_reg;
    reg        [     TAG_W-1:0] cross_tag_reg;
    reg                         cross_subtract_reg;
    reg                         cross_zero_reg;
    reg        [`TNX_BFP_W-1:0] cross_z_reg;
    reg        [     EXP_W-1:0] cross_exp_reg;
    reg signed [      HH_W-1:0] cross_rr_hh_reg;
    reg signed [      HH_W-1:0] cross_ii_hh_reg;
    reg signed [      HH_W-1:0] cross_ri_hh_reg;
    reg signed [      HH_W-1:0] cross_ir_hh_reg;
    reg signed [     CROSS_W:0] cross_rr_reg;
    reg signed [     CROSS_W:0] cross_ii_reg;
    reg signed [     CROSS_W:0] cross_ri_reg;
    reg signed [     CROSS_W:0] cross_ir_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            cross_valid_reg <= 1'b0;
        end else begin
            cross_valid_reg <= part_valid_reg;
        end
    end

    always @(posedge clk) begin
        cross_tag_reg      <= part_tag_reg;
        cross_subtract_reg <= part_subtract_reg;
        cross_zero_reg     <= part_zero_reg;
        cross_z_reg        <= part_z_reg;
        cross_exp_reg      <= part_exp_reg;
        cross_rr_hh_reg    <= part_rr_hh_reg;
        cross_ii_hh_reg    <= part_ii_hh_reg;
        cross_ri_hh_reg    <= part_ri_hh_reg;
        cross_ir_hh_reg    <= part_ir_hh_reg;
        cross_rr_reg       <= part_rr_hl_reg + part_rr_lh_reg;
        cross_ii_reg       <= part_ii_hl_reg + part_ii_lh_reg;
        cross_ri_reg       <= part_ri_hl_reg + part_ri_lh_reg;
        cross_ir_reg       <= part_ir_hl_reg + part_ir_lh_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: real products in units of 2^16
    // ------------------------------------------------------------------------
    reg                         real_valid_reg;
    reg        [     TAG_W-1:0] real_tag_reg;
    reg                         real_subtract_reg;
    reg                         real_zero_reg;
    reg        [`TNX_BFP_W-1:0] real_z_reg;
    reg        [     EXP_W-1:0] real_exp_reg;
    reg signed [    REAL_W-1:0] real_rr_reg;
    reg signed [    REAL_W-1:0] real_ii_reg;
    reg signed [    REAL_W-1:0] real_ri_reg;
    reg signed [    REAL_W-1:0] real_ir_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            real_valid_reg <= 1'b0;
        end else begin
            real_valid_reg <= cross_valid_reg;
        end
    end

    always @(posedge clk) begin
        real_tag_reg      <= cross_tag_reg;
        real_subtract_reg <= cross_subtract_reg;
        real_zero_reg     <= cross_zero_reg;
        real_z_reg        <= cross_z_reg;
        real_exp_reg      <= cross_exp_reg;
        real_rr_reg       <= hh_units(cross_rr_hh_reg) + cross_units(cross_rr_reg);
        real_ii_reg       <= hh_units(cross_ii_hh_reg) + cross_units(cross_ii_reg);
        real_ri_reg       <= hh_units(cross_ri_hh_reg) + cross_units(cross_ri_reg);
        real_ir_reg       <= hh_units(cross_ir_hh_reg) + cross_units(cross_ir_reg);
    end

    // ------------------------------------------------------------------------
    // Stage 4: complex product
    // ------------------------------------------------------------------------
    reg                         prod_valid_reg;
    reg        [     TAG_W-1:0] prod_tag_reg;
    reg                         prod_subtract_reg;
    reg                         prod_zero_reg;
    reg        [`TNX_BFP_W-1:0] prod_z_reg;
    reg        [     EXP_W-1:0] prod_exp_reg;
    reg signed [    PROD_W-1:0] prod_re_reg;
    reg signed [    PROD_W-1:0] prod_im_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            prod_valid_reg <= 1'b0;
        end else begin
            prod_valid_reg <= real_valid_reg;
        end
    end

    always @(posedge clk) begin
        prod_tag_reg      <= real_tag_reg;
        prod_subtract_reg <= real_subtract_reg;
        prod_zero_reg     <= real_zero_reg;
        prod_z_reg        <= real_z_reg;
        prod_exp_reg      <= real_exp_reg;
        prod_re_reg       <= real_rr_reg - real_ii_reg;
        prod_im_reg       <= real_ri_reg + real_ir_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 5: common exponent
    // ------------------------------------------------------------------------
    wire signed [MANT_W-1:0] z_re = prod_z_reg[`TNX_BFP_RE];
    wire signed [MANT_W-1:0] z_im = prod_z_reg[`TNX_BFP_IM];
    wire z_zero = (z_re == {MANT_W{1'b0}}) && (z_im == {MANT_W{1'b0}});
    wire signed [BEXP_W-1:0] z_exp = prod_z_reg[`TNX_BFP_EXP];
    wire signed [EXP_W-1:0] z_exp_wide = {{(EXP_W - BEXP_W) {z_exp[BEXP_W-1]}}, z_exp} - Z_WIDEN;
    wire signed [EXP_W-1:0] p_exp_wide = prod_exp_reg;
    wire signed [   EXP_W:0] exp_diff = {p_exp_wide[EXP_W-1], p_exp_wide} - {z_exp_wide[EXP_W-1], z_exp_wide};
    wire p_leads = z_zero || (!prod_zero_reg && !exp_diff[EXP_W]);

    function [SHIFT_W-1:0] shift_cap;
        input [EXP_W:0] gap;
        begin
            shift_cap = (gap > {{(EXP_W + 1 - SHIFT_W) {1'b0}}, SHIFT_MAX}) ? SHIFT_MAX : gap[SHIFT_W-1:0];
        end
    endfunction

    reg                      align_valid_reg;
    reg        [  TAG_W-1:0] align_tag_reg;
    reg                      align_subtract_reg;
    reg        [  EXP_W-1:0] align_exp_reg;
    reg signed [ PROD_W-1:0] align_p_re_reg;
    reg signed [ PROD_W-1:0] align_p_im_reg;
    reg signed [ PROD_W-1:0] align_z_re_reg;
    reg signed [ PROD_W-1:0] align_z_im_reg;
    reg        [SHIFT_W-1:0] align_p_shift_reg;
    reg        [SHIFT_W-1:0] align_z_shift_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            align_valid_reg <= 1'b0;
        end else begin
            align_valid_reg <= prod_valid_reg;
        end
    end

    always @(posedge clk) begin
        align_tag_reg      <= prod_tag_reg;
        align_subtract_reg <= prod_subtract_reg;
        align_p_re_reg     <= prod_zero_reg ? {PROD_W{1'b0}} : prod_re_reg;
        align_p_im_reg     <= prod_zero_reg ? {PROD_W{1'b0}} : prod_im_reg;
        align_z_re_reg     <= {z_re, {(PROD_W - MANT_W) {1'b0}}};
        align_z_im_reg     <= {z_im, {(PROD_W - MANT_W) {1'b0}}};
        if (p_leads) begin
            align_exp_reg     <= p_exp_wide;
            align_p_shift_reg <= {SHIFT_W{1'b0}};
            align_z_shift_reg <= z_zero ? {SHIFT_W{1'b0}} : shift_cap(exp_diff);
        end else begin
            align_exp_reg     <= z_exp_wide;
            align_p_shift_reg <= prod_zero_reg ? {SHIFT_W{1'b0}} : shift_cap(-exp_diff);
            align_z_shift_reg <= {SHIFT_W{1'b0}};
        end
    end

    // ------------------------------------------------------------------------
    // Stage 6: shift by whole bytes
    // ------------------------------------------------------------------------
    reg                     coarse_valid_reg;
    reg        [ TAG_W-1:0] coarse_tag_reg;
    reg                     coarse_subtract_reg;
    reg        [ EXP_W-1:0] coarse_exp_reg;
    reg signed [PROD_W-1:0] coarse_p_re_reg;
    reg signed [PROD_W-1:0] coarse_p_im_reg;
    reg signed [PROD_W-1:0] coarse_z_re_reg;
    reg signed [PROD_W-1:0] coarse_z_im_reg;
    reg        [       2:0] coarse_p_shift_reg;
    reg        [       2:0] coarse_z_shift_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            coarse_valid_reg <= 1'b0;
        end else begin
            coarse_valid_reg <= align_valid_reg;
        end
    end

    always @(posedge clk) begin
        coarse_tag_reg      <= align_tag_reg;
        coarse_subtract_reg <= align_subtract_reg;
        coarse_exp_reg      <= align_exp_reg;
        coarse_p_re_reg     <= align_p_re_reg >>> {align_p_shift_reg[SHIFT_W-1:3], 3'b000};
        coarse_p_im_reg     <= align_p_im_reg >>> {align_p_shift_reg[SHIFT_W-1:3], 3'b000};
        coarse_z_re_reg     <= align_z_re_reg >>> {align_z_shift_reg[SHIFT_W-1:3], 3'b000};
        coarse_z_im_reg     <= align_z_im_reg >>> {align_z_shift_reg[SHIFT_W-1:3], 3'b000};
        coarse_p_shift_reg  <= align_p_shift_reg[2:0];
        coarse_z_shift_reg  <= align_z_shift_reg[2:0];
    end

    // ------------------------------------------------------------------------
    // Stage 7: shift by bits
    // ------------------------------------------------------------------------
    reg                     fine_valid_reg;
    reg        [ TAG_W-1:0] fine_tag_reg;
    reg                     fine_subtract_reg;
    reg        [ EXP_W-1:0] fine_exp_reg;
    reg signed [PROD_W-1:0] fine_p_re_reg;
    reg signed [PROD_W-1:0] fine_p_im_reg;
    reg signed [PROD_W-1:0] fine_z_re_reg;
    reg signed [PROD_W-1:0] fine_z_im_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            fine_valid_reg <= 1'b0;
        end else begin
            fine_valid_reg <= coarse_valid_reg;
        end
    end

    always @(posedge clk) begin
        fine_tag_reg      <= coarse_tag_reg;
        fine_subtract_reg <= coarse_subtract_reg;
        fine_exp_reg      <= coarse_exp_reg;
        fine_p_re_reg     <= coarse_p_re_reg >>> coarse_p_shift_reg;
        fine_p_im_reg     <= coarse_p_im_reg >>> coarse_p_shift_reg;
        fine_z_re_reg     <= coarse_z_re_reg >>> coarse_z_shift_reg;
        fine_z_im_reg     <= coarse_z_im_reg >>> coarse_z_shift_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 8: Z plus or minus the product
    // ------------------------------------------------------------------------
    wire signed [SUM_W-1:0] p_re_wide = {fine_p_re_reg[PROD_W-1], fine_p_re_reg};
    wire signed [SUM_W-1:0] p_im_wide = {fine_p_im_reg[PROD_W-1], fine_p_im_reg};
    wire signed [SUM_W-1:0] z_re_wide = {fine_z_re_reg[PROD_W-1], fine_z_re_reg};
    wire signed [SUM_W-1:0] z_im_wide = {fine_z_im_reg[PROD_W-1], fine_z_im_reg};

    reg                     sum_valid_reg;
    reg         [TAG_W-1:0] sum_tag_reg;
    reg         [EXP_W-1:0] sum_exp_reg;
    reg signed  [SUM_W-1:0] sum_re_reg;
    reg signed  [SUM_W-1:0] sum_im_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sum_valid_reg <= 1'b0;
        end else begin
            sum_valid_reg <= fine_valid_reg;
        end
    end

    always @(posedge clk) begin
        sum_tag_reg <= fine_tag_reg;
        sum_exp_reg <= fine_exp_reg;
        sum_re_reg  <= fine_subtract_reg ? z_re_wide - p_re_wide : z_re_wide + p_re_wide;
        sum_im_reg  <= fine_subtract_reg ? z_im_wide - p_im_wide : z_im_wide + p_im_wide;
    end

    // ------------------------------------------------------------------------
    // Stages 9 to 12: normalize
    // ------------------------------------------------------------------------
    wire                     norm_valid;
    wire        [MANT_W-1:0] norm_re;
    wire        [MANT_W-1:0] norm_im;
    wire signed [ EXP_W-1:0] norm_exp;
    wire                     norm_zero;
    wire        [ TAG_W-1:0] norm_tag;

    tnx_vec_norm #(
        .IN_W (SUM_W),
        .EXP_W(EXP_W),
        .TAG_W(TAG_W)
    ) u_norm (
        .clk    (clk),
        .rst_n  (rst_n),
        .i_valid(sum_valid_reg),
        .i_re   (sum_re_reg),
        .i_im   (sum_im_reg),
        .i_exp  (sum_exp_reg),
        .i_tag  (sum_tag_reg),
        .o_valid(norm_valid),
        .o_re   (norm_re),
        .o_im   (norm_im),
        .o_exp  (norm_exp),
        .o_zero (norm_zero),
        .o_tag  (norm_tag)
    );

    // ------------------------------------------------------------------------
    // Exponent range
    // ------------------------------------------------------------------------
    // A table within its specified range never leaves the 8-bit exponent.
    // Out of range, a tiny result is flushed to zero and a huge one keeps
    // the top exponent.
    wire underflow = !norm_zero && (norm_exp < EXP_BOTTOM);
    wire overflow = !norm_zero && (norm_exp > EXP_TOP);

    wire [MANT_W-1:0] out_re = underflow ? {MANT_W{1'b0}} : norm_re;
    wire [MANT_W-1:0] out_im = underflow ? {MANT_W{1'b0}} : norm_im;
    wire [BEXP_W-1:0] out_exp = underflow ? {BEXP_W{1'b0}} : overflow ? EXP_TOP[BEXP_W-1:0] : norm_exp[BEXP_W-1:0];

    assign o_valid = norm_valid;
    assign o_value = {out_exp, out_im, out_re};
    assign o_tag   = norm_tag;

endmodule
