// ============================================================================
// tnx_dds_phase.v
// Four-lane phase accumulator with carry-pipelined halves
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds_phase (
    input  wire                                  clk,
    input  wire                                  i_load,
    input  wire [             `TNX_LANES*24-1:0] i_init_low,
    input  wire                                  i_first,
    input  wire [                `TNX_FCW_W-1:0] i_fcw,
    input  wire [              `TNX_FCW_W/2-1:0] i_fcw3_high,
    input  wire [             `TNX_PHASE0_W-1:0] i_phase,
    output wire [`TNX_LANES*`TNX_SC_PHASE_W-1:0] o_phase
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam LANES   = `TNX_LANES;
    localparam FCW_W   = `TNX_FCW_W;
    localparam HALF_W  = FCW_W / 2;
    localparam START_W = `TNX_PHASE0_W;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Lane offsets and step
    // ------------------------------------------------------------------------
    wire [FCW_W-1:0] step = {i_fcw[FCW_W-3:0], 2'b00};

    wire [LANES*HALF_W-1:0] offset_high = {
        i_fcw3_high, i_fcw[FCW_W-2:HALF_W-1], i_fcw[FCW_W-1:HALF_W], {HALF_W{1'b0}}
    };

    // Start phase sits in bits 47:32, the top of the high half
    wire [HALF_W-1:0] start_high = {i_phase, {(HALF_W - START_W) {1'b0}}};

    // ------------------------------------------------------------------------
    // Accumulators
    // ------------------------------------------------------------------------
    // The high half runs one cycle behind the low half, so the phase of
    // generation cycle g leaves in cycle g+1. In the first cycle of a point
    // the high half is loaded from the start phase plus the lane offset.
    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            reg  [HALF_W-1:0] low_reg;
            reg               carry_reg;
            reg  [HALF_W-1:0] high_reg;

            wire [  HALF_W:0] low_sum = {1'b0, low_reg} + {1'b0, step[HALF_W-1:0]};

            always @(posedge clk) begin
                if (i_load) low_reg <= i_init_low[lane*HALF_W+:HALF_W];
                else low_reg <= low_sum[HALF_W-1:0];

                carry_reg <= low_sum[HALF_W];

                if (i_first) high_reg <= offset_high[lane*HALF_W+:HALF_W] + start_high;
                else
                    high_reg <= high_reg + step[FCW_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, carry_reg};
            end

            assign o_phase[lane*`TNX_SC_PHASE_W+:`TNX_SC_PHASE_W] = high_reg;
        end
    endgenerate

endmodule
