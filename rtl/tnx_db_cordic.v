// ============================================================================
// tnx_db_cordic.v
// Mantissa normalization and vectoring CORDIC
// ============================================================================

`include "tnx_defs.vh"

module tnx_db_cordic #(
    parameter EXP_W   = 9,
    parameter MAG_W   = 29,
    parameter ANGLE_W = 24
) (
    input wire clk,
    input wire rst_n,

    input wire                  i_valid,
    input wire                  i_den,
    input wire [`TNX_BFP_W-1:0] i_value,

    output wire                      o_valid,
    output wire                      o_den,
    output wire                      o_zero,
    output wire        [  MAG_W-1:0] o_magnitude,
    output wire        [ANGLE_W-1:0] o_angle,
    output wire signed [  EXP_W-1:0] o_exp
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam MANT_W = `TNX_BFP_MANT_W;
    localparam WORK_W = MAG_W + 1;
    localparam GUARD_W = WORK_W - MANT_W - 2;
    localparam STEPS = 18;
    localparam SHIFT_W = 5;

    // ------------------------------------------------------------------------
    // Redundant sign bits of a 24-bit mantissa
    // ------------------------------------------------------------------------
    // A sentinel one below bit 0 caps the count at 23 for 0 and -1.
    function [SHIFT_W-1:0] sign_run;
        input [MANT_W-1:0] value;
        reg     [MANT_W-1:0] diff;
        reg     [       7:0] group;
        reg     [       1:0] group_index;
        reg     [       2:0] bit_index;
        reg                  found;
        integer              j;
        integer              k;
        begin
            diff        = {value[MANT_W-2:0] ^ {(MANT_W - 1) {value[MANT_W-1]}}, 1'b1};
            group_index = 2'd2;
            found       = 1'b0;
            for (j = 0; j < 3; j = j + 1) begin
                if (!found && (diff[MANT_W-1-8*j-:8] != 8'd0)) begin
                    group_index = j[1:0];
                    found       = 1'b1;
                end
            end
            group     = diff[MANT_W-1-8*group_index-:8];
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
    wire signed [ MANT_W-1:0] in_re = i_value[`TNX_BFP_RE];
    wire signed [ MANT_W-1:0] in_im = i_value[`TNX_BFP_IM];
    wire signed [        7:0] in_exp = i_value[`TNX_BFP_EXP];
    wire        [SHIFT_W-1:0] run_re = sign_run(in_re);
    wire        [SHIFT_W-1:0] run_im = sign_run(in_im);

    reg                       count_valid_reg;
    reg                       count_den_reg;
    reg                       count_zero_reg;
    reg signed  [ MANT_W-1:0] count_re_reg;
    reg signed  [ MANT_W-1:0] count_im_reg;
    reg signed  [        7:0] count_exp_reg;
    reg         [SHIFT_W-1:0] count_shift_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            count_valid_reg <= 1'b0;
        end else begin
            count_valid_reg <= i_valid;
        end
    end

    always @(posedge clk) begin
        count_den_reg   <= i_den;
        count_zero_reg  <= (in_re == {MANT_W{1'b0}}) && (in_im == {MANT_W{1'b0}});
        count_re_reg    <= in_re;
        count_im_reg    <= in_im;
        count_exp_reg   <= in_exp;
        count_shift_reg <= (run_re < run_im) ? run_re : run_im;
    end

    // ------------------------------------------------------------------------
    // Stage 2: normalize
    // ------------------------------------------------------------------------
    reg                     norm_valid_reg;
    reg                     norm_den_reg;
    reg                     norm_zero_reg;
    reg signed [MANT_W-1:0] norm_re_reg;
    reg signed [MANT_W-1:0] norm_im_reg;
    reg signed [ EXP_W-1:0] norm_exp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            norm_valid_reg <= 1'b0;
        end else begin
            norm_valid_reg <= count_valid_reg;
        end
    end

    always @(posedge clk) begin
        norm_den_reg <= count_den_reg;
        norm_zero_reg <= count_zero_reg;
        norm_re_reg <= count_re_reg <<< count_shift_reg;
        norm_im_reg <= count_im_reg <<< count_shift_reg;
        norm_exp_reg  <= {count_exp_reg[7], count_exp_reg} - {{(EXP_W - SHIFT_W) {1'b0}}, count_shift_reg};
    end

    // ------------------------------------------------------------------------
    // Stage 3: fold into the right half plane
    // ------------------------------------------------------------------------
    wire signed [ WORK_W-1:0] wide_re = {{2{norm_re_reg[MANT_W-1]}}, norm_re_reg, {GUARD_W{1'b0}}};
    wire signed [ WORK_W-1:0] wide_im = {{2{norm_im_reg[MANT_W-1]}}, norm_im_reg, {GUARD_W{1'b0}}};

    reg                       fold_valid_reg;
    reg                       fold_den_reg;
    reg                       fold_zero_reg;
    reg signed  [  EXP_W-1:0] fold_exp_reg;
    reg signed  [ WORK_W-1:0] fold_x_reg;
    reg signed  [ WORK_W-1:0] fold_y_reg;
    reg         [ANGLE_W-1:0] fold_z_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            fold_valid_reg <= 1'b0;
        end else begin
            fold_valid_reg <= norm_valid_reg;
        end
    end

    always @(posedge clk) begin
        fold_den_reg  <= norm_den_reg;
        fold_zero_reg <= norm_zero_reg;
        fold_exp_reg  <= norm_exp_reg;
        if (norm_re_reg[MANT_W-1]) begin
            fold_x_reg <= -wide_re;
            fold_y_reg <= -wide_im;
            fold_z_reg <= {1'b1, {(ANGLE_W - 1) {1'b0}}};
        end else begin
            fold_x_reg <= wide_re;
            fold_y_reg <= wide_im;
            fold_z_reg <= {ANGLE_W{1'b0}};
        end
    end

    // ------------------------------------------------------------------------
    // Vectoring iterations
    // ------------------------------------------------------------------------
    genvar i;
    generate
        for (i = 0; i < STEPS; i = i + 1) begin : g_step
            wire                      prev_valid;
            wire                      prev_den;
            wire                      prev_zero;
            wire signed [  EXP_W-1:0] prev_exp;
            wire signed [ WORK_W-1:0] prev_x;
            wire signed [ WORK_W-1:0] prev_y;
            wire        [ANGLE_W-1:0] prev_z;
            wire        [ANGLE_W-1:0] step_angle;

            reg                       valid_reg;
            reg                       den_reg;
            reg                       zero_reg;
            reg signed  [  EXP_W-1:0] exp_reg;
            // verilator lint_off UNUSEDSIGNAL
            // The last residual y and the sign of x, never set, are not read.
            reg signed  [ WORK_W-1:0] x_reg;
            reg signed  [ WORK_W-1:0] y_reg;
            // verilator lint_on UNUSEDSIGNAL
            reg         [ANGLE_W-1:0] z_reg;

            if (i == 0) begin : g_first
                assign prev_valid = fold_valid_reg;
                assign prev_den   = fold_den_reg;
                assign prev_zero  = fold_zero_reg;
                assign prev_exp   = fold_exp_reg;
                assign prev_x     = fold_x_reg;
                assign prev_y     = fold_y_reg;
                assign prev_z     = fold_z_reg;
            end else begin : g_next
                assign prev_valid = g_step[i-1].valid_reg;
                assign prev_den   = g_step[i-1].den_reg;
                assign prev_zero  = g_step[i-1].zero_reg;
                assign prev_exp   = g_step[i-1].exp_reg;
                assign prev_x     = g_step[i-1].x_reg;
                assign prev_y     = g_step[i-1].y_reg;
                assign prev_z     = g_step[i-1].z_reg;
            end

            tnx_db_atan_rom u_atan (
                .i_index(i[4:0]),
                .o_angle(step_angle)
            );

            always @(posedge clk) begin
                if (!rst_n) begin
                    valid_reg <= 1'b0;
                end else begin
                    valid_reg <= prev_valid;
                end
            end

            always @(posedge clk) begin
                den_reg  <= prev_den;
                zero_reg <= prev_zero;
                exp_reg  <= prev_exp;
                if (prev_y[WORK_W-1]) begin
                    x_reg <= prev_x - (prev_y >>> i);
                    y_reg <= prev_y + (prev_x >>> i);
                    z_reg <= prev_z - step_angle;
                end else begin
                    x_reg <= prev_x + (prev_y >>> i);
                    y_reg <= prev_y - (prev_x >>> i);
                    z_reg <= prev_z + step_angle;
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign o_valid     = g_step[STEPS-1].valid_reg;
    assign o_den       = g_step[STEPS-1].den_reg;
    assign o_zero      = g_step[STEPS-1].zero_reg;
    assign o_magnitude = g_step[STEPS-1].x_reg[MAG_W-1:0];
    assign o_angle     = g_step[STEPS-1].z_reg;
    assign o_exp       = g_step[STEPS-1].exp_reg;

endmodule
