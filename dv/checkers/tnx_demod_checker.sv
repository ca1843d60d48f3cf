// ============================================================================
// tnx_demod_checker.sv
// Demodulator assertions, bound into tnx_demod
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              i_cap_start_valid,
    input logic [             `TNX_PT_W-1:0] i_cap_start_point,
    input logic                              i_cap_cut_valid,
    input logic [           `TNX_SLOT_W-1:0] i_cap_cut_slot,
    input logic                              m_res_valid,
    input logic                              m_res_ready,
    input logic [             `TNX_PT_W-1:0] m_res_point,
    input logic                              m_res_aborted,
    input logic [           `TNX_CHAN_N-1:0] m_res_ovr,
    input logic [`TNX_CHAN_N*`TNX_ACC_W-1:0] m_res_i,
    input logic [`TNX_CHAN_N*`TNX_ACC_W-1:0] m_res_q,
    input logic [             `TNX_SLOT_W:0] queue_count,
    input logic [           `TNX_SLOT_N-1:0] live_slot,
    input logic                              retire_take,
    input logic                              result_valid,
    input logic                              result_ready,
    input logic [                       2:0] ctrl_state,
    input logic [                      11:0] wait_left
);

    // verilog_format: off
    localparam logic [2:0] STATE_WAIT = 3'd4;
    localparam logic [`TNX_SLOT_W:0] QUEUE_FULL = `TNX_SLOT_N;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Start fields
    // ------------------------------------------------------------------------
    wire [`TNX_SLOT_W-1:0] start_slot = i_cap_start_point[`TNX_PT_SLOT];
    wire [ `TNX_DWELL_W-1:0] start_dwell = i_cap_start_point[`TNX_PT_DWELL];
    wire [`TNX_SETTLE_W-1:0] start_settle = i_cap_start_point[`TNX_PT_SETTLE];
    wire [   `TNX_INC_W-1:0] start_increment = i_cap_start_point[`TNX_PT_INC];

    wire [47:0] increment_span = 48'(start_increment) * 48'(start_dwell);
    wire [47:0] increment_next = increment_span + 48'(start_dwell);

    // ------------------------------------------------------------------------
    // Starts and cuts
    // ------------------------------------------------------------------------
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_cap_start_valid |-> (queue_count != QUEUE_FULL));

    a_start_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_cap_start_valid |-> !live_slot[start_slot]);

    a_start_settle :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_cap_start_valid |-> (start_settle >= `TNX_SETTLE_MIN));

    a_start_dwell :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_cap_start_valid |-> (start_dwell >= `TNX_DWELL_MIN) && (start_dwell <= `TNX_DWELL_MAX));

    a_start_increment :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_cap_start_valid |-> (increment_span <= 48'h1_0000_0000) && (increment_next > 48'h1_0000_0000));

    a_cut_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_cap_cut_valid |-> live_slot[i_cap_cut_slot]);

    a_cut_after_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_cap_cut_valid && i_cap_start_valid |-> (i_cap_cut_slot != start_slot));

    // ------------------------------------------------------------------------
    // Capture timing and queue
    // ------------------------------------------------------------------------
    a_start_not_late :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctrl_state == STATE_WAIT) |-> (wait_left[11] || (wait_left == 12'd0)));

    a_retire_held :
    assert property (@(posedge clk) disable iff (!rst_n) retire_take |-> (queue_count != 0));

    // ------------------------------------------------------------------------
    // Result FIFO and handshake
    // ------------------------------------------------------------------------
    a_result_room :
    assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_ready);

    a_res_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_res_valid && !m_res_ready |=> m_res_valid);

    a_res_stable :
    assert property (@(posedge clk) disable iff (!rst_n) m_res_valid && !m_res_ready |=> $stable(
        m_res_point
    ) && $stable(
        m_res_aborted
    ) && $stable(
        m_res_ovr
    ) && $stable(
        m_res_i
    ) && $stable(
        m_res_q
    ));

    a_aborted_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_res_valid && m_res_aborted |-> (m_res_i == '0) && (m_res_q == '0) && (m_res_ovr == '0));

endmodule

bind tnx_demod tnx_demod_checker u_demod_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .i_cap_start_valid(i_cap_start_valid),
    .i_cap_start_point(i_cap_start_point),
    .i_cap_cut_valid  (i_cap_cut_valid),
    .i_cap_cut_slot   (i_cap_cut_slot),
    .m_res_valid      (m_res_valid),
    .m_res_ready      (m_res_ready),
    .m_res_point      (m_res_point),
    .m_res_aborted    (m_res_aborted),
    .m_res_ovr        (m_res_ovr),
    .m_res_i          (m_res_i),
    .m_res_q          (m_res_q),
    .queue_count      (queue_count),
    .live_slot        (u_queue.live_slot_reg),
    .retire_take      (retire_take),
    .result_valid     (result_valid_reg),
    .result_ready     (result_ready),
    .ctrl_state       (u_ctrl.state_reg),
    .wait_left        (u_ctrl.wait_left)
);
