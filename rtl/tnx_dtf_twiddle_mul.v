// ============================================================================
// tnx_dtf_twiddle_mul.v
// Butterfly multiplier by a twiddle or coefficient
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_twiddle_mul (
    input wire clk,

    input wire signed [ `TNX_DTF_BUF_COMP_W:0] i_x_re,
    input wire signed [ `TNX_DTF_BUF_COMP_W:0] i_x_im,
    input wire signed [`TNX_DTF_TWIDDLE_W-1:0] i_h_re,
    input wire signed [`TNX_DTF_TWIDDLE_W-1:0] i_h_im,
    input wire signed [`TNX_DTF_TWIDDLE_W-1:0] i_cos,
    input wire signed [`TNX_DTF_TWIDDLE_W-1:0] i_sin,
    input wire                                 i_product,
    input wire                                 i_conjugate,

    output wire signed [`TNX_DTF_BUF_COMP_W+4:0] o_re,
    output wire signed [`TNX_DTF_BUF_COMP_W+4:0] o_im
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // Twiddles hold 1.0 at 2^20 and the product keeps two of those bits
    // verilog_format: off
    localparam X_W  = `TNX_DTF_BUF_COMP_W + 1;
    localparam W_W  = `TNX_DTF_TWIDDLE_W;
    localparam T_W  = X_W + 4;
    localparam DROP = W_W - 4;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Operands
    // ------------------------------------------------------------------------
    // The block is laid out on its own, so every port meets a register
    reg signed [X_W-1:0] x_re_reg;
    reg signed [X_W-1:0] x_im_reg;
    reg signed [W_W-1:0] w_re_reg;
    reg signed [W_W-1:0] w_im_reg;
    reg                  conjugate_reg;

    always @(posedge clk) begin
        x_re_reg      <= i_x_re;
        x_im_reg      <= i_x_im;
        w_re_reg      <= i_product ? i_h_re : i_cos;
        w_im_reg      <= i_product ? i_h_im : i_sin;
        conjugate_reg <= i_conjugate;
    end

    // ------------------------------------------------------------------------
    // Product
    // ------------------------------------------------------------------------
    tnx_dtf_cmul #(
        .X_W   (X_W),
        .W_W   (W_W),
        .T_W   (T_W),
        .LOW_W (14),
        .DROP_W(DROP)
    ) u_cmul (
        .clk        (clk),
        .i_x_re     (x_re_reg),
        .i_x_im     (x_im_reg),
        .i_w_re     (w_re_reg),
        .i_w_im     (w_im_reg),
        .i_conjugate(conjugate_reg),
        .o_re       (o_re),
        .o_im       (o_im)
    );

endmodule
