// ============================================================================
// tnx_dtf_window.v
// Window value at a sample position
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_window (
    input  wire                         clk,
    input  wire [`TNX_DTF_WINDOW_W-1:0] i_window,
    input  wire [ `TNX_DTF_WSTEP_W-1:0] i_position,
    output wire [   `TNX_DTF_WIN_W-1:0] o_window
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam POS_W    = `TNX_DTF_WSTEP_W;
    localparam FOLD_W   = POS_W - 1;
    localparam INDEX_W  = 9;
    localparam FRAC_W   = 16;
    localparam BASE_W   = 20;
    localparam SLOPE_W  = 13;
    localparam GUARD_W  = 2;
    localparam WIN_W    = `TNX_DTF_WIN_W;
    localparam PROD_W   = SLOPE_W + FRAC_W + 1;
    localparam STEP_W   = PROD_W - FRAC_W;
    localparam SUM_W    = BASE_W + 1;

    localparam [WIN_W-1:0] WIN_ONE = 18'd131072;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Stage 1: fold to t = |2x - 1|
    // ------------------------------------------------------------------------
    // The ones' complement below the middle is 2^-31 short of the exact
    // fold, far under the table error.
    wire [ FOLD_W-1:0] low_half = i_position[FOLD_W-1:0];
    // verilator lint_off UNUSEDSIGNAL
    wire [ FOLD_W-1:0] folded = i_position[POS_W-1] ? low_half : ~low_half;
    // verilator lint_on UNUSEDSIGNAL

    reg  [INDEX_W-1:0] fold_index_reg;
    reg  [ FRAC_W-1:0] fold_frac_reg;
    reg  [        1:0] fold_window_reg;

    always @(posedge clk) begin
        fold_index_reg  <= folded[FOLD_W-1-:INDEX_W];
        fold_frac_reg   <= folded[FOLD_W-1-INDEX_W-:FRAC_W];
        fold_window_reg <= i_window;
    end

    // ------------------------------------------------------------------------
    // Stage 2: table read
    // ------------------------------------------------------------------------
    wire [ BASE_W-1:0] rom_base;
    wire [SLOPE_W-1:0] rom_slope;

    tnx_dtf_window_rom u_rom (
        .i_window(fold_window_reg),
        .i_index (fold_index_reg),
        .o_base  (rom_base),
        .o_slope (rom_slope)
    );

    reg        [ BASE_W-1:0] table_base_reg;
    reg signed [SLOPE_W-1:0] table_slope_reg;
    reg        [ FRAC_W-1:0] table_frac_reg;
    reg        [        1:0] table_window_reg;

    always @(posedge clk) begin
        table_base_reg   <= rom_base;
        table_slope_reg  <= rom_slope;
        table_frac_reg   <= fold_frac_reg;
        table_window_reg <= fold_window_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: slope times fraction
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    // Bits below the table LSB are dropped
    wire signed [PROD_W-1:0] product = table_slope_reg * $signed({1'b0, table_frac_reg});
    // verilator lint_on UNUSEDSIGNAL

    reg         [BASE_W-1:0] step_base_reg;
    reg signed  [STEP_W-1:0] step_reg;
    reg         [       1:0] step_window_reg;

    always @(posedge clk) begin
        step_base_reg   <= table_base_reg;
        step_reg        <= product[PROD_W-1:FRAC_W];
        step_window_reg <= table_window_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: interpolate and drop the guard bits
    // ------------------------------------------------------------------------
    // The table carries the rounding constant, and its ends are placed so
    // that the sum stays in 0 .. 2^19 + 3.
    // verilator lint_off UNUSEDSIGNAL
    wire signed [SUM_W-1:0] sum = $signed(
        {1'b0, step_base_reg}
    ) + {{(SUM_W - STEP_W) {step_reg[STEP_W-1]}}, step_reg};
    // verilator lint_on UNUSEDSIGNAL

    reg [WIN_W-1:0] out_reg;

    always @(posedge clk) begin
        if (step_window_reg == `TNX_DTF_WIN_RECT) begin
            out_reg <= WIN_ONE;
        end else begin
            out_reg <= sum[GUARD_W+:WIN_W];
        end
    end

    assign o_window = out_reg;

endmodule
