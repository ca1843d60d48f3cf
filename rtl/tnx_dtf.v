// ============================================================================
// tnx_dtf.v
// Distance-to-fault engine
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`TNX_DTF_ADDR_W-1:0] s_axil_awaddr,
    // Protection and byte strobes are ignored, every write is a word write
    // verilator lint_off UNUSEDSIGNAL
    input  wire [                2:0] s_axil_awprot,
    input  wire [                3:0] s_axil_wstrb,
    input  wire [                2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [               31:0] s_axil_wdata,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    input  wire [`TNX_DTF_ADDR_W-1:0] s_axil_araddr,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,

    // AXI4 master
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [           3:0] m_axi_awid,
    output wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    output wire [         127:0] m_axi_wdata,
    output wire [          15:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,
    input  wire [           3:0] m_axi_bid,
    input  wire [           1:0] m_axi_bresp,
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    output wire [           3:0] m_axi_arid,
    output wire [AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,
    input  wire [           3:0] m_axi_rid,
    input  wire [         127:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,

    output wire irq
);

    // ------------------------------------------------------------------------
    // Interconnect
    // ------------------------------------------------------------------------

    // Job fields
    wire                            job_start;
    wire                            job_abort;
    wire                            job_halt;
    wire [          AXI_ADDR_W-1:0] job_in_addr;
    wire [   `TNX_DTF_STRIDE_W-1:0] job_stride;
    wire [     `TNX_DTF_RING_W-1:0] job_ring;
    wire [    `TNX_DTF_START_W-1:0] job_first;
    wire [    `TNX_DTF_COUNT_W-1:0] job_n;
    wire [     `TNX_DTF_MASK_W-1:0] job_mask;
    wire [   `TNX_DTF_WINDOW_W-1:0] job_window;
    wire [    `TNX_DTF_CHIRP_W-1:0] job_a;
    wire [    `TNX_DTF_CHIRP_W-1:0] job_b;
    wire [    `TNX_DTF_CHIRP_W-1:0] job_g0;
    wire [    `TNX_DTF_CHIRP_W-1:0] job_g1;
    wire [    `TNX_DTF_COUNT_W-1:0] job_m;
    wire [          AXI_ADDR_W-1:0] job_out_addr;
    wire [     `TNX_DTF_LOSS_W-1:0] job_loss_start;
    wire [     `TNX_DTF_STEP_W-1:0] job_loss_step;
    wire [     `TNX_DTF_LOSS_W-1:0] job_threshold;
    wire [ `TNX_DTF_LOG2_LEN_W-1:0] job_log2_len;
    wire [    `TNX_DTF_WSTEP_W-1:0] job_window_step;

    // Sequencer
    wire                            job_stop;
    wire                            job_end;
    wire [      `TNX_DTF_END_W-1:0] end_code;
    wire [     `TNX_DTF_PASS_W-1:0] pass;

    // Input entries
    wire                            in_entry_valid;
    wire                            in_entry_ready;
    wire [    `TNX_DTF_ENTRY_W-1:0] in_entry_data;
    wire                            fetch_error;
    wire                            fetch_idle;

    // Samples and kernel
    wire                            sample_valid;
    wire                            sample_ready;
    wire [   `TNX_DTF_SAMPLE_W-1:0] sample_data;
    wire                            kernel_valid;
    wire                            kernel_ready;
    wire [2*`TNX_DTF_COMPLEX_W-1:0] kernel_data;
    wire [     `TNX_DTF_WSUM_W-1:0] window_sum;
    wire                            window_sum_valid;
    wire [    `TNX_DTF_LEVEL_W-1:0] level_shift;
    wire [    `TNX_DTF_COUNT_W-1:0] subst_count;
    wire [    `TNX_DTF_COUNT_W-1:0] clip_count;

    // Bins
    wire                            bin_valid;
    wire                            bin_ready;
    wire [          `TNX_BFP_W-1:0] bin_data;

    // Output entries and results
    wire                            out_entry_valid;
    wire                            out_entry_ready;
    wire [    `TNX_DTF_ENTRY_W-1:0] out_entry_data;
    wire [      `TNX_DTF_BIN_W-1:0] peak_bin;
    wire [      `TNX_DTF_MAG_W-1:0] peak_mag;
    wire [      `TNX_DTF_BIN_W-1:0] first_bin;
    wire                            first_none;
    wire                            wr_error;
    wire                            wr_idle;
    wire                            wr_done;
    wire [    `TNX_DTF_COUNT_W-1:0] written_count;

    // ------------------------------------------------------------------------
    // Registers and job queue
    // ------------------------------------------------------------------------
    tnx_dtf_regs #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_regs (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axil_awvalid   (s_axil_awvalid),
        .s_axil_awready   (s_axil_awready),
        .s_axil_awaddr    (s_axil_awaddr),
        .s_axil_wvalid    (s_axil_wvalid),
        .s_axil_wready    (s_axil_wready),
        .s_axil_wdata     (s_axil_wdata),
        .s_axil_bvalid    (s_axil_bvalid),
        .s_axil_bready    (s_axil_bready),
        .s_axil_bresp     (s_axil_bresp),
        .s_axil_arvalid   (s_axil_arvalid),
        .s_axil_arready   (s_axil_arready),
        .s_axil_araddr    (s_axil_araddr),
        .s_axil_rvalid    (s_axil_rvalid),
        .s_axil_rready    (s_axil_rready),
        .s_axil_rdata     (s_axil_rdata),
        .s_axil_rresp     (s_axil_rresp),
        .o_job_start      (job_start),
        .o_job_abort      (job_abort),
        .o_job_halt       (job_halt),
        .o_job_in_addr    (job_in_addr),
        .o_job_stride     (job_stride),
        .o_job_ring       (job_ring),
        .o_job_first      (job_first),
        .o_job_n          (job_n),
        .o_job_mask       (job_mask),
        .o_job_window     (job_window),
        .o_job_a          (job_a),
        .o_job_b          (job_b),
        .o_job_g0         (job_g0),
        .o_job_g1         (job_g1),
        .o_job_m          (job_m),
        .o_job_out_addr   (job_out_addr),
        .o_job_loss_start (job_loss_start),
        .o_job_loss_step  (job_loss_step),
        .o_job_threshold  (job_threshold),
        .o_job_log2_len   (job_log2_len),
        .o_job_window_step(job_window_step),
        .i_job_end        (job_end),
        .i_end_code       (end_code),
        .i_pass           (pass),
        .i_peak_bin       (peak_bin),
        .i_peak_mag       (peak_mag),
        .i_first_bin      (first_bin),
        .i_first_none     (first_none),
        .i_subst_count    (subst_count),
        .i_clip_count     (clip_count),
        .i_written_count  (written_count),
        .irq              (irq)
    );

    // ------------------------------------------------------------------------
    // Input gather
    // ------------------------------------------------------------------------
    tnx_dtf_fetch #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_fetch (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_job_start  (job_start),
        .i_job_stop   (job_stop),
        .i_job_halt   (job_halt),
        .i_job_in_addr(job_in_addr),
        .i_job_stride (job_stride),
        .i_job_ring   (job_ring),
        .i_job_first  (job_first),
        .i_job_n      (job_n),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast),
        .m_entry_valid(in_entry_valid),
        .m_entry_ready(in_entry_ready),
        .m_entry_data (in_entry_data),
        .o_fetch_error(fetch_error),
        .o_fetch_idle (fetch_idle)
    );

    // ------------------------------------------------------------------------
    // Sample and kernel preparation
    // ------------------------------------------------------------------------
    tnx_dtf_prep u_prep (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_job_start       (job_start),
        .i_job_n           (job_n),
        .i_job_m           (job_m),
        .i_job_mask        (job_mask),
        .i_job_window      (job_window),
        .i_job_a           (job_a),
        .i_job_b           (job_b),
        .i_job_log2_len    (job_log2_len),
        .i_job_window_step (job_window_step),
        .s_entry_valid     (in_entry_valid),
        .s_entry_ready     (in_entry_ready),
        .s_entry_data      (in_entry_data),
        .m_sample_valid    (sample_valid),
        .m_sample_ready    (sample_ready),
        .m_sample_data     (sample_data),
        .m_kernel_valid    (kernel_valid),
        .m_kernel_ready    (kernel_ready),
        .m_kernel_data     (kernel_data),
        .o_window_sum      (window_sum),
        .o_window_sum_valid(window_sum_valid),
        .o_subst_count     (subst_count),
        .o_clip_count      (clip_count),
        .o_level_shift     (level_shift)
    );

    // ------------------------------------------------------------------------
    // Transforms and pass sequencer
    // ------------------------------------------------------------------------
    tnx_dtf_fft u_fft (
        .clk           (clk),
        .rst_n         (rst_n),
        .i_job_start   (job_start),
        .i_job_abort   (job_abort),
        .i_job_n       (job_n),
        .i_job_m       (job_m),
        .i_job_log2_len(job_log2_len),
        .s_kernel_valid(kernel_valid),
        .s_kernel_ready(kernel_ready),
        .s_kernel_data (kernel_data),
        .s_sample_valid(sample_valid),
        .s_sample_ready(sample_ready),
        .s_sample_data (sample_data),
        .i_fetch_error (fetch_error),
        .i_fetch_idle  (fetch_idle),
        .i_wr_error    (wr_error),
        .i_wr_idle     (wr_idle),
        .i_wr_done     (wr_done),
        .o_job_stop    (job_stop),
        .o_job_end     (job_end),
        .o_end_code    (end_code),
        .o_pass        (pass),
        .m_bin_valid   (bin_valid),
        .m_bin_ready   (bin_ready),
        .m_bin_data    (bin_data)
    );

    // ------------------------------------------------------------------------
    // Bins to output entries
    // ------------------------------------------------------------------------
    tnx_dtf_post u_post (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_job_start       (job_start),
        .i_job_m           (job_m),
        .i_job_b           (job_b),
        .i_job_g0          (job_g0),
        .i_job_g1          (job_g1),
        .i_job_loss_start  (job_loss_start),
        .i_job_loss_step   (job_loss_step),
        .i_job_threshold   (job_threshold),
        .i_window_sum      (window_sum),
        .i_window_sum_valid(window_sum_valid),
        .i_level_shift     (level_shift),
        .s_bin_valid       (bin_valid),
        .s_bin_ready       (bin_ready),
        .s_bin_data        (bin_data),
        .m_entry_valid     (out_entry_valid),
        .m_entry_ready     (out_entry_ready),
        .m_entry_data      (out_entry_data),
        .o_peak_bin        (peak_bin),
        .o_peak_mag        (peak_mag),
        .o_first_bin       (first_bin),
        .o_first_none      (first_none)
    );

    // ------------------------------------------------------------------------
    // Profile writes
    // ------------------------------------------------------------------------
    tnx_dtf_wr #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_wr (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_job_start    (job_start),
        .i_job_stop     (job_stop),
        .i_job_halt     (job_halt),
        .i_job_out_addr (job_out_addr),
        .i_job_m        (job_m),
        .s_entry_valid  (out_entry_valid),
        .s_entry_ready  (out_entry_ready),
        .s_entry_data   (out_entry_data),
        .m_axi_awvalid  (m_axi_awvalid),
        .m_axi_awready  (m_axi_awready),
        .m_axi_awid     (m_axi_awid),
        .m_axi_awaddr   (m_axi_awaddr),
        .m_axi_awlen    (m_axi_awlen),
        .m_axi_awsize   (m_axi_awsize),
        .m_axi_awburst  (m_axi_awburst),
        .m_axi_awcache  (m_axi_awcache),
        .m_axi_awprot   (m_axi_awprot),
        .m_axi_wvalid   (m_axi_wvalid),
        .m_axi_wready   (m_axi_wready),
        .m_axi_wdata    (m_axi_wdata),
        .m_axi_wstrb    (m_axi_wstrb),
        .m_axi_wlast    (m_axi_wlast),
        .m_axi_bvalid   (m_axi_bvalid),
        .m_axi_bready   (m_axi_bready),
        .m_axi_bid      (m_axi_bid),
        .m_axi_bresp    (m_axi_bresp),
        .o_wr_error     (wr_error),
        .o_wr_idle      (wr_idle),
        .o_wr_done      (wr_done),
        .o_written_count(written_count)
    );

endmodule
