// ============================================================================
// tnx_dma.v
// Result rings and AXI4 master
// ============================================================================

`include "tnx_defs.vh"

module tnx_dma #(
    parameter AXI_ADDR_W = 40,
    parameter REC_SLOTS  = 8
) (
    input wire clk,
    input wire rst_n,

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

    // Records
    input  wire                             s_db_valid,
    output wire                             s_db_ready,
    input  wire [            `TNX_PT_W-1:0] s_db_point,
    input  wire [`TNX_CHAN_N*`TNX_CH_W-1:0] s_db_ch,
    input  wire [            `TNX_PF_W-1:0] s_db_pflags,

    // Rings and credits
    input  wire [  `TNX_CTX_N*AXI_ADDR_W-1:0] i_ring_base,
    input  wire [`TNX_CTX_N*`TNX_RSIZE_W-1:0] i_ring_size_log2,
    input  wire [ `TNX_CTX_N*`TNX_HEAD_W-1:0] i_ring_tail,
    input  wire [             `TNX_CTX_N-1:0] i_ring_reset,
    output wire [ `TNX_CTX_N*`TNX_HEAD_W-1:0] o_ring_head,
    output wire [             `TNX_CTX_N-1:0] o_ring_halted,
    output wire [             `TNX_CTX_N-1:0] o_ring_credit,
    output wire [             `TNX_CTX_N-1:0] o_ctx_inflight,
    input  wire                               i_ring_take_valid,
    input  wire [             `TNX_CTX_W-1:0] i_ring_take_ctx,
    input  wire                               i_ring_return_valid,
    input  wire [             `TNX_CTX_W-1:0] i_ring_return_ctx,
    output wire                               o_credit_return,
    output wire                               o_rec_done_valid,
    output wire [             `TNX_CTX_W-1:0] o_rec_done_ctx,
    output wire                               o_rec_done_last,
    output wire                               o_rec_done_irq,
    output wire                               o_rec_done_err,

    // Frequency list reads
    input  wire                  s_list_req_valid,
    output wire                  s_list_req_ready,
    input  wire [`TNX_CTX_W-1:0] s_list_req_ctx,
    input  wire [AXI_ADDR_W-1:0] s_list_req_addr,
    output wire                  m_list_rsp_valid,
    output wire [`TNX_CTX_W-1:0] m_list_rsp_ctx,
    output wire [         127:0] m_list_rsp_data,
    output wire                  m_list_rsp_err,

    // Calibration table reads
    input  wire                  s_cal_req_valid,
    output wire                  s_cal_req_ready,
    input  wire [AXI_ADDR_W-1:0] s_cal_req_addr,
    input  wire [          15:0] s_cal_req_beats,
    output wire                  m_cal_rd_valid,
    input  wire                  m_cal_rd_ready,
    output wire [         127:0] m_cal_rd_data,
    output wire                  m_cal_rd_last,
    output wire                  m_cal_rd_err,

    // Limit line reads
    input  wire                  s_lim_req_valid,
    output wire                  s_lim_req_ready,
    input  wire [AXI_ADDR_W-1:0] s_lim_req_addr,
    input  wire [          15:0] s_lim_req_beats,
    output wire                  m_lim_rd_valid,
    input  wire                  m_lim_rd_ready,
    output wire [         127:0] m_lim_rd_data,
    output wire                  m_lim_rd_last,
    output wire                  m_lim_rd_err
);

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam HW = `TNX_HEAD_W;
    localparam SW = `TNX_RSIZE_W;
    // verilog_format: on

    integer c;
    integer b;

    // ------------------------------------------------------------------------
    // Ring index masks
    // ------------------------------------------------------------------------
    reg [CN*HW-1:0] ring_mask_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ring_mask_reg <= {(CN * HW) {1'b0}};
        end else begin
            for (c = 0; c < CN; c = c + 1) begin
                for (b = 0; b < HW; b = b + 1) begin
                    ring_mask_reg[c*HW+b] <= (b < i_ring_size_log2[c*SW+:SW]);
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Record writer
    // ------------------------------------------------------------------------
    wire [CN*HW-1:0] ring_head;
    wire [   CN-1:0] ring_halted;
    wire             discard_valid;
    wire [   CW-1:0] discard_ctx;

    // Record slots below 8 only shorten the formal proofs
    tnx_dma_writer #(
        .AXI_ADDR_W(AXI_ADDR_W),
        .SLOTS     (REC_SLOTS)
    ) u_writer (
        .clk             (clk),
        .rst_n           (rst_n),
        .s_db_valid      (s_db_valid),
        .s_db_ready      (s_db_ready),
        .s_db_point      (s_db_point),
        .s_db_ch         (s_db_ch),
        .s_db_pflags     (s_db_pflags),
        .i_ring_base     (i_ring_base),
        .i_ring_mask     (ring_mask_reg),
        .i_ring_reset    (i_ring_reset),
        .o_ring_head     (ring_head),
        .o_ring_halted   (ring_halted),
        .o_discard_valid (discard_valid),
        .o_discard_ctx   (discard_ctx),
        .o_credit_return (o_credit_return),
        .o_rec_done_valid(o_rec_done_valid),
        .o_rec_done_ctx  (o_rec_done_ctx),
        .o_rec_done_last (o_rec_done_last),
        .o_rec_done_irq  (o_rec_done_irq),
        .o_rec_done_err  (o_rec_done_err),
        .m_axi_awvalid   (m_axi_awvalid),
        .m_axi_awready   (m_axi_awready),
        .m_axi_awid      (m_axi_awid),
        .m_axi_awaddr    (m_axi_awaddr),
        .m_axi_awlen     (m_axi_awlen),
        .m_axi_awsize    (m_axi_awsize),
        .m_axi_awburst   (m_axi_awburst),
        .m_axi_awcache   (m_axi_awcache),
        .m_axi_awprot    (m_axi_awprot),
        .m_axi_wvalid    (m_axi_wvalid),
        .m_axi_wready    (m_axi_wready),
        .m_axi_wdata     (m_axi_wdata),
        .m_axi_wstrb     (m_axi_wstrb),
        .m_axi_wlast     (m_axi_wlast),
        .m_axi_bvalid    (m_axi_bvalid),
        .m_axi_bready    (m_axi_bready),
        .m_axi_bid       (m_axi_bid),
        .m_axi_bresp     (m_axi_bresp)
    );

    assign o_ring_head   = ring_head;
    assign o_ring_halted = ring_halted;

    // ------------------------------------------------------------------------
    // Ring credits
    // ------------------------------------------------------------------------
    tnx_dma_credit u_credit (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_ring_tail    (i_ring_tail),
        .i_ring_head    (ring_head),
        .i_ring_mask    (ring_mask_reg),
        .i_ring_reset   (i_ring_reset),
        .i_ring_halted  (ring_halted),
        .i_take_valid   (i_ring_take_valid),
        .i_take_ctx     (i_ring_take_ctx),
        .i_return_valid (i_ring_return_valid),
        .i_return_ctx   (i_ring_return_ctx),
        .i_discard_valid(discard_valid),
        .i_discard_ctx  (discard_ctx),
        .i_done_valid   (o_rec_done_valid),
        .i_done_ctx     (o_rec_done_ctx),
        .o_ring_credit  (o_ring_credit),
        .o_ctx_inflight (o_ctx_inflight)
    );

    // ------------------------------------------------------------------------
    // Memory reads
    // ------------------------------------------------------------------------
    tnx_dma_reader #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_reader (
        .clk             (clk),
        .rst_n           (rst_n),
        .m_axi_arvalid   (m_axi_arvalid),
        .m_axi_arready   (m_axi_arready),
        .m_axi_arid      (m_axi_arid),
        .m_axi_araddr    (m_axi_araddr),
        .m_axi_arlen     (m_axi_arlen),
        .m_axi_arsize    (m_axi_arsize),
        .m_axi_arburst   (m_axi_arburst),
        .m_axi_arcache   (m_axi_arcache),
        .m_axi_arprot    (m_axi_arprot),
        .m_axi_rvalid    (m_axi_rvalid),
        .m_axi_rready    (m_axi_rready),
        .m_axi_rid       (m_axi_rid),
        .m_axi_rdata     (m_axi_rdata),
        .m_axi_rresp     (m_axi_rresp),
        .m_axi_rlast     (m_axi_rlast),
        .s_list_req_valid(s_list_req_valid),
        .s_list_req_ready(s_list_req_ready),
        .s_list_req_ctx  (s_list_req_ctx),
        .s_list_req_addr (s_list_req_addr),
        .m_list_rsp_valid(m_list_rsp_valid),
        .m_list_rsp_ctx  (m_list_rsp_ctx),
        .m_list_rsp_data (m_list_rsp_data),
        .m_list_rsp_err  (m_list_rsp_err),
        .s_cal_req_valid (s_cal_req_valid),
        .s_cal_req_ready (s_cal_req_ready),
        .s_cal_req_addr  (s_cal_req_addr),
        .s_cal_req_beats (s_cal_req_beats),
        .m_cal_rd_valid  (m_cal_rd_valid),
        .m_cal_rd_ready  (m_cal_rd_ready),
        .m_cal_rd_data   (m_cal_rd_data),
        .m_cal_rd_last   (m_cal_rd_last),
        .m_cal_rd_err    (m_cal_rd_err),
        .s_lim_req_valid (s_lim_req_valid),
        .s_lim_req_ready (s_lim_req_ready),
        .s_lim_req_addr  (s_lim_req_addr),
        .s_lim_req_beats (s_lim_req_beats),
        .m_lim_rd_valid  (m_lim_rd_valid),
        .m_lim_rd_ready  (m_lim_rd_ready),
        .m_lim_rd_data   (m_lim_rd_data),
        .m_lim_rd_last   (m_lim_rd_last),
        .m_lim_rd_err    (m_lim_rd_err)
    );

endmodule
