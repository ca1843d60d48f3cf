// ============================================================================
// tnx_dds.v
// Swept-sine synthesizer, four samples per cycle
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds #(
    // Lanes built, from 1 to 4. Fewer than four only in a reduced layout.
    parameter LANES = `TNX_LANES
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`TNX_RAMP_W-1:0] i_ramp_log2,

    // Point in
    input  wire                 s_point_valid,
    output wire                 s_point_ready,
    input  wire [`TNX_PT_W-1:0] s_point_data,
    output wire                 o_point_start,

    // Abort
    input  wire                   i_abort_valid,
    input  wire [ `TNX_CTX_W-1:0] i_abort_ctx,
    output wire                   o_withdraw_valid,
    output wire [`TNX_SLOT_W-1:0] o_withdraw_slot,
    output wire [ `TNX_CTX_W-1:0] o_withdraw_ctx,

    // Capture
    output wire                   o_cap_start_valid,
    output wire [  `TNX_PT_W-1:0] o_cap_start_point,
    output wire                   o_cap_cut_valid,
    output wire [`TNX_SLOT_W-1:0] o_cap_cut_slot,

    // DAC
    output wire [`TNX_DAC_BUS_W-1:0] m_dac_data,

    // Sideband
    output wire                    m_tone_active_valid,
    output wire [ `TNX_TONE_W-1:0] m_tone_active_word,
    output wire [`TNX_GUARD_W-1:0] m_tone_active_guard
);

    // ------------------------------------------------------------------------
    // Pipeline
    // ------------------------------------------------------------------------
    // Generation cycle g: timer state and low phase halves
    // g+1 phase, g+6 cosine and gain, g+7 amplitude, g+8 dithered sum,
    // g+9 DAC word
    // verilog_format: off
    localparam BUS_LANES    = `TNX_LANES;
    localparam SC_PHASE_W   = `TNX_SC_PHASE_W;
    localparam SC_AMP_W     = `TNX_SC_AMP_W;
    localparam DAC_W        = `TNX_DAC_W;
    localparam PIPE_LAT     = 1 + `TNX_SC_LAT + 3;
    localparam DITHER_STAGE = 1 + `TNX_SC_LAT - 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Parameter range
    // ------------------------------------------------------------------------
    // Verilog-2005 has no $error, so a size out of range instantiates a
    // module that does not exist. Elaboration then stops in every tool, and
    // the module name says which size is wrong.
    generate
        if (LANES < 1 || LANES > BUS_LANES) begin : g_lanes_out_of_range
            tnx_dds_lanes_out_of_range u_error ();
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Control
    // ------------------------------------------------------------------------
    wire                            acc_load;
    wire        [ BUS_LANES*24-1:0] acc_init_low;
    wire                            gen_first;
    wire        [   `TNX_FCW_W-1:0] play_fcw;
    wire        [ `TNX_FCW_W/2-1:0] play_fcw3_high;
    wire        [`TNX_PHASE0_W-1:0] play_phase;
    wire                            gen_valid;
    wire                            gen_tail;
    wire                            gen_up;
    wire        [              7:0] gen_up_cycle;
    wire signed [             11:0] gen_k0;
    wire        [              9:0] gen_hold;
    wire        [  `TNX_RAMP_W-1:0] gen_ramp_log2;
    wire                            dither_restart;

    tnx_dds_ctrl #(
        .PIPE_LAT    (PIPE_LAT),
        .DITHER_STAGE(DITHER_STAGE)
    ) u_ctrl (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_ramp_log2        (i_ramp_log2),
        .s_point_valid      (s_point_valid),
        .s_point_ready      (s_point_ready),
        .s_point_data       (s_point_data),
        .o_point_start      (o_point_start),
        .i_abort_valid      (i_abort_valid),
        .i_abort_ctx        (i_abort_ctx),
        .o_withdraw_valid   (o_withdraw_valid),
        .o_withdraw_slot    (o_withdraw_slot),
        .o_withdraw_ctx     (o_withdraw_ctx),
        .o_cap_start_valid  (o_cap_start_valid),
        .o_cap_start_point  (o_cap_start_point),
        .o_cap_cut_valid    (o_cap_cut_valid),
        .o_cap_cut_slot     (o_cap_cut_slot),
        .m_tone_active_valid(m_tone_active_valid),
        .m_tone_active_word (m_tone_active_word),
        .m_tone_active_guard(m_tone_active_guard),
        .o_acc_load         (acc_load),
        .o_acc_init_low     (acc_init_low),
        .o_gen_first        (gen_first),
        .o_play_fcw         (play_fcw),
        .o_play_fcw3_high   (play_fcw3_high),
        .o_play_phase       (play_phase),
        .o_gen_valid        (gen_valid),
        .o_gen_tail         (gen_tail),
        .o_gen_up           (gen_up),
        .o_gen_up_cycle     (gen_up_cycle),
        .o_gen_k0           (gen_k0),
        .o_gen_hold         (gen_hold),
        .o_gen_ramp_log2    (gen_ramp_log2),
        .o_dither_restart   (dither_restart)
    );

    // ------------------------------------------------------------------------
    // Phase accumulators
    // ------------------------------------------------------------------------
    wire [BUS_LANES*SC_PHASE_W-1:0] lane_phase;

    tnx_dds_phase u_phase (
        .clk        (clk),
        .i_load     (acc_load),
        .i_init_low (acc_init_low),
        .i_first    (gen_first),
        .i_fcw      (play_fcw),
        .i_fcw3_high(play_fcw3_high),
        .i_phase    (play_phase),
        .o_phase    (lane_phase)
    );

    // ------------------------------------------------------------------------
    // Dither
    // ------------------------------------------------------------------------
    wire [BUS_LANES*12-1:0] dither;

    tnx_dds_dither u_dither (
        .clk      (clk),
        .rst_n    (rst_n),
        .i_restart(dither_restart),
        .o_dither (dither)
    );

    // ------------------------------------------------------------------------
    // Lanes
    // ------------------------------------------------------------------------
    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire signed [SC_AMP_W-1:0] cos_value;
            wire        [        17:0] gain;
            wire                       on;

            // Only the cosine drives the DAC, the sine output is left open
            /* verilator lint_off PINCONNECTEMPTY */
            tnx_sincos u_sincos (
                .clk    (clk),
                .i_phase(lane_phase[lane*SC_PHASE_W+:SC_PHASE_W]),
                .o_cos  (cos_value),
                .o_sin  ()
            );
            /* verilator lint_on PINCONNECTEMPTY */

            tnx_dds_ramp #(
                .LANE(lane)
            ) u_ramp (
                .clk           (clk),
                .rst_n         (rst_n),
                .i_ramp_log2   (gen_ramp_log2),
                .i_gen_valid   (gen_valid),
                .i_gen_tail    (gen_tail),
                .i_gen_up      (gen_up),
                .i_gen_up_cycle(gen_up_cycle),
                .i_gen_k0      (gen_k0),
                .i_gen_hold    (gen_hold),
                .o_gain        (gain),
                .o_on          (on)
            );

            tnx_dds_lane u_lane (
                .clk     (clk),
                .rst_n   (rst_n),
                .i_cos   (cos_value),
                .i_gain  (gain),
                .i_on    (on),
                .i_dither(dither[lane*12+:12]),
                .o_dac   (m_dac_data[lane*DAC_W+:DAC_W])
            );
        end

        // Lanes not built drive zero, and their phase and dither go unread
        for (lane = LANES; lane < BUS_LANES; lane = lane + 1) begin : g_idle
            assign m_dac_data[lane*DAC_W+:DAC_W] = {DAC_W{1'b0}};
        end
    endgenerate

endmodule
