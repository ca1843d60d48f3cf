// ============================================================================
// tnx_dds_checker.sv
// Bound assertions for the synthesizer
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds_checker (
    input wire                     clk,
    input wire                     rst_n,
    input wire [  `TNX_RAMP_W-1:0] i_ramp_log2,
    input wire                     s_point_valid,
    input wire                     s_point_ready,
    input wire [    `TNX_PT_W-1:0] s_point_data,
    input wire                     o_point_start,
    input wire                     o_withdraw_valid,
    input wire                     o_cap_start_valid,
    input wire                     o_cap_cut_valid,
    input wire                     m_tone_active_valid,
    input wire                     pend_valid,
    input wire [    `TNX_PT_W-1:0] pend_point,
    input wire                     play_valid,
    input wire                     play_tail,
    input wire                     play_ending,
    input wire [ `TNX_DWELL_W-2:0] play_body,
    input wire [              1:0] play_end_lane,
    input wire [  `TNX_RAMP_W-1:0] pend_ramp_log2,
    input wire [  `TNX_RAMP_W-1:0] play_ramp_log2,
    input wire                     play_last,
    input wire                     cap_sent,
    input wire                     cut_wait,
    input wire                     start_fire,
    input wire [`TNX_PHASE0_W-1:0] play_phase,
    input wire [             23:0] lane0_low,
    input wire [             23:0] lane0_high
);

    // ------------------------------------------------------------------------
    // Reference counters
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam SPAN_W = 24;
    localparam GAP    = `TNX_MIN_START_GAP;
    // verilog_format: on

    reg [SPAN_W-1:0] pend_cycles_reg;
    reg [SPAN_W-1:0] play_cycles_reg;
    reg [SPAN_W-1:0] since_start_reg;
    reg cut_reg;
    reg started_reg;

    wire [SPAN_W-1:0] ramp_len = {{(SPAN_W - 1) {1'b0}}, 1'b1} << i_ramp_log2;
    wire [SPAN_W-1:0] span = {3'd0, pend_point[`TNX_PT_SETTLE]} + {3'd0, pend_point[`TNX_PT_DWELL]} +
        ramp_len;
    wire [SPAN_W-1:0] span_cycles = (span + 24'd3) >> 2;

    always @(posedge clk) begin
        if (!rst_n) begin
            play_cycles_reg <= {SPAN_W{1'b0}};
            pend_cycles_reg <= {SPAN_W{1'b0}};
            since_start_reg <= GAP;
            cut_reg         <= 1'b0;
            started_reg     <= 1'b0;
        end else begin
            if (start_fire) pend_cycles_reg <= span_cycles;
            if (start_fire) play_cycles_reg <= {{(SPAN_W - 1) {1'b0}}, 1'b1};
            else if (play_valid) play_cycles_reg <= play_cycles_reg + 1'b1;

            if (start_fire) since_start_reg <= {SPAN_W{1'b0}};
            else if (since_start_reg < GAP) since_start_reg <= since_start_reg + 1'b1;

            if (start_fire) cut_reg <= 1'b0;
            else if (o_cap_cut_valid) cut_reg <= 1'b1;

            if (o_point_start) started_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Point handshake
    // ------------------------------------------------------------------------
    a_ready_holds :
    assert property (@(posedge clk) disable iff (!rst_n) s_point_ready && !s_point_valid |=> s_point_ready);

    a_ready_empty :
    assert property (@(posedge clk) disable iff (!rst_n) s_point_ready |-> !pend_valid);

    a_ready_ramp_down :
    assert property (@(posedge clk) disable iff (!rst_n) s_point_ready |-> !play_valid || play_ending);

    // A point is announced from its last dwell cycle, once no abort can cut it
    a_ending_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        play_valid |-> play_ending == (play_tail || (play_body == 1 && play_end_lane == 2'd0)));

    a_ready_in_reset :
    assert property (@(posedge clk) !rst_n |=> !s_point_ready);

    a_take_fills :
    assert property (@(posedge clk) disable iff (!rst_n) s_point_valid && s_point_ready |=> pend_valid);

    a_take_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_point_valid && s_point_ready |=> pend_point == $past(
        s_point_data
    ));

    a_withdraw_pending :
    assert property (@(posedge clk) disable iff (!rst_n) o_withdraw_valid |-> !pend_valid);

    // ------------------------------------------------------------------------
    // Start rules
    // ------------------------------------------------------------------------
    a_start_after_end :
    assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> !play_valid || play_last);

    a_start_gap :
    assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> since_start_reg >= GAP - 1);

    a_start_tone :
    assert property (@(posedge clk) disable iff (!rst_n) o_point_start |-> m_tone_active_valid);

    a_start_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) start_fire |=> o_point_start);

    // ------------------------------------------------------------------------
    // Start phase
    // ------------------------------------------------------------------------
    // Lane 0 starts at {PHASE, 32'b0}: the low half is zero in the first
    // generation cycle and the high half shows PHASE one cycle later
    a_start_phase_low :
    assert property (@(posedge clk) disable iff (!rst_n) o_point_start |-> lane0_low == 24'd0);

    a_start_phase_high :
    assert property (@(posedge clk) disable iff (!rst_n) o_point_start |=> lane0_high == {$past(
        play_phase
    ), 8'd0});

    // ------------------------------------------------------------------------
    // Point duration
    // ------------------------------------------------------------------------
    // An uncut point generates exactly ceil((S + D + R) / 4) cycles
    a_duration_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        play_last && !cut_reg && !cut_wait |-> play_cycles_reg == pend_cycles_reg);

    a_duration_bound :
    assert property (@(posedge clk) disable iff (!rst_n) play_valid |-> play_cycles_reg <= pend_cycles_reg);

    // ------------------------------------------------------------------------
    // Ramp length of each point
    // ------------------------------------------------------------------------
    // A point takes R at its handshake, while it is in flight, and keeps it
    // to its last ramp-down sample whatever RAMP is written meanwhile
    a_ramp_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_point_valid && s_point_ready |=> pend_ramp_log2 == $past(
        i_ramp_log2
    ));

    a_ramp_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> pend_ramp_log2 == i_ramp_log2);

    a_ramp_started :
    assert property (@(posedge clk) disable iff (!rst_n) start_fire |=> play_ramp_log2 == $past(
        pend_ramp_log2
    ));

    a_ramp_held :
    assert property (@(posedge clk) disable iff (!rst_n) !start_fire |=> play_ramp_log2 == $past(
        play_ramp_log2
    ));

    // The lanes read R one cycle late in the ramp down
    a_ramp_tail_settled :
    assert property (@(posedge clk) disable iff (!rst_n) play_valid && play_tail |-> play_ramp_log2 == $past(
        play_ramp_log2
    ));

    // ------------------------------------------------------------------------
    // Capture reports
    // ------------------------------------------------------------------------
    a_cut_after_start :
    assert property (@(posedge clk) disable iff (!rst_n) o_cap_cut_valid |-> cap_sent && !o_cap_start_valid);

    a_cut_once :
    assert property (@(posedge clk) disable iff (!rst_n) o_cap_cut_valid |=> !o_cap_cut_valid);

    a_cut_before_next :
    assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> !cut_wait);

    a_cap_start_started :
    assert property (@(posedge clk) disable iff (!rst_n) o_cap_start_valid |-> started_reg);

    a_ramp_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_ramp_log2 >= `TNX_RAMP_LOG2_MIN && i_ramp_log2 <= `TNX_RAMP_LOG2_MAX);

endmodule

bind tnx_dds tnx_dds_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .i_ramp_log2        (i_ramp_log2),
    .s_point_valid      (s_point_valid),
    .s_point_ready      (s_point_ready),
    .s_point_data       (s_point_data),
    .o_point_start      (o_point_start),
    .o_withdraw_valid   (o_withdraw_valid),
    .o_cap_start_valid  (o_cap_start_valid),
    .o_cap_cut_valid    (o_cap_cut_valid),
    .m_tone_active_valid(m_tone_active_valid),
    .pend_valid         (u_ctrl.pend_valid_reg),
    .pend_point         (u_ctrl.pend_point_reg),
    .play_valid         (u_ctrl.play_valid_reg),
    .play_tail          (u_ctrl.play_tail_reg),
    .play_ending        (u_ctrl.play_ending_reg),
    .play_body          (u_ctrl.play_body_reg),
    .play_end_lane      (u_ctrl.play_end_lane_reg),
    .pend_ramp_log2     (u_ctrl.pend_ramp_reg),
    .play_ramp_log2     (u_ctrl.play_ramp_reg),
    .play_last          (u_ctrl.play_last),
    .cap_sent           (u_ctrl.cap_sent_reg),
    .cut_wait           (u_ctrl.cut_wait_reg),
    .start_fire         (u_ctrl.start_fire),
    .play_phase         (u_ctrl.o_play_phase),
    .lane0_low          (u_phase.g_lane[0].low_reg),
    .lane0_high         (u_phase.g_lane[0].high_reg)
);
