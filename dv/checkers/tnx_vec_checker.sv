// ============================================================================
// tnx_vec_checker.sv
// Handshake, ordering and pipeline checks of tnx_vec
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_checker #(
    parameter INFLIGHT_W = 2
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  s_res_valid,
    input wire                                  s_res_ready,
    input wire [`TNX_PT_W-1:0]                  s_res_point,
    input wire                                  s_res_aborted,
    input wire [`TNX_CHAN_N*`TNX_ACC_W-1:0]     s_res_i,
    input wire [`TNX_CHAN_N*`TNX_ACC_W-1:0]     s_res_q,
    input wire                                  m_vec_valid,
    input wire                                  m_vec_ready,
    input wire [`TNX_PT_W-1:0]                  m_vec_point,
    input wire [`TNX_CHAN_N*`TNX_BFP_W-1:0]     m_vec_num,
    input wire [`TNX_CHAN_N*`TNX_BFP_W-1:0]     m_vec_den,
    input wire [`TNX_CHAN_N*8-1:0]              m_vec_chflags,
    input wire [`TNX_CHAN_N-1:0]                m_vec_limit_ch,
    input wire [`TNX_PF_W-1:0]                  m_vec_pflags,
    input wire                                  o_cal_load_done,
    input wire                                  o_cal_load_err,
    input wire                                  m_rd_req_valid,
    input wire                                  in_busy_reg,
    input wire [INFLIGHT_W-1:0]                 inflight_reg,
    input wire                                  meta_valid,
    input wire                                  meta_ready,
    input wire                                  norm_valid,
    input wire                                  tail_ref,
    input wire                                  out_ready
);

    localparam INFLIGHT = 2;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_in_hold: assert property (s_res_valid && !s_res_ready |=> s_res_valid && $stable(s_res_point) && $stable(s_res_aborted) && $stable(s_res_i) && $stable(s_res_q));

    a_out_hold: assert property (m_vec_valid && !m_vec_ready |=> m_vec_valid && $stable(m_vec_point) && $stable(m_vec_num) && $stable(m_vec_den) && $stable(m_vec_chflags) && $stable(m_vec_limit_ch) && $stable(m_vec_pflags));

    a_ready_in_reset: assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_res_ready);

    // ------------------------------------------------------------------------
    // Pipeline invariants
    // ------------------------------------------------------------------------
    a_inflight_bound: assert property (inflight_reg <= INFLIGHT);

    a_busy_blocks_input: assert property (in_busy_reg |-> !s_res_ready);

    a_meta_room: assert property (s_res_valid && s_res_ready |-> meta_ready);

    a_out_room: assert property (tail_ref |-> out_ready);

    a_result_has_point: assert property (norm_valid |-> meta_valid);

    // Aborted points carry no correction and no limit
    a_aborted_plain: assert property (m_vec_valid && m_vec_pflags[`TNX_PF_ABORTED] |-> m_vec_limit_ch == 0 && !m_vec_pflags[`TNX_PF_UNCORR] && !m_vec_pflags[`TNX_PF_CLAMPED]);

    // The calibration store is held idle
    a_cal_idle: assert property (!o_cal_load_done && !o_cal_load_err && !m_rd_req_valid);

    // ------------------------------------------------------------------------
    // One output per input, in order
    // ------------------------------------------------------------------------
    reg [`TNX_PT_W-1:0] order_queue[$];

    always @(posedge clk) begin
        if (!rst_n) begin
            order_queue.delete();
        end else begin
            if (m_vec_valid && m_vec_ready) begin
                a_out_expected: assert (order_queue.size() > 0 && order_queue[0] == m_vec_point)
                else $error("tnx_vec output %0h out of order", m_vec_point[`TNX_PT_INDEX]);
                if (order_queue.size() > 0) begin
                    void'(order_queue.pop_front());
                end
            end
            if (s_res_valid && s_res_ready) begin
                order_queue.push_back(s_res_point);
            end
        end
    end

endmodule

bind tnx_vec tnx_vec_checker u_tnx_vec_checker (.*);
