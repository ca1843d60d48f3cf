// ============================================================================
// tnx_dds_lane.v
// Amplitude, dither and DAC word of one lane
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds_lane (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire signed [`TNX_SC_AMP_W-1:0] i_cos,
    input  wire        [             17:0] i_gain,
    input  wire                            i_on,
    input  wire signed [             11:0] i_dither,
    output wire        [   `TNX_DAC_W-1:0] o_dac
);

    // ------------------------------------------------------------------------
    // Widths and limits
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam AMP_W     = `TNX_SC_AMP_W;
    localparam GAIN_W    = 18;
    localparam PRODUCT_W = AMP_W + GAIN_W;
    localparam FRAC_W    = 10;
    localparam DROP_W    = 12;
    localparam FINE_W    = PRODUCT_W - DROP_W;
    localparam SUM_W     = FINE_W + 1;
    localparam DAC_W     = `TNX_DAC_W;
    localparam WORD_W    = SUM_W - FRAC_W;
    localparam signed [WORD_W-1:0] WORD_MAX = (1 << (DAC_W - 1)) - 1;
    localparam signed [WORD_W-1:0] WORD_MIN = -(1 << (DAC_W - 1));
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Stage 7: amplitude
    // ------------------------------------------------------------------------
    // Product counts 2^-22 output LSB; bits below 2^-10 are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [PRODUCT_W-1:0] product = i_cos * $signed({1'b0, i_gain});
    /* verilator lint_on UNUSEDSIGNAL */

    reg signed  [   FINE_W-1:0] fine_reg;
    reg                         on7_reg;

    always @(posedge clk) begin
        fine_reg <= product[PRODUCT_W-1:DROP_W];
    end

    // ------------------------------------------------------------------------
    // Stage 8: dither and rounding offset
    // ------------------------------------------------------------------------
    wire signed [SUM_W-1:0] fine_ext = {fine_reg[FINE_W-1], fine_reg};
    wire signed [SUM_W-1:0] dither_ext = {{(SUM_W - 12) {i_dither[11]}}, i_dither};

    // The fraction below the output LSB is dropped after rounding
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed  [SUM_W-1:0] sum_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    reg                     on8_reg;

    always @(posedge clk) begin
        sum_reg <= fine_ext + dither_ext;
    end

    // ------------------------------------------------------------------------
    // Stage 9: clip
    // ------------------------------------------------------------------------
    wire signed [WORD_W-1:0] word = sum_reg[SUM_W-1:FRAC_W];

    reg         [ DAC_W-1:0] dac_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            on7_reg <= 1'b0;
            on8_reg <= 1'b0;
        end else begin
            on7_reg <= i_on;
            on8_reg <= on7_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || !on8_reg) dac_reg <= {DAC_W{1'b0}};
        else if (word > WORD_MAX) dac_reg <= WORD_MAX[DAC_W-1:0];
        else if (word < WORD_MIN) dac_reg <= WORD_MIN[DAC_W-1:0];
        else dac_reg <= word[DAC_W-1:0];
    end

    assign o_dac = dac_reg;

endmodule
