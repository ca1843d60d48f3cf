// ============================================================================
// tnx_dtf_window_log.v
// Window in the log domain at a mirrored position
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_window_log #(
    parameter LOG_W = 25
) (
    input  wire                         clk,
    input  wire [`TNX_DTF_WINDOW_W-1:0] i_window,
    input  wire [ `TNX_DTF_WSTEP_W-1:0] i_half,
    output wire [            LOG_W-1:0] o_log
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam HALF_W     = `TNX_DTF_WSTEP_W - 1;
    localparam OCTAVES    = 11;
    localparam OCTAVE_W   = 4;
    localparam INDEX_W    = 5;
    localparam FRAC_W     = 16;
    localparam BASE_W     = 25;
    localparam DROP_W     = 18;
    localparam CURVE_W    = 13;
    localparam SQUARE_W   = FRAC_W - 1;
    localparam DROP_P_W   = DROP_W + FRAC_W;
    localparam CURVE_P_W  = CURVE_W + SQUARE_W + 1;
    localparam TOP_BIT    = HALF_W - OCTAVES;

    localparam [OCTAVE_W-1:0] OCTAVE_LAST = OCTAVES - 1;
    localparam [HALF_W-1:0]   HALF_MAX    = {HALF_W{1'b1}};
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Stage 1: octave and position inside it
    // ------------------------------------------------------------------------
    // The position is s = 1 - t in 1/2^31 and at least floor(2^32 / 2049),
    // so its leading one lies in the top eleven bits. The middle entry of a
    // job with N + 1 a power of two reaches 2^31, which is held just below.
    wire [HALF_W-1:0] half = i_half[HALF_W] ? HALF_MAX : i_half[HALF_W-1:0];

    function [OCTAVE_W-1:0] leading_zeros;
        input [OCTAVES-1:0] bits;
        integer i;
        begin
            leading_zeros = OCTAVE_LAST;
            for (i = 0; i < OCTAVES; i = i + 1) begin
                if (bits[i]) begin
                    leading_zeros = OCTAVE_LAST - i[OCTAVE_W-1:0];
                end
            end
        end
    endfunction

    wire [OCTAVE_W-1:0] octave = leading_zeros(half[HALF_W-1:TOP_BIT]);
    // verilator lint_off UNUSEDSIGNAL
    wire [  HALF_W-1:0] normal = half << octave;
    // verilator lint_on UNUSEDSIGNAL

    reg  [OCTAVE_W-1:0] octave_reg;
    reg  [ INDEX_W-1:0] index_reg;
    reg  [  FRAC_W-1:0] frac1_reg;
    reg  [         1:0] window1_reg;

    always @(posedge clk) begin
        octave_reg  <= octave;
        index_reg   <= normal[HALF_W-2-:INDEX_W];
        frac1_reg   <= normal[HALF_W-2-INDEX_W-:FRAC_W];
        window1_reg <= i_window;
    end

    // ------------------------------------------------------------------------
    // Stage 2: table read, f (1 - f)
    // ------------------------------------------------------------------------
    wire [ BASE_W-1:0] rom_base;
    wire [ DROP_W-1:0] rom_drop;
    wire [CURVE_W-1:0] rom_curve;

    tnx_dtf_window_log_rom u_rom (
        .i_window(window1_reg),
        .i_octave(octave_reg),
        .i_index (index_reg),
        .o_base  (rom_base),
        .o_drop  (rom_drop),
        .o_curve (rom_curve)
    );

    wire       [  FRAC_W-1:0] frac_rest = ~frac1_reg;
    // verilator lint_off UNUSEDSIGNAL
    wire       [2*FRAC_W-1:0] square = frac1_reg * frac_rest;
    // verilator lint_on UNUSEDSIGNAL

    reg        [  BASE_W-1:0] base2_reg;
    reg        [  DROP_W-1:0] drop2_reg;
    reg signed [ CURVE_W-1:0] curve2_reg;
    reg        [  FRAC_W-1:0] frac2_reg;
    reg        [SQUARE_W-1:0] square2_reg;
    reg        [         1:0] window2_reg;

    always @(posedge clk) begin
        base2_reg   <= rom_base;
        drop2_reg   <= rom_drop;
        curve2_reg  <= rom_curve;
        frac2_reg   <= frac1_reg;
        square2_reg <= square[FRAC_W+:SQUARE_W];
        window2_reg <= window1_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: slope and curvature products
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    wire        [ DROP_P_W-1:0] drop_product = drop2_reg * frac2_reg;
    wire signed [CURVE_P_W-1:0] curve_product = curve2_reg * $signed({1'b0, square2_reg});
    // verilator lint_on UNUSEDSIGNAL

    reg         [   BASE_W-1:0] base3_reg;
    reg         [   DROP_W-1:0] drop3_reg;
    reg signed  [  CURVE_W-1:0] curve3_reg;
    reg         [          1:0] window3_reg;

    always @(posedge clk) begin
        base3_reg   <= base2_reg;
        drop3_reg   <= drop_product[FRAC_W+:DROP_W];
        curve3_reg  <= curve_product[FRAC_W+:CURVE_W];
        window3_reg <= window2_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: start value less the drop
    // ------------------------------------------------------------------------
    reg        [ BASE_W-1:0] partial_reg;
    reg signed [CURVE_W-1:0] curve4_reg;
    reg        [        1:0] window4_reg;

    always @(posedge clk) begin
        partial_reg <= base3_reg - {{(BASE_W - DROP_W) {1'b0}}, drop3_reg};
        curve4_reg  <= curve3_reg;
        window4_reg <= window3_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 5: curvature term
    // ------------------------------------------------------------------------
    // The generator checks that no segment goes below zero
    reg [LOG_W-1:0] out_reg;

    always @(posedge clk) begin
        if (window4_reg == `TNX_DTF_WIN_RECT) begin
            out_reg <= {LOG_W{1'b0}};
        end else begin
            out_reg <= partial_reg - {{(BASE_W - CURVE_W) {curve4_reg[CURVE_W-1]}}, curve4_reg};
        end
    end

    assign o_log = out_reg;

endmodule
