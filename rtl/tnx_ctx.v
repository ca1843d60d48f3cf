// ============================================================================
// tnx_ctx.v
// Registers, descriptor queues and measurement contexts
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx #(
    parameter AXI_ADDR_W = 40,
    // Contexts built, from 1 to TNX_CTX_N. The others read as absent.
    parameter CONTEXTS   = `TNX_CTX_N
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] i_instance_id,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // Protection and strobes are ignored, every write is a whole word.
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // Global settings
    output wire                    o_enable,
    output wire [ `TNX_RAMP_W-1:0] o_ramp_log2,
    output wire [  `TNX_LAT_W-1:0] o_lat,
    output wire [`TNX_GUARD_W-1:0] o_guard_min,
    output wire [             7:0] o_guard_bins,
    output wire                    o_guard_write,

    // Head points and selection
    output wire [              `TNX_CTX_N-1:0] o_head_valid,
    output wire [    `TNX_CTX_N*`TNX_PT_W-1:0] o_head_point,
    output wire [`TNX_CTX_N*`TNX_WEIGHT_W-1:0] o_head_weight,
    input  wire [              `TNX_CTX_N-1:0] i_take,
    input  wire [              `TNX_CTX_N-1:0] i_defer_inc,
    input  wire [              `TNX_CTX_N-1:0] i_ovf_inc,
    input  wire                                i_busy,
    input  wire [                         1:0] i_bank_busy,
    input  wire [          `TNX_LIM_LINES-1:0] i_line_busy,

    // Abort
    output wire                  o_abort_valid,
    output wire [`TNX_CTX_W-1:0] o_abort_ctx,

    // Rings
    output wire [  `TNX_CTX_N*AXI_ADDR_W-1:0] o_ring_base,
    output wire [`TNX_CTX_N*`TNX_RSIZE_W-1:0] o_ring_size_log2,
    output wire [ `TNX_CTX_N*`TNX_HEAD_W-1:0] o_ring_tail,
    output wire [             `TNX_CTX_N-1:0] o_ring_reset,
    input  wire [ `TNX_CTX_N*`TNX_HEAD_W-1:0] i_ring_head,
    input  wire [             `TNX_CTX_N-1:0] i_ring_halted,
    input  wire [             `TNX_CTX_N-1:0] i_ctx_inflight,

    // Record completion
    input wire                  i_rec_done_valid,
    input wire [`TNX_CTX_W-1:0] i_rec_done_ctx,
    input wire                  i_rec_done_last,
    input wire                  i_rec_done_irq,
    input wire                  i_rec_done_err,

    // Worst margin
    input wire                     i_margin_valid,
    input wire [   `TNX_CTX_W-1:0] i_margin_ctx,
    input wire [`TNX_MARGIN_W-1:0] i_margin_value,

    // Frequency list reads
    output wire                  m_list_req_valid,
    input  wire                  m_list_req_ready,
    output wire [`TNX_CTX_W-1:0] m_list_req_ctx,
    output wire [AXI_ADDR_W-1:0] m_list_req_addr,
    input  wire                  s_list_rsp_valid,
    input  wire [`TNX_CTX_W-1:0] s_list_rsp_ctx,
    input  wire [         127:0] s_list_rsp_data,
    input  wire                  s_list_rsp_err,

    // Calibration table
    output wire                           o_cal_load_start,
    output wire                           o_cal_load_bank,
    output wire [         AXI_ADDR_W-1:0] o_cal_load_addr,
    output wire [  `TNX_CAL_POINTS_W-1:0] o_cal_load_points,
    input  wire                           i_cal_load_done,
    input  wire                           i_cal_load_err,
    output wire [       2*`TNX_FCW_W-1:0] o_cal_f0,
    output wire [               2*32-1:0] o_cal_recip_mant,
    output wire [                2*6-1:0] o_cal_recip_shift,
    output wire [2*`TNX_CAL_POINTS_W-1:0] o_cal_points,

    // Limit lines
    output wire                  o_lim_load_start,
    output wire [           3:0] o_lim_load_line,
    output wire [AXI_ADDR_W-1:0] o_lim_load_addr,
    input  wire                  i_lim_load_done,
    input  wire                  i_lim_load_err,

    output wire o_irq
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam LN = `TNX_LIM_LINES;

    // ------------------------------------------------------------------------
    // Parameter range
    // ------------------------------------------------------------------------
    // Verilog-2005 has no $error, so a size out of range instantiates a
    // module that does not exist. Elaboration then stops in every tool, and
    // the module name says which size is wrong.
    generate
        if (CONTEXTS < 1 || CONTEXTS > CN) begin : g_contexts_out_of_range
            tnx_ctx_contexts_out_of_range u_error ();
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Interconnect
    // ------------------------------------------------------------------------
    // Register commands
    wire                        wr_valid;
    wire [                15:0] wr_addr;
    wire [                31:0] wr_data;
    wire                        wr_done;
    wire [                 1:0] wr_resp;
    wire                        rd_valid;
    wire [                15:0] rd_addr;
    wire                        rd_done;
    wire [                31:0] rd_data;
    wire [                 1:0] rd_resp;

    // Queues and sweeps
    wire                        submit_valid;
    wire [              CW-1:0] submit_ctx;
    wire [               255:0] submit_desc;
    wire                        submit_done;
    wire [            CN*3-1:0] queue_count;
    wire [              LN-1:0] queue_line_used;
    wire [`TNX_RAMP_LOG2_MAX:0] queue_settle_below;
    wire [`TNX_RAMP_LOG2_MAX:0] sweep_settle_below;
    wire [              CN-1:0] running;
    wire [              CN-1:0] pop;
    wire [              CN-1:0] job_load;
    wire [              CN-1:0] next_valid;
    wire [              CN-1:0] prep_wait;
    wire [              CN-1:0] head_lim_en;
    wire [            CN*4-1:0] head_line;
    wire [ CN*`TNX_RAMP_W-1:0] head_settle_log2;
    wire [CN*`TNX_WEIGHT_W-1:0] head_weight;
    wire [              CN-1:0] read_now;
    wire                        load_valid;
    wire [              CW-1:0] load_ctx;
    wire [               255:0] load_desc;
    wire                        prep_valid;
    wire [              CW-1:0] prep_ctx;
    wire [      `TNX_INC_W-1:0] prep_inc;
    wire [      `TNX_FCW_W-1:0] prep_quot;
    wire [   `TNX_POINTS_W-1:0] prep_rem;
    wire [   `TNX_POINTS_W-1:0] prep_last_index;
    wire                        prep_down;
    wire                        prep_list;
    wire [                 1:0] sweep_bank_used;
    wire [              LN-1:0] sweep_line_used;
    wire                        abort_valid;
    wire [              CW-1:0] abort_ctx;
    wire [              CN-1:0] head_valid;
    wire [   CN*`TNX_FCW_W-1:0] run_fcw;
    wire [ CN*`TNX_DWELL_W-1:0] run_dwell;

    // List buffers
    wire [            CN*3-1:0] list_count;
    wire [   CN*`TNX_FCW_W-1:0] list_entry;
    wire [            CN*2-1:0] list_code;
    wire [              CN-1:0] list_pop;
    wire [              CN-1:0] list_flush;
    wire [              CN-1:0] err_flush;
    wire                        list_err_valid;
    wire [              CW-1:0] list_err_ctx;
    wire [      `TNX_ERR_W-1:0] list_err_code;
    wire                        list_req_valid;

    // Calibration
    wire                        cal_job_valid;
    wire [      `TNX_FCW_W-1:0] cal_step;
    wire                        cal_job_done;
    wire [                31:0] cal_mant;
    wire [                 5:0] cal_shift;
    wire                        cal_load_start;
    wire                        lim_load_start;
    wire                        active_bank;
    wire [                 1:0] bank_valid;

    // Counters
    wire                        clear_valid;
    wire [              CW-1:0] clear_ctx;
    wire [                 1:0] clear_sel;
    wire [           CN*32-1:0] points_done;
    wire [           CN*32-1:0] deferrals;
    wire [           CN*32-1:0] overflows;

    // A halted ring has no credit but is not full, so it counts no overflow
    wire [              CN-1:0] ovf_count = i_ovf_inc & ~i_ring_halted;
    wire [CN*`TNX_MARGIN_W-1:0] worst_margin;
    // verilator lint_off UNUSEDSIGNAL
    // Read only by the bound checker.
    wire                        pending_full;
    // verilator lint_on UNUSEDSIGNAL
    wire [              CN-1:0] ring_reset;
    wire                        irq;

    // ------------------------------------------------------------------------
    // AXI4-Lite channels
    // ------------------------------------------------------------------------
    tnx_ctx_axil u_axil (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (s_axil_wready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (s_axil_rready),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .o_wr_valid    (wr_valid),
        .o_wr_addr     (wr_addr),
        .o_wr_data     (wr_data),
        .i_wr_done     (wr_done),
        .i_wr_resp     (wr_resp),
        .o_rd_valid    (rd_valid),
        .o_rd_addr     (rd_addr),
        .i_rd_done     (rd_done),
        .i_rd_data     (rd_data),
        .i_rd_resp     (rd_resp)
    );

    // ------------------------------------------------------------------------
    // Register file
    // ------------------------------------------------------------------------
    tnx_ctx_regs #(
        .AXI_ADDR_W(AXI_ADDR_W),
        .CONTEXTS  (CONTEXTS)
    ) u_regs (
        .clk              (clk),
        .rst_n            (rst_n),
        .i_instance_id    (i_instance_id),
        .i_wr_valid       (wr_valid),
        .i_wr_addr        (wr_addr),
        .i_wr_data        (wr_data),
        .o_wr_done        (wr_done),
        .o_wr_resp        (wr_resp),
        .i_rd_valid       (rd_valid),
        .i_rd_addr        (rd_addr),
        .o_rd_done        (rd_done),
        .o_rd_data        (rd_data),
        .o_rd_resp        (rd_resp),
        .o_enable         (o_enable),
        .o_ramp_log2      (o_ramp_log2),
        .o_lat            (o_lat),
        .o_guard_min      (o_guard_min),
        .o_guard_bins     (o_guard_bins),
        .o_guard_write    (o_guard_write),
        .i_busy           (i_busy),
        .i_take_any       (|i_take),
        .i_bank_busy      (i_bank_busy),
        .i_line_busy      (i_line_busy),
        .i_queue_count    (queue_count),
        .i_queue_line_used(queue_line_used),
        .i_running        (running),
        .i_sweep_bank_used(sweep_bank_used),
        .i_sweep_line_used(sweep_line_used),
        .i_queue_settle_below(queue_settle_below),
        .i_sweep_settle_below(sweep_settle_below),
        .o_submit_valid   (submit_valid),
        .o_submit_ctx     (submit_ctx),
        .o_submit_desc    (submit_desc),
        .i_submit_done    (submit_done),
        .o_abort_valid    (abort_valid),
        .o_abort_ctx      (abort_ctx),
        .o_ring_base      (o_ring_base),
        .o_ring_size_log2 (o_ring_size_log2),
        .o_ring_tail      (o_ring_tail),
        .o_ring_reset     (ring_reset),
        .i_ring_head      (i_ring_head),
        .i_ring_halted    (i_ring_halted),
        .i_ctx_inflight   (i_ctx_inflight),
        .i_rec_done_valid (i_rec_done_valid),
        .i_rec_done_ctx   (i_rec_done_ctx),
        .i_rec_done_last  (i_rec_done_last),
        .i_rec_done_irq   (i_rec_done_irq),
        .i_rec_done_err   (i_rec_done_err),
        .i_list_err_valid (list_err_valid),
        .i_list_err_ctx   (list_err_ctx),
        .i_list_err_code  (list_err_code),
        .o_cal_job_valid  (cal_job_valid),
        .o_cal_step       (cal_step),
        .i_cal_job_done   (cal_job_done),
        .i_cal_mant       (cal_mant),
        .i_cal_shift      (cal_shift),
        .o_cal_load_start (cal_load_start),
        .o_cal_load_bank  (o_cal_load_bank),
        .o_cal_load_addr  (o_cal_load_addr),
        .o_cal_load_points(o_cal_load_points),
        .i_cal_load_done  (i_cal_load_done),
        .i_cal_load_err   (i_cal_load_err),
        .o_cal_f0         (o_cal_f0),
        .o_cal_recip_mant (o_cal_recip_mant),
        .o_cal_recip_shift(o_cal_recip_shift),
        .o_cal_points     (o_cal_points),
        .o_active_bank    (active_bank),
        .o_bank_valid     (bank_valid),
        .o_lim_load_start (lim_load_start),
        .o_lim_load_line  (o_lim_load_line),
        .o_lim_load_addr  (o_lim_load_addr),
        .i_lim_load_done  (i_lim_load_done),
        .i_lim_load_err   (i_lim_load_err),
        .o_clear_valid    (clear_valid),
        .o_clear_ctx      (clear_ctx),
        .o_clear_sel      (clear_sel),
        .i_points_done    (points_done),
        .i_deferrals      (deferrals),
        .i_overflows      (overflows),
        .i_worst_margin   (worst_margin),
        .o_irq            (irq)
    );

    // ------------------------------------------------------------------------
    // Queues, sweep start and divider
    // ------------------------------------------------------------------------
    tnx_ctx_engine #(
        .CONTEXTS(CONTEXTS)
    ) u_engine (
        .clk              (clk),
        .rst_n            (rst_n),
        .i_submit_valid   (submit_valid),
        .i_submit_ctx     (submit_ctx),
        .i_submit_desc    (submit_desc),
        .o_submit_done    (submit_done),
        .o_queue_count    (queue_count),
        .o_queue_line_used(queue_line_used),
        .o_queue_settle_below(queue_settle_below),
        .o_head_lim_en    (head_lim_en),
        .o_head_line      (head_line),
        .o_head_settle_log2(head_settle_log2),
        .o_head_weight    (head_weight),
        .o_job_load       (job_load),
        .i_pop            (pop),
        .i_next_valid     (next_valid),
        .i_prep_wait      (prep_wait),
        .i_running        (running),
        .i_run_fcw        (run_fcw),
        .i_run_dwell      (run_dwell),
        .i_discard_valid  (abort_valid),
        .i_discard_ctx    (abort_ctx),
        .o_read_now       (read_now),
        .o_load_valid     (load_valid),
        .o_load_ctx       (load_ctx),
        .o_load_desc      (load_desc),
        .o_prep_valid     (prep_valid),
        .o_prep_ctx       (prep_ctx),
        .o_prep_inc       (prep_inc),
        .o_prep_quot      (prep_quot),
        .o_prep_rem       (prep_rem),
        .o_prep_last_index(prep_last_index),
        .o_prep_down      (prep_down),
        .o_prep_list      (prep_list),
        .i_cal_job_valid  (cal_job_valid),
        .i_cal_step       (cal_step),
        .o_cal_job_done   (cal_job_done),
        .o_cal_mant       (cal_mant),
        .o_cal_shift      (cal_shift)
    );

    // ------------------------------------------------------------------------
    // Running sweeps and head points
    // ------------------------------------------------------------------------
    tnx_ctx_sweep #(
        .CONTEXTS(CONTEXTS)
    ) u_sweep (
        .clk              (clk),
        .rst_n            (rst_n),
        .i_queue_count    (queue_count),
        .i_head_lim_en    (head_lim_en),
        .i_head_line      (head_line),
        .i_head_settle_log2(head_settle_log2),
        .i_head_weight    (head_weight),
        .i_job_load       (job_load),
        .o_pop            (pop),
        .o_next_valid     (next_valid),
        .o_prep_wait      (prep_wait),
        .i_read_now       (read_now),
        .i_load_valid     (load_valid),
        .i_load_ctx       (load_ctx),
        .i_load_desc      (load_desc),
        .i_prep_valid     (prep_valid),
        .i_prep_ctx       (prep_ctx),
        .i_prep_inc       (prep_inc),
        .i_prep_quot      (prep_quot),
        .i_prep_rem       (prep_rem),
        .i_prep_last_index(prep_last_index),
        .i_prep_down      (prep_down),
        .i_prep_list      (prep_list),
        .i_take           (i_take),
        .i_discard_valid  (abort_valid),
        .i_discard_ctx    (abort_ctx),
        .i_list_count     (list_count),
        .i_list_entry     (list_entry),
        .i_list_code      (list_code),
        .o_list_pop       (list_pop),
        .i_active_bank    (active_bank),
        .i_bank_valid     (bank_valid),
        .o_head_valid     (head_valid),
        .o_head_point     (o_head_point),
        .o_head_weight    (o_head_weight),
        .o_running        (running),
        .o_bank_used      (sweep_bank_used),
        .o_line_used      (sweep_line_used),
        .o_settle_below   (sweep_settle_below),
        .o_err_valid      (list_err_valid),
        .o_err_ctx        (list_err_ctx),
        .o_err_code       (list_err_code),
        .o_err_flush      (err_flush)
    );

    // Start word and dwell of sweeps waiting for their preparation
    genvar g;
    generate
        for (g = 0; g < CN; g = g + 1) begin : g_run
            // verilator lint_off UNUSEDSIGNAL
            // Only the tuning word and dwell of the point are read here.
            wire [`TNX_PT_W-1:0] point = o_head_point[g*`TNX_PT_W+:`TNX_PT_W];
            // verilator lint_on UNUSEDSIGNAL

            assign run_fcw[g*`TNX_FCW_W+:`TNX_FCW_W]       = point[`TNX_PT_FCW];
            assign run_dwell[g*`TNX_DWELL_W+:`TNX_DWELL_W] = point[`TNX_PT_DWELL];
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Frequency list prefetch
    // ------------------------------------------------------------------------
    assign list_flush = err_flush | ({{CN - 1{1'b0}}, abort_valid} << abort_ctx);

    tnx_ctx_list #(
        .AXI_ADDR_W(AXI_ADDR_W),
        .CONTEXTS  (CONTEXTS)
    ) u_list (
        .clk             (clk),
        .rst_n           (rst_n),
        .i_load_valid    (load_valid),
        .i_load_ctx      (load_ctx),
        .i_load_desc     (load_desc),
        .i_flush         (list_flush),
        .i_pop           (list_pop),
        .o_count         (list_count),
        .o_entry         (list_entry),
        .o_code          (list_code),
        .m_list_req_valid(list_req_valid),
        .m_list_req_ready(m_list_req_ready),
        .m_list_req_ctx  (m_list_req_ctx),
        .m_list_req_addr (m_list_req_addr),
        .s_list_rsp_valid(s_list_rsp_valid),
        .s_list_rsp_ctx  (s_list_rsp_ctx),
        .s_list_rsp_data (s_list_rsp_data),
        .s_list_rsp_err  (s_list_rsp_err)
    );

    // ------------------------------------------------------------------------
    // Status counters
    // ------------------------------------------------------------------------
    tnx_ctx_counters #(
        .CONTEXTS(CONTEXTS)
    ) u_counters (
        .clk             (clk),
        .rst_n           (rst_n),
        .i_rec_done_valid(i_rec_done_valid),
        .i_rec_done_ctx  (i_rec_done_ctx),
        .i_rec_done_err  (i_rec_done_err),
        .i_defer_inc     (i_defer_inc),
        .i_ovf_inc       (ovf_count),
        .i_margin_valid  (i_margin_valid),
        .i_margin_ctx    (i_margin_ctx),
        .i_margin_value  (i_margin_value),
        .i_clear_valid   (clear_valid),
        .i_clear_ctx     (clear_ctx),
        .i_clear_sel     (clear_sel),
        .o_points_done   (points_done),
        .o_deferrals     (deferrals),
        .o_overflows     (overflows),
        .o_worst_margin  (worst_margin),
        .o_pending_full  (pending_full)
    );

    // ------------------------------------------------------------------------
    // Outputs held low in reset
    // ------------------------------------------------------------------------
    assign o_head_valid     = rst_n ? head_valid : {CN{1'b0}};
    assign o_abort_valid    = rst_n && abort_valid;
    assign o_abort_ctx      = abort_ctx;
    assign o_ring_reset     = rst_n ? ring_reset : {CN{1'b0}};
    assign m_list_req_valid = rst_n && list_req_valid;
    assign o_cal_load_start = rst_n && cal_load_start;
    assign o_lim_load_start = rst_n && lim_load_start;
    assign o_irq            = rst_n && irq;

endmodule
