// ============================================================================
// tnx_dtf_fft_checker.sv
// Buffer ownership, stream and pass checks of tnx_dtf_fft
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_fft_checker #(
    parameter ID_W = 2
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         i_job_start,
    input wire                         i_job_abort,
    input wire                         i_fetch_error,
    input wire                         i_fetch_idle,
    input wire                         i_wr_error,
    input wire                         i_wr_idle,
    input wire                         i_wr_done,
    input wire                         s_kernel_valid,
    input wire                         s_kernel_ready,
    input wire [                 95:0] s_kernel_data,
    input wire                         s_sample_valid,
    input wire                         s_sample_ready,
    input wire [`TNX_DTF_SAMPLE_W-1:0] s_sample_data,
    input wire                         m_bin_valid,
    input wire                         m_bin_ready,
    input wire [                 55:0] m_bin_data,
    input wire                         o_job_stop,
    input wire                         o_job_end,
    input wire [   `TNX_DTF_END_W-1:0] o_end_code,
    input wire [  `TNX_DTF_PASS_W-1:0] o_pass,
    input wire                         read_valid,
    input wire [             ID_W-1:0] src_id,
    input wire [             ID_W-1:0] coef_id,
    input wire [             ID_W-1:0] dst_id,
    input wire                         write_valid,
    input wire                         load_valid,
    input wire                         out_read_valid,
    input wire [             ID_W-1:0] out_id,
    input wire                         out_data_valid,
    input wire                         bin_room,
    input wire                         saturated,
    input wire [                  1:0] read_bank_a,
    input wire [                  1:0] write_bank_a,
    input wire [                  1:0] read_bank_b,
    input wire [                  1:0] write_bank_b,
    input wire [                  1:0] read_bank_c,
    input wire [                  1:0] write_bank_c
);

    localparam [ID_W-1:0] BUF_A = 2'd0;
    localparam [ID_W-1:0] BUF_B = 2'd1;
    localparam [ID_W-1:0] BUF_C = 2'd2;
    localparam [ID_W-1:0] BUF_NONE = 2'd3;

    // ------------------------------------------------------------------------
    // Roles of each buffer in this cycle
    // ------------------------------------------------------------------------
    function automatic logic [3:0] roles(input logic [ID_W-1:0] id);
        roles = {read_valid && (src_id == id || coef_id == id), out_read_valid && (out_id == id),
                 write_valid && (dst_id == id), load_valid && (id == BUF_C)};
    endfunction

    wire [3:0] roles_a = roles(BUF_A);
    wire [3:0] roles_b = roles(BUF_B);
    wire [3:0] roles_c = roles(BUF_C);

    // At most one role, written out for the formal tools
    wire       single_a = (roles_a & (roles_a - 4'd1)) == 4'd0;
    wire       single_b = (roles_b & (roles_b - 4'd1)) == 4'd0;
    wire       single_c = (roles_c & (roles_c - 4'd1)) == 4'd0;

    // The proofs read only the single-expression forms at the end
`ifndef FORMAL
    default clocking cb @(posedge clk);
    endclocking

    // Properties that look at $past are held off for one cycle after reset,
    // because a one-cycle reset leaves the pre-reset state in $past.
    logic past_rst_n_reg;

    always_ff @(posedge clk) past_rst_n_reg <= rst_n;

    default disable iff (!rst_n || !past_rst_n_reg);

    // ------------------------------------------------------------------------
    // Buffer ownership
    // ------------------------------------------------------------------------
    a_one_role_a: assert property (single_a);
    a_one_role_b: assert property (single_b);
    a_one_role_c: assert property (single_c);

    a_bank_a: assert property ((read_bank_a & write_bank_a) == 2'b00);
    a_bank_b: assert property ((read_bank_b & write_bank_b) == 2'b00);
    a_bank_c: assert property ((read_bank_c & write_bank_c) == 2'b00);

    // A stage never reads the buffer it writes
    a_src_not_dst: assert property (read_valid |-> src_id != dst_id && coef_id != dst_id && src_id != BUF_NONE);

    // Samples land in C only while the kernel pass owns A and B
    a_load_in_pass1: assert property (load_valid |-> o_pass == `TNX_DTF_PASS_KERNEL || o_pass == `TNX_DTF_PASS_ENDING);

    a_kernel_roles: assert property (read_valid && o_pass == `TNX_DTF_PASS_KERNEL |-> src_id != BUF_C && dst_id != BUF_C);

    // Roles hold while a stage's words are in flight
    a_dst_stable: assert property (write_valid && !$past(i_job_start) |-> $stable(dst_id));

    a_read_in_transform: assert property (
        read_valid |-> o_pass == `TNX_DTF_PASS_KERNEL || o_pass == `TNX_DTF_PASS_INPUT ||
                       o_pass == `TNX_DTF_PASS_INVERSE || o_pass == `TNX_DTF_PASS_ENDING);

    a_out_read_in_output: assert property (
        out_read_valid |-> o_pass == `TNX_DTF_PASS_OUTPUT || o_pass == `TNX_DTF_PASS_ENDING);

    // ------------------------------------------------------------------------
    // Datapath
    // ------------------------------------------------------------------------
    a_no_saturation: assert property (!saturated);

    a_bin_room: assert property (out_data_valid |-> bin_room);

    // ------------------------------------------------------------------------
    // Streams
    // ------------------------------------------------------------------------
    a_bin_hold: assert property (m_bin_valid && !m_bin_ready && !i_job_start |=> m_bin_valid && $stable(m_bin_data));

    a_kernel_hold: assert property (s_kernel_valid && !s_kernel_ready && !i_job_start |=> s_kernel_valid && $stable(s_kernel_data));

    a_sample_hold: assert property (s_sample_valid && !s_sample_ready && !i_job_start |=> s_sample_valid && $stable(s_sample_data));

    a_ready_idle: assert property (o_pass == `TNX_DTF_PASS_IDLE |-> !s_kernel_ready && !s_sample_ready);

    // ------------------------------------------------------------------------
    // Pass order and job end
    // ------------------------------------------------------------------------
    a_pass_order: assert property (
        !i_job_start && o_pass != $past(o_pass) |->
            (o_pass == `TNX_DTF_PASS_ENDING) ||
            ($past(o_pass) == `TNX_DTF_PASS_KERNEL && o_pass == `TNX_DTF_PASS_INPUT) ||
            ($past(o_pass) == `TNX_DTF_PASS_INPUT && o_pass == `TNX_DTF_PASS_INVERSE) ||
            ($past(o_pass) == `TNX_DTF_PASS_INVERSE && o_pass == `TNX_DTF_PASS_OUTPUT) ||
            ($past(o_pass) == `TNX_DTF_PASS_ENDING && o_pass == `TNX_DTF_PASS_IDLE) ||
            ($past(i_job_start) && o_pass == `TNX_DTF_PASS_KERNEL));

    a_start_pass: assert property (i_job_start |=> o_pass == `TNX_DTF_PASS_KERNEL);

    a_end_from_ending: assert property (o_job_end |-> $past(o_pass) == `TNX_DTF_PASS_ENDING && o_pass == `TNX_DTF_PASS_IDLE);

    a_end_done: assert property (o_job_end && o_end_code == `TNX_DTF_END_DONE |-> $past(i_wr_done) && !o_job_stop);

    a_end_stopped: assert property (o_job_end && o_end_code != `TNX_DTF_END_DONE |-> $past(i_fetch_idle && i_wr_idle) && o_job_stop);

    a_stop_held: assert property (o_job_stop && !i_job_start |=> o_job_stop);

    a_stop_cause: assert property (
        $rose(o_job_stop) |-> $past(i_job_abort) || $past(i_fetch_error) || $past(i_wr_error));

`endif

    // ------------------------------------------------------------------------
    // Single-expression forms for the formal proofs
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            f_one_role_a: assert (single_a);
            f_one_role_b: assert (single_b);
            f_one_role_c: assert (single_c);
            f_bank_a: assert ((read_bank_a & write_bank_a) == 2'b00);
            f_bank_b: assert ((read_bank_b & write_bank_b) == 2'b00);
            f_bank_c: assert ((read_bank_c & write_bank_c) == 2'b00);
            f_src_not_dst: assert (!read_valid || (src_id != dst_id && coef_id != dst_id && src_id != BUF_NONE));
            f_load_in_pass1: assert (!load_valid || o_pass == `TNX_DTF_PASS_KERNEL || o_pass == `TNX_DTF_PASS_ENDING);
            f_no_saturation: assert (!saturated);
            f_bin_room: assert (!out_data_valid || bin_room);
            f_ready_idle: assert (o_pass != `TNX_DTF_PASS_IDLE || (!s_kernel_ready && !s_sample_ready));
            f_end_idle: assert (!o_job_end || o_pass == `TNX_DTF_PASS_IDLE);
        end
    end

endmodule

bind tnx_dtf_fft tnx_dtf_fft_checker u_tnx_dtf_fft_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_job_start   (i_job_start),
    .i_job_abort   (i_job_abort),
    .i_fetch_error (i_fetch_error),
    .i_fetch_idle  (i_fetch_idle),
    .i_wr_error    (i_wr_error),
    .i_wr_idle     (i_wr_idle),
    .i_wr_done     (i_wr_done),
    .s_kernel_valid(s_kernel_valid),
    .s_kernel_ready(s_kernel_ready),
    .s_kernel_data (s_kernel_data),
    .s_sample_valid(s_sample_valid),
    .s_sample_ready(s_sample_ready),
    .s_sample_data (s_sample_data),
    .m_bin_valid   (m_bin_valid),
    .m_bin_ready   (m_bin_ready),
    .m_bin_data    (m_bin_data),
    .o_job_stop    (o_job_stop),
    .o_job_end     (o_job_end),
    .o_end_code    (o_end_code),
    .o_pass        (o_pass),
    .read_valid    (read_valid),
    .src_id        (src_id),
    .coef_id       (coef_id),
    .dst_id        (dst_id),
    .write_valid   (write_valid),
    .load_valid    (load_valid),
    .out_read_valid(out_read_valid),
    .out_id        (out_id),
    .out_data_valid(out_data_valid),
    .bin_room      (bin_room),
    .saturated     (saturated),
    .read_bank_a   (buffer_read[0]),
    .write_bank_a  (buffer_write[0]),
    .read_bank_b   (buffer_read[1]),
    .write_bank_b  (buffer_write[1]),
    .read_bank_c   (buffer_read[2]),
    .write_bank_c  (buffer_write[2])
);
