// ============================================================================
// tnx_dtf_wr_checker.sv
// Write channel and buffer assertions of tnx_dtf_wr
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_wr_checker #(
    parameter AXI_ADDR_W = 40
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        i_job_start,
    input wire                        i_job_halt,
    input wire [      AXI_ADDR_W-1:0] i_job_out_addr,
    input wire [`TNX_DTF_COUNT_W-1:0] i_job_m,
    input wire                        s_entry_valid,
    input wire                        s_entry_ready,
    input wire                        m_axi_awvalid,
    input wire                        m_axi_awready,
    input wire [                 3:0] m_axi_awid,
    input wire [      AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [                 7:0] m_axi_awlen,
    input wire [                 2:0] m_axi_awsize,
    input wire [                 1:0] m_axi_awburst,
    input wire                        m_axi_wvalid,
    input wire                        m_axi_wready,
    input wire [               127:0] m_axi_wdata,
    input wire [                15:0] m_axi_wstrb,
    input wire                        m_axi_wlast,
    input wire                        m_axi_bvalid,
    input wire                        m_axi_bready,
    input wire [                 1:0] m_axi_bresp,
    input wire                        o_wr_idle,
    input wire                        o_wr_done,
    input wire [`TNX_DTF_COUNT_W-1:0] o_written_count,
    input wire [                 4:0] buf_count,
    input wire [                 4:0] w_credit_reg,
    input wire [                 4:0] avail_reg,
    input wire [                 2:0] outstanding_reg,
    input wire                        stop
);

    localparam BURSTS_MAX = `TNX_DTF_BURSTS_MAX;

    // ------------------------------------------------------------------------
    // Shadow counts
    // ------------------------------------------------------------------------
    // Lengths of accepted bursts wait in a ring of eight for their W beats
    reg                   past_reg;
    reg  [           3:0] len_ring_reg       [0:7];
    reg  [           2:0] len_head_reg;
    reg  [           2:0] len_tail_reg;
    reg  [           3:0] open_reg;
    reg  [           3:0] wlast_due_reg;
    reg  [           3:0] w_beat_reg;
    reg  [           6:0] aw_beats_reg;
    reg  [          11:0] job_beats_sent_reg;
    reg  [          11:0] job_aw_beats_reg;
    reg  [AXI_ADDR_W-1:0] next_addr_reg;
    reg                   prev_aw_wait_reg;
    reg  [AXI_ADDR_W-1:0] prev_awaddr_reg;
    reg  [           7:0] prev_awlen_reg;
    reg                   prev_w_wait_reg;
    reg  [         127:0] prev_wdata_reg;
    reg  [          15:0] prev_wstrb_reg;
    reg                   prev_wlast_reg;
    reg                   prev_halt_reg;
    reg                   prev_awvalid_reg;

    wire                  aw_fire;
    wire                  w_fire;
    wire                  b_fire;
    wire                  halted;
    wire [           3:0] head_len;
    wire [          12:0] m_plus_one;
    wire [          11:0] job_beats;
    wire                  job_last_beat;
    wire [           8:0] page_end;

    assign aw_fire       = m_axi_awvalid && m_axi_awready;
    assign w_fire        = m_axi_wvalid && m_axi_wready;
    assign b_fire        = m_axi_bvalid && m_axi_bready;
    assign halted        = stop || i_job_halt || (b_fire && m_axi_bresp[1]);
    assign head_len      = len_ring_reg[len_head_reg];
    assign m_plus_one    = {1'b0, i_job_m} + 13'd1;
    assign job_beats     = m_plus_one[12:1];
    assign job_last_beat = (job_beats_sent_reg + 12'd1 == job_beats);
    assign page_end      = {1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen};

    always @(posedge clk) begin
        if (!rst_n) begin
            past_reg         <= 1'b0;
            len_head_reg     <= 3'd0;
            len_tail_reg     <= 3'd0;
            open_reg         <= 4'd0;
            wlast_due_reg    <= 4'd0;
            w_beat_reg       <= 4'd0;
            aw_beats_reg     <= 7'd0;
            prev_aw_wait_reg <= 1'b0;
            prev_w_wait_reg  <= 1'b0;
            prev_halt_reg    <= 1'b0;
            prev_awvalid_reg <= 1'b0;
        end else begin
            past_reg         <= 1'b1;
            prev_aw_wait_reg <= m_axi_awvalid && !m_axi_awready;
            prev_w_wait_reg  <= m_axi_wvalid && !m_axi_wready;
            prev_halt_reg    <= halted;
            prev_awvalid_reg <= m_axi_awvalid;

            if (aw_fire) begin
                len_ring_reg[len_tail_reg] <= m_axi_awlen[3:0];
                len_tail_reg               <= len_tail_reg + 1'b1;
            end
            if (w_fire && m_axi_wlast) begin
                len_head_reg <= len_head_reg + 1'b1;
            end
            if (w_fire) begin
                w_beat_reg <= m_axi_wlast ? 4'd0 : w_beat_reg + 1'b1;
            end

            open_reg <= open_reg + {3'd0, aw_fire} - {3'd0, b_fire};
            wlast_due_reg <= wlast_due_reg + {3'd0, w_fire && m_axi_wlast} - {3'd0, b_fire};
            aw_beats_reg  <= aw_beats_reg + (aw_fire ? {3'd0, m_axi_awlen[3:0]} + 7'd1 : 7'd0)
                           - {6'd0, w_fire};
        end

        if (i_job_start) begin
            job_beats_sent_reg <= 12'd0;
            job_aw_beats_reg   <= 12'd0;
            next_addr_reg      <= i_job_out_addr;
        end else begin
            if (w_fire) begin
                job_beats_sent_reg <= job_beats_sent_reg + 12'd1;
            end
            if (aw_fire) begin
                job_aw_beats_reg <= job_aw_beats_reg + {8'd0, m_axi_awlen[3:0]} + 12'd1;
                next_addr_reg    <= next_addr_reg + 256;
            end
        end

        prev_awaddr_reg <= m_axi_awaddr;
        prev_awlen_reg  <= m_axi_awlen;
        prev_wdata_reg  <= m_axi_wdata;
        prev_wstrb_reg  <= m_axi_wstrb;
        prev_wlast_reg  <= m_axi_wlast;
    end

    // ------------------------------------------------------------------------
    // Concurrent rules
    // ------------------------------------------------------------------------
`ifndef FORMAL
    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n); a_reset_quiet :
    assert property (disable iff (1'b0) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

    a_aw_hold :
    assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
        m_axi_awaddr
    ) && $stable(
        m_axi_awlen
    ));

    a_aw_fields :
    assert property (
        m_axi_awvalid |-> (m_axi_awid == 4'd0) && (m_axi_awsize == 3'd4) && (m_axi_awburst == 2'b01)
                       && (m_axi_awlen <= 8'd15) && (m_axi_awaddr[7:0] == 8'd0));

    a_aw_page :
    assert property (m_axi_awvalid |-> page_end <= 9'd255);

    a_aw_address :
    assert property (m_axi_awvalid |-> m_axi_awaddr == next_addr_reg);

    a_aw_length :
    assert property (
        m_axi_awvalid |-> (job_aw_beats_reg + {8'd0, m_axi_awlen[3:0]} + 12'd1 <= job_beats)
                       && ((m_axi_awlen == 8'd15)
                           || (job_aw_beats_reg + {8'd0, m_axi_awlen[3:0]} + 12'd1 == job_beats)));

    a_outstanding :
    assert property (open_reg <= BURSTS_MAX && outstanding_reg <= BURSTS_MAX);

    // Write data only for accepted bursts, last beat where its AW says
    a_w_after_aw :
    assert property (m_axi_wvalid |-> aw_beats_reg != 7'd0);

    a_w_last :
    assert property (m_axi_wvalid |-> m_axi_wlast == (w_beat_reg == head_len));

    a_w_hold :
    assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
        m_axi_wdata
    ) && $stable(
        m_axi_wstrb
    ) && $stable(
        m_axi_wlast
    ));

    a_w_strobe :
    assert property (m_axi_wvalid |-> (m_axi_wstrb == ((job_last_beat && i_job_m[0]) ? 16'h00FF : 16'hFFFF)));

    a_w_upper_zero :
    assert property (m_axi_wvalid && (m_axi_wstrb == 16'h00FF) |-> m_axi_wdata[127:64] == 64'd0);

    a_b_expected :
    assert property (b_fire |-> wlast_due_reg != 4'd0);

    // Every accepted or presented burst has its beats in the buffer
    a_data_buffered :
    assert property (
        {1'b0, buf_count} >= {1'b0, w_credit_reg} + (m_axi_awvalid ? {2'd0, m_axi_awlen[3:0]} + 6'd1 : 6'd0)
                           + {1'b0, avail_reg});

    a_credit_exact :
    assert property ({2'd0, w_credit_reg} == aw_beats_reg);

    // No AW rises in the cycle after an abort, an error response or a stop
    a_stop_no_aw :
    assert property ($past(halted) && m_axi_awvalid |-> $past(m_axi_awvalid));

    a_idle_at_start :
    assert property (i_job_start |-> o_wr_idle && (buf_count == 5'd0));

    a_idle_exact :
    assert property (o_wr_idle |-> (open_reg == 4'd0) && !m_axi_awvalid && !m_axi_wvalid);

    a_done_count :
    assert property (o_wr_done && !i_job_start |-> o_written_count == i_job_m);

    a_written_bound :
    assert property (!i_job_start |-> o_written_count <= i_job_m);
`endif

    // ------------------------------------------------------------------------
    // Immediate forms for proofs
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            f_aw_fields :
            assert (!m_axi_awvalid || ((m_axi_awid == 4'd0) && (m_axi_awsize == 3'd4)
                                                    && (m_axi_awburst == 2'b01) && (m_axi_awlen <= 8'd15)
                                                    && (m_axi_awaddr[7:0] == 8'd0)));
            f_aw_page : assert (!m_axi_awvalid || (page_end <= 9'd255));
            f_outstanding : assert ((open_reg <= BURSTS_MAX) && (outstanding_reg <= BURSTS_MAX));
            f_w_after_aw : assert (!m_axi_wvalid || (aw_beats_reg != 7'd0));
            f_w_last : assert (!m_axi_wvalid || (m_axi_wlast == (w_beat_reg == head_len)));
            f_b_expected : assert (!b_fire || (wlast_due_reg != 4'd0));
            f_data_buffered :
            assert ({1'b0, buf_count} >= {1'b0, w_credit_reg} + {1'b0, avail_reg}
                                     + (m_axi_awvalid ? {2'd0, m_axi_awlen[3:0]} + 6'd1 : 6'd0));
            f_credit_exact : assert ({2'd0, w_credit_reg} == aw_beats_reg);
            f_idle_exact : assert (!o_wr_idle || ((open_reg == 4'd0) && !m_axi_awvalid && !m_axi_wvalid));
        end
        if (rst_n && past_reg) begin
            f_aw_hold :
            assert (!prev_aw_wait_reg || (m_axi_awvalid && (m_axi_awaddr == prev_awaddr_reg)
                                                     && (m_axi_awlen == prev_awlen_reg)));
            f_w_hold :
            assert (!prev_w_wait_reg || (m_axi_wvalid && (m_axi_wdata == prev_wdata_reg)
                                                   && (m_axi_wstrb == prev_wstrb_reg)
                                                   && (m_axi_wlast == prev_wlast_reg)));
            f_stop_no_aw : assert (!(prev_halt_reg && m_axi_awvalid) || prev_awvalid_reg);
        end
    end

endmodule

bind tnx_dtf_wr tnx_dtf_wr_checker #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_wr_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_job_start    (i_job_start),
    .i_job_halt     (i_job_halt),
    .i_job_out_addr (i_job_out_addr),
    .i_job_m        (i_job_m),
    .s_entry_valid  (s_entry_valid),
    .s_entry_ready  (s_entry_ready),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bresp    (m_axi_bresp),
    .o_wr_idle      (o_wr_idle),
    .o_wr_done      (o_wr_done),
    .o_written_count(o_written_count),
    .buf_count      (buf_count),
    .w_credit_reg   (w_credit_reg),
    .avail_reg      (avail_reg),
    .outstanding_reg(outstanding_reg),
    .stop           (stop)
);
