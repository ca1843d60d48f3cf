// ============================================================================
// tnx_dtf_prep_checker.sv
// Stream and credit checks of tnx_dtf_prep
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_prep_checker #(
    parameter DEPTH     = 15,
    parameter CREDIT_W  = 4,
    parameter PIPE_LAT  = 12,
    parameter LEVEL_LAT = 7,
    parameter EXP_W     = 35,
    parameter ROUND_W   = 37
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   i_job_start,
    input wire        [    `TNX_DTF_COUNT_W-1:0] i_job_n,
    input wire                                   s_entry_valid,
    input wire                                   s_entry_ready,
    input wire        [    `TNX_DTF_ENTRY_W-1:0] s_entry_data,
    input wire                                   m_sample_valid,
    input wire                                   m_sample_ready,
    input wire        [   `TNX_DTF_SAMPLE_W-1:0] m_sample_data,
    input wire                                   m_kernel_valid,
    input wire                                   m_kernel_ready,
    input wire        [2*`TNX_DTF_COMPLEX_W-1:0] m_kernel_data,
    input wire        [     `TNX_DTF_WSUM_W-1:0] o_window_sum,
    input wire                                   o_window_sum_valid,
    input wire        [    `TNX_DTF_COUNT_W-1:0] o_subst_count,
    input wire        [    `TNX_DTF_COUNT_W-1:0] o_clip_count,
    input wire        [    `TNX_DTF_LEVEL_W-1:0] o_level_shift,
    input wire        [    `TNX_DTF_COUNT_W-1:0] entry_count_reg,
    input wire        [    `TNX_DTF_COUNT_W-1:0] read_count_reg,
    input wire                                   store_valid_reg,
    input wire                                   stored_reg,
    input wire                                   issue,
    input wire        [               EXP_W-1:0] exponent_total_reg,
    input wire        [           LEVEL_LAT-1:0] level_valid_reg,
    input wire        [            PIPE_LAT-4:0] subst_reg,
    input wire        [            CREDIT_W-1:0] credit_reg,
    input wire        [            PIPE_LAT-1:0] valid_reg,
    input wire signed [             ROUND_W-1:0] re_round,
    input wire signed [             ROUND_W-1:0] im_round,
    input wire                                   fifo_ready,
    input wire        [            CREDIT_W-1:0] fifo_count
);

    localparam SAMPLE_COMP_W = `TNX_DTF_SAMPLE_COMP_W;
    localparam signed [SAMPLE_COMP_W-1:0] COMP_MIN = {1'b1, {(SAMPLE_COMP_W - 1) {1'b0}}};
    localparam signed [ROUND_W-1:0] ROUND_MAX = {{(ROUND_W - SAMPLE_COMP_W + 1) {1'b0}}, {(SAMPLE_COMP_W - 1) {1'b1}}};
    localparam LEVEL_MAX = `TNX_DTF_MAG_CLIP + (1 << (`TNX_DTF_LEVEL_W - 1));
    localparam EXP_ONE = 1 << 24;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n || i_job_start);

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_entry_hold :
    assert property (s_entry_valid && !s_entry_ready |=> s_entry_valid && $stable(s_entry_data));

    a_sample_hold :
    assert property (m_sample_valid && !m_sample_ready |=> m_sample_valid && $stable(m_sample_data));

    a_kernel_hold :
    assert property (m_kernel_valid && !m_kernel_ready |=> m_kernel_valid && $stable(m_kernel_data));

    a_ready_in_reset :
    assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_entry_ready);

    a_ready_at_start :
    assert property (@(posedge clk) disable iff (1'b0) i_job_start |-> !s_entry_ready);

    // ------------------------------------------------------------------------
    // Credits and FIFO room
    // ------------------------------------------------------------------------
    a_credit_bound :
    assert property (credit_reg <= DEPTH);

    a_credit_covers :
    assert property (credit_reg == $countones(valid_reg) + fifo_count);

    a_push_room :
    assert property (valid_reg[PIPE_LAT-1] |-> fifo_ready);

    // ------------------------------------------------------------------------
    // Job counts
    // ------------------------------------------------------------------------
    // N as taken at the start, because the fields may change after the end
    reg [`TNX_DTF_COUNT_W-1:0] job_n_reg;

    always @(posedge clk) begin
        if (i_job_start) begin
            job_n_reg <= i_job_n;
        end
    end

    a_entries_bound :
    assert property (entry_count_reg <= job_n_reg);

    a_counts_bound :
    assert property (o_subst_count + o_clip_count <= entry_count_reg);

    a_sum_held :
    assert property (o_window_sum_valid |=> o_window_sum_valid && $stable(o_window_sum));

    a_sum_complete :
    assert property (o_window_sum_valid |-> entry_count_reg == job_n_reg);

    // ------------------------------------------------------------------------
    // Entry store and input level
    // ------------------------------------------------------------------------
    a_store_port :
    assert property (!(store_valid_reg && issue));

    a_read_after_store :
    assert property (issue |-> stored_reg && entry_count_reg == job_n_reg);

    a_reads_bound :
    assert property (read_count_reg <= job_n_reg);

    a_level_held :
    assert property (stored_reg |=> $stable(o_level_shift));

    a_level_drained :
    assert property (stored_reg |-> level_valid_reg == 0);

    a_level_range :
    assert property (o_level_shift <= LEVEL_MAX);

    // Every windowed sample that is not substituted lands below 2.0, with
    // the largest one at full scale
    a_sample_full_scale :
    assert property (valid_reg[5] && !subst_reg[3] |-> $signed(exponent_total_reg) < EXP_ONE);

    // Rounded products of kept entries lie within +/-(2^35 - 1), so the
    // saturation never changes them
    a_sample_unsaturated :
    assert property (valid_reg[PIPE_LAT-2] && !subst_reg[PIPE_LAT-4] |->
        re_round <= ROUND_MAX && re_round >= -ROUND_MAX && im_round <= ROUND_MAX && im_round >= -ROUND_MAX);

    // The most negative code never appears, since samples are saturated
    // symmetrically
    a_sample_symmetric :
    assert property (m_sample_valid |-> $signed(
        m_sample_data[SAMPLE_COMP_W-1:0]
    ) != COMP_MIN && $signed(
        m_sample_data[2*SAMPLE_COMP_W-1:SAMPLE_COMP_W]
    ) != COMP_MIN);

endmodule

bind tnx_dtf_prep tnx_dtf_prep_checker #(
    .DEPTH    (DEPTH),
    .CREDIT_W (CREDIT_W),
    .PIPE_LAT (PIPE_LAT),
    .LEVEL_LAT(LEVEL_LAT),
    .EXP_W    (EXP_W),
    .ROUND_W  (ROUND_W)
) u_tnx_dtf_prep_checker (.*);

// ============================================================================
// Kernel generator
// ============================================================================
module tnx_dtf_kernel_checker #(
    parameter DEPTH    = 10,
    parameter CREDIT_W = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   i_job_start,
    input wire                   m_kernel_valid,
    input wire                   m_kernel_ready,
    input wire [   CREDIT_W-1:0] credit_reg,
    input wire                   select_valid_reg,
    input wire                   phase_valid_reg,
    input wire [`TNX_SC_LAT-1:0] wave_valid_reg,
    input wire                   fifo_ready,
    input wire [   CREDIT_W-1:0] fifo_count
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n || i_job_start); a_credit_bound :
    assert property (credit_reg <= DEPTH);

    a_credit_covers :
    assert property (credit_reg == {{(CREDIT_W - 1) {1'b0}}, select_valid_reg} + {{(CREDIT_W - 1) {1'b0}}, phase_valid_reg} + $countones(
        wave_valid_reg
    ) + fifo_count);

    a_push_room :
    assert property (wave_valid_reg[`TNX_SC_LAT-1] |-> fifo_ready);

endmodule

bind tnx_dtf_kernel tnx_dtf_kernel_checker #(
    .DEPTH   (DEPTH),
    .CREDIT_W(CREDIT_W)
) u_tnx_dtf_kernel_checker (.*);
