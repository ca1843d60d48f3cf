// ============================================================================
// tnx_dtf_product_mul.v
// Product stage multiplier of Y by H
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_product_mul (
    input wire clk,

    input wire signed [`TNX_DTF_BUF_COMP_W-`TNX_DTF_BUF_EXTRA_W:0] i_y_re,
    input wire signed [`TNX_DTF_BUF_COMP_W-`TNX_DTF_BUF_EXTRA_W:0] i_y_im,
    input wire signed [                 `TNX_DTF_TWIDDLE_W-1:0] i_h_re,
    input wire signed [                 `TNX_DTF_TWIDDLE_W-1:0] i_h_im,

    output wire signed [`TNX_DTF_BUF_COMP_W+4:0] o_re,
    output wire signed [`TNX_DTF_BUF_COMP_W+4:0] o_im
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // Y arrives EXTRA_W bits above the butterfly words, so the product drops
    // that many bits fewer than a twiddle product
    // verilog_format: off
    localparam Y_W  = `TNX_DTF_BUF_COMP_W + 1 - `TNX_DTF_BUF_EXTRA_W;
    localparam H_W  = `TNX_DTF_TWIDDLE_W;
    localparam T_W  = `TNX_DTF_BUF_COMP_W + 5;
    localparam DROP = H_W - 4 - `TNX_DTF_BUF_EXTRA_W;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Operands
    // ------------------------------------------------------------------------
    // The block is laid out on its own, so every port meets a register
    reg signed [Y_W-1:0] y_re_reg;
    reg signed [Y_W-1:0] y_im_reg;
    reg signed [H_W-1:0] h_re_reg;
    reg signed [H_W-1:0] h_im_reg;

    always @(posedge clk) begin
        y_re_reg <= i_y_re;
        y_im_reg <= i_y_im;
        h_re_reg <= i_h_re;
        h_im_reg <= i_h_im;
    end

    // ------------------------------------------------------------------------
    // Product
    // ------------------------------------------------------------------------
    tnx_dtf_cmul #(
        .X_W   (Y_W),
        .W_W   (H_W),
        .T_W   (T_W),
        .LOW_W (14),
        .DROP_W(DROP)
    ) u_cmul (
        .clk        (clk),
        .i_x_re     (y_re_reg),
        .i_x_im     (y_im_reg),
        .i_w_re     (h_re_reg),
        .i_w_im     (h_im_reg),
        .i_conjugate(1'b0),
        .o_re       (o_re),
        .o_im       (o_im)
    );

endmodule
