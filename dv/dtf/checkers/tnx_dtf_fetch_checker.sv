// ============================================================================
// tnx_dtf_fetch_checker.sv
// Read channel and entry stream assertions of tnx_dtf_fetch
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_fetch_checker #(
    parameter AXI_ADDR_W = 40
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         i_job_start,
    input wire                         i_job_stop,
    input wire                         i_job_halt,
    input wire                         stop,
    input wire [       AXI_ADDR_W-1:0] i_job_in_addr,
    input wire [`TNX_DTF_STRIDE_W-1:0] i_job_stride,
    input wire [  `TNX_DTF_RING_W-1:0] i_job_ring,
    input wire [ `TNX_DTF_START_W-1:0] i_job_first,
    input wire [ `TNX_DTF_COUNT_W-1:0] i_job_n,
    input wire                         m_axi_arvalid,
    input wire                         m_axi_arready,
    input wire [                  3:0] m_axi_arid,
    input wire [       AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [                  7:0] m_axi_arlen,
    input wire [                  2:0] m_axi_arsize,
    input wire [                  1:0] m_axi_arburst,
    input wire                         m_axi_rvalid,
    input wire                         m_axi_rready,
    input wire                         m_axi_rlast,
    input wire [                  1:0] m_axi_rresp,
    input wire                         m_entry_valid,
    input wire                         m_entry_ready,
    input wire [ `TNX_DTF_ENTRY_W-1:0] m_entry_data,
    input wire                         o_fetch_idle,
    input wire [                  4:0] claim_reg,
    input wire                         info_ready,
    input wire                         info_valid,
    input wire                         beat_last,
    input wire                         r_keep,
    input wire                         beat_first,
    input wire                         info_skip_low,
    input wire                         info_skip_high,
    input wire                         active_reg,
    input wire [                  1:0] buf_count_reg
);

    localparam READS_MAX = `TNX_DTF_READS_MAX;

    // ------------------------------------------------------------------------
    // Shadow counts and history
    // ------------------------------------------------------------------------
    reg                         past_reg;
    reg  [                 5:0] outstanding_reg;
    reg  [  `TNX_DTF_COUNT_W:0] entries_reg;
    reg                         prev_ar_wait_reg;
    reg  [      AXI_ADDR_W-1:0] prev_araddr_reg;
    reg  [                 7:0] prev_arlen_reg;
    reg  [                 2:0] prev_arsize_reg;
    reg                         prev_entry_wait_reg;
    reg  [`TNX_DTF_ENTRY_W-1:0] prev_entry_reg;
    reg                         prev_halt_reg;
    reg                         prev_arvalid_reg;

    wire                        ar_fire;
    wire                        r_fire;
    wire                        halted;
    wire                        burst;
    wire [                 8:0] page_end;
    wire [                63:0] ring_low;
    wire [                63:0] ring_high;
    wire [                63:0] read_low;
    wire [                63:0] read_high;

    assign ar_fire = m_axi_arvalid && m_axi_arready;
    assign r_fire = m_axi_rvalid && m_axi_rready;
    assign halted = stop || i_job_halt || (r_fire && m_axi_rresp[1]);
    assign burst = (m_axi_arsize == 3'd4);
    assign page_end = {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen};

    // Bytes of the ring, and of the read, rounded out to 16-byte words
    assign ring_low = {{(64 - AXI_ADDR_W) {1'b0}}, i_job_in_addr} & ~64'hF;
    assign ring_high = (({{(64 - AXI_ADDR_W) {1'b0}}, i_job_in_addr} + (64'd8 << i_job_ring)) + 64'hF)
                     & ~64'hF;
    assign read_low = {{(64 - AXI_ADDR_W) {1'b0}}, m_axi_araddr};
    assign read_high = read_low + ({56'd0, m_axi_arlen} + 64'd1) * 64'd16;

    always @(posedge clk) begin
        if (!rst_n) begin
            past_reg            <= 1'b0;
            outstanding_reg     <= 6'd0;
            entries_reg         <= '0;
            prev_ar_wait_reg    <= 1'b0;
            prev_entry_wait_reg <= 1'b0;
            prev_halt_reg       <= 1'b0;
            prev_arvalid_reg    <= 1'b0;
        end else begin
            past_reg <= 1'b1;
            outstanding_reg     <= outstanding_reg + (ar_fire ? {1'b0, m_axi_arlen[4:0]} + 6'd1 : 6'd0)
                                 - {5'd0, r_fire};
            prev_ar_wait_reg <= m_axi_arvalid && !m_axi_arready;
            prev_entry_wait_reg <= m_entry_valid && !m_entry_ready && !i_job_start;
            prev_halt_reg <= halted;
            prev_arvalid_reg <= m_axi_arvalid;
            if (i_job_start) begin
                entries_reg <= '0;
            end else if (m_entry_valid && m_entry_ready) begin
                entries_reg <= entries_reg + 1'b1;
            end
        end
        prev_araddr_reg <= m_axi_araddr;
        prev_arlen_reg  <= m_axi_arlen;
        prev_arsize_reg <= m_axi_arsize;
        prev_entry_reg  <= m_entry_data;
    end

    // ------------------------------------------------------------------------
    // Concurrent rules
    // ------------------------------------------------------------------------
`ifndef FORMAL
    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n); a_reset_quiet :
    assert property (disable iff (1'b0) !rst_n |=> !m_axi_arvalid && !m_axi_rready);

    a_ar_hold :
    assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
        m_axi_araddr
    ) && $stable(
        m_axi_arlen
    ) && $stable(
        m_axi_arsize
    ));

    a_ar_fields :
    assert property (
        m_axi_arvalid |-> (m_axi_arid == 4'd0) && (m_axi_arburst == 2'b01) && (m_axi_arlen <= 8'd15));

    a_ar_burst :
    assert property (m_axi_arvalid && burst |-> (i_job_stride == 13'd8) && (m_axi_araddr[3:0] == 4'd0));

    a_ar_single :
    assert property (
        m_axi_arvalid && !burst |-> (m_axi_arsize == 3'd3) && (m_axi_arlen == 8'd0)
                                  && (m_axi_araddr[2:0] == 3'd0) && (i_job_stride != 13'd8));

    a_ar_page :
    assert property (m_axi_arvalid |-> page_end <= 9'd255);

    a_ar_ring :
    assert property (
        m_axi_arvalid && burst && (i_job_ring != 5'd0) |-> (read_low >= ring_low) && (read_high <= ring_high));

    a_outstanding :
    assert property (outstanding_reg <= READS_MAX);

    a_claim_covers :
    assert property (claim_reg >= outstanding_reg[4:0] && claim_reg <= READS_MAX);

    a_r_expected :
    assert property (r_fire |-> (outstanding_reg != 6'd0) && info_valid);

    a_r_last :
    assert property (r_fire |-> m_axi_rlast == beat_last);

    a_info_room :
    assert property (ar_fire |-> info_ready);

    a_beat_has_entry :
    assert property (r_keep |-> !(beat_first && info_skip_low) || !(beat_last && info_skip_high));

    // No AR rises in the cycle after an abort, an error beat or a stop, and
    // after a stop every beat is taken
    a_stop_no_ar :
    assert property ($past(halted) && m_axi_arvalid |-> $past(m_axi_arvalid));

    a_stop_drain :
    assert property (stop && active_reg |-> m_axi_rready);

    a_buffer_bound :
    assert property (buf_count_reg <= 2'd2 && (m_entry_valid == (buf_count_reg != 2'd0)));

    a_idle_at_start :
    assert property (i_job_start |-> o_fetch_idle);

    a_idle_exact :
    assert property (o_fetch_idle |-> (outstanding_reg == 6'd0) && !m_axi_arvalid);

    a_entry_hold :
    assert property (m_entry_valid && !m_entry_ready && !i_job_start |=> m_entry_valid && $stable(
        m_entry_data
    ));

    a_entries_bound :
    assert property (!i_job_start |-> entries_reg <= {1'b0, i_job_n});
    // ------------------------------------------------------------------------
    // Request order against the entry sequence
    // ------------------------------------------------------------------------
    // Each AR starts at the word of the next entry, and a burst ends on the
    // word of the last contiguous entry it carries
    int unsigned next_entry;

    function automatic longint unsigned entry_address(input int unsigned k);
        longint unsigned index;
        index = longint'(i_job_first) + longint'(k);
        if (i_job_ring != 5'd0) index = index % (64'd1 << i_job_ring);
        return (longint'(i_job_in_addr) + index * longint'(i_job_stride)) & ((64'd1 << AXI_ADDR_W) - 1);
    endfunction

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            next_entry <= 0;
        end else if (ar_fire) begin
            longint unsigned first_word;
            longint unsigned end_word;
            int unsigned     count;
            first_word = entry_address(next_entry) & ~64'hF;
            if (burst) begin
                end_word = read_low + 16 * (longint'(m_axi_arlen) + 1);
                count = 0;
                while ((next_entry + count < i_job_n) && (entry_address(
                    next_entry + count
                ) == entry_address(
                    next_entry
                ) + 8 * count) && (entry_address(
                    next_entry + count
                ) < end_word)) begin
                    count++;
                end
                a_burst_start : assert (read_low == first_word);
                a_burst_covered :
                assert ((count > 0) && ((entry_address(next_entry + count - 1) & ~64'hF) == end_word - 16));
                next_entry <= next_entry + count;
            end else begin
                a_single_address : assert (read_low == entry_address(next_entry));
                next_entry <= next_entry + 1;
            end
        end
    end

`endif

    // ------------------------------------------------------------------------
    // Immediate forms for proofs
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            f_ar_fields :
            assert (!m_axi_arvalid || ((m_axi_arid == 4'd0) && (m_axi_arburst == 2'b01)
                                                    && (m_axi_arlen <= 8'd15)));
            f_ar_page : assert (!m_axi_arvalid || (page_end <= 9'd255));
            f_outstanding : assert (outstanding_reg <= READS_MAX);
            f_claim_covers : assert ((claim_reg >= outstanding_reg[4:0]) && (claim_reg <= READS_MAX));
            f_r_expected : assert (!r_fire || ((outstanding_reg != 6'd0) && info_valid));
            f_buffer_bound : assert ((buf_count_reg <= 2'd2) && (m_entry_valid == (buf_count_reg != 2'd0)));
            f_info_room : assert (!ar_fire || info_ready);
            f_stop_drain : assert (!(stop && active_reg) || m_axi_rready);
            f_idle_exact : assert (!o_fetch_idle || ((outstanding_reg == 6'd0) && !m_axi_arvalid));
        end
        if (rst_n && past_reg) begin
            f_ar_hold :
            assert (!prev_ar_wait_reg || (m_axi_arvalid && (m_axi_araddr == prev_araddr_reg)
                                                     && (m_axi_arlen == prev_arlen_reg)
                                                     && (m_axi_arsize == prev_arsize_reg)));
            f_stop_no_ar : assert (!(prev_halt_reg && m_axi_arvalid) || prev_arvalid_reg);
            f_entry_hold :
            assert (!prev_entry_wait_reg || (m_entry_valid && (m_entry_data == prev_entry_reg)));
        end
    end

endmodule

bind tnx_dtf_fetch tnx_dtf_fetch_checker #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_fetch_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_job_start   (i_job_start),
    .i_job_stop    (i_job_stop),
    .i_job_halt    (i_job_halt),
    .stop          (stop),
    .i_job_in_addr (i_job_in_addr),
    .i_job_stride  (i_job_stride),
    .i_job_ring    (i_job_ring),
    .i_job_first   (i_job_first),
    .i_job_n       (i_job_n),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rresp   (m_axi_rresp),
    .m_entry_valid (m_entry_valid),
    .m_entry_ready (m_entry_ready),
    .m_entry_data  (m_entry_data),
    .o_fetch_idle  (o_fetch_idle),
    .claim_reg     (claim_reg),
    .info_ready    (info_ready),
    .info_valid    (info_valid),
    .beat_last     (beat_last),
    .r_keep        (r_keep),
    .beat_first    (beat_first),
    .info_skip_low (info_skip_low),
    .info_skip_high(info_skip_high),
    .active_reg    (active_reg),
    .buf_count_reg (buf_count_reg)
);
