// ============================================================================
// tnx_dtf_cmul.v
// Complex multiply by a twiddle or coefficient
// ============================================================================

module tnx_dtf_cmul #(
    parameter X_W    = 29,
    parameter W_W    = 18,
    parameter T_W    = 33,
    parameter LOW_W  = 14,
    parameter DROP_W = 1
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
    // verilog_format: off
    localparam HIGH_W   = X_W - LOW_W;
    localparam HIGH_P_W = HIGH_W + W_W;
    localparam LOW_P_W  = LOW_W + 1 + W_W;
    localparam REAL_W   = T_W - 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Stage 1: partial products
    // ------------------------------------------------------------------------
    // Each operand splits into a signed high part and an unsigned low part, so
    // every product is at most 15 bits by the factor width.
    wire signed [  HIGH_W-1:0] x_re_high = i_x_re[X_W-1:LOW_W];
    wire signed [  HIGH_W-1:0] x_im_high = i_x_im[X_W-1:LOW_W];
    wire signed [     LOW_W:0] x_re_low = {1'b0, i_x_re[LOW_W-1:0]};
    wire signed [     LOW_W:0] x_im_low = {1'b0, i_x_im[LOW_W-1:0]};

    reg signed  [HIGH_P_W-1:0] rr_high_reg;
    reg signed  [ LOW_P_W-1:0] rr_low_reg;
    reg signed  [HIGH_P_W-1:0] ii_high_reg;
    reg signed  [ LOW_P_W-1:0] ii_low_reg;
    reg signed  [HIGH_P_W-1:0] ri_high_reg;
    reg signed  [ LOW_P_W-1:0] ri_low_reg;
    reg signed  [HIGH_P_W-1:0] ir_high_reg;
    reg signed  [ LOW_P_W-1:0] ir_low_reg;
    reg                        part_conjugate_reg;

    always @(posedge clk) begin
        rr_high_reg        <= x_re_high * i_w_re;
        rr_low_reg         <= x_re_low * i_w_re;
        ii_high_reg        <= x_im_high * i_w_im;
        ii_low_reg         <= x_im_low * i_w_im;
        ri_high_reg        <= x_re_high * i_w_im;
        ri_low_reg         <= x_re_low * i_w_im;
        ir_high_reg        <= x_im_high * i_w_re;
        ir_low_reg         <= x_im_low * i_w_re;
        part_conjugate_reg <= i_conjugate;
    end

    // ------------------------------------------------------------------------
    // Stage 2: real products in units of 2^(LOW_W + DROP_W)
    // ------------------------------------------------------------------------
    // The low part is floored at 2^LOW_W before the add and DROP_W bits of
    // the sum are dropped, so the add spans only the width of the high part
    // and the result is the product floored once. A factor never exceeds
    // 1.0 in its own units, so the sum bits above REAL_W repeat the sign.
    /* verilator lint_off UNUSEDSIGNAL */
    function signed [REAL_W-1:0] combine;
        input signed [HIGH_P_W-1:0] high;
        input signed [LOW_P_W-1:0] low;
        reg signed [HIGH_P_W-1:0] sum;
        begin
            sum = high + {{(HIGH_P_W - LOW_P_W + LOW_W) {low[LOW_P_W-1]}}, low[LOW_P_W-1:LOW_W]};
            combine = sum[DROP_W+:REAL_W];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    reg signed [REAL_W-1:0] rr_reg;
    reg signed [REAL_W-1:0] ii_reg;
    reg signed [REAL_W-1:0] ri_reg;
    reg signed [REAL_W-1:0] ir_reg;
    reg                     real_conjugate_reg;

    always @(posedge clk) begin
        rr_reg             <= combine(rr_high_reg, rr_low_reg);
        ii_reg             <= combine(ii_high_reg, ii_low_reg);
        ri_reg             <= combine(ri_high_reg, ri_low_reg);
        ir_reg             <= combine(ir_high_reg, ir_low_reg);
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
