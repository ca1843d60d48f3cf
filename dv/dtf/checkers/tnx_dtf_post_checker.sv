// ============================================================================
// tnx_dtf_post_checker.sv
// Stream, credit and result checks of tnx_dtf_post
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_post_checker #(
    parameter DEPTH    = 36,
    parameter CREDIT_W = 6,
    parameter POST_LAT = 7
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        i_job_start,
    input wire                        i_window_sum_valid,
    input wire                        s_bin_valid,
    input wire                        s_bin_ready,
    input wire [      `TNX_BFP_W-1:0] s_bin_data,
    input wire                        m_entry_valid,
    input wire                        m_entry_ready,
    input wire [`TNX_DTF_ENTRY_W-1:0] m_entry_data,
    input wire [  `TNX_DTF_BIN_W-1:0] o_peak_bin,
    input wire [  `TNX_DTF_MAG_W-1:0] o_peak_mag,
    input wire                        o_first_none,
    input wire                        drained,
    input wire                        sum_ready_reg,
    input wire                        inject,
    input wire                        accept,
    input wire [        CREDIT_W-1:0] credit_reg,
    input wire [        POST_LAT-1:0] valid_reg,
    input wire                        fifo_ready,
    input wire [  `TNX_DTF_BIN_W-1:0] out_bin_reg
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n || i_job_start);

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_bin_hold :
    assert property (s_bin_valid && !s_bin_ready |=> s_bin_valid && $stable(s_bin_data));

    a_entry_hold :
    assert property (m_entry_valid && !m_entry_ready |=> m_entry_valid && $stable(m_entry_data));

    a_ready_in_reset :
    assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_bin_ready);

    a_ready_at_start :
    assert property (@(posedge clk) disable iff (1'b0) i_job_start |-> !s_bin_ready);

    // ------------------------------------------------------------------------
    // Pipeline order
    // ------------------------------------------------------------------------
    // No bin enters before the window sum has been converted, and the sum
    // never meets a bin at the CORDIC input
    a_bins_after_sum :
    assert property (accept |-> sum_ready_reg && drained);

    a_inject_alone :
    assert property (!(inject && accept));

    a_inject_needs_sum :
    assert property (inject |-> $past(i_window_sum_valid));

    a_credit_bound :
    assert property (credit_reg <= DEPTH);

    a_push_room :
    assert property (valid_reg[POST_LAT-1] |-> fifo_ready);

    // ------------------------------------------------------------------------
    // Entries and results
    // ------------------------------------------------------------------------
    a_reserved_zero :
    assert property (m_entry_valid |-> m_entry_data[55:36] == 20'd0 && m_entry_data[63:58] == 6'd0);

    a_zero_entry :
    assert property (m_entry_valid && m_entry_data[56+`TNX_DTF_FLAG_ZERO] |->
        m_entry_data[19:0] == `TNX_DTF_MAG_ZERO && m_entry_data[35:20] == 16'd0 &&
        !m_entry_data[56+`TNX_DTF_FLAG_ABOVE]);

    a_peak_not_below :
    assert property (m_entry_valid && m_entry_ready |=> $signed(
        o_peak_mag
    ) >= $signed(
        $past(m_entry_data[19:0])
    ));

    a_peak_seen :
    assert property (o_peak_bin <= out_bin_reg || out_bin_reg == 0);

    a_first_sticky :
    assert property (!o_first_none |=> !o_first_none);

endmodule

bind tnx_dtf_post tnx_dtf_post_checker #(
    .DEPTH   (DEPTH),
    .CREDIT_W(CREDIT_W),
    .POST_LAT(POST_LAT)
) u_tnx_dtf_post_checker (.*);
