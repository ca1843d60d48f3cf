// ============================================================================
// tnx_dds_lane_formal.sv
// DAC word range of the four lanes, formal harness
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds_lane_formal (
    input wire clk,

    // Free choices of the environment in every cycle after reset. The
    // cosine takes any 18-bit value, wider than the sine table, and the ramp
    // controls are left free, which covers any sequence of the timer.
    input wire [`TNX_LANES*`TNX_SC_AMP_W-1:0] cos_in,
    input wire [          `TNX_RAMP_W-1:0]    ramp_log2_in,
    input wire                                gen_valid_in,
    input wire                                gen_tail_in,
    input wire                                gen_up_in,
    input wire [                      7:0]    gen_up_cycle_in,
    input wire [                     11:0]    gen_k0_in,
    input wire [                      9:0]    gen_hold_in,
    input wire                                dither_restart_in
);

    localparam LANES = `TNX_LANES;
    localparam AMP_W = `TNX_SC_AMP_W;
    localparam DAC_W = `TNX_DAC_W;

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Dither, ramps and lanes as built in tnx_dds
    // ------------------------------------------------------------------------
    wire [LANES*12-1:0] dither;

    tnx_dds_dither u_dither (
        .clk      (clk),
        .rst_n    (rst_n),
        .i_restart(dither_restart_in),
        .o_dither (dither)
    );

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [17:0] gain;
            wire        on;

            tnx_dds_ramp #(
                .LANE(lane)
            ) u_ramp (
                .clk           (clk),
                .rst_n         (rst_n),
                .i_ramp_log2   (ramp_log2_in),
                .i_gen_valid   (gen_valid_in),
                .i_gen_tail    (gen_tail_in),
                .i_gen_up      (gen_up_in),
                .i_gen_up_cycle(gen_up_cycle_in),
                .i_gen_k0      (gen_k0_in),
                .i_gen_hold    (gen_hold_in),
                .o_gain        (gain),
                .o_on          (on)
            );

            tnx_dds_lane u_lane (
                .clk     (clk),
                .rst_n   (rst_n),
                .i_cos   (cos_in[lane*AMP_W+:AMP_W]),
                .i_gain  (gain),
                .i_on    (on),
                .i_dither(dither[lane*12+:12]),
                .o_dac   ()
            );

            // Neither clip branch is taken while the lane is on
            wire signed [DAC_W:0] word = u_lane.word;

            always @(posedge clk) begin
                if (rst_n && u_lane.on8_reg) begin
                    word_below_max: assert (word <= $signed(15'sd8191));
                    word_above_min: assert (word >= $signed(-15'sd8191));
                end
            end
        end
    endgenerate

endmodule
