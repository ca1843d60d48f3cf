// ============================================================================
// tnx_dtf_axi_checker.sv
// Port protocol assertions of the distance-to-fault engine
// ============================================================================

module tnx_dtf_axi_checker #(
    parameter AXI_ADDR_W = 40
) (
    input wire                  clk,
    input wire                  rst_n,

    // AXI4-Lite slave
    input wire                  s_axil_awvalid,
    input wire                  s_axil_awready,
    input wire                  s_axil_wvalid,
    input wire                  s_axil_wready,
    input wire                  s_axil_bvalid,
    input wire                  s_axil_bready,
    input wire [           1:0] s_axil_bresp,
    input wire                  s_axil_arvalid,
    input wire                  s_axil_arready,
    input wire                  s_axil_rvalid,
    input wire                  s_axil_rready,
    input wire [          31:0] s_axil_rdata,
    input wire [           1:0] s_axil_rresp,

    // AXI4 master
    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [           3:0] m_axi_awid,
    input wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [           7:0] m_axi_awlen,
    input wire [           2:0] m_axi_awsize,
    input wire [           1:0] m_axi_awburst,
    input wire [           3:0] m_axi_awcache,
    input wire [           2:0] m_axi_awprot,
    input wire                  m_axi_wvalid,
    input wire                  m_axi_wready,
    input wire [         127:0] m_axi_wdata,
    input wire [          15:0] m_axi_wstrb,
    input wire                  m_axi_wlast,
    input wire                  m_axi_bvalid,
    input wire                  m_axi_bready,
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [           3:0] m_axi_arid,
    input wire [AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire [           2:0] m_axi_arsize,
    input wire [           1:0] m_axi_arburst,
    input wire [           3:0] m_axi_arcache,
    input wire [           2:0] m_axi_arprot,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,

    input wire                  irq
);

    localparam [1:0] BURST_INCR   = 2'b01;
    localparam [2:0] SIZE_BEAT    = 3'd4;
    localparam [2:0] SIZE_ENTRY   = 3'd3;
    localparam [3:0] CACHE        = 4'b0011;
    localparam [1:0] RESP_OKAY    = 2'b00;
    localparam [1:0] RESP_SLVERR  = 2'b10;
    localparam       READS_MAX    = 16;
    localparam       BURSTS_MAX   = 4;
    localparam       LENGTH_SLOTS = 8;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------
    // Outputs settle at the first edge with rst_n low and hold while it stays
    // low. The cycle after rst_n rises is free.
    a_reset_quiet: assert property (disable iff (1'b0)
        !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
                && !s_axil_bvalid && !s_axil_rvalid
                && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
                && !m_axi_bready && !m_axi_rready && !irq);

    // ------------------------------------------------------------------------
    // Transfer counts
    // ------------------------------------------------------------------------
    int       lite_aw_count;
    int       lite_w_count;
    int       lite_b_count;
    int       lite_ar_count;
    int       lite_r_count;
    int       aw_count;
    int       wlast_count;
    int       b_count;
    int       read_beats;
    int       w_beat;
    logic [7:0] burst_length [LENGTH_SLOTS];

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            lite_aw_count <= 0;
            lite_w_count  <= 0;
            lite_b_count  <= 0;
            lite_ar_count <= 0;
            lite_r_count  <= 0;
            aw_count      <= 0;
            wlast_count   <= 0;
            b_count       <= 0;
            read_beats    <= 0;
            w_beat        <= 0;
        end else begin
            if (s_axil_awvalid && s_axil_awready) lite_aw_count <= lite_aw_count + 1;
            if (s_axil_wvalid && s_axil_wready) lite_w_count <= lite_w_count + 1;
            if (s_axil_bvalid && s_axil_bready) lite_b_count <= lite_b_count + 1;
            if (s_axil_arvalid && s_axil_arready) lite_ar_count <= lite_ar_count + 1;
            if (s_axil_rvalid && s_axil_rready) lite_r_count <= lite_r_count + 1;

            if (m_axi_awvalid && m_axi_awready) begin
                aw_count <= aw_count + 1;
                burst_length[aw_count%LENGTH_SLOTS] <= m_axi_awlen;
            end
            if (m_axi_wvalid && m_axi_wready) begin
                if (m_axi_wlast) begin
                    wlast_count <= wlast_count + 1;
                    w_beat      <= 0;
                end else begin
                    w_beat <= w_beat + 1;
                end
            end
            if (m_axi_bvalid && m_axi_bready) b_count <= b_count + 1;

            read_beats <= read_beats
                + ((m_axi_arvalid && m_axi_arready) ? int'(m_axi_arlen) + 1 : 0)
                - ((m_axi_rvalid && m_axi_rready) ? 1 : 0);
        end
    end

    // ------------------------------------------------------------------------
    // AXI4-Lite slave
    // ------------------------------------------------------------------------
    a_lite_b_hold: assert property (
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

    a_lite_r_hold: assert property (
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata)
                                         && $stable(s_axil_rresp));

    a_lite_b_after_request: assert property (
        s_axil_bvalid |-> (lite_aw_count > lite_b_count) && (lite_w_count > lite_b_count));

    a_lite_r_after_request: assert property (s_axil_rvalid |-> (lite_ar_count > lite_r_count));

    a_lite_bresp: assert property (
        s_axil_bvalid |-> (s_axil_bresp == RESP_OKAY) || (s_axil_bresp == RESP_SLVERR));

    a_lite_rresp: assert property (
        s_axil_rvalid |-> (s_axil_rresp == RESP_OKAY) || (s_axil_rresp == RESP_SLVERR));

    // One write and one read at a time
    a_lite_one_write: assert property (
        (lite_aw_count - lite_b_count <= 1) && (lite_w_count - lite_b_count <= 1));

    a_lite_one_read: assert property (lite_ar_count - lite_r_count <= 1);

    // ------------------------------------------------------------------------
    // Write address
    // ------------------------------------------------------------------------
    a_aw_hold: assert property (
        m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr)
            && $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst)
            && $stable(m_axi_awid) && $stable(m_axi_awcache) && $stable(m_axi_awprot));

    a_aw_fields: assert property (
        m_axi_awvalid |-> (m_axi_awid == 4'd0) && (m_axi_awburst == BURST_INCR)
                       && (m_axi_awsize == SIZE_BEAT) && (m_axi_awcache == CACHE)
                       && (m_axi_awprot == 3'd0) && (m_axi_awlen <= 8'd15));

    a_aw_aligned: assert property (m_axi_awvalid |-> (m_axi_awaddr[7:0] == 8'd0));

    a_aw_page: assert property (
        m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen}) <= 9'd255);

    a_aw_outstanding: assert property (aw_count - b_count <= BURSTS_MAX);

    // ------------------------------------------------------------------------
    // Write data
    // ------------------------------------------------------------------------
    a_w_hold: assert property (
        m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata)
                                       && $stable(m_axi_wstrb) && $stable(m_axi_wlast));

    a_w_after_aw: assert property (m_axi_wvalid |-> (aw_count > wlast_count));

    a_w_last: assert property (
        m_axi_wvalid && (aw_count > wlast_count)
            |-> (m_axi_wlast == (w_beat == int'(burst_length[wlast_count%LENGTH_SLOTS]))));

    a_w_strobe: assert property (
        m_axi_wvalid |-> (m_axi_wstrb == 16'hFFFF)
                      || (m_axi_wlast && (m_axi_wstrb == 16'h00FF) && (m_axi_wdata[127:64] == 64'd0)));

    a_b_expected: assert property (m_axi_bvalid && m_axi_bready |-> (wlast_count > b_count));

    // ------------------------------------------------------------------------
    // Read address
    // ------------------------------------------------------------------------
    a_ar_hold: assert property (
        m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr)
            && $stable(m_axi_arlen) && $stable(m_axi_arsize) && $stable(m_axi_arburst)
            && $stable(m_axi_arid) && $stable(m_axi_arcache) && $stable(m_axi_arprot));

    a_ar_fields: assert property (
        m_axi_arvalid |-> (m_axi_arid == 4'd0) && (m_axi_arburst == BURST_INCR)
                       && (m_axi_arcache == CACHE) && (m_axi_arprot == 3'd0));

    // Bursts of 16-byte beats, or single 8-byte beats at the entry
    a_ar_shape: assert property (
        m_axi_arvalid |-> ((m_axi_arsize == SIZE_BEAT) && (m_axi_araddr[3:0] == 4'd0)
                           && (m_axi_arlen <= 8'd15))
                       || ((m_axi_arsize == SIZE_ENTRY) && (m_axi_araddr[2:0] == 3'd0)
                           && (m_axi_arlen == 8'd0)));

    a_ar_page: assert property (
        m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen}) <= 9'd255);

    a_read_beats: assert property ((read_beats >= 0) && (read_beats <= READS_MAX));

    a_r_expected: assert property (m_axi_rvalid && m_axi_rready |-> (read_beats > 0));

endmodule

bind tnx_dtf tnx_dtf_axi_checker #(
    .AXI_ADDR_W (AXI_ADDR_W)
) u_axi_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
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
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .irq            (irq)
);
