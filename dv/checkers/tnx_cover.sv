// ============================================================================
// tnx_cover.sv
// Test plan cover points of one instance
// ============================================================================

`include "tnx_defs.vh"

// Only a few fields of the point bundle, list data and register data
// matter to the cover points.
// verilator lint_off UNUSEDSIGNAL
module tnx_cover (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] i_instance_id,

    // AXI4-Lite writes
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [15:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,

    // AXI4 record writes
    input wire       m_axi_awvalid,
    input wire       m_axi_awready,
    input wire [3:0] m_axi_awid,
    input wire       m_axi_bvalid,
    input wire       m_axi_bready,
    input wire [3:0] m_axi_bid,

    // Sideband
    input wire                               m_tone_claim_valid,
    input wire [            `TNX_TONE_W-1:0] m_tone_claim_word,
    input wire [            `TNX_INST_N-1:0] s_tone_claim_valid,
    input wire [`TNX_INST_N*`TNX_TONE_W-1:0] s_tone_claim_word,
    input wire                               urgent_raise,

    // Unit boundaries
    input wire                   sched_busy,
    input wire [ `TNX_CTX_N-1:0] sched_defer_inc,
    input wire [ `TNX_CTX_N-1:0] sched_ovf_inc,
    input wire                   issue_valid,
    input wire                   issue_ready,
    input wire [  `TNX_PT_W-1:0] issue_point,
    input wire                   dds_withdraw_valid,
    input wire                   cap_cut_valid,
    input wire                   res_valid,
    input wire                   res_ready,
    input wire                   res_aborted,
    input wire [`TNX_CHAN_N-1:0] res_ovr,
    input wire                   credit_return,
    input wire [ `TNX_CTX_N-1:0] ring_halted,
    input wire                   rec_done_valid,
    input wire                   rec_done_err,
    input wire                   list_rsp_valid,
    input wire [          127:0] list_rsp_data,
    input wire                   list_rsp_err,
    input wire                   cal_load_done,
    input wire                   cal_load_err,
    input wire                   lim_load_done,
    input wire                   lim_load_err
);

    localparam [`TNX_FCW_W-1:0] FCW_MAX = `TNX_FCW_MAX;

    // ------------------------------------------------------------------------
    // Register write decode
    // ------------------------------------------------------------------------
    // The slave takes one write at a time, so the last accepted address and
    // data belong to the next B response.
    reg [15:0] write_addr_reg;
    reg [31:0] write_data_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            write_addr_reg <= 16'd0;
            write_data_reg <= 32'd0;
        end else begin
            if (s_axil_awvalid && s_axil_awready) write_addr_reg <= s_axil_awaddr;
            if (s_axil_wvalid && s_axil_wready) write_data_reg <= s_axil_wdata;
        end
    end

    wire       write_okay = s_axil_bvalid && s_axil_bready && (s_axil_bresp == `TNX_RESP_OKAY);
    wire       swap_done = write_okay && (write_addr_reg == `TNX_REG_CAL_CTRL) && write_data_reg[1];

    // ------------------------------------------------------------------------
    // Pipeline credits and record bursts
    // ------------------------------------------------------------------------
    wire       issue_fire = issue_valid && issue_ready;
    wire       aw_fire = m_axi_awvalid && m_axi_awready && (m_axi_awid == 4'd0);
    wire       b_fire = m_axi_bvalid && m_axi_bready && (m_axi_bid == 4'd0);

    reg  [4:0] credits_used_reg;
    reg  [3:0] bursts_open_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            credits_used_reg <= 5'd0;
            bursts_open_reg  <= 4'd0;
        end else begin
            credits_used_reg <= credits_used_reg + {4'd0, issue_fire}
                - {4'd0, credit_return} - {4'd0, dds_withdraw_valid};
            bursts_open_reg <= bursts_open_reg + {3'd0, aw_fire} - {3'd0, b_fire};
        end
    end

    // ------------------------------------------------------------------------
    // List entries and claim ties
    // ------------------------------------------------------------------------
    wire list_entry_bad = list_rsp_valid && !list_rsp_err &&
        ((list_rsp_data[47:0] > FCW_MAX) || (list_rsp_data[111:64] > FCW_MAX));

    reg claim_valid_reg;
    reg [`TNX_INST_N-1:0] peer_claim_valid_reg;
    reg [`TNX_INST_N-1:0] tie;
    integer k;

    always @(posedge clk) begin
        if (!rst_n) begin
            claim_valid_reg      <= 1'b0;
            peer_claim_valid_reg <= {`TNX_INST_N{1'b0}};
        end else begin
            claim_valid_reg      <= m_tone_claim_valid;
            peer_claim_valid_reg <= s_tone_claim_valid;
        end
    end

    always @(*) begin
        for (k = 0; k < `TNX_INST_N; k = k + 1) begin
            tie[k] = (i_instance_id != k[1:0]) && m_tone_claim_valid && !claim_valid_reg &&
                s_tone_claim_valid[k] && !peer_claim_valid_reg[k] &&
                (s_tone_claim_word[k*`TNX_TONE_W+:`TNX_TONE_W] == m_tone_claim_word);
        end
    end

    // ------------------------------------------------------------------------
    // Cover points
    // ------------------------------------------------------------------------
    // verilog_format: off
    default clocking cover_clock @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    cover_abort_cut:       cover property (res_valid && res_ready && res_aborted);
    cover_abort_dds_cut:   cover property (cap_cut_valid);
    cover_withdrawn:       cover property (dds_withdraw_valid);
    cover_deferred:        cover property (issue_fire && issue_point[`TNX_PT_DEFERRED]);
    cover_defer_count:     cover property (sched_defer_inc != {`TNX_CTX_N{1'b0}});
    cover_urgent_claim:    cover property (urgent_raise);
    cover_claim_tie:       cover property (tie != {`TNX_INST_N{1'b0}});
    cover_ring_full:       cover property (sched_ovf_inc != {`TNX_CTX_N{1'b0}});
    cover_ring_halted:     cover property (ring_halted != {`TNX_CTX_N{1'b0}});
    cover_record_error:    cover property (rec_done_valid && rec_done_err);
    cover_ovr_in_dwell:    cover property (res_valid && res_ready && (res_ovr != {`TNX_CHAN_N{1'b0}}));
    cover_list_read_error: cover property (list_rsp_valid && list_rsp_err);
    cover_list_entry_bad:  cover property (list_entry_bad);
    cover_cal_load:        cover property (cal_load_done);
    cover_cal_load_error:  cover property (cal_load_err);
    cover_limit_load:      cover property (lim_load_done);
    cover_limit_error:     cover property (lim_load_err);
    cover_swap:            cover property (swap_done);
    cover_credits_full:    cover property (credits_used_reg == 5'd`TNX_SLOT_N);
    cover_bursts_four:     cover property (bursts_open_reg == 4'd4);
    cover_dwell_odd:       cover property (issue_fire && (issue_point[`TNX_PT_DWELL] % 4 != 0));

    cover_reset_in_flight: cover property (@(posedge clk) disable iff (1'b0)
        (rst_n && sched_busy) ##1 !rst_n);
    // verilog_format: on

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

// verilator lint_on UNUSEDSIGNAL

bind tnx_top tnx_cover u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .i_instance_id     (i_instance_id),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_awid        (m_axi_awid),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_bid         (m_axi_bid),
    .m_tone_claim_valid(m_tone_claim_valid),
    .m_tone_claim_word (m_tone_claim_word),
    .s_tone_claim_valid(s_tone_claim_valid),
    .s_tone_claim_word (s_tone_claim_word),
    .urgent_raise      (u_sched.u_claim.i_raise && u_sched.u_claim.i_raise_urgent),
    .sched_busy        (sched_busy),
    .sched_defer_inc   (sched_defer_inc),
    .sched_ovf_inc     (sched_ovf_inc),
    .issue_valid       (issue_valid),
    .issue_ready       (issue_ready),
    .issue_point       (issue_point),
    .dds_withdraw_valid(dds_withdraw_valid),
    .cap_cut_valid     (cap_cut_valid),
    .res_valid         (res_valid),
    .res_ready         (res_ready),
    .res_aborted       (res_aborted),
    .res_ovr           (res_ovr),
    .credit_return     (credit_return),
    .ring_halted       (ring_halted),
    .rec_done_valid    (rec_done_valid),
    .rec_done_err      (rec_done_err),
    .list_rsp_valid    (list_rsp_valid),
    .list_rsp_data     (list_rsp_data),
    .list_rsp_err      (list_rsp_err),
    .cal_load_done     (cal_load_done),
    .cal_load_err      (cal_load_err),
    .lim_load_done     (lim_load_done),
    .lim_load_err      (lim_load_err)
);
