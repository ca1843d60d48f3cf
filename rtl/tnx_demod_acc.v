// ============================================================================
// tnx_demod_acc.v
// 56-bit split-carry dwell accumulator
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_acc #(
    parameter ADDEND_W = 32,
    parameter SUBTRACT = 0
) (
    input  wire                  clk,
    input  wire                  i_accumulate,
    input  wire                  i_first,
    input  wire [  ADDEND_W-1:0] i_addend,
    input  wire                  i_resolve,
    output wire [`TNX_ACC_W-1:0] o_sum
);

    // verilog_format: off
    localparam ACC_W  = `TNX_ACC_W;
    localparam LOW_W  = ACC_W / 2;
    localparam HIGH_W = ACC_W - LOW_W;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Operand
    // ------------------------------------------------------------------------
    wire [ACC_W-1:0] extended = {{(ACC_W - ADDEND_W) {i_addend[ADDEND_W-1]}}, i_addend};

    // Subtraction adds the complement and a carry into the low half
    wire [ACC_W-1:0] operand = (SUBTRACT != 0) ? ~extended : extended;
    wire carry_in = (SUBTRACT != 0);

    // ------------------------------------------------------------------------
    // Split-carry accumulation
    // ------------------------------------------------------------------------
    // The low half's carry is added into the high half one cycle later, so
    // the true sum is {high, low} + (carry << LOW_W) at every cycle.
    reg [LOW_W-1:0] low_reg;
    reg carry_reg;
    reg [HIGH_W-1:0] high_reg;
    reg [ACC_W-1:0] sum_reg;

    wire [LOW_W-1:0] low_base = i_first ? {LOW_W{1'b0}} : low_reg;
    wire [HIGH_W-1:0] high_base = i_first ? {HIGH_W{1'b0}} : high_reg;
    wire high_carry = !i_first && carry_reg;

    wire [   LOW_W:0] low_sum = {1'b0, low_base} + {1'b0, operand[LOW_W-1:0]} + {{LOW_W{1'b0}}, carry_in};
    wire [HIGH_W-1:0] high_sum = high_base + operand[ACC_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, high_carry};

    always @(posedge clk) begin
        if (i_accumulate) begin
            low_reg   <= low_sum[LOW_W-1:0];
            carry_reg <= low_sum[LOW_W];
            high_reg  <= high_sum;
        end
    end

    // ------------------------------------------------------------------------
    // Resolve
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (i_resolve) begin
            sum_reg <= {high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg}, low_reg};
        end
    end

    assign o_sum = sum_reg;

endmodule
