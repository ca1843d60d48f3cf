// ============================================================================
// tnx_dtf_bfly.v
// Radix-2 butterfly with block floating point
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_bfly #(
    parameter ADDR_W  = `TNX_DTF_ADDR_W,
    parameter WORD_W  = `TNX_DTF_BUF_WORD_W,
    parameter NORM_W  = 5,
    parameter SHIFT_W = 2,
    parameter MAG_W   = `TNX_DTF_COMP_W - 1
) (
    input wire clk,
    input wire rst_n,
    input wire i_flush,

    // Stage controls
    input wire               i_forward,
    input wire               i_product,
    input wire               i_stream,
    input wire [ NORM_W-1:0] i_norm,
    input wire [ NORM_W-1:0] i_norm_coef,
    input wire [SHIFT_W-1:0] i_shift,
    input wire [ ADDR_W-2:0] i_span,

    // Read words
    input wire                i_valid,
    input wire                i_parity,
    input wire [  ADDR_W-2:0] i_addr,
    input wire                i_zero0,
    input wire                i_zero1,
    input wire [  WORD_W-1:0] i_src_data0,
    input wire [  WORD_W-1:0] i_src_data1,
    input wire [  WORD_W-1:0] i_coef_data0,
    input wire [  WORD_W-1:0] i_coef_data1,
    input wire [2*WORD_W-1:0] i_stream_data,

    // Twiddle, two cycles after the read words
    input wire signed [`TNX_DTF_TWIDDLE_W-1:0] i_cos,
    input wire signed [`TNX_DTF_TWIDDLE_W-1:0] i_sin,

    // Written words in bank order
    output wire              o_write_valid,
    output wire [ADDR_W-2:0] o_write_addr0,
    output wire [ADDR_W-2:0] o_write_addr1,
    output wire [WORD_W-1:0] o_write_data0,
    output wire [WORD_W-1:0] o_write_data1,
    output wire              o_saturated,

    // Largest component of the stage
    input  wire             i_max_clear,
    output wire [MAG_W-1:0] o_max,
    output wire             o_busy
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam COMP_W    = `TNX_DTF_BUF_COMP_W;
    localparam EXTRA_W   = `TNX_DTF_BUF_EXTRA_W;
    localparam SUM_W     = COMP_W + 1;
    localparam TW_W      = `TNX_DTF_TWIDDLE_W;
    localparam T_W       = SUM_W + 4;
    localparam V_W       = T_W + 1;
    localparam R_W       = V_W + 1;
    localparam FRAC      = 2;
    localparam TAG_W     = ADDR_W;
    localparam DELAY     = 10;

    // H fills the twiddle port. The product stage divides Y x H by 2^21 in
    // units of H against 2^20 for a twiddle, so products of H are shifted
    // back one bit more than the scale of their word.
    localparam H_W       = TW_W;
    localparam COEF_W    = H_W + 1;
    localparam COEF_DROP = COMP_W - H_W;
    localparam SCALE_W   = $clog2(COEF_DROP + 1);

    localparam [SCALE_W:0] COEF_SHIFT = H_W - TW_W + 1;

    // At a scale of 14 the coefficient holds every bit of its word
    localparam [SCALE_W-1:0]       SCALE_TOP = COEF_DROP[SCALE_W-1:0];
    localparam signed [COEF_W-1:0] COEF_MAX  = {2'b00, {(H_W - 1) {1'b1}}};
    localparam signed [COEF_W-1:0] COEF_MIN  = -COEF_MAX;
    localparam signed [R_W-1:0]    COMP_MAX  = {{(R_W - COMP_W + 1) {1'b0}}, {(COMP_W - 1) {1'b1}}};
    localparam signed [R_W-1:0]    COMP_MIN  = ~COMP_MAX;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    // Each helper takes one half of its word
    /* verilator lint_off UNUSEDSIGNAL */
    function [COMP_W-1:0] re_of;
        input [WORD_W-1:0] word;
        begin
            re_of = word[COMP_W-1:0];
        end
    endfunction

    function [COMP_W-1:0] im_of;
        input [WORD_W-1:0] word;
        begin
            im_of = word[WORD_W-1:COMP_W];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Left shift of a coefficient word that keeps both components in range,
    // from the leading zeros of their ones' complement magnitudes and no
    // more than SCALE_TOP
    function [SCALE_W-1:0] coef_scale;
        input [COMP_W-1:0] re;
        input [COMP_W-1:0] im;
        reg     [COMP_W-2:0] bits;
        reg                  found;
        integer              j;
        begin
            bits       = (re[COMP_W-2:0] ^ {(COMP_W - 1) {re[COMP_W-1]}}) |
                         (im[COMP_W-2:0] ^ {(COMP_W - 1) {im[COMP_W-1]}});
            coef_scale = SCALE_TOP;
            found = 1'b0;
            for (j = 0; j < SCALE_TOP; j = j + 1) begin
                if (!found && bits[COMP_W-2-j]) begin
                    coef_scale = j[SCALE_W-1:0];
                    found      = 1'b1;
                end
            end
        end
    endfunction

    // Coefficient rounded half up to 22 bits, clipped to the symmetric range
    /* verilator lint_off UNUSEDSIGNAL */
    function signed [H_W-1:0] coef_round;
        input signed [COMP_W-1:0] value;
        reg signed [  COEF_W:0] halves;
        reg signed [COEF_W-1:0] rounded;
        begin
            halves  = {value[COMP_W-1], value[COMP_W-1:COEF_DROP-1]} + {{COEF_W{1'b0}}, 1'b1};
            rounded = halves[COEF_W:1];
            if (rounded > COEF_MAX) coef_round = COEF_MAX[H_W-1:0];
            else if (rounded < COEF_MIN) coef_round = COEF_MIN[H_W-1:0];
            else coef_round = rounded[H_W-1:0];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Rounded output component and its overflow flag
    function [COMP_W:0] round_out;
        input signed [R_W-1:0] value;
        input [SHIFT_W-1:0] shift;
        reg signed [R_W-1:0] shifted;
        begin
            shifted = value >>> (FRAC + shift);
            if (shifted > COMP_MAX) round_out = {1'b1, COMP_MAX[COMP_W-1:0]};
            else if (shifted < COMP_MIN) round_out = {1'b1, COMP_MIN[COMP_W-1:0]};
            else round_out = {1'b0, shifted[COMP_W-1:0]};
        end
    endfunction

    // Ones' complement magnitude of the top 24 bits, an upper bound on
    // |x| / 2^EXTRA_W - 1, so the block shift limits hold in those units
    /* verilator lint_off UNUSEDSIGNAL */
    function [MAG_W-1:0] magnitude;
        input [COMP_W-1:0] value;
        begin
            magnitude = value[COMP_W-2:EXTRA_W] ^ {MAG_W{value[COMP_W-1]}};
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    function [MAG_W-1:0] larger;
        input [MAG_W-1:0] first;
        input [MAG_W-1:0] second;
        begin
            larger = (first > second) ? first : second;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Valid and address pipeline
    // ------------------------------------------------------------------------
    reg     [DELAY-1:0] valid_reg;
    reg     [TAG_W-1:0] tag_reg        [0:DELAY-1];
    reg                 pair_valid_reg;
    reg                 top_valid_reg;
    integer             stage;

    always @(posedge clk) begin
        if (!rst_n || i_flush) begin
            valid_reg      <= {DELAY{1'b0}};
            pair_valid_reg <= 1'b0;
            top_valid_reg  <= 1'b0;
        end else begin
            valid_reg      <= {valid_reg[DELAY-2:0], i_valid};
            pair_valid_reg <= valid_reg[DELAY-1];
            top_valid_reg  <= pair_valid_reg;
        end
    end

    always @(posedge clk) begin
        tag_reg[0] <= {i_parity, i_addr};
        for (stage = 1; stage < DELAY; stage = stage + 1) begin
            tag_reg[stage] <= tag_reg[stage-1];
        end
    end

    assign o_busy = (valid_reg != {DELAY{1'b0}}) || pair_valid_reg || top_valid_reg;

    // ------------------------------------------------------------------------
    // Stage 1: word order, zero fill and normalization
    // ------------------------------------------------------------------------
    wire [WORD_W-1:0] src_word0 = i_parity ? i_src_data1 : i_src_data0;
    wire [WORD_W-1:0] src_word1 = i_parity ? i_src_data0 : i_src_data1;
    wire [WORD_W-1:0] coef_word0 = i_parity ? i_coef_data1 : i_coef_data0;
    wire [WORD_W-1:0] coef_word1 = i_parity ? i_coef_data0 : i_coef_data1;

    wire [WORD_W-1:0] word0 = i_stream ? i_stream_data[WORD_W-1:0] : (i_zero0 ? {WORD_W{1'b0}} : src_word0);
    wire [WORD_W-1:0] word1 = i_stream ? i_stream_data[2*WORD_W-1:WORD_W] : (i_zero1 ? {WORD_W{1'b0}} : src_word1);

    reg signed [COMP_W-1:0] in_a_re_reg;
    reg signed [COMP_W-1:0] in_a_im_reg;
    reg signed [COMP_W-1:0] in_b_re_reg;
    reg signed [COMP_W-1:0] in_b_im_reg;
    reg signed [COMP_W-1:0] in_h0_re_reg;
    reg signed [COMP_W-1:0] in_h0_im_reg;
    reg signed [COMP_W-1:0] in_h1_re_reg;
    reg signed [COMP_W-1:0] in_h1_im_reg;

    always @(posedge clk) begin
        in_a_re_reg  <= re_of(word0) << i_norm;
        in_a_im_reg  <= im_of(word0) << i_norm;
        in_b_re_reg  <= re_of(word1) << i_norm;
        in_b_im_reg  <= im_of(word1) << i_norm;
        in_h0_re_reg <= re_of(coef_word0) << i_norm_coef;
        in_h0_im_reg <= im_of(coef_word0) << i_norm_coef;
        in_h1_re_reg <= re_of(coef_word1) << i_norm_coef;
        in_h1_im_reg <= im_of(coef_word1) << i_norm_coef;
    end

    // ------------------------------------------------------------------------
    // Stage 2: sum and difference, coefficient scale
    // ------------------------------------------------------------------------
    wire signed [  SUM_W-1:0] in_a_re = {in_a_re_reg[COMP_W-1], in_a_re_reg};
    wire signed [  SUM_W-1:0] in_a_im = {in_a_im_reg[COMP_W-1], in_a_im_reg};
    wire signed [  SUM_W-1:0] in_b_re = {in_b_re_reg[COMP_W-1], in_b_re_reg};
    wire signed [  SUM_W-1:0] in_b_im = {in_b_im_reg[COMP_W-1], in_b_im_reg};

    // Each coefficient word is scaled to its own 22 bits, so that the small
    // bins of a kernel transform with a few large ones keep their precision.
    // The products are scaled back in stage 7.
    wire        [SCALE_W-1:0] scale0 = coef_scale(in_h0_re_reg, in_h0_im_reg);
    wire        [SCALE_W-1:0] scale1 = coef_scale(in_h1_re_reg, in_h1_im_reg);

    reg signed  [  SUM_W-1:0] pre_s_re_reg;
    reg signed  [  SUM_W-1:0] pre_s_im_reg;
    reg signed  [  SUM_W-1:0] pre_x_re_reg;
    reg signed  [  SUM_W-1:0] pre_x_im_reg;
    reg signed  [  SUM_W-1:0] pre_a_re_reg;
    reg signed  [  SUM_W-1:0] pre_a_im_reg;
    reg signed  [ COMP_W-1:0] pre_h0_re_reg;
    reg signed  [ COMP_W-1:0] pre_h0_im_reg;
    reg signed  [ COMP_W-1:0] pre_h1_re_reg;
    reg signed  [ COMP_W-1:0] pre_h1_im_reg;
    reg         [SCALE_W-1:0] pre_scale0_reg;
    reg         [SCALE_W-1:0] pre_scale1_reg;

    always @(posedge clk) begin
        pre_s_re_reg   <= in_a_re + in_b_re;
        pre_s_im_reg   <= in_a_im + in_b_im;
        pre_x_re_reg   <= i_forward ? in_a_re - in_b_re : in_b_re;
        pre_x_im_reg   <= i_forward ? in_a_im - in_b_im : in_b_im;
        pre_a_re_reg   <= in_a_re;
        pre_a_im_reg   <= in_a_im;
        pre_h0_re_reg  <= in_h0_re_reg <<< scale0;
        pre_h0_im_reg  <= in_h0_im_reg <<< scale0;
        pre_h1_re_reg  <= in_h1_re_reg <<< scale1;
        pre_h1_im_reg  <= in_h1_im_reg <<< scale1;
        pre_scale0_reg <= scale0;
        pre_scale1_reg <= scale1;
    end

    // ------------------------------------------------------------------------
    // Stage 3: 22-bit coefficients
    // ------------------------------------------------------------------------
    // The multipliers register their operands, these coefficients among them
    wire signed [    H_W-1:0] coef_h0_re = coef_round(pre_h0_re_reg);
    wire signed [    H_W-1:0] coef_h0_im = coef_round(pre_h0_im_reg);
    wire signed [    H_W-1:0] coef_h1_re = coef_round(pre_h1_re_reg);
    wire signed [    H_W-1:0] coef_h1_im = coef_round(pre_h1_im_reg);

    reg signed  [  SUM_W-1:0] mul_s_re_reg;
    reg signed  [  SUM_W-1:0] mul_s_im_reg;
    reg signed  [  SUM_W-1:0] mul_a_re_reg;
    reg signed  [  SUM_W-1:0] mul_a_im_reg;
    reg         [SCALE_W-1:0] mul_scale0_reg;
    reg         [SCALE_W-1:0] mul_scale1_reg;

    always @(posedge clk) begin
        mul_s_re_reg   <= pre_s_re_reg;
        mul_s_im_reg   <= pre_s_im_reg;
        mul_a_re_reg   <= pre_a_re_reg;
        mul_a_im_reg   <= pre_a_im_reg;
        mul_scale0_reg <= pre_scale0_reg;
        mul_scale1_reg <= pre_scale1_reg;
    end

    // ------------------------------------------------------------------------
    // Stages 3 to 6: complex products
    // ------------------------------------------------------------------------
    // The butterfly multiplier takes the twiddle, or H of the second word in
    // the product stage. The second multiplier forms Y x H of the first word.
    // Both are laid out as blocks, so each takes its operands one stage
    // ahead of its product into registers of its own.
    wire signed [T_W-1:0] twiddle_re;
    wire signed [T_W-1:0] twiddle_im;
    wire signed [T_W-1:0] coef_re;
    wire signed [T_W-1:0] coef_im;

    tnx_dtf_twiddle_mul u_twiddle_mul (
        .clk        (clk),
        .i_x_re     (pre_x_re_reg),
        .i_x_im     (pre_x_im_reg),
        .i_h_re     (coef_h1_re),
        .i_h_im     (coef_h1_im),
        .i_cos      (i_cos),
        .i_sin      (i_sin),
        .i_product  (i_product),
        .i_conjugate(i_forward),
        .o_re       (twiddle_re),
        .o_im       (twiddle_im)
    );

    // Y enters the second multiplier at its top 24 bits, enough for the product
    tnx_dtf_product_mul u_product_mul (
        .clk   (clk),
        .i_y_re(pre_a_re_reg[SUM_W-1:EXTRA_W]),
        .i_y_im(pre_a_im_reg[SUM_W-1:EXTRA_W]),
        .i_h_re(coef_h0_re),
        .i_h_im(coef_h0_im),
        .o_re  (coef_re),
        .o_im  (coef_im)
    );

    reg signed [SUM_W-1:0] side_s_re_reg[0:2];
    reg signed [SUM_W-1:0] side_s_im_reg[0:2];
    reg signed [SUM_W-1:0] side_a_re_reg[0:2];
    reg signed [SUM_W-1:0] side_a_im_reg[0:2];
    reg [SCALE_W-1:0] side_scale0_reg[0:2];
    reg [SCALE_W-1:0] side_scale1_reg[0:2];

    always @(posedge clk) begin
        side_s_re_reg[0]   <= mul_s_re_reg;
        side_s_im_reg[0]   <= mul_s_im_reg;
        side_a_re_reg[0]   <= mul_a_re_reg;
        side_a_im_reg[0]   <= mul_a_im_reg;
        side_scale0_reg[0] <= mul_scale0_reg;
        side_scale1_reg[0] <= mul_scale1_reg;
        for (stage = 1; stage < 3; stage = stage + 1) begin
            side_s_re_reg[stage]   <= side_s_re_reg[stage-1];
            side_s_im_reg[stage]   <= side_s_im_reg[stage-1];
            side_a_re_reg[stage]   <= side_a_re_reg[stage-1];
            side_a_im_reg[stage]   <= side_a_im_reg[stage-1];
            side_scale0_reg[stage] <= side_scale0_reg[stage-1];
            side_scale1_reg[stage] <= side_scale1_reg[stage-1];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 7: coefficient scale
    // ------------------------------------------------------------------------
    // Coefficient products are shifted back by the scale of their word
    // and the one bit that H holds above the twiddles
    wire        [SCALE_W:0] back0 = {1'b0, side_scale0_reg[2]} + COEF_SHIFT;
    wire        [SCALE_W:0] back1 = {1'b0, side_scale1_reg[2]} + COEF_SHIFT;

    wire signed [  T_W-1:0] coef_re_scaled = coef_re >>> back0;
    wire signed [  T_W-1:0] coef_im_scaled = coef_im >>> back0;
    wire signed [  T_W-1:0] twiddle_re_scaled = i_product ? (twiddle_re >>> back1) : twiddle_re;
    wire signed [  T_W-1:0] twiddle_im_scaled = i_product ? (twiddle_im >>> back1) : twiddle_im;

    wire signed [  V_W-1:0] side_a_re = {{(V_W - SUM_W) {side_a_re_reg[2][SUM_W-1]}}, side_a_re_reg[2]};
    wire signed [  V_W-1:0] side_a_im = {{(V_W - SUM_W) {side_a_im_reg[2][SUM_W-1]}}, side_a_im_reg[2]};
    wire signed [  V_W-1:0] coef_re_wide = {coef_re_scaled[T_W-1], coef_re_scaled};
    wire signed [  V_W-1:0] coef_im_wide = {coef_im_scaled[T_W-1], coef_im_scaled};
    wire signed [  V_W-1:0] twiddle_re_wide = {twiddle_re_scaled[T_W-1], twiddle_re_scaled};
    wire signed [  V_W-1:0] twiddle_im_wide = {twiddle_im_scaled[T_W-1], twiddle_im_scaled};

    reg signed  [  V_W-1:0] cor_t_re_reg;
    reg signed  [  V_W-1:0] cor_t_im_reg;
    reg signed  [  V_W-1:0] cor_p_re_reg;
    reg signed  [  V_W-1:0] cor_p_im_reg;
    reg signed  [SUM_W-1:0] cor_s_re_reg;
    reg signed  [SUM_W-1:0] cor_s_im_reg;

    always @(posedge clk) begin
        cor_t_re_reg <= twiddle_re_wide;
        cor_t_im_reg <= twiddle_im_wide;
        cor_p_re_reg <= i_product ? coef_re_wide : (side_a_re <<< FRAC);
        cor_p_im_reg <= i_product ? coef_im_wide : (side_a_im <<< FRAC);
        cor_s_re_reg <= side_s_re_reg[2];
        cor_s_im_reg <= side_s_im_reg[2];
    end

    // ------------------------------------------------------------------------
    // Stage 8: butterfly sums
    // ------------------------------------------------------------------------
    wire signed [V_W-1:0] cor_s_re = {{(V_W - SUM_W) {cor_s_re_reg[SUM_W-1]}}, cor_s_re_reg};
    wire signed [V_W-1:0] cor_s_im = {{(V_W - SUM_W) {cor_s_im_reg[SUM_W-1]}}, cor_s_im_reg};

    reg signed  [V_W-1:0] sum0_re_reg;
    reg signed  [V_W-1:0] sum0_im_reg;
    reg signed  [V_W-1:0] sum1_re_reg;
    reg signed  [V_W-1:0] sum1_im_reg;

    always @(posedge clk) begin
        if (i_forward) begin
            sum0_re_reg <= cor_s_re <<< FRAC;
            sum0_im_reg <= cor_s_im <<< FRAC;
            sum1_re_reg <= cor_t_re_reg;
            sum1_im_reg <= cor_t_im_reg;
        end else begin
            sum0_re_reg <= cor_p_re_reg + cor_t_re_reg;
            sum0_im_reg <= cor_p_im_reg + cor_t_im_reg;
            sum1_re_reg <= cor_p_re_reg - cor_t_re_reg;
            sum1_im_reg <= cor_p_im_reg - cor_t_im_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 9: rounding offset
    // ------------------------------------------------------------------------
    wire signed [R_W-1:0] half = {{(R_W - 1) {1'b0}}, 1'b1} <<< (FRAC - 1 + i_shift);

    wire signed [R_W-1:0] sum0_re = {sum0_re_reg[V_W-1], sum0_re_reg};
    wire signed [R_W-1:0] sum0_im = {sum0_im_reg[V_W-1], sum0_im_reg};
    wire signed [R_W-1:0] sum1_re = {sum1_re_reg[V_W-1], sum1_re_reg};
    wire signed [R_W-1:0] sum1_im = {sum1_im_reg[V_W-1], sum1_im_reg};

    reg signed  [R_W-1:0] rnd0_re_reg;
    reg signed  [R_W-1:0] rnd0_im_reg;
    reg signed  [R_W-1:0] rnd1_re_reg;
    reg signed  [R_W-1:0] rnd1_im_reg;

    always @(posedge clk) begin
        rnd0_re_reg <= sum0_re + half;
        rnd0_im_reg <= sum0_im + half;
        rnd1_re_reg <= sum1_re + half;
        rnd1_im_reg <= sum1_im + half;
    end

    // ------------------------------------------------------------------------
    // Stage 10: block shift, clip and bank order
    // ------------------------------------------------------------------------
    wire [COMP_W:0] out0_re = round_out(rnd0_re_reg, i_shift);
    wire [COMP_W:0] out0_im = round_out(rnd0_im_reg, i_shift);
    wire [COMP_W:0] out1_re = round_out(rnd1_re_reg, i_shift);
    wire [COMP_W:0] out1_im = round_out(rnd1_im_reg, i_shift);

    wire [WORD_W-1:0] out_word0 = {out0_im[COMP_W-1:0], out0_re[COMP_W-1:0]};
    wire [WORD_W-1:0] out_word1 = {out1_im[COMP_W-1:0], out1_re[COMP_W-1:0]};
    wire out_clipped = out0_re[COMP_W] || out0_im[COMP_W] || out1_re[COMP_W] || out1_im[COMP_W];

    wire out_parity = tag_reg[DELAY-2][ADDR_W-1];
    wire [ADDR_W-2:0] out_addr0 = tag_reg[DELAY-2][ADDR_W-2:0];
    wire [ADDR_W-2:0] out_addr1 = out_addr0 | i_span;

    reg [WORD_W-1:0] wr_data0_reg;
    reg [WORD_W-1:0] wr_data1_reg;
    reg [ADDR_W-2:0] wr_addr0_reg;
    reg [ADDR_W-2:0] wr_addr1_reg;
    reg wr_clipped_reg;

    always @(posedge clk) begin
        wr_data0_reg   <= out_parity ? out_word1 : out_word0;
        wr_data1_reg   <= out_parity ? out_word0 : out_word1;
        wr_addr0_reg   <= out_parity ? out_addr1 : out_addr0;
        wr_addr1_reg   <= out_parity ? out_addr0 : out_addr1;
        wr_clipped_reg <= out_clipped;
    end

    assign o_write_valid = valid_reg[DELAY-1];
    assign o_write_addr0 = wr_addr0_reg;
    assign o_write_addr1 = wr_addr1_reg;
    assign o_write_data0 = wr_data0_reg;
    assign o_write_data1 = wr_data1_reg;
    assign o_saturated   = valid_reg[DELAY-1] && wr_clipped_reg;

    // ------------------------------------------------------------------------
    // Largest component of the stage
    // ------------------------------------------------------------------------
    reg [MAG_W-1:0] pair0_reg;
    reg [MAG_W-1:0] pair1_reg;
    reg [MAG_W-1:0] top_reg;
    reg [MAG_W-1:0] max_reg;

    always @(posedge clk) begin
        pair0_reg <= larger(magnitude(re_of(wr_data0_reg)), magnitude(im_of(wr_data0_reg)));
        pair1_reg <= larger(magnitude(re_of(wr_data1_reg)), magnitude(im_of(wr_data1_reg)));
        top_reg   <= larger(pair0_reg, pair1_reg);
    end

    always @(posedge clk) begin
        if (!rst_n || i_flush || i_max_clear) begin
            max_reg <= {MAG_W{1'b0}};
        end else if (top_valid_reg) begin
            max_reg <= larger(max_reg, top_reg);
        end
    end

    assign o_max = max_reg;

endmodule
