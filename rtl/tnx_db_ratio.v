// ============================================================================
// tnx_db_ratio.v
// Numerator over denominator in dB and turns
// ============================================================================

`include "tnx_defs.vh"

module tnx_db_ratio #(
    parameter ANGLE_W = 24,
    parameter LOG_W   = 28
) (
    input wire clk,
    input wire rst_n,

    input wire                      i_valid,
    input wire                      i_den,
    input wire                      i_zero,
    input wire signed [  LOG_W-1:0] i_log,
    input wire        [ANGLE_W-1:0] i_angle,

    output wire                  o_valid,
    output wire                  o_zero,
    output wire [`TNX_MAG_W-1:0] o_magnitude,
    output wire [`TNX_PHS_W-1:0] o_phase
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    localparam FRAC_W = 18;
    localparam DIFF_W = LOG_W + 1;
    localparam CLIP_W = FRAC_W + 8;
    localparam HIGH_W = 10;
    localparam LOW_W = 11;
    localparam SUM_W = CLIP_W + HIGH_W + LOW_W + 1;
    localparam SCALE_W = FRAC_W + 8;
    localparam ROUND_W = SUM_W - SCALE_W + 2;
    localparam MAG_W = `TNX_MAG_W;
    localparam PHS_W = `TNX_PHS_W;

    // 20 log10(2) in 1/1024 dB with 8 fraction bits is 1578264, split as
    // 770 * 2^11 + 1304 so that each partial product stays a small multiply.
    localparam signed [HIGH_W:0] DB_HIGH = 11'sd770;
    localparam signed [LOW_W:0] DB_LOW = 12'sd1304;

    // Differences of 128 octaves or more saturate the 20-bit magnitude anyway
    localparam signed [DIFF_W-1:0] CLIP_MAX = (1 <<< (CLIP_W - 1)) - 1;
    localparam signed [DIFF_W-1:0] CLIP_MIN = -(1 <<< (CLIP_W - 1));
    localparam signed [ROUND_W-1:0] HALF_HIGH = (1 <<< MAG_W) - 1;
    localparam signed [ROUND_W-1:0] HALF_LOW = -(1 <<< MAG_W) - 2;
    localparam signed [ROUND_W-1:0] ROUND_ONE = 1;
    localparam [MAG_W-1:0] MAG_MAX = {1'b0, {(MAG_W - 1) {1'b1}}};
    localparam [MAG_W-1:0] MAG_MIN = `TNX_MAG_MIN;
    localparam [ANGLE_W-1:0] PHS_HALF = 1 << (ANGLE_W - PHS_W - 1);

    // ------------------------------------------------------------------------
    // Stage 1: hold the numerator, subtract on the denominator
    // ------------------------------------------------------------------------
    reg                      num_zero_reg;
    reg signed [  LOG_W-1:0] num_log_reg;
    reg        [ANGLE_W-1:0] num_angle_reg;

    reg                      diff_valid_reg;
    reg                      diff_zero_reg;
    reg signed [ DIFF_W-1:0] diff_log_reg;
    reg        [ANGLE_W-1:0] diff_angle_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            diff_valid_reg <= 1'b0;
        end else begin
            diff_valid_reg <= i_valid && i_den;
        end
    end

    always @(posedge clk) begin
        if (i_valid && !i_den) begin
            num_zero_reg  <= i_zero;
            num_log_reg   <= i_log;
            num_angle_reg <= i_angle;
        end
        diff_zero_reg  <= num_zero_reg || i_zero;
        diff_log_reg   <= {num_log_reg[LOG_W-1], num_log_reg} - {i_log[LOG_W-1], i_log};
        diff_angle_reg <= num_angle_reg - i_angle;
    end

    // ------------------------------------------------------------------------
    // Stage 2: clip the octave difference, round the phase
    // ------------------------------------------------------------------------
    reg                      clip_valid_reg;
    reg                      clip_zero_reg;
    reg signed [ CLIP_W-1:0] clip_log_reg;
    // verilator lint_off UNUSEDSIGNAL
    // The low byte only carries the rounding increment.
    reg        [ANGLE_W-1:0] clip_phase_reg;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        if (!rst_n) begin
            clip_valid_reg <= 1'b0;
        end else begin
            clip_valid_reg <= diff_valid_reg;
        end
    end

    always @(posedge clk) begin
        clip_zero_reg  <= diff_zero_reg;
        clip_phase_reg <= diff_angle_reg + PHS_HALF;
        if (diff_log_reg > CLIP_MAX) begin
            clip_log_reg <= CLIP_MAX[CLIP_W-1:0];
        end else if (diff_log_reg < CLIP_MIN) begin
            clip_log_reg <= CLIP_MIN[CLIP_W-1:0];
        end else begin
            clip_log_reg <= diff_log_reg[CLIP_W-1:0];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 3: partial products
    // ------------------------------------------------------------------------
    reg                          part_valid_reg;
    reg                          part_zero_reg;
    reg        [      PHS_W-1:0] part_phase_reg;
    reg signed [CLIP_W+HIGH_W:0] part_high_reg;
    reg signed [ CLIP_W+LOW_W:0] part_low_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            part_valid_reg <= 1'b0;
        end else begin
            part_valid_reg <= clip_valid_reg;
        end
    end

    always @(posedge clk) begin
        part_zero_reg  <= clip_zero_reg;
        part_phase_reg <= clip_phase_reg[ANGLE_W-1-:PHS_W];
        part_high_reg  <= clip_log_reg * DB_HIGH;
        part_low_reg   <= clip_log_reg * DB_LOW;
    end

    // ------------------------------------------------------------------------
    // Stage 4: sum in 1/1024 dB with 26 fraction bits
    // ------------------------------------------------------------------------
    reg sum_valid_reg;
    reg sum_zero_reg;
    reg [PHS_W-1:0] sum_phase_reg;
    reg signed [SUM_W-1:0] sum_reg;

    wire signed [SUM_W-1:0] high_shifted = {part_high_reg, {LOW_W{1'b0}}};
    wire signed [SUM_W-1:0] low_wide = {
        {(SUM_W - CLIP_W - LOW_W - 1) {part_low_reg[CLIP_W+LOW_W]}}, part_low_reg
    };

    always @(posedge clk) begin
        if (!rst_n) begin
            sum_valid_reg <= 1'b0;
        end else begin
            sum_valid_reg <= part_valid_reg;
        end
    end

    always @(posedge clk) begin
        sum_zero_reg  <= part_zero_reg;
        sum_phase_reg <= part_phase_reg;
        sum_reg       <= high_shifted + low_wide;
    end

    // ------------------------------------------------------------------------
    // Stage 5: round half up and saturate
    // ------------------------------------------------------------------------
    wire signed [ROUND_W-1:0] round_base = {sum_reg[SUM_W-1], sum_reg[SUM_W-1:SCALE_W-1]};
    // verilator lint_off UNUSEDSIGNAL
    // Bits above the magnitude only matter through the saturation flags.
    wire signed [ROUND_W-1:0] rounded = (round_base + ROUND_ONE) >>> 1;
    // verilator lint_on UNUSEDSIGNAL

    // Saturation is decided on the half-LSB value, beside the rounding add
    // rather than after it.
    wire                      round_high = (round_base >= HALF_HIGH);
    wire                      round_low = (round_base <= HALF_LOW);

    reg                       out_valid_reg;
    reg                       out_zero_reg;
    reg         [  MAG_W-1:0] out_magnitude_reg;
    reg         [  PHS_W-1:0] out_phase_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
        end else begin
            out_valid_reg <= sum_valid_reg;
        end
    end

    always @(posedge clk) begin
        out_zero_reg <= sum_zero_reg;
        if (sum_zero_reg) begin
            out_magnitude_reg <= MAG_MIN;
            out_phase_reg     <= {PHS_W{1'b0}};
        end else begin
            out_phase_reg <= sum_phase_reg;
            if (round_high) begin
                out_magnitude_reg <= MAG_MAX;
            end else if (round_low) begin
                out_magnitude_reg <= MAG_MIN;
            end else begin
                out_magnitude_reg <= rounded[MAG_W-1:0];
            end
        end
    end

    assign o_valid     = out_valid_reg;
    assign o_zero      = out_zero_reg;
    assign o_magnitude = out_magnitude_reg;
    assign o_phase     = out_phase_reg;

endmodule
