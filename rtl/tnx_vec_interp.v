// ============================================================================
// tnx_vec_interp.v
// Term interpolation between grid entries
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_interp #(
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
    input wire [                               3:0] i_mask,

    output wire                  o_busy,
    output wire                  o_valid,
    output wire                  o_write,
    output wire                  o_last,
    output wire [    SLOT_W-1:0] o_slot,
    output wire [           1:0] o_position,
    output wire [`TNX_BFP_W-1:0] o_value
);

    // ------------------------------------------------------------------------
    // Widths and term order
    // ------------------------------------------------------------------------
    localparam TERMS = `TNX_CAL_TERMS;
    localparam TERM_W = `TNX_CAL_TERM_W;
    localparam STORE_W = 16;
    localparam TEXP_W = 6;
    localparam RUN_W = 4;
    localparam LEAD_W = TEXP_W + 1;

    // With both terms normalized, twelve guard bits keep the smaller term
    // exact up to a gap of 12. A larger gap leaves it below 2^-11 of its
    // neighbour, too small to cancel the neighbour's share of at least 1/256,
    // so the bits it loses stay below 1e-5 of the result.
    localparam GUARD_W = 12;
    localparam WIDE_W = STORE_W + GUARD_W;
    localparam FRAC_W = 8;
    localparam SUM_W = WIDE_W + FRAC_W;
    localparam EXP_W = 8;
    localparam SHIFT_W = 5;
    localparam TAG_W = SLOT_W + 4;

    // Positions 0, 1 and 2 of a return-loss point hold E_D, E_T and E_S,
    // in the order in which the correction needs them. A NEXT point puts
    // N_p at position p.
    localparam [2:0] TERM_ED = 3'd0;
    localparam [2:0] TERM_ES = 3'd1;
    localparam [2:0] TERM_ET = 3'd2;
    localparam [2:0] TERM_N0 = 3'd3;

    localparam integer RUN_TOP = STORE_W - 1;
    localparam [RUN_W-1:0] RUN_MAX = RUN_TOP[RUN_W-1:0];
    localparam [SHIFT_W-1:0] SHIFT_MAX = WIDE_W;
    localparam [EXP_W-1:0] EXP_OFFSET = GUARD_W + FRAC_W;

    // ------------------------------------------------------------------------
    // Hold and serialize positions 0 to 3
    // ------------------------------------------------------------------------
    reg                     busy_reg;
    reg  [             1:0] position_reg;
    reg  [TERMS*TERM_W-1:0] low_reg;
    reg  [TERMS*TERM_W-1:0] high_reg;
    reg  [      FRAC_W-1:0] frac_reg;
    reg  [      SLOT_W-1:0] slot_reg;
    reg                     rl_reg;
    reg  [             3:0] mask_reg;

    wire                    position_last = (position_reg == 2'd3);

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg     <= 1'b0;
            position_reg <= 2'd0;
        end else if (i_valid) begin
            busy_reg     <= 1'b1;
            position_reg <= 2'd0;
        end else if (busy_reg) begin
            busy_reg     <= !position_last;
            position_reg <= position_reg + 2'd1;
        end
    end

    always @(posedge clk) begin
        if (i_valid) begin
            low_reg  <= i_low;
            high_reg <= i_high;
            frac_reg <= i_frac;
            slot_reg <= i_slot;
            rl_reg   <= i_rl;
            mask_reg <= i_mask;
        end
    end

    reg [2:0] term_index;
    reg       term_used;

    always @(*) begin
        if (rl_reg) begin
            case (position_reg)
                2'd0:    term_index = TERM_ED;
                2'd1:    term_index = TERM_ET;
                default: term_index = TERM_ES;
            endcase
            term_used = !position_last;
        end else begin
            term_index = TERM_N0 + {1'b0, position_reg};
            term_used  = mask_reg[position_reg];
        end
    end

    wire [TERM_W-1:0] word_low = low_reg[term_index*TERM_W+:TERM_W];
    wire [TERM_W-1:0] word_high = high_reg[term_index*TERM_W+:TERM_W];
    wire [ TAG_W-1:0] issue_tag = {slot_reg, position_reg, term_used, position_last};

    assign o_busy = busy_reg;

    // ------------------------------------------------------------------------
    // Stage 1: redundant sign bits of each term
    // ------------------------------------------------------------------------
    // Zero and minus one give STORE_W - 1.
    function [RUN_W-1:0] sign_run;
        input [STORE_W-1:0] value;
        reg     [STORE_W-2:0] diff;
        integer               j;
        begin
            diff     = value[STORE_W-2:0] ^ {(STORE_W - 1) {value[STORE_W-1]}};
            sign_run = RUN_MAX;
            for (j = 0; j < STORE_W - 1; j = j + 1) begin
                if (diff[j]) begin
                    sign_run = RUN_MAX - 1'b1 - j[RUN_W-1:0];
                end
            end
        end
    endfunction

    function [RUN_W-1:0] pair_run;
        input [STORE_W-1:0] re;
        input [STORE_W-1:0] im;
        reg [RUN_W-1:0] run_re;
        reg [RUN_W-1:0] run_im;
        begin
            run_re   = sign_run(re);
            run_im   = sign_run(im);
            pair_run = (run_re < run_im) ? run_re : run_im;
        end
    endfunction

    wire [STORE_W-1:0] low_re = word_low[0+:STORE_W];
    wire [STORE_W-1:0] low_im = word_low[STORE_W+:STORE_W];
    wire [STORE_W-1:0] high_re = word_high[0+:STORE_W];
    wire [STORE_W-1:0] high_im = word_high[STORE_W+:STORE_W];

    reg                count_valid_reg;
    reg  [  TAG_W-1:0] count_tag_reg;
    reg  [STORE_W-1:0] count_low_re_reg;
    reg  [STORE_W-1:0] count_low_im_reg;
    reg  [STORE_W-1:0] count_high_re_reg;
    reg  [STORE_W-1:0] count_high_im_reg;
    reg  [ TEXP_W-1:0] count_exp_low_reg;
    reg  [ TEXP_W-1:0] count_exp_high_reg;
    reg  [  RUN_W-1:0] count_run_low_reg;
    reg  [  RUN_W-1:0] count_run_high_reg;
    reg                count_zero_low_reg;
    reg                count_zero_high_reg;
    reg  [ FRAC_W-1:0] count_frac_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            count_valid_reg <= 1'b0;
        end else begin
            count_valid_reg <= busy_reg;
        end
    end

    always @(posedge clk) begin
        count_tag_reg       <= issue_tag;
        count_low_re_reg    <= low_re;
        count_low_im_reg    <= low_im;
        count_high_re_reg   <= high_re;
        count_high_im_reg   <= high_im;
        count_exp_low_reg   <= word_low[TERM_W-1-:TEXP_W];
        count_exp_high_reg  <= word_high[TERM_W-1-:TEXP_W];
        count_run_low_reg   <= pair_run(low_re, low_im);
        count_run_high_reg  <= pair_run(high_re, high_im);
        count_zero_low_reg  <= (low_re == {STORE_W{1'b0}}) && (low_im == {STORE_W{1'b0}});
        count_zero_high_reg <= (high_re == {STORE_W{1'b0}}) && (high_im == {STORE_W{1'b0}});
        count_frac_reg      <= frac_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 2: normalize both terms, common exponent
    // ------------------------------------------------------------------------
    // The format does not require normalized mantissas, so the exponents are
    // compared after normalization. A zero term never sets the exponent,
    // whatever its stored exponent, because it would push its neighbour out
    // of range.
    wire signed [LEAD_W-1:0] lead_low = {
        count_exp_low_reg[TEXP_W-1], count_exp_low_reg
    } - {{(LEAD_W - RUN_W) {1'b0}}, count_run_low_reg};
    wire signed [LEAD_W-1:0] lead_high = {
        count_exp_high_reg[TEXP_W-1], count_exp_high_reg
    } - {{(LEAD_W - RUN_W) {1'b0}}, count_run_high_reg};
    wire signed [LEAD_W:0] lead_diff = {lead_low[LEAD_W-1], lead_low} - {lead_high[LEAD_W-1], lead_high};
    wire signed [LEAD_W:0] lead_diff_neg = {lead_high[LEAD_W-1], lead_high} - {lead_low[LEAD_W-1], lead_low};
    wire low_leads = count_zero_high_reg || (!count_zero_low_reg && !lead_diff[LEAD_W]);

    function [SHIFT_W-1:0] shift_cap;
        input [LEAD_W:0] gap;
        begin
            shift_cap = (gap > {{(LEAD_W + 1 - SHIFT_W) {1'b0}}, SHIFT_MAX}) ? SHIFT_MAX : gap[SHIFT_W-1:0];
        end
    endfunction

    reg               align_valid_reg;
    reg [  TAG_W-1:0] align_tag_reg;
    reg [ WIDE_W-1:0] align_low_re_reg;
    reg [ WIDE_W-1:0] align_low_im_reg;
    reg [ WIDE_W-1:0] align_high_re_reg;
    reg [ WIDE_W-1:0] align_high_im_reg;
    reg [SHIFT_W-1:0] align_gap_low_reg;
    reg [SHIFT_W-1:0] align_gap_high_reg;
    reg [ LEAD_W-1:0] align_exp_reg;
    reg [ FRAC_W-1:0] align_frac_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            align_valid_reg <= 1'b0;
        end else begin
            align_valid_reg <= count_valid_reg;
        end
    end

    always @(posedge clk) begin
        align_tag_reg     <= count_tag_reg;
        align_low_re_reg  <= {count_low_re_reg << count_run_low_reg, {GUARD_W{1'b0}}};
        align_low_im_reg  <= {count_low_im_reg << count_run_low_reg, {GUARD_W{1'b0}}};
        align_high_re_reg <= {count_high_re_reg << count_run_high_reg, {GUARD_W{1'b0}}};
        align_high_im_reg <= {count_high_im_reg << count_run_high_reg, {GUARD_W{1'b0}}};
        align_frac_reg    <= count_frac_reg;
        if (low_leads) begin
            align_exp_reg      <= lead_low;
            align_gap_low_reg  <= {SHIFT_W{1'b0}};
            align_gap_high_reg <= shift_cap(lead_diff);
        end else begin
            align_exp_reg      <= lead_high;
            align_gap_low_reg  <= shift_cap(lead_diff_neg);
            align_gap_high_reg <= {SHIFT_W{1'b0}};
        end
    end

    // ------------------------------------------------------------------------
    // Stage 3: align the smaller term
    // ------------------------------------------------------------------------
    reg              fine_valid_reg;
    reg [ TAG_W-1:0] fine_tag_reg;
    reg [WIDE_W-1:0] fine_low_re_reg;
    reg [WIDE_W-1:0] fine_low_im_reg;
    reg [WIDE_W-1:0] fine_high_re_reg;
    reg [WIDE_W-1:0] fine_high_im_reg;
    reg [LEAD_W-1:0] fine_exp_reg;
    reg [FRAC_W-1:0] fine_frac_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            fine_valid_reg <= 1'b0;
        end else begin
            fine_valid_reg <= align_valid_reg;
        end
    end

    always @(posedge clk) begin
        fine_tag_reg     <= align_tag_reg;
        fine_low_re_reg  <= $signed(align_low_re_reg) >>> align_gap_low_reg;
        fine_low_im_reg  <= $signed(align_low_im_reg) >>> align_gap_low_reg;
        fine_high_re_reg <= $signed(align_high_re_reg) >>> align_gap_high_reg;
        fine_high_im_reg <= $signed(align_high_im_reg) >>> align_gap_high_reg;
        fine_exp_reg     <= align_exp_reg;
        fine_frac_reg    <= align_frac_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: slope
    // ------------------------------------------------------------------------
    reg              slope_valid_reg;
    reg [ TAG_W-1:0] slope_tag_reg;
    reg [WIDE_W-1:0] slope_base_re_reg;
    reg [WIDE_W-1:0] slope_base_im_reg;
    reg [  WIDE_W:0] slope_re_reg;
    reg [  WIDE_W:0] slope_im_reg;
    reg [LEAD_W-1:0] slope_exp_reg;
    reg [FRAC_W-1:0] slope_frac_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            slope_valid_reg <= 1'b0;
        end else begin
            slope_valid_reg <= fine_valid_reg;
        end
    end

    always @(posedge clk) begin
        slope_tag_reg <= fine_tag_reg;
        slope_base_re_reg <= fine_low_re_reg;
        slope_base_im_reg <= fine_low_im_reg;
        slope_re_reg      <= {fine_high_re_reg[WIDE_W-1], fine_high_re_reg} - {fine_low_re_reg[WIDE_W-1], fine_low_re_reg};
        slope_im_reg      <= {fine_high_im_reg[WIDE_W-1], fine_high_im_reg} - {fine_low_im_reg[WIDE_W-1], fine_low_im_reg};
        slope_exp_reg <= fine_exp_reg;
        slope_frac_reg <= fine_frac_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 5: slope times fraction
    // ------------------------------------------------------------------------
    reg              step_valid_reg;
    reg [ TAG_W-1:0] step_tag_reg;
    reg [WIDE_W-1:0] step_base_re_reg;
    reg [WIDE_W-1:0] step_base_im_reg;
    reg [LEAD_W-1:0] step_exp_reg;

    // verilator lint_off UNUSEDSIGNAL
    // Stage 6 drops the top two product bits.
    reg [ SUM_W+1:0] step_re_reg;
    reg [ SUM_W+1:0] step_im_reg;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        if (!rst_n) begin
            step_valid_reg <= 1'b0;
        end else begin
            step_valid_reg <= slope_valid_reg;
        end
    end

    always @(posedge clk) begin
        step_tag_reg     <= slope_tag_reg;
        step_base_re_reg <= slope_base_re_reg;
        step_base_im_reg <= slope_base_im_reg;
        step_re_reg      <= $signed(slope_re_reg) * $signed({1'b0, slope_frac_reg});
        step_im_reg      <= $signed(slope_im_reg) * $signed({1'b0, slope_frac_reg});
        step_exp_reg     <= slope_exp_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 6: base + step
    // ------------------------------------------------------------------------
    // The base has no bits below the fraction, so only the upper WIDE_W bits
    // are added. The interpolated value lies between the two aligned terms,
    // so it fits in SUM_W bits and the carry out is dropped.
    wire [WIDE_W-1:0] sum_re_high = step_base_re_reg + step_re_reg[FRAC_W+:WIDE_W];
    wire [WIDE_W-1:0] sum_im_high = step_base_im_reg + step_im_reg[FRAC_W+:WIDE_W];

    reg sum_valid_reg;
    reg [TAG_W-1:0] sum_tag_reg;
    reg [SUM_W-1:0] sum_re_reg;
    reg [SUM_W-1:0] sum_im_reg;
    reg [EXP_W-1:0] sum_exp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sum_valid_reg <= 1'b0;
        end else begin
            sum_valid_reg <= step_valid_reg;
        end
    end

    always @(posedge clk) begin
        sum_tag_reg <= step_tag_reg;
        sum_re_reg  <= {sum_re_high, step_re_reg[FRAC_W-1:0]};
        sum_im_reg  <= {sum_im_high, step_im_reg[FRAC_W-1:0]};
        sum_exp_reg <= {{(EXP_W - LEAD_W) {step_exp_reg[LEAD_W-1]}}, step_exp_reg} - EXP_OFFSET;
    end

    // ------------------------------------------------------------------------
    // Stages 7 to 10: normalize
    // ------------------------------------------------------------------------
    wire [`TNX_BFP_MANT_W-1:0] norm_re;
    wire [`TNX_BFP_MANT_W-1:0] norm_im;
    wire [          EXP_W-1:0] norm_exp;
    wire [          TAG_W-1:0] norm_tag;

    // verilator lint_off UNUSEDSIGNAL
    // A zero term is recognized downstream by its zero mantissas.
    wire                       norm_zero;
    // verilator lint_on UNUSEDSIGNAL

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
        .o_valid(o_valid),
        .o_re   (norm_re),
        .o_im   (norm_im),
        .o_exp  (norm_exp),
        .o_zero (norm_zero),
        .o_tag  (norm_tag)
    );

    assign o_slot     = norm_tag[TAG_W-1-:SLOT_W];
    assign o_position = norm_tag[3:2];
    assign o_write    = norm_tag[1];
    assign o_last     = norm_tag[0];
    assign o_value    = {norm_exp, norm_im, norm_re};

endmodule
