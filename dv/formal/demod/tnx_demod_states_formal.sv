// ============================================================================
// tnx_demod_states_formal.sv
// State codes of the capture controller
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_states_formal #(
    parameter TIME_W = 12
) (
    input wire clk,

    // Free choices of the environment in every cycle after reset
    input wire [`TNX_LAT_W-1:0]    lat_in,
    input wire                     arm_valid_in,
    input wire [`TNX_SLOT_W-1:0]   arm_slot_in,
    input wire [`TNX_FCW_W-1:0]    arm_fcw_in,
    input wire [`TNX_PHASE0_W-1:0] arm_phase_in,
    input wire [`TNX_DWELL_W-1:0]  arm_dwell_in,
    input wire [`TNX_SETTLE_W-1:0] arm_settle_in,
    input wire [`TNX_INC_W-1:0]    arm_increment_in,
    input wire [TIME_W-1:0]        arm_time_in,
    input wire                     arm_aborted_in,
    input wire                     cut_valid_in,
    input wire [`TNX_SLOT_W-1:0]   cut_slot_in
);

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Capture controller
    // ------------------------------------------------------------------------
    tnx_demod_ctrl u_ctrl (
        .clk                 (clk),
        .rst_n               (rst_n),
        .i_lat               (lat_in),
        .o_start_time        (),
        .i_arm_valid         (arm_valid_in),
        .i_arm_slot          (arm_slot_in),
        .i_arm_fcw           (arm_fcw_in),
        .i_arm_phase         (arm_phase_in),
        .i_arm_dwell         (arm_dwell_in),
        .i_arm_settle        (arm_settle_in),
        .i_arm_increment     (arm_increment_in),
        .i_arm_time          (arm_time_in),
        .i_arm_aborted       (arm_aborted_in),
        .o_arm_take          (),
        .i_cut_valid         (cut_valid_in),
        .i_cut_slot          (cut_slot_in),
        .o_lo_load           (),
        .o_lo_step           (),
        .o_lo_init_sum       (),
        .o_lo_init_carry     (),
        .o_lo_increment      (),
        .o_window_load       (),
        .o_window_step       (),
        .o_window_init_sum   (),
        .o_window_init_carry (),
        .o_window_increment  (),
        .o_lane_enable       (),
        .o_first             (),
        .o_end               (),
        .o_aborted           ()
    );

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            state_known: assert (u_ctrl.state_reg <= 3'd5);
        end
    end

endmodule
