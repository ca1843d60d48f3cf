// ============================================================================
// tnx_dtf_fft.v
// Transform buffers, butterfly and pass sequencer
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_fft (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                           i_job_start,
    input wire                           i_job_abort,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_job_n,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_job_m,
    input wire [`TNX_DTF_LOG2_LEN_W-1:0] i_job_log2_len,

    // Kernel pairs from prep
    input  wire                            s_kernel_valid,
    output wire                            s_kernel_ready,
    input  wire [2*`TNX_DTF_COMPLEX_W-1:0] s_kernel_data,

    // Samples from prep
    input  wire                         s_sample_valid,
    output wire                         s_sample_ready,
    input  wire [`TNX_DTF_SAMPLE_W-1:0] s_sample_data,

    // Read and write sides
    input wire i_fetch_error,
    input wire i_fetch_idle,
    input wire i_wr_error,
    input wire i_wr_idle,
    input wire i_wr_done,

    // Job end
    output wire                       o_job_stop,
    output wire                       o_job_end,
    output wire [ `TNX_DTF_END_W-1:0] o_end_code,
    output wire [`TNX_DTF_PASS_W-1:0] o_pass,

    // Bins to post
    output wire                  m_bin_valid,
    input  wire                  m_bin_ready,
    output wire [`TNX_BFP_W-1:0] m_bin_data
);

    // ------------------------------------------------------------------------
    // Widths and buffer names
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam ADDR_W   = `TNX_DTF_ADDR_W;
    localparam BANK_W   = `TNX_DTF_BANK_ADDR_W;
    localparam WORD_W   = `TNX_DTF_BUF_WORD_W;
    localparam STREAM_W = `TNX_DTF_COMPLEX_W;
    localparam EXTRA_W  = `TNX_DTF_BUF_EXTRA_W;
    localparam EXP_W    = `TNX_DTF_EXP_W;
    localparam MAG_W    = `TNX_DTF_COMP_W - 1;
    localparam NORM_W   = 5;
    localparam SHIFT_W  = 2;
    localparam ID_W     = 2;
    localparam BUFFERS  = 3;
    localparam DEPTH    = 4;
    localparam FILL_W   = 3;

    localparam [ID_W-1:0] BUF_A = 2'd0;
    localparam [ID_W-1:0] BUF_C = 2'd2;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------
    wire               forward;
    wire               product;
    wire               stream;
    wire [ NORM_W-1:0] norm;
    wire [ NORM_W-1:0] norm_coef;
    wire [SHIFT_W-1:0] shift;
    wire [ BANK_W-1:0] span;
    wire               max_clear;
    wire [  MAG_W-1:0] stage_max;
    wire               bfly_busy;

    wire [ ADDR_W-2:0] twiddle_index;
    wire [ ADDR_W-2:0] twiddle_mask;
    wire [        4:0] twiddle_shift;

    wire               read_valid;
    wire [ BANK_W-1:0] read_addr0;
    wire [ BANK_W-1:0] read_addr1;
    wire [   ID_W-1:0] src_id;
    wire [   ID_W-1:0] coef_id;
    wire [   ID_W-1:0] dst_id;

    wire               data_valid;
    wire               data_parity;
    wire [ BANK_W-1:0] data_addr;
    wire               data_zero0;
    wire               data_zero1;

    wire               load_valid;
    wire               load_bank;
    wire [ BANK_W-1:0] load_addr;
    wire [ WORD_W-1:0] load_data;

    wire               out_read_valid;
    wire               out_read_bank;
    wire [ BANK_W-1:0] out_read_addr;
    wire [   ID_W-1:0] out_id;
    wire               out_data_valid;
    wire               out_data_bank;
    wire [  EXP_W-1:0] out_exp;
    wire [ FILL_W-1:0] out_fill;

    tnx_dtf_seq #(
        .FILL_W(FILL_W),
        .DEPTH (DEPTH)
    ) u_seq (
        .clk             (clk),
        .rst_n           (rst_n),
        .i_job_start     (i_job_start),
        .i_job_abort     (i_job_abort),
        .i_job_n         (i_job_n),
        .i_job_m         (i_job_m),
        .i_job_log2_len  (i_job_log2_len),
        .s_kernel_valid  (s_kernel_valid),
        .s_kernel_ready  (s_kernel_ready),
        .s_sample_valid  (s_sample_valid),
        .s_sample_ready  (s_sample_ready),
        .s_sample_data   (s_sample_data),
        .i_fetch_error   (i_fetch_error),
        .i_fetch_idle    (i_fetch_idle),
        .i_wr_error      (i_wr_error),
        .i_wr_idle       (i_wr_idle),
        .i_wr_done       (i_wr_done),
        .o_job_stop      (o_job_stop),
        .o_job_end       (o_job_end),
        .o_end_code      (o_end_code),
        .o_pass          (o_pass),
        .o_forward       (forward),
        .o_product       (product),
        .o_stream        (stream),
        .o_norm          (norm),
        .o_norm_coef     (norm_coef),
        .o_shift         (shift),
        .o_span          (span),
        .o_max_clear     (max_clear),
        .i_max           (stage_max),
        .i_bfly_busy     (bfly_busy),
        .o_twiddle_index (twiddle_index),
        .o_twiddle_mask  (twiddle_mask),
        .o_twiddle_shift (twiddle_shift),
        .o_read_valid    (read_valid),
        .o_read_addr0    (read_addr0),
        .o_read_addr1    (read_addr1),
        .o_src_id        (src_id),
        .o_coef_id       (coef_id),
        .o_dst_id        (dst_id),
        .o_data_valid    (data_valid),
        .o_data_parity   (data_parity),
        .o_data_addr     (data_addr),
        .o_data_zero0    (data_zero0),
        .o_data_zero1    (data_zero1),
        .o_load_valid    (load_valid),
        .o_load_bank     (load_bank),
        .o_load_addr     (load_addr),
        .o_load_data     (load_data),
        .o_out_read_valid(out_read_valid),
        .o_out_read_bank (out_read_bank),
        .o_out_read_addr (out_read_addr),
        .o_out_id        (out_id),
        .o_out_data_valid(out_data_valid),
        .o_out_data_bank (out_data_bank),
        .o_out_exp       (out_exp),
        .i_out_fill      (out_fill)
    );

    // ------------------------------------------------------------------------
    // Twiddles
    // ------------------------------------------------------------------------
    wire signed [`TNX_DTF_TWIDDLE_W-1:0] twiddle_cos;
    wire signed [`TNX_DTF_TWIDDLE_W-1:0] twiddle_sin;

    tnx_dtf_twiddle u_twiddle (
        .clk    (clk),
        .i_index(twiddle_index),
        .i_mask (twiddle_mask),
        .i_shift(twiddle_shift),
        .o_cos  (twiddle_cos),
        .o_sin  (twiddle_sin)
    );

    // ------------------------------------------------------------------------
    // Kernel words to buffer words
    // ------------------------------------------------------------------------
    function [WORD_W-1:0] widen;
        input [STREAM_W-1:0] word;
        begin
            widen = {word[STREAM_W-1:STREAM_W/2], {EXTRA_W{1'b0}}, word[STREAM_W/2-1:0], {EXTRA_W{1'b0}}};
        end
    endfunction

    // ------------------------------------------------------------------------
    // Kernel pairs, aligned with the buffer reads
    // ------------------------------------------------------------------------
    reg [2*STREAM_W-1:0] kernel_issue_reg;
    reg [  2*WORD_W-1:0] kernel_data_reg;

    always @(posedge clk) begin
        kernel_issue_reg <= s_kernel_data;
        kernel_data_reg <= {
            widen(kernel_issue_reg[STREAM_W+:STREAM_W]), widen(kernel_issue_reg[0+:STREAM_W])
        };
    end

    // ------------------------------------------------------------------------
    // Buffer ports
    // ------------------------------------------------------------------------
    // The sequencer gives each buffer at most one role per cycle: a butterfly
    // read, an output read, a butterfly write or a sample write.
    wire              write_valid;
    wire [BANK_W-1:0] write_addr0;
    wire [BANK_W-1:0] write_addr1;
    wire [WORD_W-1:0] write_data0;
    wire [WORD_W-1:0] write_data1;
    // Observed by the bound checker only
    // verilator lint_off UNUSEDSIGNAL
    wire              saturated;
    // verilator lint_on UNUSEDSIGNAL

    wire [WORD_W-1:0] bank_data0  [0:BUFFERS-1];
    wire [WORD_W-1:0] bank_data1  [0:BUFFERS-1];
    wire [       1:0] buffer_read [0:BUFFERS-1];
    wire [       1:0] buffer_write[0:BUFFERS-1];

    genvar buffer;
    generate
        for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
            wire [ID_W-1:0] id = buffer;

            wire bfly_read = read_valid && ((src_id == id) || (coef_id == id));
            wire out_read = out_read_valid && (out_id == id);
            wire bfly_write = write_valid && (dst_id == id);
            wire load_write = load_valid && (id == BUF_C);

            assign buffer_read[buffer] = bfly_read ? 2'b11 : (out_read ? {out_read_bank, !out_read_bank} : 2'b00);
            assign buffer_write[buffer] = bfly_write ? 2'b11 : (load_write ? {load_bank, !load_bank} : 2'b00);

            tnx_dtf_buffer u_buffer (
                .clk          (clk),
                .i_read_bank  (buffer_read[buffer]),
                .i_read_addr0 (bfly_read ? read_addr0 : out_read_addr),
                .i_read_addr1 (bfly_read ? read_addr1 : out_read_addr),
                .i_write_bank (buffer_write[buffer]),
                .i_write_addr0(bfly_write ? write_addr0 : load_addr),
                .i_write_addr1(bfly_write ? write_addr1 : load_addr),
                .i_write_data0(bfly_write ? write_data0 : load_data),
                .i_write_data1(bfly_write ? write_data1 : load_data),
                .o_read_data0 (bank_data0[buffer]),
                .o_read_data1 (bank_data1[buffer])
            );
        end
    endgenerate

    wire [  WORD_W-1:0] src_data0 = bank_data0[src_id];
    wire [  WORD_W-1:0] src_data1 = bank_data1[src_id];
    // The bins carry the top 24 bits of each component, so the bits below
    // are floored away
    // verilator lint_off UNUSEDSIGNAL
    wire [  WORD_W-1:0] out_word = out_data_bank ? bank_data1[out_id] : bank_data0[out_id];
    // verilator lint_on UNUSEDSIGNAL
    wire [STREAM_W-1:0] out_mantissas = {out_word[WORD_W-1:WORD_W/2+EXTRA_W], out_word[WORD_W/2-1:EXTRA_W]};

    // ------------------------------------------------------------------------
    // Butterfly
    // ------------------------------------------------------------------------
    tnx_dtf_bfly u_bfly (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_flush      (i_job_start),
        .i_forward    (forward),
        .i_product    (product),
        .i_stream     (stream),
        .i_norm       (norm),
        .i_norm_coef  (norm_coef),
        .i_shift      (shift),
        .i_span       (span),
        .i_valid      (data_valid),
        .i_parity     (data_parity),
        .i_addr       (data_addr),
        .i_zero0      (data_zero0),
        .i_zero1      (data_zero1),
        .i_src_data0  (src_data0),
        .i_src_data1  (src_data1),
        .i_coef_data0 (bank_data0[BUF_A]),
        .i_coef_data1 (bank_data1[BUF_A]),
        .i_stream_data(kernel_data_reg),
        .i_cos        (twiddle_cos),
        .i_sin        (twiddle_sin),
        .o_write_valid(write_valid),
        .o_write_addr0(write_addr0),
        .o_write_addr1(write_addr1),
        .o_write_data0(write_data0),
        .o_write_data1(write_data1),
        .o_saturated  (saturated),
        .i_max_clear  (max_clear),
        .o_max        (stage_max),
        .o_busy       (bfly_busy)
    );

    // ------------------------------------------------------------------------
    // Bin queue
    // ------------------------------------------------------------------------
    // Reads are issued only against free entries, so the queue never refuses
    // a word and its ready is left unused.
    // verilator lint_off UNUSEDSIGNAL
    wire bin_room;
    // verilator lint_on UNUSEDSIGNAL

    tnx_fifo #(
        .WIDTH(`TNX_BFP_W),
        .DEPTH(DEPTH)
    ) u_bin_fifo (
        .clk    (clk),
        .rst_n  (rst_n && !i_job_start),
        .s_valid(out_data_valid),
        .s_ready(bin_room),
        .s_data ({out_exp, out_mantissas}),
        .m_valid(m_bin_valid),
        .m_ready(m_bin_ready),
        .m_data (m_bin_data),
        .o_count(out_fill)
    );

endmodule
