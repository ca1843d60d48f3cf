// ============================================================================
// tnx_dtf_cmul.v
// Complex multiply by a twiddle or coefficient
// ============================================================================

module tnx_dtf_cmul #(
    parameter X_W    = 37,
    parameter W_W    = 22,
    parameter T_W    = 41,
    parameter LOW_W  = 14,
    parameter DROP_W = 18
) (
    input wire clk,

    input wire signed [X_W-1:0] i_x_re,
    input wire signed [X_W-1:0] i_x_im,
    input wire signed [W_W-1:0] i_w_re,
    input wire signed [W_W-1:0] i_w_im,
    input wire                  i_conjugate,

    output wire signed [T_W-1:0] o_re,
    output wire signed [T_W-1:0] o_im
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // Each operand splits into LOWS unsigned parts of LOW_W bits and a signed
    // top part of at most LOW_W + 1 bits, so X_W must exceed LOW_W + 1.
    // verilog_format: off
    localparam LOWS    = (X_W - 2) / LOW_W;
    localparam TOP_W   = X_W - LOWS * LOW_W;
    localparam TOP_P_W = TOP_W + W_W;
    localparam LOW_P_W = LOW_W + 1 + W_W;
    localparam FLOOR_W = (DROP_W < LOW_W) ? DROP_W : LOW_W;
    localparam ACC_W   = X_W + W_W - FLOOR_W;
    localparam REAL_W  = T_W - 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Stage 1: partial products
    // ------------------------------------------------------------------------
    // Every partial product is at most LOW_W + 1 bits by the factor width
    wire signed [       TOP_W-1:0] x_re_top = i_x_re[X_W-1:LOWS*LOW_W];
    wire signed [       TOP_W-1:0] x_im_top = i_x_im[X_W-1:LOWS*LOW_W];

    reg signed  [     TOP_P_W-1:0] rr_top_reg;
    reg signed  [     TOP_P_W-1:0] ii_top_reg;
    reg signed  [     TOP_P_W-1:0] ri_top_reg;
    reg signed  [     TOP_P_W-1:0] ir_top_reg;
    reg         [LOWS*LOW_P_W-1:0] rr_low_reg;
    reg         [LOWS*LOW_P_W-1:0] ii_low_reg;
    reg         [LOWS*LOW_P_W-1:0] ri_low_reg;
    reg         [LOWS*LOW_P_W-1:0] ir_low_reg;
    reg                            part_conjugate_reg;
    integer                        part;

    always @(posedge clk) begin
        rr_top_reg <= x_re_top * i_w_re;
        ii_top_reg <= x_im_top * i_w_im;
        ri_top_reg <= x_re_top * i_w_im;
        ir_top_reg <= x_im_top * i_w_re;
        for (part = 0; part < LOWS; part = part + 1) begin
            rr_low_reg[part*LOW_P_W+:LOW_P_W] <= $signed({1'b0, i_x_re[part*LOW_W+:LOW_W]}) * i_w_re;
            ii_low_reg[part*LOW_P_W+:LOW_P_W] <= $signed({1'b0, i_x_im[part*LOW_W+:LOW_W]}) * i_w_im;
            ri_low_reg[part*LOW_P_W+:LOW_P_W] <= $signed({1'b0, i_x_re[part*LOW_W+:LOW_W]}) * i_w_im;
            ir_low_reg[part*LOW_P_W+:LOW_P_W] <= $signed({1'b0, i_x_im[part*LOW_W+:LOW_W]}) * i_w_re;
        end
        part_conjugate_reg <= i_conjugate;
    end

    // ------------------------------------------------------------------------
    // Stage 2: real products in units of 2^DROP_W
    // ------------------------------------------------------------------------
    // The lowest partial product is floored at 2^FLOOR_W before the add and
    // DROP_W - FLOOR_W bits of the sum are dropped, so the result is the
    // product floored once. With two low parts the sum has three terms.
    // The second factor never takes its most negative value, so a real
    // product fits X_W + W_W - 1 - DROP_W bits, and T_W is one more.
    /* verilator lint_off UNUSEDSIGNAL */
    function signed [REAL_W-1:0] combine;
        input signed [TOP_P_W-1:0] top;
        input [LOWS*LOW_P_W-1:0] lows;
        reg signed [  ACC_W-1:0] sum;
        reg signed [LOW_P_W-1:0] low;
        integer                  j;
        begin
            sum = {{(ACC_W - TOP_P_W) {top[TOP_P_W-1]}}, top} <<< (LOWS * LOW_W - FLOOR_W);
            low = lows[0+:LOW_P_W];
            sum = sum + ($signed({{(ACC_W - LOW_P_W) {low[LOW_P_W-1]}}, low}) >>> FLOOR_W);
            for (j = 1; j < LOWS; j = j + 1) begin
                low = lows[j*LOW_P_W+:LOW_P_W];
                sum = sum + ({{(ACC_W - LOW_P_W) {low[LOW_P_W-1]}}, low} <<< (j * LOW_W - FLOOR_W));
            end
            combine = sum[DROP_W-FLOOR_W+:REAL_W];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    reg signed [REAL_W-1:0] rr_reg;
    reg signed [REAL_W-1:0] ii_reg;
    reg signed [REAL_W-1:0] ri_reg;
    reg signed [REAL_W-1:0] ir_reg;
    reg                     real_conjugate_reg;

    always @(posedge clk) begin
        rr_reg             <= combine(rr_top_reg, rr_low_reg);
        ii_reg             <= combine(ii_top_reg, ii_low_reg);
        ri_reg             <= combine(ri_top_reg, ri_low_reg);
        ir_reg             <= combine(ir_top_reg, ir_low_reg);
        real_conjugate_reg <= part_conjugate_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: complex sums
    // ------------------------------------------------------------------------
    wire signed [T_W-1:0] rr = {rr_reg[REAL_W-1], rr_reg};
    wire signed [T_W-1:0] ii = {ii_reg[REAL_W-1], ii_reg};
    wire signed [T_W-1:0] ri = {ri_reg[REAL_W-1], ri_reg};
    wire signed [T_W-1:0] ir = {ir_reg[REAL_W-1], ir_reg};

    reg signed  [T_W-1:0] re_reg;
    reg signed  [T_W-1:0] im_reg;

    always @(posedge clk) begin
        if (real_conjugate_reg) begin
            re_reg <= rr + ii;
            im_reg <= ir - ri;
        end else begin
            re_reg <= rr - ii;
            im_reg <= ir + ri;
        end
    end

    assign o_re = re_reg;
    assign o_im = im_reg;

endmodule
