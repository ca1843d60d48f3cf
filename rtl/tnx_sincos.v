// ============================================================================
// tnx_sincos.v
// Sine and cosine from a quarter-wave table
// ============================================================================

`include "tnx_defs.vh"

module tnx_sincos (
    input  wire                              clk,
    input  wire        [`TNX_SC_PHASE_W-1:0] i_phase,
    output wire signed [  `TNX_SC_AMP_W-1:0] o_cos,
    output wire signed [  `TNX_SC_AMP_W-1:0] o_sin
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam PHASE_W     = `TNX_SC_PHASE_W;
    localparam AMP_W       = `TNX_SC_AMP_W;
    localparam ADDR_W      = 9;
    localparam TABLE_W     = 19;
    localparam RESID_W     = PHASE_W - 2 - ADDR_W;
    localparam DELTA_W     = 16;
    localparam COEF_W      = 16;
    localparam PRODUCT_W   = DELTA_W + COEF_W + 1;
    localparam SUM_W       = TABLE_W + 6;
    localparam MAG_W       = AMP_W - 1;

    // Residual step in radians is pi/2 * 2^-22. Multiplying by
    // round(pi/2 * 2^15) and dropping 13 bits leaves the angle in 2^-24 rad.
    localparam [15:0] HALF_PI = 16'd51472;
    localparam DELTA_SHIFT = 13;

    // The coefficient keeps the top 16 table bits (2 LSB steps), so the
    // product counts 2^-23 LSB and loses 17 bits to reach the 1/64 LSB sum.
    localparam CORR_SHIFT  = 17;
    localparam CORR_W      = PRODUCT_W - CORR_SHIFT;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Stage 1: input register
    // ------------------------------------------------------------------------
    reg [PHASE_W-1:0] phase_reg;

    always @(posedge clk) begin
        phase_reg <= i_phase;
    end

    wire        [        1:0] quadrant = phase_reg[PHASE_W-1-:2];
    wire        [ ADDR_W-1:0] address = phase_reg[RESID_W+:ADDR_W];
    wire        [RESID_W-1:0] residual = phase_reg[RESID_W-1:0];

    // Residual measured from the middle of the table step
    wire signed [RESID_W-1:0] offset = {~residual[RESID_W-1], residual[RESID_W-2:0]};

    // ------------------------------------------------------------------------
    // Stage 2: table reads and angle offset
    // ------------------------------------------------------------------------
    wire        [TABLE_W-1:0] sin_entry;
    wire        [TABLE_W-1:0] cos_entry;

    tnx_sincos_rom u_sin_rom (
        .i_addr(address),
        .o_data(sin_entry)
    );

    tnx_sincos_rom u_cos_rom (
        .i_addr(~address),
        .o_data(cos_entry)
    );

    // Only the bits that carry the angle are kept
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [RESID_W+COEF_W:0] delta_full = offset * $signed({1'b0, HALF_PI});
    /* verilator lint_on UNUSEDSIGNAL */

    reg         [     TABLE_W-1:0] sin_base_reg;
    reg         [     TABLE_W-1:0] cos_base_reg;
    reg signed  [     DELTA_W-1:0] delta_reg;
    reg         [             1:0] quadrant2_reg;

    always @(posedge clk) begin
        sin_base_reg  <= sin_entry;
        cos_base_reg  <= cos_entry;
        delta_reg     <= delta_full[DELTA_SHIFT+:DELTA_W];
        quadrant2_reg <= quadrant;
    end

    // ------------------------------------------------------------------------
    // Stage 3: first-order correction products
    // ------------------------------------------------------------------------
    wire        [   COEF_W-1:0] sin_coef = sin_base_reg[TABLE_W-1-:COEF_W];
    wire        [   COEF_W-1:0] cos_coef = cos_base_reg[TABLE_W-1-:COEF_W];

    // Bits below 1/64 LSB are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [PRODUCT_W-1:0] sin_product = delta_reg * $signed({1'b0, cos_coef});
    wire signed [PRODUCT_W-1:0] cos_product = delta_reg * $signed({1'b0, sin_coef});
    /* verilator lint_on UNUSEDSIGNAL */

    reg         [  TABLE_W-1:0] sin_base3_reg;
    reg         [  TABLE_W-1:0] cos_base3_reg;
    reg signed  [   CORR_W-1:0] sin_correction_reg;
    reg signed  [   CORR_W-1:0] cos_correction_reg;
    reg         [          1:0] quadrant3_reg;

    always @(posedge clk) begin
        sin_base3_reg      <= sin_base_reg;
        cos_base3_reg      <= cos_base_reg;
        sin_correction_reg <= sin_product[PRODUCT_W-1:CORR_SHIFT];
        cos_correction_reg <= cos_product[PRODUCT_W-1:CORR_SHIFT];
        quadrant3_reg      <= quadrant2_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: corrected magnitudes
    // ------------------------------------------------------------------------
    wire [SUM_W-1:0] sin_extended = {
        {(SUM_W - CORR_W) {sin_correction_reg[CORR_W-1]}}, sin_correction_reg
    };
    wire [SUM_W-1:0] cos_extended = {
        {(SUM_W - CORR_W) {cos_correction_reg[CORR_W-1]}}, cos_correction_reg
    };

    // The sum stays in 0..2^23 and the fraction is dropped, so the top two
    // and bottom six bits go unused
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SUM_W-1:0] sin_sum = {2'b00, sin_base3_reg, 4'b0000} + sin_extended;
    wire [SUM_W-1:0] cos_sum = {2'b00, cos_base3_reg, 4'b0000} - cos_extended;
    /* verilator lint_on UNUSEDSIGNAL */

    reg [MAG_W-1:0] sin_mag_reg;
    reg [MAG_W-1:0] cos_mag_reg;
    reg [1:0] quadrant4_reg;

    always @(posedge clk) begin
        sin_mag_reg   <= sin_sum[6+:MAG_W];
        cos_mag_reg   <= cos_sum[6+:MAG_W];
        quadrant4_reg <= quadrant3_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 5: quadrant folding
    // ------------------------------------------------------------------------
    wire signed [AMP_W-1:0] sin_pos = $signed({1'b0, sin_mag_reg});
    wire signed [AMP_W-1:0] cos_pos = $signed({1'b0, cos_mag_reg});

    reg signed  [AMP_W-1:0] sin_out_reg;
    reg signed  [AMP_W-1:0] cos_out_reg;

    always @(posedge clk) begin
        case (quadrant4_reg)
            2'd0: begin
                sin_out_reg <= sin_pos;
                cos_out_reg <= cos_pos;
            end
            2'd1: begin
                sin_out_reg <= cos_pos;
                cos_out_reg <= -sin_pos;
            end
            2'd2: begin
                sin_out_reg <= -sin_pos;
                cos_out_reg <= -cos_pos;
            end
            default: begin
                sin_out_reg <= -cos_pos;
                cos_out_reg <= sin_pos;
            end
        endcase
    end

    assign o_sin = sin_out_reg;
    assign o_cos = cos_out_reg;

endmodule
