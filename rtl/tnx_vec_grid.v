// ============================================================================
// tnx_vec_grid.v
// Calibration grid index and fraction of a tuning word
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_grid #(
    parameter TAG_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                         i_valid,
    input wire [       `TNX_FCW_W-1:0] i_fcw,
    input wire [       `TNX_FCW_W-1:0] i_f0,
    input wire [                 31:0] i_recip_mant,
    input wire [                  5:0] i_recip_shift,
    input wire [`TNX_CAL_POINTS_W-1:0] i_points,
    input wire [            TAG_W-1:0] i_tag,

    output wire             o_valid,
    output wire [      9:0] o_index,
    output wire [      7:0] o_frac,
    output wire             o_clamped,
    output wire [TAG_W-1:0] o_tag
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam FCW_W = `TNX_FCW_W;
    localparam HALF_W = FCW_W / 2;
    localparam DIGIT_W = 16;
    localparam PROD_W = 2 * DIGIT_W;
    localparam PTS_W = `TNX_CAL_POINTS_W;
    localparam INDEX_W = 10;
    localparam FRAC_W = 8;
    localparam POS_W = PTS_W + FRAC_W;

    // x = (delta * m) >> (e + 23) and e is at least 1, so the shift starts
    // at bit 24 of the 80-bit product.
    localparam DROP_W = 24;
    localparam WIN_W = 80 - DROP_W;

    // ------------------------------------------------------------------------
    // Stage 1: low half of delta = FCW - f0
    // ------------------------------------------------------------------------
    reg              low_valid_reg;
    reg [HALF_W-1:0] low_fcw_high_reg;
    reg [HALF_W-1:0] low_f0_high_reg;
    reg [  HALF_W:0] low_diff_reg;
    reg [      31:0] low_mant_reg;
    reg [       5:0] low_shift_reg;
    reg [ PTS_W-1:0] low_last_reg;
    reg [ TAG_W-1:0] low_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            low_valid_reg <= 1'b0;
        end else begin
            low_valid_reg <= i_valid;
        end
    end

    // e = 0 never comes with a valid table, and is treated as 1.
    always @(posedge clk) begin
        low_fcw_high_reg <= i_fcw[FCW_W-1:HALF_W];
        low_f0_high_reg  <= i_f0[FCW_W-1:HALF_W];
        low_diff_reg     <= {1'b0, i_fcw[HALF_W-1:0]} - {1'b0, i_f0[HALF_W-1:0]};
        low_mant_reg     <= i_recip_mant;
        low_shift_reg    <= (i_recip_shift == 6'd0) ? 6'd0 : i_recip_shift - 6'd1;
        low_last_reg     <= i_points - 1'b1;
        low_tag_reg      <= i_tag;
    end

    // ------------------------------------------------------------------------
    // Stage 2: high half and sign
    // ------------------------------------------------------------------------
    wire [HALF_W:0] high_diff = {1'b0, low_fcw_high_reg} - {1'b0, low_f0_high_reg} - {{HALF_W{1'b0}}, low_diff_reg[HALF_W]};

    reg delta_valid_reg;
    reg [FCW_W-1:0] delta_reg;
    reg delta_negative_reg;
    reg [31:0] delta_mant_reg;
    reg [5:0] delta_shift_reg;
    reg [PTS_W-1:0] delta_last_reg;
    reg [TAG_W-1:0] delta_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            delta_valid_reg <= 1'b0;
        end else begin
            delta_valid_reg <= low_valid_reg;
        end
    end

    always @(posedge clk) begin
        delta_reg          <= {high_diff[HALF_W-1:0], low_diff_reg[HALF_W-1:0]};
        delta_negative_reg <= high_diff[HALF_W];
        delta_mant_reg     <= low_mant_reg;
        delta_shift_reg    <= low_shift_reg;
        delta_last_reg     <= low_last_reg;
        delta_tag_reg      <= low_tag_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: six 16x16 partial products
    // ------------------------------------------------------------------------
    wire [DIGIT_W-1:0] d0 = delta_reg[0*DIGIT_W+:DIGIT_W];
    wire [DIGIT_W-1:0] d1 = delta_reg[1*DIGIT_W+:DIGIT_W];
    wire [DIGIT_W-1:0] d2 = delta_reg[2*DIGIT_W+:DIGIT_W];
    wire [DIGIT_W-1:0] m0 = delta_mant_reg[0*DIGIT_W+:DIGIT_W];
    wire [DIGIT_W-1:0] m1 = delta_mant_reg[1*DIGIT_W+:DIGIT_W];

    reg                part_valid_reg;
    reg  [ PROD_W-1:0] part_d0m0_reg;
    reg  [ PROD_W-1:0] part_d0m1_reg;
    reg  [ PROD_W-1:0] part_d1m0_reg;
    reg  [ PROD_W-1:0] part_d1m1_reg;
    reg  [ PROD_W-1:0] part_d2m0_reg;
    reg  [ PROD_W-1:0] part_d2m1_reg;
    reg                part_negative_reg;
    reg  [        5:0] part_shift_reg;
    reg  [  PTS_W-1:0] part_last_reg;
    reg  [  TAG_W-1:0] part_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            part_valid_reg <= 1'b0;
        end else begin
            part_valid_reg <= delta_valid_reg;
        end
    end

    always @(posedge clk) begin
        part_d0m0_reg     <= d0 * m0;
        part_d0m1_reg     <= d0 * m1;
        part_d1m0_reg     <= d1 * m0;
        part_d1m1_reg     <= d1 * m1;
        part_d2m0_reg     <= d2 * m0;
        part_d2m1_reg     <= d2 * m1;
        part_negative_reg <= delta_negative_reg;
        part_shift_reg    <= delta_shift_reg;
        part_last_reg     <= delta_last_reg;
        part_tag_reg      <= delta_tag_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: column sums at 2^16 and 2^32
    // ------------------------------------------------------------------------
    reg                column_valid_reg;
    reg  [DIGIT_W-1:0] column_w0_high_reg;
    reg  [   PROD_W:0] column_w16_reg;
    reg  [   PROD_W:0] column_w32_reg;
    reg  [ PROD_W-1:0] column_w48_reg;
    reg                column_negative_reg;
    reg  [        5:0] column_shift_reg;
    reg  [  PTS_W-1:0] column_last_reg;
    reg  [  TAG_W-1:0] column_tag_reg;

    // verilator lint_off UNUSEDSIGNAL
    // The lowest 16 bits of the product never reach x.
    wire [ PROD_W-1:0] part_d0m0 = part_d0m0_reg;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        if (!rst_n) begin
            column_valid_reg <= 1'b0;
        end else begin
            column_valid_reg <= part_valid_reg;
        end
    end

    always @(posedge clk) begin
        column_w0_high_reg  <= part_d0m0[PROD_W-1:DIGIT_W];
        column_w16_reg      <= {1'b0, part_d0m1_reg} + {1'b0, part_d1m0_reg};
        column_w32_reg      <= {1'b0, part_d1m1_reg} + {1'b0, part_d2m0_reg};
        column_w48_reg      <= part_d2m1_reg;
        column_negative_reg <= part_negative_reg;
        column_shift_reg    <= part_shift_reg;
        column_last_reg     <= part_last_reg;
        column_tag_reg      <= part_tag_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 5: rows w0 + w16 << 16 and w32 + w48 << 16
    // ------------------------------------------------------------------------
    // Row a keeps its bits from 2^24 up. Row b stays below 2^48 because the
    // whole product is below 2^80.
    // verilator lint_off UNUSEDSIGNAL
    wire [PROD_W+1:0] row_a_sum = {1'b0, column_w16_reg} + {{(PROD_W + 2 - DIGIT_W) {1'b0}}, column_w0_high_reg};
    wire [  PROD_W:0] row_b_sum = {{DIGIT_W{1'b0}}, column_w32_reg[PROD_W:DIGIT_W]} + {1'b0, column_w48_reg};
    // verilator lint_on UNUSEDSIGNAL

    reg row_valid_reg;
    reg [25:0] row_a_reg;
    reg [47:0] row_b_reg;
    reg row_negative_reg;
    reg [5:0] row_shift_reg;
    reg [PTS_W-1:0] row_last_reg;
    reg [TAG_W-1:0] row_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            row_valid_reg <= 1'b0;
        end else begin
            row_valid_reg <= column_valid_reg;
        end
    end

    always @(posedge clk) begin
        row_a_reg        <= row_a_sum[PROD_W+1:8];
        row_b_reg        <= {row_b_sum[PROD_W-1:0], column_w32_reg[DIGIT_W-1:0]};
        row_negative_reg <= column_negative_reg;
        row_shift_reg    <= column_shift_reg;
        row_last_reg     <= column_last_reg;
        row_tag_reg      <= column_tag_reg;
    end

    // ------------------------------------------------------------------------
    // Stages 6 and 7: product bits 24 to 79, carry split at bit 56
    // ------------------------------------------------------------------------
    reg             sum_low_valid_reg;
    reg [     24:0] sum_low_reg;
    reg [      7:0] sum_bottom_reg;
    reg [     23:0] sum_b_high_reg;
    reg             sum_low_negative_reg;
    reg [      5:0] sum_low_shift_reg;
    reg [PTS_W-1:0] sum_low_last_reg;
    reg [TAG_W-1:0] sum_low_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sum_low_valid_reg <= 1'b0;
        end else begin
            sum_low_valid_reg <= row_valid_reg;
        end
    end

    always @(posedge clk) begin
        sum_low_reg          <= {7'd0, row_a_reg[25:8]} + {1'b0, row_b_reg[23:0]};
        sum_bottom_reg       <= row_a_reg[7:0];
        sum_b_high_reg       <= row_b_reg[47:24];
        sum_low_negative_reg <= row_negative_reg;
        sum_low_shift_reg    <= row_shift_reg;
        sum_low_last_reg     <= row_last_reg;
        sum_low_tag_reg      <= row_tag_reg;
    end

    reg              window_valid_reg;
    reg  [WIN_W-1:0] window_reg;
    reg              window_negative_reg;
    reg  [      5:0] window_shift_reg;
    reg  [PTS_W-1:0] window_last_reg;
    reg  [TAG_W-1:0] window_tag_reg;

    wire [     23:0] sum_high = sum_b_high_reg + {23'd0, sum_low_reg[24]};

    always @(posedge clk) begin
        if (!rst_n) begin
            window_valid_reg <= 1'b0;
        end else begin
            window_valid_reg <= sum_low_valid_reg;
        end
    end

    always @(posedge clk) begin
        window_reg          <= {sum_high, sum_low_reg[23:0], sum_bottom_reg};
        window_negative_reg <= sum_low_negative_reg;
        window_shift_reg    <= sum_low_shift_reg;
        window_last_reg     <= sum_low_last_reg;
        window_tag_reg      <= sum_low_tag_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 8: shift by whole bytes
    // ------------------------------------------------------------------------
    reg             coarse_valid_reg;
    reg [WIN_W-1:0] coarse_reg;
    reg             coarse_negative_reg;
    reg [      2:0] coarse_shift_reg;
    reg [PTS_W-1:0] coarse_last_reg;
    reg [TAG_W-1:0] coarse_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            coarse_valid_reg <= 1'b0;
        end else begin
            coarse_valid_reg <= window_valid_reg;
        end
    end

    always @(posedge clk) begin
        coarse_reg          <= window_reg >> {window_shift_reg[5:3], 3'b000};
        coarse_negative_reg <= window_negative_reg;
        coarse_shift_reg    <= window_shift_reg[2:0];
        coarse_last_reg     <= window_last_reg;
        coarse_tag_reg      <= window_tag_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 9: shift by bits, saturate the position
    // ------------------------------------------------------------------------
    wire [WIN_W-1:0] fine = coarse_reg >> coarse_shift_reg;

    reg              position_valid_reg;
    reg  [POS_W-1:0] position_reg;
    reg              position_over_reg;
    reg              position_negative_reg;
    reg  [PTS_W-1:0] position_last_reg;
    reg  [TAG_W-1:0] position_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            position_valid_reg <= 1'b0;
        end else begin
            position_valid_reg <= coarse_valid_reg;
        end
    end

    always @(posedge clk) begin
        position_reg          <= fine[POS_W-1:0];
        position_over_reg     <= |fine[WIN_W-1:POS_W];
        position_negative_reg <= coarse_negative_reg;
        position_last_reg     <= coarse_last_reg;
        position_tag_reg      <= coarse_tag_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 10: clamp to the table
    // ------------------------------------------------------------------------
    wire [PTS_W-1:0] raw_index = position_reg[POS_W-1:FRAC_W];
    wire [FRAC_W-1:0] raw_frac = position_reg[FRAC_W-1:0];
    wire at_end = position_over_reg || (raw_index >= position_last_reg);
    wire              exact_end = !position_over_reg && (raw_index == position_last_reg) && (raw_frac == {FRAC_W{1'b0}});

    reg out_valid_reg;
    reg [INDEX_W-1:0] out_index_reg;
    reg [FRAC_W-1:0] out_frac_reg;
    reg out_clamped_reg;
    reg [TAG_W-1:0] out_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
        end else begin
            out_valid_reg <= position_valid_reg;
        end
    end

    always @(posedge clk) begin
        out_tag_reg <= position_tag_reg;
        if (position_negative_reg) begin
            out_index_reg   <= {INDEX_W{1'b0}};
            out_frac_reg    <= {FRAC_W{1'b0}};
            out_clamped_reg <= 1'b1;
        end else if (at_end) begin
            out_index_reg   <= position_last_reg[INDEX_W-1:0];
            out_frac_reg    <= {FRAC_W{1'b0}};
            out_clamped_reg <= !exact_end;
        end else begin
            out_index_reg   <= raw_index[INDEX_W-1:0];
            out_frac_reg    <= raw_frac;
            out_clamped_reg <= 1'b0;
        end
    end

    assign o_valid   = out_valid_reg;
    assign o_index   = out_index_reg;
    assign o_frac    = out_frac_reg;
    assign o_clamped = out_clamped_reg;
    assign o_tag     = out_tag_reg;

endmodule
