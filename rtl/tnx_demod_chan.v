// ============================================================================
// tnx_demod_chan.v
// One channel: lane products, adder trees, I and Q
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_chan (
    input  wire                                clk,
    input  wire [   `TNX_LANES*`TNX_ADC_W-1:0] i_sample,
    input  wire [`TNX_LANES*`TNX_SC_AMP_W-1:0] i_cos_coef,
    input  wire [`TNX_LANES*`TNX_SC_AMP_W-1:0] i_sin_coef,
    input  wire                                i_accumulate,
    input  wire                                i_first,
    input  wire                                i_resolve,
    output wire [              `TNX_ACC_W-1:0] o_i,
    output wire [              `TNX_ACC_W-1:0] o_q
);

    // verilog_format: off
    localparam LANES     = `TNX_LANES;
    localparam ADC_W     = `TNX_ADC_W;
    localparam COEF_W    = `TNX_SC_AMP_W;
    localparam PRODUCT_W = ADC_W + COEF_W;
    localparam PAIR_W    = PRODUCT_W + 1;
    localparam SUM_W     = PRODUCT_W + 2;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Lane products
    // ------------------------------------------------------------------------
    genvar l;
    generate
        for (l = 0; l < LANES; l = l + 1) begin : gen_lane
            wire signed [    ADC_W-1:0] sample = i_sample[l*ADC_W+:ADC_W];
            reg signed  [PRODUCT_W-1:0] cos_product_reg;
            reg signed  [PRODUCT_W-1:0] sin_product_reg;

            always @(posedge clk) begin
                cos_product_reg <= sample * $signed(i_cos_coef[l*COEF_W+:COEF_W]);
                sin_product_reg <= sample * $signed(i_sin_coef[l*COEF_W+:COEF_W]);
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Adder trees
    // ------------------------------------------------------------------------
    reg signed [PAIR_W-1:0] cos_pair_low_reg;
    reg signed [PAIR_W-1:0] cos_pair_high_reg;
    reg signed [PAIR_W-1:0] sin_pair_low_reg;
    reg signed [PAIR_W-1:0] sin_pair_high_reg;
    reg signed [ SUM_W-1:0] cos_sum_reg;
    reg signed [ SUM_W-1:0] sin_sum_reg;

    always @(posedge clk) begin
        cos_pair_low_reg  <= gen_lane[0].cos_product_reg + gen_lane[1].cos_product_reg;
        cos_pair_high_reg <= gen_lane[2].cos_product_reg + gen_lane[3].cos_product_reg;
        sin_pair_low_reg  <= gen_lane[0].sin_product_reg + gen_lane[1].sin_product_reg;
        sin_pair_high_reg <= gen_lane[2].sin_product_reg + gen_lane[3].sin_product_reg;
        cos_sum_reg       <= cos_pair_low_reg + cos_pair_high_reg;
        sin_sum_reg       <= sin_pair_low_reg + sin_pair_high_reg;
    end

    // ------------------------------------------------------------------------
    // Accumulators
    // ------------------------------------------------------------------------
    tnx_demod_acc #(
        .ADDEND_W(SUM_W),
        .SUBTRACT(0)
    ) u_in_phase (
        .clk         (clk),
        .i_accumulate(i_accumulate),
        .i_first     (i_first),
        .i_addend    (cos_sum_reg),
        .i_resolve   (i_resolve),
        .o_sum       (o_i)
    );

    // Q is the negated sine sum
    tnx_demod_acc #(
        .ADDEND_W(SUM_W),
        .SUBTRACT(1)
    ) u_quadrature (
        .clk         (clk),
        .i_accumulate(i_accumulate),
        .i_first     (i_first),
        .i_addend    (sin_sum_reg),
        .i_resolve   (i_resolve),
        .o_sum       (o_q)
    );

endmodule
