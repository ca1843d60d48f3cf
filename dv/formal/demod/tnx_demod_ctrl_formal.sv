// ============================================================================
// tnx_demod_ctrl_formal.sv
// Capture controller hand-over and aborted flag
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_ctrl_formal (
    input wire clk,
    input wire rst_n_in,

    // Free choices of the environment
    input wire [     `TNX_LAT_W-1:0] lat_in,
    input wire                       arm_valid_in,
    input wire [    `TNX_SLOT_W-1:0] arm_slot_in,
    input wire [     `TNX_FCW_W-1:0] arm_fcw_in,
    input wire [  `TNX_PHASE0_W-1:0] arm_phase_in,
    input wire [   `TNX_DWELL_W-1:0] arm_dwell_in,
    input wire [  `TNX_SETTLE_W-1:0] arm_settle_in,
    input wire [     `TNX_INC_W-1:0] arm_increment_in,
    input wire [               11:0] arm_time_in,
    input wire                       arm_aborted_in,
    input wire                       cut_in,
    input wire [    `TNX_SLOT_W-1:0] cut_slot_in
);

    localparam SW = `TNX_SLOT_W;

    localparam [2:0] STATE_IDLE = 3'd0;
    localparam [2:0] STATE_RUN = 3'd5;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Unit
    // ------------------------------------------------------------------------
    wire       arm_take;
    wire [3:0] lane_enable;
    wire       first;
    wire       point_end;
    wire       aborted;

    tnx_demod_ctrl #(
        .TIME_W      (12),
        .LO_TO_SAMPLE(7)
    ) u_ctrl (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_lat              (lat_in),
        .o_start_time       (),
        .i_arm_valid        (arm_valid_in && rst_n),
        .i_arm_slot         (arm_slot_in),
        .i_arm_fcw          (arm_fcw_in),
        .i_arm_phase        (arm_phase_in),
        .i_arm_dwell        (arm_dwell_in),
        .i_arm_settle       (arm_settle_in),
        .i_arm_increment    (arm_increment_in),
        .i_arm_time         (arm_time_in),
        .i_arm_aborted      (arm_aborted_in),
        .o_arm_take         (arm_take),
        .i_cut_valid        (cut_in && rst_n),
        .i_cut_slot         (cut_slot_in),
        .o_lo_load          (),
        .o_lo_step          (),
        .o_lo_init_sum      (),
        .o_lo_init_carry    (),
        .o_lo_increment     (),
        .o_window_load      (),
        .o_window_step      (),
        .o_window_init_sum  (),
        .o_window_init_carry(),
        .o_window_increment (),
        .o_lane_enable      (lane_enable),
        .o_first            (first),
        .o_end              (point_end),
        .o_aborted          (aborted)
    );

    // ------------------------------------------------------------------------
    // Shadow of the held point
    // ------------------------------------------------------------------------
    // A point is held from its take to its end, and counts as cut when it
    // was armed aborted or a cut named its slot while it was held
    reg          held_reg;
    reg [SW-1:0] held_slot_reg;
    reg          held_cut_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            held_reg     <= 1'b0;
            held_cut_reg <= 1'b0;
        end else if (arm_take) begin
            held_reg      <= 1'b1;
            held_slot_reg <= arm_slot_in;
            held_cut_reg  <= arm_aborted_in;
        end else if (point_end) begin
            held_reg     <= 1'b0;
            held_cut_reg <= 1'b0;
        end else if (held_reg && cut_in && (cut_slot_in == held_slot_reg)) begin
            held_cut_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    wire [2:0] state = u_ctrl.state_reg;
    wire       in_point = (state != STATE_IDLE);

    always @(posedge clk) begin
        if (rst_n) begin
            // One point at a time, each taken point ends once
            take_valid: assert (!arm_take || arm_valid_in);
            take_idle: assert (!arm_take || !in_point);
            end_held: assert (!point_end || held_reg);
            held_exact: assert (held_reg == (in_point || point_end));

            // Aborted flag with its own point, never without an end
            aborted_end: assert (!aborted || point_end);
            end_abort: assert (!point_end || (aborted == held_cut_reg));
            capture_not_cut: assert (!(lane_enable != 4'd0 || first) || !held_cut_reg || point_end);

            // Inductive support
            state_range: assert (state <= STATE_RUN);
            end_idle: assert (!point_end || !in_point);
            slot_held: assert (!in_point || (u_ctrl.current_slot_reg == held_slot_reg));
            flag_held: assert (!in_point || (u_ctrl.current_aborted_reg == held_cut_reg));
            run_uncut: assert ((state != STATE_RUN) || !held_cut_reg);
        end
    end

endmodule
