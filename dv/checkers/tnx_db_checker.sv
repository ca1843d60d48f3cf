// ============================================================================
// tnx_db_checker.sv
// Handshake, ordering and pipeline checks of tnx_db
// ============================================================================

`include "tnx_defs.vh"

module tnx_db_checker #(
    parameter AXI_ADDR_W = 40,
    parameter INFLIGHT_W = 2
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              s_vec_valid,
    input wire                              s_vec_ready,
    input wire [`TNX_PT_W-1:0]              s_vec_point,
    input wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] s_vec_num,
    input wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] s_vec_den,
    input wire                              m_db_valid,
    input wire                              m_db_ready,
    input wire [`TNX_PT_W-1:0]              m_db_point,
    input wire [`TNX_CHAN_N*`TNX_CH_W-1:0]  m_db_ch,
    input wire [`TNX_PF_W-1:0]              m_db_pflags,
    input wire                              o_margin_valid,
    input wire                              i_lim_load_start,
    input wire                              o_lim_load_done,
    input wire                              o_lim_load_err,
    input wire                              m_rd_req_valid,
    input wire                              m_rd_req_ready,
    input wire [AXI_ADDR_W-1:0]             m_rd_req_addr,
    input wire                              s_rd_valid,
    input wire                              s_rd_ready,
    input wire                              in_busy_reg,
    input wire [INFLIGHT_W-1:0]             inflight_reg,
    input wire                              issue_last,
    input wire                              lookup_start_reg,
    input wire                              limit_valid,
    input wire                              meta_valid,
    input wire                              meta_ready,
    input wire                              ratio_valid,
    input wire                              mark_last,
    input wire                              out_ready
);

    localparam INFLIGHT = 3;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_in_hold: assert property (s_vec_valid && !s_vec_ready |=> s_vec_valid && $stable(s_vec_point) && $stable(s_vec_num) && $stable(s_vec_den));

    a_out_hold: assert property (m_db_valid && !m_db_ready |=> m_db_valid && $stable(m_db_point) && $stable(m_db_ch) && $stable(m_db_pflags));

    a_rd_req_hold: assert property (m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(m_rd_req_addr));

    a_ready_in_reset: assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_vec_ready);

    // ------------------------------------------------------------------------
    // Pipeline invariants
    // ------------------------------------------------------------------------
    a_inflight_bound: assert property (inflight_reg <= INFLIGHT);

    a_busy_blocks_input: assert property (in_busy_reg |-> !s_vec_ready);

    a_meta_room: assert property (issue_last |-> meta_ready);

    a_out_room: assert property (mark_last |-> out_ready);

    a_result_has_point: assert property (ratio_valid |-> meta_valid);

    a_limit_latency: assert property (lookup_start_reg |-> ##7 limit_valid);

    a_limit_before_push: assert property (issue_last |-> $past(limit_valid, 2));

    a_margin_with_point: assert property (o_margin_valid |-> $past(mark_last));

    // ------------------------------------------------------------------------
    // Line load
    // ------------------------------------------------------------------------
    a_load_once: assert property (!(o_lim_load_done && o_lim_load_err));

    a_rd_only_when_loading: assert property (s_rd_ready |-> !m_rd_req_valid);

    a_start_when_idle: assert property (i_lim_load_start |-> !m_rd_req_valid && !s_rd_ready);

    // ------------------------------------------------------------------------
    // One output per input, in order
    // ------------------------------------------------------------------------
    reg [`TNX_PT_W-1:0] order_queue[$];

    always @(posedge clk) begin
        if (!rst_n) begin
            order_queue.delete();
        end else begin
            if (m_db_valid && m_db_ready) begin
                a_out_expected: assert (order_queue.size() > 0 && order_queue[0] == m_db_point)
                else $error("tnx_db output %0h out of order", m_db_point[`TNX_PT_INDEX]);
                if (order_queue.size() > 0) begin
                    void'(order_queue.pop_front());
                end
            end
            if (s_vec_valid && s_vec_ready) begin
                order_queue.push_back(s_vec_point);
            end
        end
    end

endmodule

bind tnx_db tnx_db_checker #(
    .AXI_ADDR_W (AXI_ADDR_W)
) u_tnx_db_checker (.*);
