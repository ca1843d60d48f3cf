// ============================================================================
// tnx_db_log.v
// Base-2 logarithm of the CORDIC magnitude
// ============================================================================

module tnx_db_log #(
    parameter EXP_W   = 9,
    parameter MAG_W   = 29,
    parameter ANGLE_W = 24,
    parameter LOG_W   = 28
) (
    input wire clk,
    input wire rst_n,

    input wire                      i_valid,
    input wire                      i_den,
    input wire                      i_zero,
    input wire        [  MAG_W-1:0] i_magnitude,
    input wire        [ANGLE_W-1:0] i_angle,
    input wire signed [  EXP_W-1:0] i_exp,

    output wire                      o_valid,
    output wire                      o_den,
    output wire                      o_zero,
    output wire signed [  LOG_W-1:0] o_log,
    output wire        [ANGLE_W-1:0] o_angle
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    localparam FRAC_W = 18;
    localparam INT_W = LOG_W - FRAC_W;
    localparam INDEX_W = 7;
    localparam INTERP_W = 13;
    localparam F_W = INDEX_W + INTERP_W;
    localparam VALUE_W = 18;
    localparam SLOPE_W = 12;
    localparam PROD_W = SLOPE_W + INTERP_W;

    // The magnitude carries four fraction bits and its leading one sits at
    // bit 26, 27 or 28, so the integer part is exp + 22, 23 or 24.
    localparam [INT_W-1:0] OFFSET_LOW = 22;
    localparam [INT_W-1:0] OFFSET_MID = 23;
    localparam [INT_W-1:0] OFFSET_HIGH = 24;

    // log2 of the 18-step CORDIC gain 1.646760258 in 1/2^18
    localparam signed [FRAC_W+1:0] LOG2_GAIN = 20'sd188647;

    // ------------------------------------------------------------------------
    // Stage 1: leading one
    // ------------------------------------------------------------------------
    wire signed [  INT_W-1:0] exp_wide = {{(INT_W - EXP_W) {i_exp[EXP_W-1]}}, i_exp};

    reg                       lead_valid_reg;
    reg                       lead_den_reg;
    reg                       lead_zero_reg;
    reg         [ANGLE_W-1:0] lead_angle_reg;
    reg signed  [  INT_W-1:0] lead_int_reg;
    reg         [    F_W-1:0] lead_f_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            lead_valid_reg <= 1'b0;
        end else begin
            lead_valid_reg <= i_valid;
        end
    end

    always @(posedge clk) begin
        lead_den_reg   <= i_den;
        lead_zero_reg  <= i_zero;
        lead_angle_reg <= i_angle;
        if (i_magnitude[MAG_W-1]) begin
            lead_int_reg <= exp_wide + OFFSET_HIGH;
            lead_f_reg   <= i_magnitude[MAG_W-2-:F_W];
        end else if (i_magnitude[MAG_W-2]) begin
            lead_int_reg <= exp_wide + OFFSET_MID;
            lead_f_reg   <= i_magnitude[MAG_W-3-:F_W];
        end else begin
            lead_int_reg <= exp_wide + OFFSET_LOW;
            lead_f_reg   <= i_magnitude[MAG_W-4-:F_W];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 2: segment lookup
    // ------------------------------------------------------------------------
    wire [VALUE_W-1:0] rom_value;
    wire [SLOPE_W-1:0] rom_slope;

    tnx_db_log2_rom u_rom (
        .i_index(lead_f_reg[F_W-1-:INDEX_W]),
        .o_value(rom_value),
        .o_slope(rom_slope)
    );

    reg                       table_valid_reg;
    reg                       table_den_reg;
    reg                       table_zero_reg;
    reg        [ ANGLE_W-1:0] table_angle_reg;
    reg signed [   INT_W-1:0] table_int_reg;
    reg        [ VALUE_W-1:0] table_value_reg;
    reg        [ SLOPE_W-1:0] table_slope_reg;
    reg        [INTERP_W-1:0] table_interp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            table_valid_reg <= 1'b0;
        end else begin
            table_valid_reg <= lead_valid_reg;
        end
    end

    always @(posedge clk) begin
        table_den_reg    <= lead_den_reg;
        table_zero_reg   <= lead_zero_reg;
        table_angle_reg  <= lead_angle_reg;
        table_int_reg    <= lead_int_reg;
        table_value_reg  <= rom_value;
        table_slope_reg  <= rom_slope;
        table_interp_reg <= lead_f_reg[INTERP_W-1:0];
    end

    // ------------------------------------------------------------------------
    // Stage 3: slope times position
    // ------------------------------------------------------------------------
    reg                      slope_valid_reg;
    reg                      slope_den_reg;
    reg                      slope_zero_reg;
    reg        [ANGLE_W-1:0] slope_angle_reg;
    reg signed [  INT_W-1:0] slope_int_reg;
    reg        [VALUE_W-1:0] slope_value_reg;
    // verilator lint_off UNUSEDSIGNAL
    // Bits below 2^-18 are truncated.
    reg        [ PROD_W-1:0] slope_prod_reg;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        if (!rst_n) begin
            slope_valid_reg <= 1'b0;
        end else begin
            slope_valid_reg <= table_valid_reg;
        end
    end

    always @(posedge clk) begin
        slope_den_reg   <= table_den_reg;
        slope_zero_reg  <= table_zero_reg;
        slope_angle_reg <= table_angle_reg;
        slope_int_reg   <= table_int_reg;
        slope_value_reg <= table_value_reg;
        slope_prod_reg  <= table_slope_reg * table_interp_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: interpolate and remove the CORDIC gain
    // ------------------------------------------------------------------------
    wire signed [FRAC_W+1:0] interp_sum = {2'b00, slope_value_reg} + {{(FRAC_W + 2 - (PROD_W - INTERP_W)) {1'b0}}, slope_prod_reg[PROD_W-1:INTERP_W]};

    reg mant_valid_reg;
    reg mant_den_reg;
    reg mant_zero_reg;
    reg [ANGLE_W-1:0] mant_angle_reg;
    reg signed [INT_W-1:0] mant_int_reg;
    reg signed [FRAC_W+1:0] mant_log_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            mant_valid_reg <= 1'b0;
        end else begin
            mant_valid_reg <= slope_valid_reg;
        end
    end

    always @(posedge clk) begin
        mant_den_reg   <= slope_den_reg;
        mant_zero_reg  <= slope_zero_reg;
        mant_angle_reg <= slope_angle_reg;
        mant_int_reg   <= slope_int_reg;
        mant_log_reg   <= interp_sum - LOG2_GAIN;
    end

    // ------------------------------------------------------------------------
    // Stage 5: add the integer part
    // ------------------------------------------------------------------------
    reg                      out_valid_reg;
    reg                      out_den_reg;
    reg                      out_zero_reg;
    reg        [ANGLE_W-1:0] out_angle_reg;
    reg signed [  LOG_W-1:0] out_log_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
        end else begin
            out_valid_reg <= mant_valid_reg;
        end
    end

    always @(posedge clk) begin
        out_den_reg <= mant_den_reg;
        out_zero_reg <= mant_zero_reg;
        out_angle_reg <= mant_angle_reg;
        out_log_reg   <= {mant_int_reg, {FRAC_W{1'b0}}} + {{(LOG_W - FRAC_W - 2) {mant_log_reg[FRAC_W+1]}}, mant_log_reg};
    end

    assign o_valid = out_valid_reg;
    assign o_den   = out_den_reg;
    assign o_zero  = out_zero_reg;
    assign o_log   = out_log_reg;
    assign o_angle = out_angle_reg;

endmodule
