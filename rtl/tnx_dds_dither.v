// ============================================================================
// tnx_dds_dither.v
// Triangular dither for four lanes
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds_dither (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     i_restart,
    output wire [`TNX_LANES*12-1:0] o_dither
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam LANES     = `TNX_LANES;
    localparam STATE_W   = 127;
    localparam UNIFORM_W = 10;
    localparam DITHER_W  = 12;
    localparam DRAW_W    = LANES * 2 * UNIFORM_W;
    localparam [STATE_W-1:0] SEED = 127'h2A5F_61C3_9E07_D48B_35A1_F0C6_7E29_B513;

    // Half an output LSB, added here so the output stage only truncates
    localparam [DITHER_W-1:0] HALF = 12'd512;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Sequence generator
    // ------------------------------------------------------------------------
    // Bit t+127 of the sequence is bit t+1 xor bit t (x^127 + x + 1). The
    // register holds 127 consecutive bits and moves 80 ahead per cycle, and
    // every new bit depends only on the current register.
    reg  [STATE_W-1:0] state_reg;

    wire [STATE_W-1:0] state_next;

    genvar i;
    generate
        for (i = 0; i < STATE_W; i = i + 1) begin : g_next
            if (i + DRAW_W < STATE_W) begin : g_shift
                assign state_next[i] = state_reg[i+DRAW_W];
            end else begin : g_new
                assign state_next[i] = state_reg[i+DRAW_W-STATE_W] ^ state_reg[i+DRAW_W-STATE_W+1];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n || i_restart) state_reg <= SEED;
        else state_reg <= state_next;
    end

    // ------------------------------------------------------------------------
    // Difference of two uniform draws
    // ------------------------------------------------------------------------
    reg     [LANES*DITHER_W-1:0] dither_reg;

    integer                      lane;
    always @(posedge clk) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            dither_reg[lane*DITHER_W+:DITHER_W] <= {2'b00, state_reg[lane*2*UNIFORM_W+:UNIFORM_W]} -
                {2'b00, state_reg[lane*2*UNIFORM_W+UNIFORM_W+:UNIFORM_W]} + HALF;
        end
    end

    assign o_dither = dither_reg;

endmodule
