// ============================================================================
// tnx_demod_queue_checker.sv
// Start queue order and abort flags, bound into tnx_demod_queue
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_queue_checker #(
    parameter TIME_W  = 12,
    parameter POINT_W = `TNX_PT_W
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   i_push_valid,
    input logic [    POINT_W-1:0] i_push_point,
    input logic [     TIME_W-1:0] i_push_time,
    input logic                   i_cut_valid,
    input logic [`TNX_SLOT_W-1:0] i_cut_slot,
    input logic                   o_arm_valid,
    input logic [    POINT_W-1:0] o_arm_point,
    input logic [     TIME_W-1:0] o_arm_time,
    input logic                   o_arm_aborted,
    input logic                   i_arm_take,
    input logic [    POINT_W-1:0] o_retire_point,
    input logic                   o_retire_aborted,
    input logic                   i_retire_take,
    input logic [  `TNX_SLOT_W:0] o_count
);

    localparam SN = `TNX_SLOT_N;
    localparam SW = `TNX_SLOT_W;
    localparam QW = SW + 1;

    // ------------------------------------------------------------------------
    // Shadow queue
    // ------------------------------------------------------------------------
    // Sequence numbers run modulo 16, positions modulo 8
    logic [     QW-1:0] push_seq;
    logic [     QW-1:0] arm_seq;
    logic [     QW-1:0] retire_seq;
    logic [POINT_W-1:0] shadow_point[SN];
    logic [ TIME_W-1:0] shadow_time [SN];
    logic [     SN-1:0] shadow_cut;
    logic [     SN-1:0] window;

    wire  [     QW-1:0] held = push_seq - retire_seq;
    wire  [     QW-1:0] pending = push_seq - arm_seq;
    wire  [     SW-1:0] arm_position = arm_seq[SW-1:0];
    wire  [     SW-1:0] retire_position = retire_seq[SW-1:0];

    always_comb begin
        window = '0;
        for (int s = 0; s < SN; s++) begin
            if (QW'(s) < held) window[retire_position+SW'(s)] = 1'b1;
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            push_seq   <= '0;
            arm_seq    <= '0;
            retire_seq <= '0;
        end else begin
            push_seq   <= push_seq + QW'(i_push_valid);
            arm_seq    <= arm_seq + QW'(i_arm_take);
            retire_seq <= retire_seq + QW'(i_retire_take);
        end

        for (int s = 0; s < SN; s++) begin
            if (i_cut_valid && window[s] && (shadow_point[s][`TNX_PT_SLOT] == i_cut_slot)) begin
                shadow_cut[s] <= 1'b1;
            end
        end
        if (i_push_valid) begin
            shadow_point[push_seq[SW-1:0]] <= i_push_point;
            shadow_time[push_seq[SW-1:0]]  <= i_push_time;
            shadow_cut[push_seq[SW-1:0]]   <= 1'b0;
        end
    end

    wire arm_cut_now = i_cut_valid && (i_cut_slot == shadow_point[arm_position][`TNX_PT_SLOT]);
    wire retire_cut_now = i_cut_valid && (i_cut_slot == shadow_point[retire_position][`TNX_PT_SLOT]);

    // ------------------------------------------------------------------------
    // Controller handshakes
    // ------------------------------------------------------------------------
    a_arm_take_pending :
    assert property (@(posedge clk) disable iff (!rst_n) i_arm_take |-> (pending != 0));

    a_retire_take_armed :
    assert property (@(posedge clk) disable iff (!rst_n) i_retire_take |-> (retire_seq != arm_seq));

    // ------------------------------------------------------------------------
    // No overflow, counts follow the handshakes
    // ------------------------------------------------------------------------
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) o_count <= SN);

    a_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n) o_count == held);

    a_arm_valid_pending :
    assert property (@(posedge clk) disable iff (!rst_n) o_arm_valid == (pending != 0));

    a_armed_held :
    assert property (@(posedge clk) disable iff (!rst_n) pending <= held);

    // ------------------------------------------------------------------------
    // Order kept, start time with its point
    // ------------------------------------------------------------------------
    a_arm_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_arm_valid |-> (o_arm_point == shadow_point[arm_position]) && (o_arm_time == shadow_time[arm_position]));

    a_retire_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (held != 0) |-> (o_retire_point == shadow_point[retire_position]));

    // ------------------------------------------------------------------------
    // Abort flag with its own point
    // ------------------------------------------------------------------------
    a_arm_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_arm_valid |-> (o_arm_aborted == (shadow_cut[arm_position] || arm_cut_now)));

    a_retire_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
        (held != 0) |-> (o_retire_aborted == (shadow_cut[retire_position] || retire_cut_now)));

endmodule

bind tnx_demod_queue tnx_demod_queue_checker #(
    .TIME_W (TIME_W),
    .POINT_W(POINT_W)
) u_demod_queue_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_push_valid    (i_push_valid),
    .i_push_point    (i_push_point),
    .i_push_time     (i_push_time),
    .i_cut_valid     (i_cut_valid),
    .i_cut_slot      (i_cut_slot),
    .o_arm_valid     (o_arm_valid),
    .o_arm_point     (o_arm_point),
    .o_arm_time      (o_arm_time),
    .o_arm_aborted   (o_arm_aborted),
    .i_arm_take      (i_arm_take),
    .o_retire_point  (o_retire_point),
    .o_retire_aborted(o_retire_aborted),
    .i_retire_take   (i_retire_take),
    .o_count         (o_count)
);

// ----------------------------------------------------------------------------
// Result order through the output FIFO
// ----------------------------------------------------------------------------
module tnx_demod_result_checker (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 retire_take,
    input logic [`TNX_PT_W-1:0] retire_point,
    input logic                 retire_aborted,
    input logic                 resolve_aborted,
    input logic                 m_res_valid,
    input logic                 m_res_ready,
    input logic [`TNX_PT_W-1:0] m_res_point,
    input logic                 m_res_aborted
);

    // The result register and four FIFO entries hold at most five results
    localparam DEPTH = 8;

    logic [          2:0] write_seq;
    logic [          2:0] read_seq;
    logic [`TNX_PT_W-1:0] shadow_point  [DEPTH];
    logic [    DEPTH-1:0] shadow_aborted;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            write_seq <= '0;
            read_seq  <= '0;
        end else begin
            write_seq <= write_seq + 3'(retire_take);
            read_seq  <= read_seq + 3'(m_res_valid && m_res_ready);
        end
        if (retire_take) begin
            shadow_point[write_seq]   <= retire_point;
            shadow_aborted[write_seq] <= retire_aborted || resolve_aborted;
        end
    end

    a_result_retired :
    assert property (@(posedge clk) disable iff (!rst_n) m_res_valid |-> (write_seq != read_seq));

    a_result_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_res_valid |-> (m_res_point == shadow_point[read_seq]) && (m_res_aborted == shadow_aborted[read_seq]));

endmodule

bind tnx_demod tnx_demod_result_checker u_demod_result_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .retire_take    (retire_take),
    .retire_point   (retire_point),
    .retire_aborted (retire_aborted),
    .resolve_aborted(resolve_aborted),
    .m_res_valid    (m_res_valid),
    .m_res_ready    (m_res_ready),
    .m_res_point    (m_res_point),
    .m_res_aborted  (m_res_aborted)
);

// ----------------------------------------------------------------------------
// Capture controller hand-over and aborted flag
// ----------------------------------------------------------------------------
module tnx_demod_ctrl_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   i_arm_valid,
    input logic [`TNX_SLOT_W-1:0] i_arm_slot,
    input logic                   i_arm_aborted,
    input logic                   o_arm_take,
    input logic                   i_cut_valid,
    input logic [`TNX_SLOT_W-1:0] i_cut_slot,
    input logic [ `TNX_LANES-1:0] o_lane_enable,
    input logic                   o_first,
    input logic                   o_end,
    input logic                   o_aborted,
    input logic [            2:0] state
);

    // A point is held from its take to its end, and counts as cut when it
    // was armed aborted or a cut named its slot while it was held
    logic                   held;
    logic [`TNX_SLOT_W-1:0] held_slot;
    logic                   held_cut;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            held     <= 1'b0;
            held_cut <= 1'b0;
        end else if (o_arm_take) begin
            held      <= 1'b1;
            held_slot <= i_arm_slot;
            held_cut  <= i_arm_aborted;
        end else if (o_end) begin
            held     <= 1'b0;
            held_cut <= 1'b0;
        end else if (held && i_cut_valid && (i_cut_slot == held_slot)) begin
            held_cut <= 1'b1;
        end
    end

    wire in_point = (state != 3'd0);

    a_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n) o_arm_take |-> i_arm_valid && !in_point);

    a_end_held :
    assert property (@(posedge clk) disable iff (!rst_n) o_end |-> held);

    a_held_exact :
    assert property (@(posedge clk) disable iff (!rst_n) held == (in_point || o_end));

    a_aborted_end :
    assert property (@(posedge clk) disable iff (!rst_n) o_aborted |-> o_end);

    a_end_abort :
    assert property (@(posedge clk) disable iff (!rst_n) o_end |-> (o_aborted == held_cut));

    a_capture_not_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((o_lane_enable != '0) || o_first) && held_cut |-> o_end);

endmodule

bind tnx_demod_ctrl tnx_demod_ctrl_checker u_demod_ctrl_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_arm_valid  (i_arm_valid),
    .i_arm_slot   (i_arm_slot),
    .i_arm_aborted(i_arm_aborted),
    .o_arm_take   (o_arm_take),
    .i_cut_valid  (i_cut_valid),
    .i_cut_slot   (i_cut_slot),
    .o_lane_enable(o_lane_enable),
    .o_first      (o_first),
    .o_end        (o_end),
    .o_aborted    (o_aborted),
    .state        (state_reg)
);
