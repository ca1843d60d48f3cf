// ============================================================================
// tnx_dtf_cover.sv
// Test plan cover points of the distance-to-fault engine
// ============================================================================

`include "tnx_dtf_defs.vh"

// Only the address and length fields of the bursts matter here
// verilator lint_off UNUSEDSIGNAL
module tnx_dtf_cover #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // Register block
    input wire                       submit,
    input wire [ `TNX_DTF_ERR_W-1:0] check_code,
    input wire                       abort,
    input wire                       running,
    input wire [`TNX_DTF_PASS_W-1:0] pass,

    // Job
    input wire                         job_start,
    input wire [       AXI_ADDR_W-1:0] job_in_addr,
    input wire [  `TNX_DTF_RING_W-1:0] job_ring,
    input wire [ `TNX_DTF_START_W-1:0] job_first,
    input wire [`TNX_DTF_WINDOW_W-1:0] job_window,
    input wire                         job_end,
    input wire [   `TNX_DTF_END_W-1:0] end_code,

    // AXI4 master
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [           7:0] m_axi_awlen,
    input wire                  m_axi_wvalid,
    input wire                  m_axi_wready,
    input wire [          15:0] m_axi_wstrb,
    input wire                  m_axi_wlast
);
    // verilator lint_on UNUSEDSIGNAL

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    wire       ar_fire = m_axi_arvalid && m_axi_arready;
    wire       aw_fire = m_axi_awvalid && m_axi_awready;
    wire       w_last = m_axi_wvalid && m_axi_wready && m_axi_wlast;
    wire       refused = submit && (check_code != `TNX_DTF_ERR_NONE);
    wire       abort_run = abort && running;

    // Bursts whose last beat is the last 16 bytes of a 4 KB page
    wire [8:0] ar_end = {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} + 9'd1;
    wire [8:0] aw_end = {1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen} + 9'd1;

    // A read of the ring's first entry in a job that starts past it
    wire       ring_base = (m_axi_araddr[AXI_ADDR_W-1:4] == job_in_addr[AXI_ADDR_W-1:4]);

    // ------------------------------------------------------------------------
    // Cover points
    // ------------------------------------------------------------------------
    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    cover_abort_pass1:       cover property (abort_run && (pass == `TNX_DTF_PASS_KERNEL));
    cover_abort_pass2:       cover property (abort_run && (pass == `TNX_DTF_PASS_INPUT));
    cover_abort_pass3:       cover property (abort_run && (pass == `TNX_DTF_PASS_INVERSE));
    cover_abort_pass4:       cover property (abort_run && (pass == `TNX_DTF_PASS_OUTPUT));
    cover_abort_pass5:       cover property (abort_run && (pass == `TNX_DTF_PASS_ENDING));

    cover_end_done:          cover property (job_end && (end_code == `TNX_DTF_END_DONE));
    cover_end_aborted:       cover property (job_end && (end_code == `TNX_DTF_END_ABORTED));
    cover_end_read_error:    cover property (job_end && (end_code == `TNX_DTF_END_READ));
    cover_end_write_error:   cover property (job_end && (end_code == `TNX_DTF_END_WRITE));

    cover_refused_full:      cover property (refused && (check_code == `TNX_DTF_ERR_FULL));
    cover_refused_abort:     cover property (refused && (check_code == `TNX_DTF_ERR_ABORT));
    cover_refused_n:         cover property (refused && (check_code == `TNX_DTF_ERR_N));
    cover_refused_m:         cover property (refused && (check_code == `TNX_DTF_ERR_M));
    cover_refused_in_align:  cover property (refused && (check_code == `TNX_DTF_ERR_IN_ALIGN));
    cover_refused_out_align: cover property (refused && (check_code == `TNX_DTF_ERR_OUT_ALIGN));
    cover_refused_stride:    cover property (refused && (check_code == `TNX_DTF_ERR_STRIDE));
    cover_refused_ring:      cover property (refused && (check_code == `TNX_DTF_ERR_RING));
    cover_refused_start:     cover property (refused && (check_code == `TNX_DTF_ERR_START));
    cover_refused_window:    cover property (refused && (check_code == `TNX_DTF_ERR_WINDOW));

    cover_ring_wrap:         cover property (
        ar_fire && (job_ring != {`TNX_DTF_RING_W{1'b0}}) && (job_first != {`TNX_DTF_START_W{1'b0}}) && ring_base);

    cover_odd_m:             cover property (w_last && (m_axi_wstrb == 16'h00FF));

    cover_read_page_end:     cover property (ar_fire && (m_axi_arlen != 8'd0) && (ar_end == 9'd256));
    cover_write_page_end:    cover property (aw_fire && (aw_end == 9'd256));

    cover_window_rect:       cover property (job_start && (job_window == `TNX_DTF_WIN_RECT));
    cover_window_hann:       cover property (job_start && (job_window == `TNX_DTF_WIN_HANN));
    cover_window_kaiser6:    cover property (job_start && (job_window == `TNX_DTF_WIN_KAISER6));
    cover_window_kaiser13:   cover property (job_start && (job_window == `TNX_DTF_WIN_KAISER13));

    // ------------------------------------------------------------------------
    // Coverage file
    // ------------------------------------------------------------------------
    // The testbench ends through libc exit, which skips the coverage write
    // of the generated main, so the write is registered as an exit handler.
`ifdef TNX_COVERAGE
    initial begin
        $c("{ static const int registered = std::atexit([] {",
           " Verilated::threadContextp()->coveragep()->write(); });", " (void)registered; }");
    end
`endif

endmodule

bind tnx_dtf tnx_dtf_cover #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_dtf_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .submit       (u_regs.submit),
    .check_code   (u_regs.check_code),
    .abort        (u_regs.abort),
    .running      (u_regs.running),
    .pass         (pass),
    .job_start    (job_start),
    .job_in_addr  (job_in_addr),
    .job_ring     (job_ring),
    .job_first    (job_first),
    .job_window   (job_window),
    .job_end      (job_end),
    .end_code     (end_code),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast)
);
