// ============================================================================
// tnx_dma_reader.v
// Read arbitration and response routing by ID
// ============================================================================

`include "tnx_defs.vh"

module tnx_dma_reader #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // AXI4 read address
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    output wire [           3:0] m_axi_arid,
    output wire [AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,

    // AXI4 read data
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,

    // Frequency list prefetch
    input  wire                  s_list_req_valid,
    output wire                  s_list_req_ready,
    input  wire [`TNX_CTX_W-1:0] s_list_req_ctx,
    input  wire [AXI_ADDR_W-1:0] s_list_req_addr,
    output wire                  m_list_rsp_valid,
    output wire [`TNX_CTX_W-1:0] m_list_rsp_ctx,
    output wire [         127:0] m_list_rsp_data,
    output wire                  m_list_rsp_err,

    // Calibration load
    input  wire                  s_cal_req_valid,
    output wire                  s_cal_req_ready,
    input  wire [AXI_ADDR_W-1:0] s_cal_req_addr,
    input  wire [          15:0] s_cal_req_beats,
    output wire                  m_cal_rd_valid,
    input  wire                  m_cal_rd_ready,
    output wire [         127:0] m_cal_rd_data,
    output wire                  m_cal_rd_last,
    output wire                  m_cal_rd_err,

    // Limit load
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
    // Sizes and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam CW            = `TNX_CTX_W;
    localparam BEAT_W        = 128;
    localparam ID_W          = 4;
    localparam RESP_W        = 2;
    localparam RFIFO_W       = 1 + ID_W + RESP_W + 1 + BEAT_W;
    localparam RFIFO_DEPTH   = 2;
    localparam LIST_PENDING  = 4;
    localparam OPEN_W        = 3;

    localparam [ID_W-1:0] LIST_ID = 4'd1;
    localparam [ID_W-1:0] CAL_ID  = 4'd2;
    localparam [ID_W-1:0] LIM_ID  = 4'd3;

    localparam [2:0] AR_SIZE    = 3'd4;
    localparam [1:0] BURST_INCR = 2'b01;
    localparam [3:0] AR_CACHE   = 4'b0011;
    localparam [2:0] AR_PROT    = 3'b000;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Out of reset
    // ------------------------------------------------------------------------
    reg active_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= 1'b0;
        end else begin
            active_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Load splitters
    // ------------------------------------------------------------------------
    wire                  cal_burst_valid;
    wire                  cal_burst_ready;
    wire [AXI_ADDR_W-1:0] cal_burst_addr;
    wire [           7:0] cal_burst_len;
    wire                  cal_beat_fire;
    wire                  cal_beat_last;

    wire                  lim_burst_valid;
    wire                  lim_burst_ready;
    wire [AXI_ADDR_W-1:0] lim_burst_addr;
    wire [           7:0] lim_burst_len;
    wire                  lim_beat_fire;
    wire                  lim_beat_last;

    wire                  r_valid;
    wire [   RFIFO_W-1:0] r_data;
    wire                  r_last;

    tnx_dma_split #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_cal_split (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_req_valid  (s_cal_req_valid),
        .s_req_ready  (s_cal_req_ready),
        .s_req_addr   (s_cal_req_addr),
        .s_req_beats  (s_cal_req_beats),
        .m_burst_valid(cal_burst_valid),
        .m_burst_ready(cal_burst_ready),
        .m_burst_addr (cal_burst_addr),
        .m_burst_len  (cal_burst_len),
        .i_beat_fire  (cal_beat_fire),
        .i_beat_rlast (r_last),
        .o_beat_last  (cal_beat_last)
    );

    tnx_dma_split #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_lim_split (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_req_valid  (s_lim_req_valid),
        .s_req_ready  (s_lim_req_ready),
        .s_req_addr   (s_lim_req_addr),
        .s_req_beats  (s_lim_req_beats),
        .m_burst_valid(lim_burst_valid),
        .m_burst_ready(lim_burst_ready),
        .m_burst_addr (lim_burst_addr),
        .m_burst_len  (lim_burst_len),
        .i_beat_fire  (lim_beat_fire),
        .i_beat_rlast (r_last),
        .o_beat_last  (lim_beat_last)
    );

    // ------------------------------------------------------------------------
    // Read address arbitration, list first
    // ------------------------------------------------------------------------
    reg                   arvalid_reg;
    reg  [      ID_W-1:0] arid_reg;
    reg  [AXI_ADDR_W-1:0] araddr_reg;
    reg  [           7:0] arlen_reg;

    wire                  tag_ready;
    wire                  ar_free;
    wire                  list_take;
    wire                  cal_take;
    wire                  lim_take;

    assign ar_free          = active_reg && !arvalid_reg;
    assign s_list_req_ready = ar_free && tag_ready;
    assign list_take        = s_list_req_valid && s_list_req_ready;
    assign cal_burst_ready  = ar_free && !list_take;
    assign cal_take         = cal_burst_valid && cal_burst_ready;
    assign lim_burst_ready  = ar_free && !list_take && !cal_burst_valid;
    assign lim_take         = lim_burst_valid && lim_burst_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            arvalid_reg <= 1'b0;
        end else if (list_take || cal_take || lim_take) begin
            arvalid_reg <= 1'b1;
        end else if (m_axi_arready) begin
            arvalid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (list_take) begin
            arid_reg   <= LIST_ID;
            araddr_reg <= s_list_req_addr;
            arlen_reg  <= 8'd0;
        end else if (cal_take) begin
            arid_reg   <= CAL_ID;
            araddr_reg <= cal_burst_addr;
            arlen_reg  <= cal_burst_len;
        end else if (lim_take) begin
            arid_reg   <= LIM_ID;
            araddr_reg <= lim_burst_addr;
            arlen_reg  <= lim_burst_len;
        end
    end

    // ------------------------------------------------------------------------
    // Bursts open per ID
    // ------------------------------------------------------------------------
    // A burst is open from its AR handshake to the handshake of its RLAST
    // beat. Beats are classed as they are accepted, so a beat that waits in
    // the read data FIFO while its ID's AR is accepted is still dropped.
    reg  [OPEN_W-1:0] list_open_reg;
    reg  [OPEN_W-1:0] cal_open_reg;
    reg  [OPEN_W-1:0] lim_open_reg;

    wire              ar_fire;
    wire              r_fire;
    wire              list_open;
    wire              cal_open;
    wire              lim_open;
    wire              r_keep;
    wire              list_end;
    wire              cal_end;
    wire              lim_end;

    assign ar_fire = arvalid_reg && m_axi_arready;
    assign r_fire = m_axi_rvalid && m_axi_rready;
    assign list_open = (list_open_reg != {OPEN_W{1'b0}});
    assign cal_open = (cal_open_reg != {OPEN_W{1'b0}});
    assign lim_open = (lim_open_reg != {OPEN_W{1'b0}});
    assign r_keep    = ((m_axi_rid == LIST_ID) && list_open)
                     || ((m_axi_rid == CAL_ID) && cal_open)
                     || ((m_axi_rid == LIM_ID) && lim_open);

    // List reads are single beats, so every kept list beat ends its read
    assign list_end = r_fire && (m_axi_rid == LIST_ID) && list_open;
    assign cal_end = r_fire && (m_axi_rid == CAL_ID) && cal_open && m_axi_rlast;
    assign lim_end = r_fire && (m_axi_rid == LIM_ID) && lim_open && m_axi_rlast;

    always @(posedge clk) begin
        if (!rst_n) begin
            list_open_reg <= {OPEN_W{1'b0}};
            cal_open_reg  <= {OPEN_W{1'b0}};
            lim_open_reg  <= {OPEN_W{1'b0}};
        end else begin
            list_open_reg <= list_open_reg + {{(OPEN_W - 1) {1'b0}}, ar_fire && (arid_reg == LIST_ID)}
                           - {{(OPEN_W - 1) {1'b0}}, list_end};
            cal_open_reg  <= cal_open_reg + {{(OPEN_W - 1) {1'b0}}, ar_fire && (arid_reg == CAL_ID)}
                           - {{(OPEN_W - 1) {1'b0}}, cal_end};
            lim_open_reg  <= lim_open_reg + {{(OPEN_W - 1) {1'b0}}, ar_fire && (arid_reg == LIM_ID)}
                           - {{(OPEN_W - 1) {1'b0}}, lim_end};
        end
    end

    assign m_axi_arvalid = arvalid_reg;
    assign m_axi_arid    = arid_reg;
    assign m_axi_araddr  = araddr_reg;
    assign m_axi_arlen   = arlen_reg;
    assign m_axi_arsize  = AR_SIZE;
    assign m_axi_arburst = BURST_INCR;
    assign m_axi_arcache = AR_CACHE;
    assign m_axi_arprot  = AR_PROT;

    // ------------------------------------------------------------------------
    // List request tags
    // ------------------------------------------------------------------------
    // Tag valid and FIFO counts are read only by the bound checker
    // verilator lint_off UNUSEDSIGNAL
    wire          tag_valid;
    wire [   2:0] tag_count;
    // verilator lint_on UNUSEDSIGNAL
    wire [CW-1:0] tag_ctx;
    wire          list_hit;

    tnx_fifo #(
        .WIDTH(CW),
        .DEPTH(LIST_PENDING)
    ) u_tags (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(list_take),
        .s_ready(tag_ready),
        .s_data (s_list_req_ctx),
        .m_valid(tag_valid),
        .m_ready(list_hit),
        .m_data (tag_ctx),
        .o_count(tag_count)
    );

    // ------------------------------------------------------------------------
    // Read data, registered then routed by ID
    // ------------------------------------------------------------------------
    wire              rfifo_ready;
    // verilator lint_off UNUSEDSIGNAL
    wire [       1:0] rfifo_count;
    // verilator lint_on UNUSEDSIGNAL
    wire              r_pop;
    wire              r_kept;
    wire [  ID_W-1:0] r_id;
    wire [RESP_W-1:0] r_resp;
    wire              r_err;
    wire              cal_hit;
    wire              lim_hit;

    // No client sees the read data channel directly, so RREADY depends only
    // on this FIFO and never on a client's ready.
    tnx_fifo #(
        .WIDTH(RFIFO_W),
        .DEPTH(RFIFO_DEPTH)
    ) u_rfifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(m_axi_rvalid && active_reg),
        .s_ready(rfifo_ready),
        .s_data ({r_keep, m_axi_rid, m_axi_rresp, m_axi_rlast, m_axi_rdata}),
        .m_valid(r_valid),
        .m_ready(r_pop),
        .m_data (r_data),
        .o_count(rfifo_count)
    );

    assign m_axi_rready = active_reg && rfifo_ready;

    assign r_kept = r_data[RFIFO_W-1];
    assign r_id = r_data[RFIFO_W-2-:ID_W];
    assign r_resp = r_data[BEAT_W+1+:RESP_W];
    assign r_last = r_data[BEAT_W];
    assign r_err = (r_resp != `TNX_RESP_OKAY);

    assign list_hit = r_valid && r_kept && (r_id == LIST_ID);
    assign cal_hit = r_valid && r_kept && (r_id == CAL_ID);
    assign lim_hit = r_valid && r_kept && (r_id == LIM_ID);

    assign cal_beat_fire = cal_hit && m_cal_rd_ready;
    assign lim_beat_fire = lim_hit && m_lim_rd_ready;

    // Beats of no open burst are dropped
    assign r_pop = r_valid && !(cal_hit && !m_cal_rd_ready) && !(lim_hit && !m_lim_rd_ready);

    assign m_list_rsp_valid = list_hit;
    assign m_list_rsp_ctx = tag_ctx;
    assign m_list_rsp_data = r_data[BEAT_W-1:0];
    assign m_list_rsp_err = r_err;

    assign m_cal_rd_valid = cal_hit;
    assign m_cal_rd_data = r_data[BEAT_W-1:0];
    assign m_cal_rd_last = cal_beat_last;
    assign m_cal_rd_err = r_err;

    assign m_lim_rd_valid = lim_hit;
    assign m_lim_rd_data = r_data[BEAT_W-1:0];
    assign m_lim_rd_last = lim_beat_last;
    assign m_lim_rd_err = r_err;

endmodule
