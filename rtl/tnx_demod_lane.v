// ============================================================================
// tnx_demod_lane.v
// LO replica times window for one lane
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_lane (
    input wire clk,

    input wire                  i_lo_load,
    input wire                  i_lo_step,
    input wire [`TNX_FCW_W-1:0] i_lo_init_sum,
    input wire [`TNX_FCW_W-1:0] i_lo_init_carry,
    input wire [`TNX_FCW_W-1:0] i_lo_increment,

    input wire        i_window_load,
    input wire        i_window_step,
    input wire [31:0] i_window_init_sum,
    input wire [31:0] i_window_init_carry,
    input wire [31:0] i_window_increment,

    input  wire                            i_enable,
    output wire signed [`TNX_SC_AMP_W-1:0] o_cos_coef,
    output wire signed [`TNX_SC_AMP_W-1:0] o_sin_coef
);

    // verilog_format: off
    localparam PHASE_W     = `TNX_FCW_W;
    localparam HALF_W      = PHASE_W / 2;
    localparam SC_PHASE_W  = `TNX_SC_PHASE_W;
    localparam AMP_W       = `TNX_SC_AMP_W;
    localparam WINDOW_W    = 32;
    localparam ADDR_W      = 8;
    localparam FRACTION_W  = 16;
    localparam BASE_W      = 23;
    localparam SLOPE_W     = 17;
    localparam CURVE_W     = 10;
    localparam ROM_W       = CURVE_W + SLOPE_W + BASE_W;
    localparam STEP_W      = SLOPE_W + FRACTION_W;
    localparam ARCH_IN_W   = 10;
    localparam ARCH_W      = 8;
    localparam BEND_SHIFT  = 9;
    localparam BEND_W      = CURVE_W + ARCH_W + 1;
    localparam VALUE_W     = 22;
    localparam WEIGHT_W    = VALUE_W + 1;
    localparam PRODUCT_W   = AMP_W + WEIGHT_W;
    // Window 1.0 is 2^22 - 1, so the LO product drops 22 bits with rounding
    localparam SCALE_SHIFT = 22;
    localparam KEEP_W      = AMP_W + 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // LO phase accumulator
    // ------------------------------------------------------------------------
    // Kept as {high, low} plus a pending carry into the high half, so each
    // add is 24 bits wide.
    reg [HALF_W-1:0] phase_low_reg;
    reg phase_carry_reg;
    reg [HALF_W-1:0] phase_high_reg;

    wire [HALF_W-1:0] low_a = i_lo_load ? i_lo_init_sum[HALF_W-1:0] : phase_low_reg;
    wire [HALF_W-1:0] low_b = i_lo_load ? i_lo_init_carry[HALF_W-1:0] : i_lo_increment[HALF_W-1:0];
    wire [HALF_W-1:0] high_a = i_lo_load ? i_lo_init_sum[PHASE_W-1:HALF_W] : phase_high_reg;
    wire [HALF_W-1:0] high_b = i_lo_load ? i_lo_init_carry[PHASE_W-1:HALF_W] : i_lo_increment[PHASE_W-1:HALF_W];
    wire high_carry = !i_lo_load && phase_carry_reg;

    wire [HALF_W:0] low_sum = {1'b0, low_a} + {1'b0, low_b};
    wire [HALF_W-1:0] high_sum = high_a + high_b + {{(HALF_W - 1) {1'b0}}, high_carry};

    always @(posedge clk) begin
        if (i_lo_load || i_lo_step) begin
            phase_low_reg   <= low_sum[HALF_W-1:0];
            phase_carry_reg <= low_sum[HALF_W];
            phase_high_reg  <= high_sum;
        end
    end

    // ------------------------------------------------------------------------
    // Window phase accumulator
    // ------------------------------------------------------------------------
    reg  [WINDOW_W-1:0] window_phase_reg;

    wire [WINDOW_W-1:0] window_a = i_window_load ? i_window_init_sum : window_phase_reg;
    wire [WINDOW_W-1:0] window_b = i_window_load ? i_window_init_carry : i_window_increment;

    always @(posedge clk) begin
        if (i_window_load || i_window_step) begin
            window_phase_reg <= window_a + window_b;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 1: LO phase and window fold
    // ------------------------------------------------------------------------
    reg [SC_PHASE_W-1:0] lo_phase_reg;
    reg [ADDR_W-1:0] index_reg;
    reg [FRACTION_W-1:0] fraction_reg;

    // The upper half mirrors onto the lower one. The inversion reads
    // 1 - x one step low, which is below the table's resolution.
    wire [ADDR_W+FRACTION_W-1:0] folded = window_phase_reg[WINDOW_W-1] ?
        ~window_phase_reg[WINDOW_W-2-:ADDR_W+FRACTION_W] :
        window_phase_reg[WINDOW_W-2-:ADDR_W+FRACTION_W];

    always @(posedge clk) begin
        lo_phase_reg <= phase_high_reg + {{(HALF_W - 1) {1'b0}}, phase_carry_reg};
        index_reg    <= folded[FRACTION_W+:ADDR_W];
        fraction_reg <= folded[FRACTION_W-1:0];
    end

    // ------------------------------------------------------------------------
    // Stages 1 to 6: sine and cosine
    // ------------------------------------------------------------------------
    wire signed [AMP_W-1:0] lo_cos;
    wire signed [AMP_W-1:0] lo_sin;

    tnx_sincos u_sincos (
        .clk    (clk),
        .i_phase(lo_phase_reg),
        .o_cos  (lo_cos),
        .o_sin  (lo_sin)
    );

    // ------------------------------------------------------------------------
    // Stage 2: table read and arch
    // ------------------------------------------------------------------------
    wire [ROM_W-1:0] rom_data;

    tnx_window_rom #(
        .ADDR_W(ADDR_W),
        .DATA_W(ROM_W)
    ) u_window_rom (
        .i_addr(index_reg),
        .o_data(rom_data)
    );

    // arch is about 2^8 x 4t(1 - t), from the top fraction bits
    wire [ARCH_IN_W-1:0] arch_in = fraction_reg[FRACTION_W-1-:ARCH_IN_W];
    wire [ARCH_IN_W-1:0] arch_rest = ~arch_in;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2*ARCH_IN_W-1:0] arch_full = arch_in * arch_rest;
    /* verilator lint_on UNUSEDSIGNAL */

    reg [BASE_W-1:0] base_reg;
    reg [SLOPE_W-1:0] slope_reg;
    reg signed [CURVE_W-1:0] curve_reg;
    reg [ARCH_W-1:0] arch_reg;
    reg [FRACTION_W-1:0] fraction2_reg;

    always @(posedge clk) begin
        base_reg      <= rom_data[BASE_W-1:0];
        slope_reg     <= rom_data[BASE_W+:SLOPE_W];
        curve_reg     <= rom_data[ROM_W-1-:CURVE_W];
        arch_reg      <= arch_full[2*ARCH_IN_W-3-:ARCH_W];
        fraction2_reg <= fraction_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: slope and curve products
    // ------------------------------------------------------------------------
    wire signed [ARCH_W:0] arch_signed = $signed({1'b0, arch_reg});
    wire signed [BEND_W-1:0] bend_round = $signed(
        {{(BEND_W - BEND_SHIFT) {1'b0}}, 1'b1, {(BEND_SHIFT - 1) {1'b0}}}
    );

    // The rounding constants ride in the products, so only the top bits stay
    /* verilator lint_off UNUSEDSIGNAL */
    wire [STEP_W-1:0] step_full = slope_reg * fraction2_reg + {{(STEP_W - FRACTION_W) {1'b0}}, 1'b1, {(FRACTION_W - 1) {1'b0}}};
    wire signed [BEND_W-1:0] bend_full = curve_reg * arch_signed + bend_round;
    /* verilator lint_on UNUSEDSIGNAL */

    reg [SLOPE_W-1:0] step_reg;
    reg signed [BEND_W-BEND_SHIFT-1:0] bend_reg;
    reg [BASE_W-1:0] base3_reg;

    always @(posedge clk) begin
        step_reg  <= step_full[STEP_W-1:FRACTION_W];
        bend_reg  <= bend_full[BEND_W-1:BEND_SHIFT];
        base3_reg <= base_reg;
    end

    // ------------------------------------------------------------------------
    // Stages 4 to 6: window value, aligned with the LO
    // ------------------------------------------------------------------------
    reg [BASE_W-1:0] chord_reg;
    reg signed [BEND_W-BEND_SHIFT-1:0] bend4_reg;

    always @(posedge clk) begin
        chord_reg <= base3_reg + {{(BASE_W - SLOPE_W) {1'b0}}, step_reg};
        bend4_reg <= bend_reg;
    end

    // The base carries half an LSB, so dropping the guard bit rounds
    /* verilator lint_off UNUSEDSIGNAL */
    wire [BASE_W-1:0] curved = chord_reg - {{(BASE_W - BEND_W + BEND_SHIFT) {bend4_reg[BEND_W-BEND_SHIFT-1]}}, bend4_reg};
    /* verilator lint_on UNUSEDSIGNAL */

    reg [VALUE_W-1:0] window5_reg;
    reg [VALUE_W-1:0] window6_reg;

    always @(posedge clk) begin
        window5_reg <= curved[BASE_W-1-:VALUE_W];
        window6_reg <= window5_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 7: LO times window
    // ------------------------------------------------------------------------
    wire signed [ WEIGHT_W-1:0] weight = $signed({1'b0, window6_reg});

    // |product| stays below 2^39, so the top bit is a sign copy and the
    // bits under the rounding point are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [PRODUCT_W-1:0] cos_full = lo_cos * weight;
    wire signed [PRODUCT_W-1:0] sin_full = lo_sin * weight;
    /* verilator lint_on UNUSEDSIGNAL */

    reg signed  [   KEEP_W-1:0] cos_keep_reg;
    reg signed  [   KEEP_W-1:0] sin_keep_reg;

    always @(posedge clk) begin
        cos_keep_reg <= cos_full[SCALE_SHIFT-1+:KEEP_W];
        sin_keep_reg <= sin_full[SCALE_SHIFT-1+:KEEP_W];
    end

    // ------------------------------------------------------------------------
    // Stage 8: rounding and lane gate
    // ------------------------------------------------------------------------
    // Half up: add one at the first dropped bit, then drop it
    /* verilator lint_off UNUSEDSIGNAL */
    wire [KEEP_W-1:0] cos_round = cos_keep_reg + {{(KEEP_W - 1) {1'b0}}, 1'b1};
    wire [KEEP_W-1:0] sin_round = sin_keep_reg + {{(KEEP_W - 1) {1'b0}}, 1'b1};
    /* verilator lint_on UNUSEDSIGNAL */

    reg signed [AMP_W-1:0] cos_coef_reg;
    reg signed [AMP_W-1:0] sin_coef_reg;

    always @(posedge clk) begin
        cos_coef_reg <= i_enable ? cos_round[KEEP_W-1:1] : {AMP_W{1'b0}};
        sin_coef_reg <= i_enable ? sin_round[KEEP_W-1:1] : {AMP_W{1'b0}};
    end

    assign o_cos_coef = cos_coef_reg;
    assign o_sin_coef = sin_coef_reg;

endmodule
