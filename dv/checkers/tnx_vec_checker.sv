// ============================================================================
// tnx_vec_checker.sv
// Handshake, slot, load and ordering checks of tnx_vec
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_checker #(
    parameter SLOTS  = 3,
    parameter SLOT_W = 2
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              s_res_valid,
    input wire                              s_res_ready,
    input wire [`TNX_PT_W-1:0]              s_res_point,
    input wire                              s_res_aborted,
    input wire [`TNX_CHAN_N*`TNX_ACC_W-1:0] s_res_i,
    input wire [`TNX_CHAN_N*`TNX_ACC_W-1:0] s_res_q,
    input wire                              m_vec_valid,
    input wire                              m_vec_ready,
    input wire [`TNX_PT_W-1:0]              m_vec_point,
    input wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] m_vec_num,
    input wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] m_vec_den,
    input wire [`TNX_CHAN_N*8-1:0]          m_vec_chflags,
    input wire [`TNX_CHAN_N-1:0]            m_vec_limit_ch,
    input wire [`TNX_PF_W-1:0]              m_vec_pflags,
    input wire                              i_cal_load_start,
    input wire                              o_cal_load_done,
    input wire                              o_cal_load_err,
    input wire                              m_rd_req_valid,
    input wire                              m_rd_req_ready,
    input wire [15:0]                       m_rd_req_beats,
    input wire                              s_rd_valid,
    input wire                              s_rd_ready,
    input wire                              load_active,
    input wire                              accept,
    input wire                              in_busy_reg,
    input wire [SLOTS-1:0]                  slot_busy_reg,
    input wire [SLOTS-1:0]                  slot_taken_reg,
    input wire [SLOTS-1:0]                  slot_complete_reg,
    input wire [SLOT_W-1:0]                 alloc_slot_reg,
    input wire [SLOT_W-1:0]                 out_slot_reg,
    input wire                              grid_valid,
    input wire                              read_valid,
    input wire                              interp_busy,
    input wire                              take,
    input wire [SLOT_W-1:0]                 take_slot,
    input wire                              complete,
    input wire [SLOT_W-1:0]                 complete_slot,
    input wire [SLOTS-1:0]                  seq_ready
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_in_hold: assert property (s_res_valid && !s_res_ready |=> s_res_valid && $stable(s_res_point) && $stable(s_res_aborted) && $stable(s_res_i) && $stable(s_res_q));

    a_out_hold: assert property (m_vec_valid && !m_vec_ready |=> m_vec_valid && $stable(m_vec_point) && $stable(m_vec_num) && $stable(m_vec_den) && $stable(m_vec_chflags) && $stable(m_vec_limit_ch) && $stable(m_vec_pflags));

    a_ready_in_reset: assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_res_ready && !s_rd_ready && !m_rd_req_valid);

    a_request_hold: assert property (m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(m_rd_req_beats));

    // ------------------------------------------------------------------------
    // Table load
    // ------------------------------------------------------------------------
    a_start_when_idle: assert property (i_cal_load_start |-> !load_active);

    a_beat_while_loading: assert property (s_rd_valid && s_rd_ready |-> load_active);

    a_request_while_loading: assert property (m_rd_req_valid |-> load_active);

    a_done_or_error: assert property (!(o_cal_load_done && o_cal_load_err));

    a_end_of_load: assert property (o_cal_load_done || o_cal_load_err |-> !load_active && $past(load_active));

    // Entries k and k + 1 are read in the two cycles after the grid result,
    // and the load waits in both
    a_point_reads_first: assert property (grid_valid |=> !s_rd_ready ##1 !s_rd_ready);

    // ------------------------------------------------------------------------
    // Slots and shared resources
    // ------------------------------------------------------------------------
    a_accept_free_slot: assert property (accept |-> !slot_busy_reg[alloc_slot_reg] && !in_busy_reg);

    a_interp_free: assert property (read_valid |-> !interp_busy);

    a_take_ready: assert property (take |-> seq_ready[take_slot]);

    a_complete_taken: assert property (complete |-> slot_busy_reg[complete_slot] && slot_taken_reg[complete_slot] && !slot_complete_reg[complete_slot]);

    a_output_busy: assert property (m_vec_valid |-> slot_busy_reg[out_slot_reg]);

    // ------------------------------------------------------------------------
    // Flags
    // ------------------------------------------------------------------------
    a_aborted_plain: assert property (m_vec_valid && m_vec_pflags[`TNX_PF_ABORTED] |-> m_vec_limit_ch == 0 && !m_vec_pflags[`TNX_PF_UNCORR] && !m_vec_pflags[`TNX_PF_CLAMPED]);

    a_channel0_plain: assert property (m_vec_valid |-> !m_vec_limit_ch[0]);

    a_clamp_needs_correction: assert property (m_vec_valid && m_vec_pflags[`TNX_PF_CLAMPED] |-> m_vec_limit_ch != 0);

    a_corrected_or_uncorrected: assert property (m_vec_valid && m_vec_pflags[`TNX_PF_UNCORR] |-> m_vec_limit_ch == 0);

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
