// ============================================================================
// tnx_fifo_checker.sv
// Handshake and occupancy rules of tnx_fifo
// ============================================================================

module tnx_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [WIDTH-1:0]           m_data,
    input wire [$clog2(DEPTH+1)-1:0] o_count
);

    // Occupancy
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) o_count <= DEPTH);

    a_valid_count :
    assert property (@(posedge clk) disable iff (!rst_n) m_valid == (o_count != 0));

    a_ready_count :
    assert property (@(posedge clk) disable iff (!rst_n) s_ready == (o_count != DEPTH));

    // Output held until taken
    a_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_valid && !m_ready |=> m_valid && $stable(m_data));

    // Count follows the handshakes
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_count == $past(o_count) + ($past(s_valid && s_ready) ? 1 : 0) - ($past(m_valid && m_ready) ? 1 : 0)
        || !$past(rst_n));

endmodule

bind tnx_fifo tnx_fifo_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
) u_tnx_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .o_count(o_count)
);
