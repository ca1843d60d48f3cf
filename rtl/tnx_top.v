// ============================================================================
// tnx_top.v
// Tayberry-NEXT measurement engine instance
// ============================================================================

`include "tnx_defs.vh"

module tnx_top #(
    parameter AXI_ADDR_W = 40,
    parameter SB_LAT     = 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [1:0]                   i_instance_id,

    // AXI4-Lite slave
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [15:0]                  s_axil_awaddr,
    input  wire [2:0]                   s_axil_awprot,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    input  wire [31:0]                  s_axil_wdata,
    input  wire [3:0]                   s_axil_wstrb,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    output wire [1:0]                   s_axil_bresp,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    input  wire [15:0]                  s_axil_araddr,
    input  wire [2:0]                   s_axil_arprot,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    output wire [31:0]                  s_axil_rdata,
    output wire [1:0]                   s_axil_rresp,

    // AXI4 master
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [3:0]                   m_axi_awid,
    output wire [AXI_ADDR_W-1:0]        m_axi_awaddr,
    output wire [7:0]                   m_axi_awlen,
    output wire [2:0]                   m_axi_awsize,
    output wire [1:0]                   m_axi_awburst,
    output wire [3:0]                   m_axi_awcache,
    output wire [2:0]                   m_axi_awprot,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    output wire [127:0]                 m_axi_wdata,
    output wire [15:0]                  m_axi_wstrb,
    output wire                         m_axi_wlast,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    input  wire [3:0]                   m_axi_bid,
    input  wire [1:0]                   m_axi_bresp,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    output wire [3:0]                   m_axi_arid,
    output wire [AXI_ADDR_W-1:0]        m_axi_araddr,
    output wire [7:0]                   m_axi_arlen,
    output wire [2:0]                   m_axi_arsize,
    output wire [1:0]                   m_axi_arburst,
    output wire [3:0]                   m_axi_arcache,
    output wire [2:0]                   m_axi_arprot,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,
    input  wire [3:0]                   m_axi_rid,
    input  wire [127:0]                 m_axi_rdata,
    input  wire [1:0]                   m_axi_rresp,
    input  wire                         m_axi_rlast,

    // Converters
    input  wire [`TNX_ADC_BUS_W-1:0]    s_adc_data,
    input  wire [`TNX_STREAMS-1:0]      s_adc_ovr,
    output wire [`TNX_DAC_BUS_W-1:0]    m_dac_data,

    // Sideband, own outputs
    output wire                         m_tone_active_valid,
    output wire [`TNX_TONE_W-1:0]       m_tone_active_word,
    output wire [`TNX_GUARD_W-1:0]      m_tone_active_guard,
    output wire                         m_tone_claim_valid,
    output wire [`TNX_TONE_W-1:0]       m_tone_claim_word,
    output wire [`TNX_GUARD_W-1:0]      m_tone_claim_guard,

    // Sideband, all four instances by index
    input  wire [`TNX_INST_N-1:0]                s_tone_active_valid,
    input  wire [`TNX_INST_N*`TNX_TONE_W-1:0]    s_tone_active_word,
    input  wire [`TNX_INST_N*`TNX_GUARD_W-1:0]   s_tone_active_guard,
    input  wire [`TNX_INST_N-1:0]                s_tone_claim_valid,
    input  wire [`TNX_INST_N*`TNX_TONE_W-1:0]    s_tone_claim_word,
    input  wire [`TNX_INST_N*`TNX_GUARD_W-1:0]   s_tone_claim_guard,

    output wire                         irq
);

    localparam CN  = `TNX_CTX_N;
    localparam PTW = `TNX_PT_W;

    // ------------------------------------------------------------------------
    // Interconnect
    // ------------------------------------------------------------------------

    // Global settings
    wire                             cfg_enable;
    wire [`TNX_RAMP_W-1:0]           cfg_ramp_log2;
    wire [`TNX_LAT_W-1:0]            cfg_lat;
    wire [`TNX_GUARD_W-1:0]          cfg_guard_min;
    wire [7:0]                       cfg_guard_bins;
    wire                             cfg_guard_write;

    // Head points and selection
    wire [CN-1:0]                    head_valid;
    wire [CN*PTW-1:0]                head_point;
    wire [CN*`TNX_WEIGHT_W-1:0]      head_weight;
    wire [CN-1:0]                    sched_take;
    wire [CN-1:0]                    sched_defer_inc;
    wire [CN-1:0]                    sched_ovf_inc;
    wire                             sched_busy;
    wire [1:0]                       sched_bank_busy;
    wire [`TNX_LIM_LINES-1:0]        sched_line_busy;

    // Abort
    wire                             abort_valid;
    wire [`TNX_CTX_W-1:0]            abort_ctx;

    // Scheduler to synthesizer
    wire                             issue_valid;
    wire                             issue_ready;
    wire [PTW-1:0]                   issue_point;
    wire                             dds_point_start;
    wire                             dds_withdraw_valid;
    wire [`TNX_SLOT_W-1:0]           dds_withdraw_slot;
    wire [`TNX_CTX_W-1:0]            dds_withdraw_ctx;

    // Synthesizer to demodulator
    wire                             cap_start_valid;
    wire [PTW-1:0]                   cap_start_point;
    wire                             cap_cut_valid;
    wire [`TNX_SLOT_W-1:0]           cap_cut_slot;

    // Demodulator to vector unit
    wire                             res_valid;
    wire                             res_ready;
    wire [PTW-1:0]                   res_point;
    wire                             res_aborted;
    wire [`TNX_CHAN_N-1:0]           res_ovr;
    wire [`TNX_CHAN_N*`TNX_ACC_W-1:0] res_i;
    wire [`TNX_CHAN_N*`TNX_ACC_W-1:0] res_q;

    // Vector unit to dB unit
    wire                             vec_valid;
    wire                             vec_ready;
    wire [PTW-1:0]                   vec_point;
    wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] vec_num;
    wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] vec_den;
    wire [`TNX_CHAN_N*8-1:0]         vec_chflags;
    wire [`TNX_CHAN_N-1:0]           vec_limit_ch;
    wire [`TNX_PF_W-1:0]             vec_pflags;

    // dB unit to record writer
    wire                             db_valid;
    wire                             db_ready;
    wire [PTW-1:0]                   db_point;
    wire [`TNX_CHAN_N*`TNX_CH_W-1:0] db_ch;
    wire [`TNX_PF_W-1:0]             db_pflags;
    wire                             margin_valid;
    wire [`TNX_CTX_W-1:0]            margin_ctx;
    wire [`TNX_MARGIN_W-1:0]         margin_value;

    // Rings and credits
    wire [CN*AXI_ADDR_W-1:0]         ring_base;
    wire [CN*`TNX_RSIZE_W-1:0]       ring_size_log2;
    wire [CN*`TNX_HEAD_W-1:0]        ring_tail;
    wire [CN-1:0]                    ring_reset;
    wire [CN*`TNX_HEAD_W-1:0]        ring_head;
    wire [CN-1:0]                    ring_halted;
    wire [CN-1:0]                    ring_credit;
    wire [CN-1:0]                    ctx_inflight;
    wire                             ring_take_valid;
    wire [`TNX_CTX_W-1:0]            ring_take_ctx;
    wire                             ring_return_valid;
    wire [`TNX_CTX_W-1:0]            ring_return_ctx;
    wire                             credit_return;
    wire                             rec_done_valid;
    wire [`TNX_CTX_W-1:0]            rec_done_ctx;
    wire                             rec_done_last;
    wire                             rec_done_irq;
    wire                             rec_done_err;

    // Frequency list reads
    wire                             list_req_valid;
    wire                             list_req_ready;
    wire [`TNX_CTX_W-1:0]            list_req_ctx;
    wire [AXI_ADDR_W-1:0]            list_req_addr;
    wire                             list_rsp_valid;
    wire [`TNX_CTX_W-1:0]            list_rsp_ctx;
    wire [127:0]                     list_rsp_data;
    wire                             list_rsp_err;

    // Calibration table
    wire                             cal_load_start;
    wire                             cal_load_bank;
    wire [AXI_ADDR_W-1:0]            cal_load_addr;
    wire [`TNX_CAL_POINTS_W-1:0]     cal_load_points;
    wire                             cal_load_done;
    wire                             cal_load_err;
    wire [2*`TNX_FCW_W-1:0]          cal_f0;
    wire [2*32-1:0]                  cal_recip_mant;
    wire [2*6-1:0]                   cal_recip_shift;
    wire [2*`TNX_CAL_POINTS_W-1:0]   cal_points;
    wire                             cal_rd_req_valid;
    wire                             cal_rd_req_ready;
    wire [AXI_ADDR_W-1:0]            cal_rd_req_addr;
    wire [15:0]                      cal_rd_req_beats;
    wire                             cal_rd_valid;
    wire                             cal_rd_ready;
    wire [127:0]                     cal_rd_data;
    wire                             cal_rd_last;
    wire                             cal_rd_err;

    // Limit lines
    wire                             lim_load_start;
    wire [3:0]                       lim_load_line;
    wire [AXI_ADDR_W-1:0]            lim_load_addr;
    wire                             lim_load_done;
    wire                             lim_load_err;
    wire                             lim_rd_req_valid;
    wire                             lim_rd_req_ready;
    wire [AXI_ADDR_W-1:0]            lim_rd_req_addr;
    wire [15:0]                      lim_rd_req_beats;
    wire                             lim_rd_valid;
    wire                             lim_rd_ready;
    wire [127:0]                     lim_rd_data;
    wire                             lim_rd_last;
    wire                             lim_rd_err;

    // ------------------------------------------------------------------------
    // Registers, queues and contexts
    // ------------------------------------------------------------------------
    tnx_ctx #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) u_ctx (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_instance_id      (i_instance_id),
        .s_axil_awvalid     (s_axil_awvalid),
        .s_axil_awready     (s_axil_awready),
        .s_axil_awaddr      (s_axil_awaddr),
        .s_axil_awprot      (s_axil_awprot),
        .s_axil_wvalid      (s_axil_wvalid),
        .s_axil_wready      (s_axil_wready),
        .s_axil_wdata       (s_axil_wdata),
        .s_axil_wstrb       (s_axil_wstrb),
        .s_axil_bvalid      (s_axil_bvalid),
        .s_axil_bready      (s_axil_bready),
        .s_axil_bresp       (s_axil_bresp),
        .s_axil_arvalid     (s_axil_arvalid),
        .s_axil_arready     (s_axil_arready),
        .s_axil_araddr      (s_axil_araddr),
        .s_axil_arprot      (s_axil_arprot),
        .s_axil_rvalid      (s_axil_rvalid),
        .s_axil_rready      (s_axil_rready),
        .s_axil_rdata       (s_axil_rdata),
        .s_axil_rresp       (s_axil_rresp),
        .o_enable           (cfg_enable),
        .o_ramp_log2        (cfg_ramp_log2),
        .o_lat              (cfg_lat),
        .o_guard_min        (cfg_guard_min),
        .o_guard_bins       (cfg_guard_bins),
        .o_guard_write      (cfg_guard_write),
        .o_head_valid       (head_valid),
        .o_head_point       (head_point),
        .o_head_weight      (head_weight),
        .i_take             (sched_take),
        .i_defer_inc        (sched_defer_inc),
        .i_ovf_inc          (sched_ovf_inc),
        .i_busy             (sched_busy),
        .i_bank_busy        (sched_bank_busy),
        .i_line_busy        (sched_line_busy),
        .o_abort_valid      (abort_valid),
        .o_abort_ctx        (abort_ctx),
        .o_ring_base        (ring_base),
        .o_ring_size_log2   (ring_size_log2),
        .o_ring_tail        (ring_tail),
        .o_ring_reset       (ring_reset),
        .i_ring_head        (ring_head),
        .i_ring_halted      (ring_halted),
        .i_ctx_inflight     (ctx_inflight),
        .i_rec_done_valid   (rec_done_valid),
        .i_rec_done_ctx     (rec_done_ctx),
        .i_rec_done_last    (rec_done_last),
        .i_rec_done_irq     (rec_done_irq),
        .i_rec_done_err     (rec_done_err),
        .i_margin_valid     (margin_valid),
        .i_margin_ctx       (margin_ctx),
        .i_margin_value     (margin_value),
        .m_list_req_valid   (list_req_valid),
        .m_list_req_ready   (list_req_ready),
        .m_list_req_ctx     (list_req_ctx),
        .m_list_req_addr    (list_req_addr),
        .s_list_rsp_valid   (list_rsp_valid),
        .s_list_rsp_ctx     (list_rsp_ctx),
        .s_list_rsp_data    (list_rsp_data),
        .s_list_rsp_err     (list_rsp_err),
        .o_cal_load_start   (cal_load_start),
        .o_cal_load_bank    (cal_load_bank),
        .o_cal_load_addr    (cal_load_addr),
        .o_cal_load_points  (cal_load_points),
        .i_cal_load_done    (cal_load_done),
        .i_cal_load_err     (cal_load_err),
        .o_cal_f0           (cal_f0),
        .o_cal_recip_mant   (cal_recip_mant),
        .o_cal_recip_shift  (cal_recip_shift),
        .o_cal_points       (cal_points),
        .o_lim_load_start   (lim_load_start),
        .o_lim_load_line    (lim_load_line),
        .o_lim_load_addr    (lim_load_addr),
        .i_lim_load_done    (lim_load_done),
        .i_lim_load_err     (lim_load_err),
        .o_irq              (irq)
    );

    // ------------------------------------------------------------------------
    // Point selection and sideband claims
    // ------------------------------------------------------------------------
    tnx_sched #(
        .SB_LAT (SB_LAT)
    ) u_sched (
        .clk                 (clk),
        .rst_n               (rst_n),
        .i_instance_id       (i_instance_id),
        .i_enable            (cfg_enable),
        .i_guard_min         (cfg_guard_min),
        .i_guard_bins        (cfg_guard_bins),
        .i_guard_write       (cfg_guard_write),
        .i_head_valid        (head_valid),
        .i_head_point        (head_point),
        .i_head_weight       (head_weight),
        .o_take              (sched_take),
        .o_defer_inc         (sched_defer_inc),
        .o_ovf_inc           (sched_ovf_inc),
        .o_busy              (sched_busy),
        .o_bank_busy         (sched_bank_busy),
        .o_line_busy         (sched_line_busy),
        .i_abort_valid       (abort_valid),
        .i_abort_ctx         (abort_ctx),
        .i_ring_credit       (ring_credit),
        .o_ring_take_valid   (ring_take_valid),
        .o_ring_take_ctx     (ring_take_ctx),
        .o_ring_return_valid (ring_return_valid),
        .o_ring_return_ctx   (ring_return_ctx),
        .i_credit_return     (credit_return),
        .m_point_valid       (issue_valid),
        .m_point_ready       (issue_ready),
        .m_point_data        (issue_point),
        .i_point_start       (dds_point_start),
        .i_withdraw_valid    (dds_withdraw_valid),
        .i_withdraw_slot     (dds_withdraw_slot),
        .i_withdraw_ctx      (dds_withdraw_ctx),
        .m_tone_claim_valid  (m_tone_claim_valid),
        .m_tone_claim_word   (m_tone_claim_word),
        .m_tone_claim_guard  (m_tone_claim_guard),
        .s_tone_active_valid (s_tone_active_valid),
        .s_tone_active_word  (s_tone_active_word),
        .s_tone_active_guard (s_tone_active_guard),
        .s_tone_claim_valid  (s_tone_claim_valid),
        .s_tone_claim_word   (s_tone_claim_word),
        .s_tone_claim_guard  (s_tone_claim_guard)
    );

    // ------------------------------------------------------------------------
    // Synthesizer
    // ------------------------------------------------------------------------
    tnx_dds u_dds (
        .clk                 (clk),
        .rst_n               (rst_n),
        .i_ramp_log2         (cfg_ramp_log2),
        .s_point_valid       (issue_valid),
        .s_point_ready       (issue_ready),
        .s_point_data        (issue_point),
        .o_point_start       (dds_point_start),
        .i_abort_valid       (abort_valid),
        .i_abort_ctx         (abort_ctx),
        .o_withdraw_valid    (dds_withdraw_valid),
        .o_withdraw_slot     (dds_withdraw_slot),
        .o_withdraw_ctx      (dds_withdraw_ctx),
        .o_cap_start_valid   (cap_start_valid),
        .o_cap_start_point   (cap_start_point),
        .o_cap_cut_valid     (cap_cut_valid),
        .o_cap_cut_slot      (cap_cut_slot),
        .m_dac_data          (m_dac_data),
        .m_tone_active_valid (m_tone_active_valid),
        .m_tone_active_word  (m_tone_active_word),
        .m_tone_active_guard (m_tone_active_guard)
    );

    // ------------------------------------------------------------------------
    // Demodulator
    // ------------------------------------------------------------------------
    tnx_demod u_demod (
        .clk                 (clk),
        .rst_n               (rst_n),
        .i_instance_id       (i_instance_id),
        .i_lat               (cfg_lat),
        .s_adc_data          (s_adc_data),
        .s_adc_ovr           (s_adc_ovr),
        .i_cap_start_valid   (cap_start_valid),
        .i_cap_start_point   (cap_start_point),
        .i_cap_cut_valid     (cap_cut_valid),
        .i_cap_cut_slot      (cap_cut_slot),
        .m_res_valid         (res_valid),
        .m_res_ready         (res_ready),
        .m_res_point         (res_point),
        .m_res_aborted       (res_aborted),
        .m_res_ovr           (res_ovr),
        .m_res_i             (res_i),
        .m_res_q             (res_q)
    );

    // ------------------------------------------------------------------------
    // Vector correction
    // ------------------------------------------------------------------------
    tnx_vec #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) u_vec (
        .clk                 (clk),
        .rst_n               (rst_n),
        .i_instance_id       (i_instance_id),
        .s_res_valid         (res_valid),
        .s_res_ready         (res_ready),
        .s_res_point         (res_point),
        .s_res_aborted       (res_aborted),
        .s_res_ovr           (res_ovr),
        .s_res_i             (res_i),
        .s_res_q             (res_q),
        .m_vec_valid         (vec_valid),
        .m_vec_ready         (vec_ready),
        .m_vec_point         (vec_point),
        .m_vec_num           (vec_num),
        .m_vec_den           (vec_den),
        .m_vec_chflags       (vec_chflags),
        .m_vec_limit_ch      (vec_limit_ch),
        .m_vec_pflags        (vec_pflags),
        .i_cal_load_start    (cal_load_start),
        .i_cal_load_bank     (cal_load_bank),
        .i_cal_load_addr     (cal_load_addr),
        .i_cal_load_points   (cal_load_points),
        .o_cal_load_done     (cal_load_done),
        .o_cal_load_err      (cal_load_err),
        .i_cal_f0            (cal_f0),
        .i_cal_recip_mant    (cal_recip_mant),
        .i_cal_recip_shift   (cal_recip_shift),
        .i_cal_points        (cal_points),
        .m_rd_req_valid      (cal_rd_req_valid),
        .m_rd_req_ready      (cal_rd_req_ready),
        .m_rd_req_addr       (cal_rd_req_addr),
        .m_rd_req_beats      (cal_rd_req_beats),
        .s_rd_valid          (cal_rd_valid),
        .s_rd_ready          (cal_rd_ready),
        .s_rd_data           (cal_rd_data),
        .s_rd_last           (cal_rd_last),
        .s_rd_err            (cal_rd_err)
    );

    // ------------------------------------------------------------------------
    // Magnitude, phase and limits
    // ------------------------------------------------------------------------
    tnx_db #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) u_db (
        .clk                 (clk),
        .rst_n               (rst_n),
        .s_vec_valid         (vec_valid),
        .s_vec_ready         (vec_ready),
        .s_vec_point         (vec_point),
        .s_vec_num           (vec_num),
        .s_vec_den           (vec_den),
        .s_vec_chflags       (vec_chflags),
        .s_vec_limit_ch      (vec_limit_ch),
        .s_vec_pflags        (vec_pflags),
        .m_db_valid          (db_valid),
        .m_db_ready          (db_ready),
        .m_db_point          (db_point),
        .m_db_ch             (db_ch),
        .m_db_pflags         (db_pflags),
        .o_margin_valid      (margin_valid),
        .o_margin_ctx        (margin_ctx),
        .o_margin_value      (margin_value),
        .i_lim_load_start    (lim_load_start),
        .i_lim_load_line     (lim_load_line),
        .i_lim_load_addr     (lim_load_addr),
        .o_lim_load_done     (lim_load_done),
        .o_lim_load_err      (lim_load_err),
        .m_rd_req_valid      (lim_rd_req_valid),
        .m_rd_req_ready      (lim_rd_req_ready),
        .m_rd_req_addr       (lim_rd_req_addr),
        .m_rd_req_beats      (lim_rd_req_beats),
        .s_rd_valid          (lim_rd_valid),
        .s_rd_ready          (lim_rd_ready),
        .s_rd_data           (lim_rd_data),
        .s_rd_last           (lim_rd_last),
        .s_rd_err            (lim_rd_err)
    );

    // ------------------------------------------------------------------------
    // Result rings and memory reads
    // ------------------------------------------------------------------------
    tnx_dma #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) u_dma (
        .clk                 (clk),
        .rst_n               (rst_n),
        .m_axi_awvalid       (m_axi_awvalid),
        .m_axi_awready       (m_axi_awready),
        .m_axi_awid          (m_axi_awid),
        .m_axi_awaddr        (m_axi_awaddr),
        .m_axi_awlen         (m_axi_awlen),
        .m_axi_awsize        (m_axi_awsize),
        .m_axi_awburst       (m_axi_awburst),
        .m_axi_awcache       (m_axi_awcache),
        .m_axi_awprot        (m_axi_awprot),
        .m_axi_wvalid        (m_axi_wvalid),
        .m_axi_wready        (m_axi_wready),
        .m_axi_wdata         (m_axi_wdata),
        .m_axi_wstrb         (m_axi_wstrb),
        .m_axi_wlast         (m_axi_wlast),
        .m_axi_bvalid        (m_axi_bvalid),
        .m_axi_bready        (m_axi_bready),
        .m_axi_bid           (m_axi_bid),
        .m_axi_bresp         (m_axi_bresp),
        .m_axi_arvalid       (m_axi_arvalid),
        .m_axi_arready       (m_axi_arready),
        .m_axi_arid          (m_axi_arid),
        .m_axi_araddr        (m_axi_araddr),
        .m_axi_arlen         (m_axi_arlen),
        .m_axi_arsize        (m_axi_arsize),
        .m_axi_arburst       (m_axi_arburst),
        .m_axi_arcache       (m_axi_arcache),
        .m_axi_arprot        (m_axi_arprot),
        .m_axi_rvalid        (m_axi_rvalid),
        .m_axi_rready        (m_axi_rready),
        .m_axi_rid           (m_axi_rid),
        .m_axi_rdata         (m_axi_rdata),
        .m_axi_rresp         (m_axi_rresp),
        .m_axi_rlast         (m_axi_rlast),
        .s_db_valid          (db_valid),
        .s_db_ready          (db_ready),
        .s_db_point          (db_point),
        .s_db_ch             (db_ch),
        .s_db_pflags         (db_pflags),
        .i_ring_base         (ring_base),
        .i_ring_size_log2    (ring_size_log2),
        .i_ring_tail         (ring_tail),
        .i_ring_reset        (ring_reset),
        .o_ring_head         (ring_head),
        .o_ring_halted       (ring_halted),
        .o_ring_credit       (ring_credit),
        .o_ctx_inflight      (ctx_inflight),
        .i_ring_take_valid   (ring_take_valid),
        .i_ring_take_ctx     (ring_take_ctx),
        .i_ring_return_valid (ring_return_valid),
        .i_ring_return_ctx   (ring_return_ctx),
        .o_credit_return     (credit_return),
        .o_rec_done_valid    (rec_done_valid),
        .o_rec_done_ctx      (rec_done_ctx),
        .o_rec_done_last     (rec_done_last),
        .o_rec_done_irq      (rec_done_irq),
        .o_rec_done_err      (rec_done_err),
        .s_list_req_valid    (list_req_valid),
        .s_list_req_ready    (list_req_ready),
        .s_list_req_ctx      (list_req_ctx),
        .s_list_req_addr     (list_req_addr),
        .m_list_rsp_valid    (list_rsp_valid),
        .m_list_rsp_ctx      (list_rsp_ctx),
        .m_list_rsp_data     (list_rsp_data),
        .m_list_rsp_err      (list_rsp_err),
        .s_cal_req_valid     (cal_rd_req_valid),
        .s_cal_req_ready     (cal_rd_req_ready),
        .s_cal_req_addr      (cal_rd_req_addr),
        .s_cal_req_beats     (cal_rd_req_beats),
        .m_cal_rd_valid      (cal_rd_valid),
        .m_cal_rd_ready      (cal_rd_ready),
        .m_cal_rd_data       (cal_rd_data),
        .m_cal_rd_last       (cal_rd_last),
        .m_cal_rd_err        (cal_rd_err),
        .s_lim_req_valid     (lim_rd_req_valid),
        .s_lim_req_ready     (lim_rd_req_ready),
        .s_lim_req_addr      (lim_rd_req_addr),
        .s_lim_req_beats     (lim_rd_req_beats),
        .m_lim_rd_valid      (lim_rd_valid),
        .m_lim_rd_ready      (lim_rd_ready),
        .m_lim_rd_data       (lim_rd_data),
        .m_lim_rd_last       (lim_rd_last),
        .m_lim_rd_err        (lim_rd_err)
    );

endmodule
