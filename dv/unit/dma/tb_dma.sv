// ============================================================================
// tb_dma.sv
// Unit testbench of the record writer and memory reads
// ============================================================================

`timescale 1ns / 1ps
`include "tnx_defs.vh"

module tb_dma;

    localparam AXI_ADDR_W = 40;
    localparam CN         = `TNX_CTX_N;
    localparam CW         = `TNX_CTX_W;
    localparam HW         = `TNX_HEAD_W;
    localparam SW         = `TNX_RSIZE_W;
    localparam PTW        = `TNX_PT_W;
    localparam CHW        = `TNX_CHAN_N * `TNX_CH_W;
    localparam CREDITS    = 8;

    localparam logic [1:0] OKAY   = 2'b00;
    localparam logic [1:0] SLVERR = 2'b10;
    localparam logic [1:0] DECERR = 2'b11;

    // Reset targets, one per handshake state
    localparam TARGETS    = 19;
    localparam BEYOND_MAX = 12;

    // ------------------------------------------------------------------------
    // Clock, reset and settings
    // ------------------------------------------------------------------------
    logic clk = 1'b0;
    logic rst_n;

    always #1 clk = ~clk;

    string  test_name;
    int     run_cycles;
    int     write_err_permille;
    int     read_err_permille;
    bit     stall_mode;
    bit     reset_mode;
    bit     rate_mode;
    bit     shrink_mode;
    bit     answer_mode;
    bit     stray_mode;
    bit     storm_mode;
    bit     target_mode;
    bit     traffic_on;
    longint cycle;
    int     errors;

    task automatic fail(input string message);
        errors = errors + 1;
        if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endtask

    function automatic bit chance(input int permille);
        return $urandom_range(999) < permille;
    endfunction

    // ------------------------------------------------------------------------
    // Unit under test
    // ------------------------------------------------------------------------
    logic                    m_axi_awvalid;
    logic                    m_axi_awready;
    logic [             3:0] m_axi_awid;
    logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
    logic [             7:0] m_axi_awlen;
    logic [             2:0] m_axi_awsize;
    logic [             1:0] m_axi_awburst;
    logic [             3:0] m_axi_awcache;
    logic [             2:0] m_axi_awprot;
    logic                    m_axi_wvalid;
    logic                    m_axi_wready;
    logic [           127:0] m_axi_wdata;
    logic [            15:0] m_axi_wstrb;
    logic                    m_axi_wlast;
    logic                    m_axi_bvalid;
    logic                    m_axi_bready;
    logic [             3:0] m_axi_bid;
    logic [             1:0] m_axi_bresp;
    logic                    m_axi_arvalid;
    logic                    m_axi_arready;
    logic [             3:0] m_axi_arid;
    logic [  AXI_ADDR_W-1:0] m_axi_araddr;
    logic [             7:0] m_axi_arlen;
    logic [             2:0] m_axi_arsize;
    logic [             1:0] m_axi_arburst;
    logic [             3:0] m_axi_arcache;
    logic [             2:0] m_axi_arprot;
    logic                    m_axi_rvalid;
    logic                    m_axi_rready;
    logic [             3:0] m_axi_rid;
    logic [           127:0] m_axi_rdata;
    logic [             1:0] m_axi_rresp;
    logic                    m_axi_rlast;

    logic                    s_db_valid;
    logic                    s_db_ready;
    logic [         PTW-1:0] s_db_point;
    logic [         CHW-1:0] s_db_ch;
    logic [   `TNX_PF_W-1:0] s_db_pflags;

    logic [CN*AXI_ADDR_W-1:0] ring_base;
    logic [       CN*SW-1:0] ring_size_log2;
    logic [       CN*HW-1:0] ring_tail;
    logic [          CN-1:0] ring_reset;
    logic [       CN*HW-1:0] ring_head;
    logic [          CN-1:0] ring_halted;
    logic [          CN-1:0] ring_credit;
    logic [          CN-1:0] ctx_inflight;
    logic                    take_valid;
    logic [          CW-1:0] take_ctx;
    logic                    return_valid;
    logic [          CW-1:0] return_ctx;
    logic                    credit_return;
    logic                    rec_done_valid;
    logic [          CW-1:0] rec_done_ctx;
    logic                    rec_done_last;
    logic                    rec_done_irq;
    logic                    rec_done_err;

    logic                    list_req_valid;
    logic                    list_req_ready;
    logic [          CW-1:0] list_req_ctx;
    logic [  AXI_ADDR_W-1:0] list_req_addr;
    logic                    list_rsp_valid;
    logic [          CW-1:0] list_rsp_ctx;
    logic [           127:0] list_rsp_data;
    logic                    list_rsp_err;

    logic                    cal_req_valid;
    logic                    cal_req_ready;
    logic [  AXI_ADDR_W-1:0] cal_req_addr;
    logic [            15:0] cal_req_beats;
    logic                    cal_rd_valid;
    logic                    cal_rd_ready;
    logic [           127:0] cal_rd_data;
    logic                    cal_rd_last;
    logic                    cal_rd_err;

    logic                    lim_req_valid;
    logic                    lim_req_ready;
    logic [  AXI_ADDR_W-1:0] lim_req_addr;
    logic [            15:0] lim_req_beats;
    logic                    lim_rd_valid;
    logic                    lim_rd_ready;
    logic [           127:0] lim_rd_data;
    logic                    lim_rd_last;
    logic                    lim_rd_err;

    tnx_dma #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) dut (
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
        .s_db_valid          (s_db_valid),
        .s_db_ready          (s_db_ready),
        .s_db_point          (s_db_point),
        .s_db_ch             (s_db_ch),
        .s_db_pflags         (s_db_pflags),
        .i_ring_base         (ring_base),
        .i_ring_size_log2    (ring_size_log2),
        .i_ring_tail         (ring_tail),
        .i_ring_reset        (ring_reset),
        .o_ring_head         (ring_head),
        .o_ring_halted       (ring_halted),
        .o_ring_credit       (ring_credit),
        .o_ctx_inflight      (ctx_inflight),
        .i_ring_take_valid   (take_valid),
        .i_ring_take_ctx     (take_ctx),
        .i_ring_return_valid (return_valid),
        .i_ring_return_ctx   (return_ctx),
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
        .s_cal_req_valid     (cal_req_valid),
        .s_cal_req_ready     (cal_req_ready),
        .s_cal_req_addr      (cal_req_addr),
        .s_cal_req_beats     (cal_req_beats),
        .m_cal_rd_valid      (cal_rd_valid),
        .m_cal_rd_ready      (cal_rd_ready),
        .m_cal_rd_data       (cal_rd_data),
        .m_cal_rd_last       (cal_rd_last),
        .m_cal_rd_err        (cal_rd_err),
        .s_lim_req_valid     (lim_req_valid),
        .s_lim_req_ready     (lim_req_ready),
        .s_lim_req_addr      (lim_req_addr),
        .s_lim_req_beats     (lim_req_beats),
        .m_lim_rd_valid      (lim_rd_valid),
        .m_lim_rd_ready      (lim_rd_ready),
        .m_lim_rd_data       (lim_rd_data),
        .m_lim_rd_last       (lim_rd_last),
        .m_lim_rd_err        (lim_rd_err)
    );

    // ------------------------------------------------------------------------
    // Memory model
    // ------------------------------------------------------------------------
    logic [127:0] memory[longint];

    // Read data and read errors are a fixed function of the beat address
    function automatic logic [127:0] read_pattern(input longint addr);
        logic [63:0] x;
        x = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
        x = x ^ (x >> 29);
        return {x ^ 64'hC2B2_AE3D_27D4_EB4F, ~x};
    endfunction

    function automatic bit read_fails(input longint addr);
        logic [63:0] x;
        x = 64'(addr) * 64'hD6E8_FEB8_6659_FD93;
        return (int'(x[47:38]) % 1000) < read_err_permille;
    endfunction

    // ------------------------------------------------------------------------
    // Ring configuration and record model
    // ------------------------------------------------------------------------
    logic [AXI_ADDR_W-1:0] base_of [CN];
    int                    size_log2_of [CN];
    int                    tail_of [CN];
    int                    seq_model [CN];
    int                    next_check [CN];
    bit                    enabled [CN];
    bit                    recovering [CN];
    int                    halt_head [CN];
    int                    restart_wait [CN];
    longint                pause_until [CN];
    int                    full_seen;
    int                    consumed_total;
    int                    discarded_total;
    int                    halts_total;

    // Expected records by (context, sequence number)
    logic [511:0] expected_record[longint];
    logic [  1:0] expected_done[longint];

    function automatic longint record_key(input int ctx, input int seq);
        return (longint'(ctx) << 32) | longint'(unsigned'(seq));
    endfunction

    // ------------------------------------------------------------------------
    // Storm stalls, halt boundary and list order
    // ------------------------------------------------------------------------
    // Stall windows of AW, W, B, AR and R, each channel on its own
    longint chan_stall_until [5];

    function automatic bit chan_stalled(input int k);
        return cycle < chan_stall_until[k];
    endfunction

    // A record taken after the error response of its context is never
    // written, and at most twelve records beyond the failed one are
    longint handover_cycle[longint];
    bit     err_seen [CN];
    longint err_cycle [CN];
    int     err_seq [CN];
    int     written_beyond;
    int     beyond_most;

    task automatic check_halt_boundary(input int c, input int seq);
        longint key;
        if (!err_seen[c]) return;
        key = record_key(c, seq);
        written_beyond = written_beyond + 1;
        if ((seq - err_seq[c]) > beyond_most) beyond_most = seq - err_seq[c];
        if (handover_cycle.exists(key) && (handover_cycle[key] > err_cycle[c]))
            fail($sformatf("ctx %0d: record %0d taken in cycle %0d written after the error response in cycle %0d",
                           c, seq, handover_cycle[key], err_cycle[c]));
        if ((seq - err_seq[c]) > BEYOND_MAX)
            fail($sformatf("ctx %0d: record %0d written %0d beyond the failed record %0d", c, seq,
                           seq - err_seq[c], err_seq[c]));
    endtask

    int carried_writes;

    bit ar_free_last;
    bit list_wait_last;
    int list_open_last;
    int list_blocked;

    function automatic int ctx_of_addr(input longint addr);
        for (int c = 0; c < CN; c++) begin
            if ((addr >= longint'(base_of[c])) && (addr < longint'(base_of[c]) + (64 << size_log2_of[c])))
                return c;
        end
        return -1;
    endfunction

    task automatic place_ring(input int c);
        base_of[c]      = AXI_ADDR_W'(40'h10_0000_0000) + AXI_ADDR_W'(c) * AXI_ADDR_W'(40'h0100_0000)
                        + AXI_ADDR_W'($urandom_range(4095)) * 64;
        size_log2_of[c] = (c == 7) ? 16 : storm_mode ? 4 : 4 + $urandom_range(2);

        // In the storm every ring straddles a 4 MB boundary, where the record
        // address carries from the ring offset into the upper base bits
        if (storm_mode)
            base_of[c] = AXI_ADDR_W'(40'h10_0000_0000) + AXI_ADDR_W'(c) * AXI_ADDR_W'(40'h0100_0000)
                       + AXI_ADDR_W'(40'h40_0000) - AXI_ADDR_W'(1 + $urandom_range((c == 7) ? 63 : 14)) * 64;
    endtask

    // Ring inputs change only on clock edges, as register outputs would
    always @(posedge clk) begin
        for (int c = 0; c < CN; c++) begin
            ring_base[c*AXI_ADDR_W+:AXI_ADDR_W] <= base_of[c];
            ring_size_log2[c*SW+:SW]            <= SW'(size_log2_of[c]);
            ring_tail[c*HW+:HW]                 <= HW'(tail_of[c]);
        end
    end

    // ------------------------------------------------------------------------
    // Points: take, withdraw and deliver
    // ------------------------------------------------------------------------
    typedef struct {
        int           ctx;
        longint       ready_at;
        logic [47:0]  fcw;
        logic [15:0]  index;
        logic [1:0]   kind;
        logic [2:0]   std;
        logic         last;
        logic         irq;
        logic [15:0]  pflags;
        logic [319:0] ch;
    } point_t;

    typedef struct {
        int     ctx;
        longint due;
    } withdraw_t;

    point_t    pipe[$];
    withdraw_t withdraws[$];
    int        takes_total;
    int        returns_total;
    int        delivered_total;
    int        index_of [CN];

    function automatic int credits_free();
        return CREDITS - (takes_total - returns_total);
    endfunction

    function automatic bit ctx_busy(input int c);
        foreach (pipe[i]) if (pipe[i].ctx == c) return 1;
        foreach (withdraws[i]) if (withdraws[i].ctx == c) return 1;
        return 0;
    endfunction

    function automatic logic [511:0] build_record(input point_t p, input int seq);
        logic [7:0] bytes[64];
        logic [511:0] r;
        for (int i = 0; i < 64; i++) bytes[i] = 8'h00;
        for (int i = 0; i < 4; i++) bytes[i] = 8'(seq >> (8 * i));
        for (int i = 0; i < 6; i++) bytes[4+i] = p.fcw[8*i+:8];
        bytes[10] = p.index[7:0];
        bytes[11] = p.index[15:8];
        bytes[12] = {5'd0, 3'(p.ctx)};
        bytes[13] = {1'b0, p.std, 2'b00, p.kind};
        bytes[14] = p.pflags[7:0];
        bytes[15] = p.pflags[15:8];
        for (int ch = 0; ch < 5; ch++) begin
            for (int i = 0; i < 8; i++) bytes[16+8*ch+i] = p.ch[64*ch+8*i+:8];
        end
        for (int i = 0; i < 64; i++) r[8*i+:8] = bytes[i];
        return r;
    endfunction

    // A pipeline credit returns no earlier than the cycle after the last W
    // beat or the discard of its record
    int returns_owed;

    always @(posedge clk) begin
        if (!rst_n) begin
            returns_owed <= 0;
        end else begin
            if (credit_return && (returns_owed == 0))
                fail("pipeline credit returned before the last W beat or discard of its record");
            returns_owed <= returns_owed - int'(credit_return) + int'(m_axi_wvalid && m_axi_wready && m_axi_wlast)
                          + int'(dut.discard_valid);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            pipe.delete();
            withdraws.delete();
            // A reset of one cycle may hold no falling edge, so the takes are
            // cleared here as well
            takes_total     = 0;
            returns_total   <= 0;
            return_valid    <= 1'b0;
            s_db_valid      <= 1'b0;
        end else begin
            point_t p;

            // Pipeline credit returns
            if (credit_return) returns_total <= returns_total + 1;

            // Withdrawals return both credits
            return_valid <= 1'b0;
            if ((withdraws.size() != 0) && (withdraws[0].due <= cycle)) begin
                return_valid  <= 1'b1;
                return_ctx    <= CW'(withdraws[0].ctx);
                returns_total <= returns_total + 1 + (credit_return ? 1 : 0);
                void'(withdraws.pop_front());
            end

            // Record hand-over, sequence numbers by arrival order
            if (s_db_valid && s_db_ready) begin
                p = pipe.pop_front();
                handover_cycle[record_key(p.ctx, seq_model[p.ctx])] = cycle;
                expected_record[record_key(p.ctx, seq_model[p.ctx])] = build_record(p, seq_model[p.ctx]);
                expected_done[record_key(p.ctx, seq_model[p.ctx])]   = {p.irq, p.last};
                seq_model[p.ctx] = seq_model[p.ctx] + 1;
                delivered_total  = delivered_total + 1;
                s_db_valid <= 1'b0;
            end
            if ((!s_db_valid || s_db_ready) && (pipe.size() != 0) && (pipe[0].ready_at <= cycle)) begin
                p = pipe[0];
                s_db_valid                      <= 1'b1;
                s_db_point                      <= PTW'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
                s_db_point[`TNX_PT_CTX]         <= CW'(p.ctx);
                s_db_point[`TNX_PT_FCW]         <= p.fcw;
                s_db_point[`TNX_PT_INDEX]       <= p.index;
                s_db_point[`TNX_PT_KIND]        <= p.kind;
                s_db_point[`TNX_PT_STD]         <= p.std;
                s_db_point[`TNX_PT_LAST]        <= p.last;
                s_db_point[`TNX_PT_IRQ]         <= p.irq;
                s_db_ch                         <= p.ch;
                s_db_pflags                     <= p.pflags;
            end

        end
    end

    // ------------------------------------------------------------------------
    // Directed takes and the room seen by each take
    // ------------------------------------------------------------------------
    bit     hold_tail [CN];
    int     inflight_of [CN];
    bit     directed_on;
    int     directed_ctx;
    int     directed_left;
    int     directed_delay;
    longint directed_from;
    longint directed_until;
    int     window_takes;
    int     beyond_room;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int c = 0; c < CN; c++) inflight_of[c] = 0;
        end else begin
            for (int c = 0; c < CN; c++) begin
                inflight_of[c] = inflight_of[c] + int'(take_valid && (take_ctx == CW'(c)))
                               - int'(return_valid && (return_ctx == CW'(c)))
                               - int'(rec_done_valid && (rec_done_ctx == CW'(c)));
            end
        end
    end

    // Free slots with the tail and head the unit sees in this cycle
    function automatic int room_of(input int c);
        int mask;
        mask = (1 << int'(ring_size_log2[c*SW+:SW])) - 1;
        return (int'(ring_tail[c*HW+:HW]) - int'(ring_head[c*HW+:HW]) - 1) & mask;
    endfunction

    // The credit is registered on the tail of the cycle before and must also
    // drop at once for a tail that leaves no room. Both rooms are compared
    // with the same count, because a response moves head and count together.
    int credit_mismatches;

    function automatic int room_at(input int c, input int tail);
        int mask;
        mask = (1 << int'(ring_size_log2[c*SW+:SW])) - 1;
        return (tail - int'(ring_head[c*HW+:HW]) - 1) & mask;
    endfunction

    always @(negedge clk) begin
        int tail_before [CN];
        bit expected;

        if (rst_n && (shrink_mode || answer_mode) && (cycle > 8)) begin
            for (int c = 0; c < CN; c++) begin
                expected = !ring_halted[c] && (inflight_of[c] < room_at(c, tail_before[c]))
                        && (inflight_of[c] < room_of(c));
                if (ring_credit[c] != expected) begin
                    credit_mismatches = credit_mismatches + 1;
                    fail($sformatf("ctx %0d: credit %0d, expected %0d with %0d in flight, tail %0d after %0d, head %0d",
                                   c, ring_credit[c], expected, inflight_of[c], ring_tail[c*HW+:HW],
                                   tail_before[c], ring_head[c*HW+:HW]));
                end
            end
        end
        for (int c = 0; c < CN; c++) tail_before[c] = int'(ring_tail[c*HW+:HW]);
    end

    // Takes are decided on the values of the current cycle, as the
    // scheduler sees the credits, so they are driven at the falling edge.
    always @(negedge clk) begin
        int     pick;
        int     eligible[$];
        point_t p;

        eligible.delete();
        take_valid = 1'b0;
        pick       = -1;
        if (!rst_n) begin
            takes_total = 0;
        end else begin
            // Take a point for a context with ring room
            if (traffic_on && (credits_free() > 0) && chance(rate_mode ? 1000 : stall_mode ? 500 : 120)) begin
                for (int c = 0; c < CN; c++) begin
                    if (enabled[c] && ring_credit[c] && !ring_halted[c]) eligible.push_back(c);
                end
                if (eligible.size() != 0) pick = eligible[$urandom_range(eligible.size() - 1)];
            end

            // Directed request, held every cycle of its window
            if (directed_on && (cycle >= directed_from) && (credits_free() > 0) && ring_credit[directed_ctx]) begin
                pick = directed_ctx;
                if (cycle <= directed_until) window_takes = window_takes + 1;
                if (directed_left > 0) begin
                    directed_left = directed_left - 1;
                    if (directed_left == 0) directed_on = 1'b0;
                end
            end

            if (pick >= 0) begin
                if ((shrink_mode || answer_mode) && (inflight_of[pick] >= room_of(pick))) begin
                    beyond_room = beyond_room + 1;
                    fail($sformatf("ctx %0d: take accepted with %0d in flight and room %0d (tail %0d head %0d)",
                                   pick, inflight_of[pick], room_of(pick), ring_tail[pick*HW+:HW],
                                   ring_head[pick*HW+:HW]));
                end

                take_valid  = 1'b1;
                take_ctx    = CW'(pick);
                takes_total = takes_total + 1;
                if (!rate_mode && !shrink_mode && !answer_mode && chance(60)) begin
                    withdraws.push_back('{ctx: pick, due: cycle + 1 + $urandom_range(30)});
                end else begin
                    p.ctx      = pick;
                    p.ready_at = (shrink_mode || answer_mode) ? cycle + 8 + $urandom_range(directed_delay)
                               : rate_mode ? cycle + 2 : cycle + 8 + $urandom_range(stall_mode ? 40 : 150);
                    if ((pipe.size() != 0) && (p.ready_at < pipe[pipe.size()-1].ready_at))
                        p.ready_at = pipe[pipe.size()-1].ready_at;
                    p.fcw      = {$urandom, $urandom};
                    p.index    = 16'(index_of[pick]);
                    p.kind     = 2'($urandom_range(1));
                    p.std      = 3'($urandom_range(4));
                    p.last     = chance(100);
                    p.irq      = chance(300);
                    p.pflags   = 16'($urandom);
                    p.ch       = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                  $urandom, $urandom, $urandom};
                    index_of[pick] = p.last ? 0 : index_of[pick] + 1;
                    pipe.push_back(p);
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // AXI4 slave, write side
    // ------------------------------------------------------------------------
    typedef struct {
        longint addr;
        longint due;
        logic [1:0] resp;
    } wburst_t;

    longint  aw_queue[$];
    wburst_t b_queue[$];
    logic [127:0] w_beats[4];
    int      w_count;
    longint  stall_until;
    typedef struct {
        int ctx;
        bit err;
        bit irq;
        bit last;
    } done_t;

    done_t   done_expect[$];
    int      writes_total;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_queue.delete();
            b_queue.delete();
            done_expect.delete();
            for (int c = 0; c < CN; c++) err_seen[c] = 1'b0;
            m_axi_awready <= 1'b0;
            m_axi_wready  <= 1'b0;
            m_axi_bvalid  <= 1'b0;
            w_count       <= 0;
        end else begin
            wburst_t b;
            longint  addr;
            int      c;
            int      seq;

            if (stall_mode && (cycle >= stall_until + 2000) && chance(2)) stall_until = cycle + 5000;
            if (storm_mode) begin
                for (int k = 0; k < 5; k++) begin
                    if ((cycle >= chan_stall_until[k]) && chance(3)) chan_stall_until[k] = cycle + 20 + $urandom_range(400);
                end
            end

            if (storm_mode) begin
                m_axi_awready <= !chan_stalled(0) && chance(450);
                m_axi_wready  <= !chan_stalled(1) && chance(550);
            end else begin
                m_axi_awready <= (stall_mode && (cycle < stall_until)) ? 1'b0 : 1'(rate_mode || chance(600));
                m_axi_wready  <= 1'(rate_mode || chance(stall_mode ? 900 : 700));
            end

            if (m_axi_awvalid && ((m_axi_awcache != 4'b0011) || (m_axi_awprot != 3'b000)))
                fail($sformatf("record write with AWCACHE %b AWPROT %b", m_axi_awcache, m_axi_awprot));

            if (m_axi_awvalid && m_axi_awready) aw_queue.push_back(longint'(m_axi_awaddr));

            if (m_axi_wvalid && m_axi_wready) begin
                if (aw_queue.size() == 0) fail("W beat without an accepted AW");
                w_beats[w_count] = m_axi_wdata;
                if (m_axi_wlast != (w_count == 3)) fail("WLAST not on the fourth beat");
                if (w_count == 3) begin
                    addr = aw_queue.pop_front();
                    for (int i = 0; i < 4; i++) memory[(addr >> 4) + i] = w_beats[i];
                    b.addr = addr;
                    b.due  = cycle + 1 + (rate_mode ? 0 : $urandom_range(stall_mode ? 10 : storm_mode ? 120 : 60));
                    c      = ctx_of_addr(addr);
                    if (c < 0) fail($sformatf("record written outside every ring at %h", addr));
                    b.resp = ((c >= 0) && (c < (storm_mode ? CN : 4)) && !recovering[c] && chance(write_err_permille))
                           ? ((storm_mode && chance(500)) ? DECERR : SLVERR) : OKAY;
                    if (c >= 0) check_halt_boundary(c, int'(w_beats[0][31:0]));
                    if ((c >= 0) && ((addr >> 22) != (longint'(base_of[c]) >> 22))) carried_writes = carried_writes + 1;
                    if ((b_queue.size() != 0) && (b.due < b_queue[b_queue.size()-1].due))
                        b.due = b_queue[b_queue.size()-1].due;
                    b_queue.push_back(b);
                    writes_total = writes_total + 1;
                    w_count <= 0;
                end else begin
                    w_count <= w_count + 1;
                end
            end

            // Responses in order, each held until accepted
            if (m_axi_bvalid && m_axi_bready) begin
                b   = b_queue.pop_front();
                c   = ctx_of_addr(b.addr);
                seq = int'(memory[b.addr>>4][31:0]);
                if ((c >= 0) && (b.resp != OKAY) && !err_seen[c]) begin
                    err_seen[c]  = 1'b1;
                    err_cycle[c] = cycle;
                    err_seq[c]   = seq;
                end
                if (expected_done.exists(record_key(c, seq))) begin
                    done_expect.push_back('{ctx: c, err: (b.resp != OKAY),
                                            irq: expected_done[record_key(c, seq)][1],
                                            last: expected_done[record_key(c, seq)][0]});
                end else begin
                    fail($sformatf("response for an unknown record ctx %0d seq %0d", c, seq));
                end
                m_axi_bvalid <= 1'b0;
            end
            if ((!m_axi_bvalid || m_axi_bready) && (b_queue.size() != 0) && (b_queue[0].due <= cycle)
                && (rate_mode || chance(storm_mode ? 500 : 700)) && !(storm_mode && chan_stalled(2))) begin
                m_axi_bvalid <= 1'b1;
                m_axi_bresp  <= b_queue[0].resp;
                m_axi_bid    <= 4'd0;
            end
        end
    end

    // Response reports follow the responses in order
    always @(posedge clk) begin
        if (rst_n && rec_done_valid) begin
            done_t d;
            if (done_expect.size() == 0) begin
                fail("record done without a response");
            end else begin
                d = done_expect.pop_front();
                if ((int'(rec_done_ctx) != d.ctx) || (rec_done_err != d.err)
                    || (rec_done_irq != d.irq) || (rec_done_last != d.last))
                    fail($sformatf("record done ctx %0d err %0d irq %0d last %0d, expected %0d %0d %0d %0d",
                                   rec_done_ctx, rec_done_err, rec_done_irq, rec_done_last,
                                   d.ctx, d.err, d.irq, d.last));
            end
        end
    end

    // ------------------------------------------------------------------------
    // Firmware: consume records, recover halted rings
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            ring_reset <= '0;
            for (int c = 0; c < CN; c++) begin
                tail_of[c]    = 0;
                seq_model[c]  = 0;
                next_check[c] = 0;
                index_of[c]   = 0;
                enabled[c]    = 1'b1;
                recovering[c] = 1'b0;
                hold_tail[c]  = 1'b0;
                restart_wait[c] = 0;
                pause_until[c]  = 0;
            end
            expected_record.delete();
            expected_done.delete();
            handover_cycle.delete();
        end else begin
            ring_reset <= '0;
            for (int c = 0; c < CN; c++) begin
                int           head;
                longint       addr;
                logic [511:0] got;
                logic [511:0] want;

                head = int'(ring_head[c*HW+:HW]);

                // Firmware falls behind now and then, so rings fill up
                if (!rate_mode && (cycle >= pause_until[c]) && chance(1))
                    pause_until[c] = cycle + 500 + $urandom_range(storm_mode ? 12000 : 2500);
                if (((head + 1) & ((1 << size_log2_of[c]) - 1)) == tail_of[c]) full_seen = full_seen + 1;

                // Consume at the tail
                if ((head != tail_of[c]) && !hold_tail[c] && (restart_wait[c] == 0) && (recovering[c] || !traffic_on || (cycle >= pause_until[c]))
                    && chance((recovering[c] || rate_mode) ? 1000 : 300)) begin
                    addr = longint'(base_of[c]) + 64 * tail_of[c];
                    for (int i = 0; i < 4; i++) got[128*i+:128] = memory[(addr >> 4) + i];
                    if (!expected_record.exists(record_key(c, next_check[c]))) begin
                        fail($sformatf("ctx %0d: no record with sequence %0d was handed over", c, next_check[c]));
                    end else begin
                        want = expected_record[record_key(c, next_check[c])];
                        if (got !== want)
                            fail($sformatf("ctx %0d slot %0d: record\n  got  %h\n  want %h", c, tail_of[c], got, want));
                        expected_record.delete(record_key(c, next_check[c]));
                    end
                    next_check[c]  = next_check[c] + 1;
                    tail_of[c]     = (tail_of[c] + 1) & ((1 << size_log2_of[c]) - 1);
                    consumed_total = consumed_total + 1;
                end

                // Halt: stop taking, drain, check the head stood still, restart
                if (ring_halted[c] && !recovering[c]) begin
                    recovering[c] = 1'b1;
                    enabled[c]    = 1'b0;
                    halt_head[c]  = head;
                    halts_total   = halts_total + 1;
                end
                if (recovering[c] && (restart_wait[c] == 0) && (head != halt_head[c])) begin
                    fail($sformatf("ctx %0d: head moved from %0d to %0d while halted", c, halt_head[c], head));
                    halt_head[c] = head;
                end
                if (recovering[c] && ring_halted[c] && !ctx_inflight[c] && !ctx_busy(c)
                    && (head == tail_of[c]) && (restart_wait[c] == 0)) begin
                    discarded_total = discarded_total + (seq_model[c] - next_check[c]);
                    for (int s = next_check[c]; s < seq_model[c]; s++) expected_record.delete(record_key(c, s));
                    next_check[c] = seq_model[c];
                    tail_of[c]    = 0;
                    place_ring(c);
                    ring_reset[c] <= 1'b1;
                    restart_wait[c] = 6;
                    err_seen[c]     = 1'b0;
                end else if (restart_wait[c] != 0) begin
                    restart_wait[c] = restart_wait[c] - 1;
                    if (restart_wait[c] == 0) begin
                        recovering[c] = 1'b0;
                        enabled[c]    = 1'b1;
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // AXI4 slave, read side, bursts of different IDs interleaved by beat
    // ------------------------------------------------------------------------
    typedef struct {
        longint addr;
        int     len;
        int     beat;
        longint due;
    } rburst_t;

    rburst_t ar_by_id[4][$];
    int      r_id_now;
    bit      r_stray_now;
    longint  reads_beats;

    // Stray beats carry an ID with no burst accepted on AR, and data that no
    // load or list read can hold
    int      stray_queue[$];
    bit      stray_random;
    int      strays_sent;
    int      strays_accepted;
    bit      ar_hold;
    bit      ar_hold_after_cal;
    int      ar_count[4];

    function automatic logic [127:0] stray_pattern(input int id, input int n);
        return {4{16'hDEAD, 8'(id), 8'(n)}};
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int i = 0; i < 4; i++) ar_by_id[i].delete();
            stray_queue.delete();
            m_axi_arready <= 1'b0;
            m_axi_rvalid  <= 1'b0;
            r_id_now      <= 0;
            r_stray_now   <= 1'b0;
        end else begin
            rburst_t ar;
            int      candidates[$];
            int      id;
            bit      moved;
            bit      stray_sending;
            bit      arready_roll;

            candidates.delete();

            arready_roll = chance(500);
            if (storm_mode) arready_roll = arready_roll && !chan_stalled(3);

            if (m_axi_arvalid && ((m_axi_arcache != 4'b0011) || (m_axi_arprot != 3'b000)))
                fail($sformatf("read with ARCACHE %b ARPROT %b", m_axi_arcache, m_axi_arprot));

            if (m_axi_arvalid && m_axi_arready) begin
                ar.addr = longint'(m_axi_araddr);
                ar.len  = int'(m_axi_arlen);
                ar.beat = 0;
                ar.due  = cycle + 2 + $urandom_range(40);
                if (m_axi_arid > 4'd3) begin
                    fail("read ID out of range");
                end else begin
                    ar_by_id[int'(m_axi_arid)].push_back(ar);
                    ar_count[int'(m_axi_arid)] = ar_count[int'(m_axi_arid)] + 1;
                    if (ar_hold_after_cal && (m_axi_arid == 4'd2)) begin
                        ar_hold           = 1'b1;
                        ar_hold_after_cal = 1'b0;
                    end
                end
            end

            moved         = 1'b0;
            stray_sending = r_stray_now && m_axi_rvalid && !m_axi_rready;
            if (m_axi_rvalid && m_axi_rready) begin
                if (r_stray_now) begin
                    strays_accepted = strays_accepted + 1;
                end else begin
                    reads_beats = reads_beats + 1;
                    ar_by_id[r_id_now][0].beat = ar_by_id[r_id_now][0].beat + 1;
                    if (ar_by_id[r_id_now][0].beat > ar_by_id[r_id_now][0].len) void'(ar_by_id[r_id_now].pop_front());
                end
                m_axi_rvalid <= 1'b0;
                r_stray_now  <= 1'b0;
                moved = 1'b1;
            end

            // Random strays go only to IDs with nothing accepted on AR, and
            // only when the channel is free to send them at once
            if (stray_random && traffic_on && (!m_axi_rvalid || moved) && (stray_queue.size() == 0) && chance(20)) begin
                id = 1 + $urandom_range(2);
                if (ar_by_id[id].size() == 0) stray_queue.push_back(id);
            end

            if ((!m_axi_rvalid || moved) && (stray_queue.size() != 0)) begin
                id = stray_queue.pop_front();
                if (ar_by_id[id].size() != 0) begin
                    fail($sformatf("stray beat of ID %0d with a burst accepted on AR", id));
                end else begin
                    r_stray_now  <= 1'b1;
                    m_axi_rvalid <= 1'b1;
                    m_axi_rid    <= 4'(id);
                    m_axi_rdata  <= stray_pattern(id, strays_sent);
                    m_axi_rresp  <= chance(500) ? SLVERR : OKAY;
                    m_axi_rlast  <= (id == 1) || chance(700);
                    strays_sent  = strays_sent + 1;
                    stray_sending = 1'b1;
                end
            end else if ((!m_axi_rvalid || moved) && chance(stall_mode ? 500 : 800) && !(storm_mode && chan_stalled(4))) begin
                for (int i = 1; i < 4; i++) begin
                    if ((ar_by_id[i].size() != 0) && (ar_by_id[i][0].due <= cycle)) candidates.push_back(i);
                end
                if (candidates.size() != 0) begin
                    id = candidates[$urandom_range(candidates.size() - 1)];
                    ar = ar_by_id[id][0];
                    r_id_now     <= id;
                    m_axi_rvalid <= 1'b1;
                    m_axi_rid    <= 4'(id);
                    m_axi_rdata  <= read_pattern(ar.addr + 16 * ar.beat);
                    m_axi_rresp  <= !read_fails(ar.addr + 16 * ar.beat) ? OKAY
                                  : (storm_mode && ar.addr[4]) ? DECERR : SLVERR;
                    m_axi_rlast  <= (ar.beat == ar.len);
                end
            end

            // No AR is accepted while a stray waits, because the stray would
            // then belong to that burst
            m_axi_arready <= arready_roll && !ar_hold && !stray_sending;
        end
    end

    // ------------------------------------------------------------------------
    // Read clients
    // ------------------------------------------------------------------------
    typedef struct {
        int     ctx;
        longint addr;
    } list_t;

    list_t  list_expect[$];
    longint cal_next;
    int     cal_left;
    longint lim_next;
    int     lim_left;
    int     list_done;
    int     cal_loads;
    int     lim_loads;

    // Directed requests: a load of the given beats from the given address
    bit     list_go;
    bit     cal_go;
    bit     lim_go;
    longint cal_go_addr;
    int     cal_go_beats;
    longint lim_go_addr;
    int     lim_go_beats;

    function automatic longint load_start();
        longint page;
        int     pos;
        page = 64'h20_0000 + $urandom_range(255);
        pos  = chance(500) ? 240 + $urandom_range(15) : $urandom_range(255);
        return (page << 12) + 16 * pos;
    endfunction

    function automatic int load_beats();
        int r;
        r = $urandom_range(99);
        if (r < 40) return 1 + $urandom_range(16);
        if (r < 90) return 1 + $urandom_range(300);
        return 4096;
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            list_expect.delete();
            ar_free_last   = 1'b0;
            list_wait_last = 1'b0;
            list_open_last = 0;
            list_req_valid <= 1'b0;
            cal_req_valid  <= 1'b0;
            lim_req_valid  <= 1'b0;
            cal_rd_ready   <= 1'b0;
            lim_rd_ready   <= 1'b0;
            cal_left       <= 0;
            lim_left       <= 0;
        end else begin
            list_t l;

            // List reads go first: no calibration or limit read address is
            // issued while a list request waits with room for it
            if (m_axi_arvalid && ar_free_last && (m_axi_arid != 4'd1) && list_wait_last && (list_open_last < 4))
                fail($sformatf("read of ID %0d issued while a list request waited with %0d list reads open",
                               m_axi_arid, list_open_last));
            ar_free_last   = !m_axi_arvalid || m_axi_arready;
            list_wait_last = list_req_valid && !list_req_ready;
            list_open_last = list_expect.size();
            if (list_wait_last && (list_open_last < 4) && (m_axi_arvalid && !m_axi_arready)) list_blocked = list_blocked + 1;

            // List prefetch
            if (list_req_valid && list_req_ready) begin
                list_expect.push_back('{ctx: int'(list_req_ctx), addr: longint'(list_req_addr)});
                list_req_valid <= 1'b0;
            end else if (!list_req_valid && ((traffic_on && chance(30)) || list_go)) begin
                list_go = 1'b0;
                list_req_valid <= 1'b1;
                list_req_ctx   <= CW'($urandom_range(CN - 1));
                list_req_addr  <= AXI_ADDR_W'((64'h30_0000 + $urandom_range(65535)) * 16);
            end
            if (list_rsp_valid) begin
                if (list_expect.size() == 0) begin
                    fail("list response without a request");
                end else begin
                    l = list_expect.pop_front();
                    if ((int'(list_rsp_ctx) != l.ctx) || (list_rsp_data != read_pattern(l.addr))
                        || (list_rsp_err != read_fails(l.addr)))
                        fail($sformatf("list response for %h ctx %0d wrong: ctx %0d data %h err %0d", l.addr, l.ctx,
                                       list_rsp_ctx, list_rsp_data, list_rsp_err));
                    list_done = list_done + 1;
                end
            end

            // Calibration load
            cal_rd_ready <= 1'(chance((stall_mode || storm_mode) ? 300 : 700));
            if (cal_req_valid && cal_req_ready) begin
                cal_req_valid <= 1'b0;
                cal_next      <= longint'(cal_req_addr);
                cal_left      <= int'(cal_req_beats);
                cal_loads     = cal_loads + 1;
            end else if (!cal_req_valid && (cal_left == 0) && ((traffic_on && chance(5)) || cal_go)) begin
                cal_req_valid <= 1'b1;
                cal_req_addr  <= cal_go ? AXI_ADDR_W'(cal_go_addr) : AXI_ADDR_W'(load_start());
                cal_req_beats <= cal_go ? 16'(cal_go_beats) : 16'(load_beats());
                cal_go = 1'b0;
            end
            if (cal_rd_valid && cal_rd_ready) begin
                if (cal_left == 0) fail("calibration beat without a load");
                if ((cal_rd_data != read_pattern(cal_next)) || (cal_rd_err != read_fails(cal_next))
                    || (cal_rd_last != (cal_left == 1)))
                    fail($sformatf("calibration beat at %h wrong", cal_next));
                cal_next <= cal_next + 16;
                cal_left <= cal_left - 1;
            end

            // Limit load
            lim_rd_ready <= 1'(chance((stall_mode || storm_mode) ? 300 : 600));
            if (lim_req_valid && lim_req_ready) begin
                lim_req_valid <= 1'b0;
                lim_next      <= longint'(lim_req_addr);
                lim_left      <= int'(lim_req_beats);
                lim_loads     = lim_loads + 1;
            end else if (!lim_req_valid && (lim_left == 0) && ((traffic_on && chance(5)) || lim_go)) begin
                lim_req_valid <= 1'b1;
                lim_req_addr  <= lim_go ? AXI_ADDR_W'(lim_go_addr) : AXI_ADDR_W'(load_start());
                lim_req_beats <= lim_go ? 16'(lim_go_beats) : 16'(load_beats());
                lim_go = 1'b0;
            end
            if (lim_rd_valid && lim_rd_ready) begin
                if (lim_left == 0) fail("limit beat without a load");
                if ((lim_rd_data != read_pattern(lim_next)) || (lim_rd_err != read_fails(lim_next))
                    || (lim_rd_last != (lim_left == 1)))
                    fail($sformatf("limit beat at %h wrong", lim_next));
                lim_next <= lim_next + 16;
                lim_left <= lim_left - 1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Reset in each handshake state
    // ------------------------------------------------------------------------
    // The state is looked at after the falling edge, when every input of the
    // cycle is settled, and reset is asserted then, so the unit sees it at
    // the rising edge that would complete or hold that handshake.
    int     target_now;
    int     target_hits [TARGETS];
    int     target_misses;
    longint target_from;
    longint target_give_up;
    int     after_reset_checks;

    function automatic string target_name(input int t);
        case (t)
            0:       return "AW waiting";
            1:       return "AW accepted";
            2:       return "W waiting mid-burst";
            3:       return "W last beat accepted";
            4:       return "B error accepted";
            5:       return "B okay accepted";
            6:       return "AR waiting";
            7:       return "R mid-burst of a load";
            8:       return "R list beat accepted";
            9:       return "calibration beat waiting";
            10:      return "record waiting";
            11:      return "record accepted";
            12:      return "ring credit taken";
            13:      return "point withdrawn";
            14:      return "pipeline credit returned";
            15:      return "record answered";
            16:      return "list request waiting";
            17:      return "ring restart";
            18:      return "ring halted";
            default: return "none";
        endcase
    endfunction

    function automatic bit target_met(input int t);
        case (t)
            0:  return m_axi_awvalid && !m_axi_awready;
            1:  return m_axi_awvalid && m_axi_awready;
            2:  return m_axi_wvalid && !m_axi_wready && (w_count != 0);
            3:  return m_axi_wvalid && m_axi_wready && m_axi_wlast;
            4:  return m_axi_bvalid && m_axi_bready && (m_axi_bresp != OKAY);
            5:  return m_axi_bvalid && m_axi_bready && (m_axi_bresp == OKAY);
            6:  return m_axi_arvalid && !m_axi_arready;
            7:  return m_axi_rvalid && !r_stray_now && (m_axi_rid != 4'd1) && (ar_by_id[int'(m_axi_rid)&3].size() != 0)
                    && (ar_by_id[int'(m_axi_rid)&3][0].beat > 0);
            8:  return m_axi_rvalid && m_axi_rready && (m_axi_rid == 4'd1);
            9:  return cal_rd_valid && !cal_rd_ready;
            10: return s_db_valid && !s_db_ready;
            11: return s_db_valid && s_db_ready;
            12: return take_valid;
            13: return return_valid;
            14: return credit_return;
            15: return rec_done_valid;
            16: return list_req_valid && !list_req_ready;
            17: return ring_reset != '0;
            18: return ring_halted != '0;
            default: return 1'b0;
        endcase
    endfunction

    // After reset every ring is empty, running and offered, whatever was in flight
    task automatic check_after_reset();
        repeat (6) @(posedge clk);
        #0.2;
        if (!rst_n) return;
        after_reset_checks = after_reset_checks + 1;
        for (int c = 0; c < CN; c++) begin
            if ((ring_head[c*HW+:HW] != '0) || ring_halted[c] || !ring_credit[c])
                fail($sformatf("ctx %0d after reset: head %0d halted %0d credit %0d", c, ring_head[c*HW+:HW],
                               ring_halted[c], ring_credit[c]));
        end
    endtask

    always @(negedge clk) begin
        if (target_mode && traffic_on && rst_n && (cycle >= target_from)) begin
            #0.2;
            if (target_met(target_now)) begin
                rst_n = 1'b0;
                target_hits[target_now] = target_hits[target_now] + 1;
                repeat (1 + $urandom_range(2)) @(posedge clk);
                #0.2 rst_n = 1'b1;
                check_after_reset();
                target_now     = (target_now + 1) % TARGETS;
                target_from    = cycle + 200 + $urandom_range(3000);
                target_give_up = target_from + 40000;
            end else if (cycle >= target_give_up) begin
                target_misses  = target_misses + 1;
                target_now     = (target_now + 1) % TARGETS;
                target_from    = cycle + 1;
                target_give_up = target_from + 40000;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Sequence
    // ------------------------------------------------------------------------
    function automatic bit drained();
        if ((pipe.size() != 0) || (withdraws.size() != 0) || s_db_valid) return 0;
        if ((ctx_inflight != '0) || (credits_free() != CREDITS)) return 0;
        if (list_req_valid || cal_req_valid || lim_req_valid) return 0;
        if ((list_expect.size() != 0) || (cal_left != 0) || (lim_left != 0)) return 0;
        for (int c = 0; c < CN; c++) begin
            if (recovering[c] || (int'(ring_head[c*HW+:HW]) != tail_of[c])) return 0;
        end
        return 1;
    endfunction

    always @(posedge clk) cycle <= cycle + 1;

    // ------------------------------------------------------------------------
    // Tail writes that take the room away
    // ------------------------------------------------------------------------
    int tail_writes;

    // Take a number of points for one context, each record due within delay
    task automatic take_points(input int c, input int count, input int delay);
        longint limit;
        if (count == 0) return;
        @(negedge clk);
        directed_ctx   = c;
        directed_left  = count;
        directed_delay = delay;
        directed_from  = cycle;
        directed_until = cycle - 1;
        directed_on    = 1'b1;
        limit          = cycle + 2000;
        while (directed_on && (cycle < limit)) @(negedge clk);
        if (directed_on) fail($sformatf("ctx %0d: no credit for %0d more points", c, directed_left));
        directed_on = 1'b0;
    endtask

    // The new tail leaves exactly the points in flight as room. A take is then
    // requested in every cycle from start cycles after the tail changes, and
    // none may be accepted until the tail is given back.
    task automatic shrink_round(input int c, input bit one_slot_first, input int start);
        int     mask;
        int     tail_true;
        int     fill;
        int     fly;
        longint limit;

        mask  = (1 << size_log2_of[c]) - 1;
        limit = cycle + 20000;
        while (((inflight_of[c] != 0) || (int'(ring_head[c*HW+:HW]) != tail_of[c])
                || (int'(ring_tail[c*HW+:HW]) != tail_of[c])) && (cycle < limit))
            @(negedge clk);
        if (cycle >= limit) fail($sformatf("ctx %0d: ring did not drain", c));
        hold_tail[c] = 1'b1;
        tail_true    = tail_of[c];

        // Records left in the ring, then points kept in flight
        fill = $urandom_range(6);
        take_points(c, fill, 10);
        while ((inflight_of[c] != 0) && (cycle < limit)) @(negedge clk);
        fly = $urandom_range(3);
        take_points(c, fly, 120);

        if (one_slot_first) begin
            @(negedge clk);
            tail_of[c] = (int'(ring_head[c*HW+:HW]) + 2 + inflight_of[c]) & mask;
            repeat (4) @(negedge clk);
        end

        // Tail write, then a take request in every cycle of the window
        @(negedge clk);
        tail_of[c]     = (int'(ring_head[c*HW+:HW]) + 1 + inflight_of[c]) & mask;
        tail_writes    = tail_writes + 1;
        window_takes   = 0;
        directed_ctx   = c;
        directed_left  = -1;
        directed_delay = 10;
        directed_from  = cycle + 1 + start;
        directed_until = directed_from + 23;
        directed_on    = 1'b1;
        while (cycle <= directed_until) @(negedge clk);
        directed_on = 1'b0;
        if (window_takes != 0)
            fail($sformatf("ctx %0d: %0d takes accepted after a tail write that left no room", c, window_takes));

        // Give the tail back and take a few more
        tail_of[c] = tail_true;
        take_points(c, 1 + $urandom_range(2), 10);
        hold_tail[c] = 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Tail writes onto the slot of the record being answered
    // ------------------------------------------------------------------------
    int answer_hits;
    int answer_misses;

    // The tail is written onto the slot past the head, timed on the response
    // report, so that it lands in the cycle in which the head moves there.
    // The ring then reads back empty and keeps its credit. The tail is given
    // back a few cycles later and the records are read as usual.
    task automatic answer_round(input int c);
        int     mask;
        int     tail_true;
        int     fill;
        longint limit;

        mask  = (1 << size_log2_of[c]) - 1;
        limit = cycle + 20000;
        while (((inflight_of[c] != 0) || (int'(ring_head[c*HW+:HW]) != tail_of[c])
                || (int'(ring_tail[c*HW+:HW]) != tail_of[c])) && (cycle < limit))
            @(negedge clk);
        if (cycle >= limit) fail($sformatf("ctx %0d: ring did not drain", c));
        hold_tail[c] = 1'b1;
        tail_true    = tail_of[c];

        // Unread records, then points in flight
        fill = $urandom_range(3);
        take_points(c, fill, 10);
        while ((inflight_of[c] != 0) && (cycle < limit)) @(negedge clk);
        take_points(c, 1 + $urandom_range(3), 60);

        // Tail write timed on the first answer
        while (!(rec_done_valid && (int'(rec_done_ctx) == c) && !rec_done_err) && (cycle < limit))
            @(negedge clk);
        if (cycle >= limit) begin
            fail($sformatf("ctx %0d: no record answered", c));
        end else begin
            tail_of[c] = (int'(ring_head[c*HW+:HW]) + 1) & mask;
            @(negedge clk);
            if ((int'(ring_head[c*HW+:HW]) == tail_of[c]) && (int'(ring_tail[c*HW+:HW]) == tail_of[c])) begin
                answer_hits = answer_hits + 1;
                if (!ring_credit[c])
                    fail($sformatf("ctx %0d: no credit with the ring empty at head and tail %0d, %0d in flight",
                                   c, tail_of[c], inflight_of[c]));
            end else begin
                answer_misses = answer_misses + 1;
                fail($sformatf("ctx %0d: head %0d and tail %0d did not move together onto %0d", c,
                               ring_head[c*HW+:HW], ring_tail[c*HW+:HW], tail_of[c]));
            end
            repeat (1 + $urandom_range(3)) @(negedge clk);
        end

        // Give the tail back
        tail_of[c]   = tail_true;
        hold_tail[c] = 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Stray read beats
    // ------------------------------------------------------------------------
    int stray_phases;

    // Sends the strays in order and waits until the unit has taken and
    // routed or dropped all of them
    task automatic send_strays(input int ids[$]);
        longint limit;
        int     target;
        @(negedge clk);
        target = strays_accepted + ids.size();
        foreach (ids[i]) stray_queue.push_back(ids[i]);
        limit = cycle + 200;
        while ((strays_accepted < target) && (cycle < limit)) @(negedge clk);
        if (strays_accepted < target) fail($sformatf("%0d stray beats not accepted", target - strays_accepted));
        repeat (4) @(negedge clk);
    endtask

    task automatic wait_loads_done(input string phase);
        longint limit;
        limit = cycle + 5000;
        while (((list_expect.size() != 0) || (cal_left != 0) || (lim_left != 0) || list_go || cal_go || lim_go
                || list_req_valid || cal_req_valid || lim_req_valid) && (cycle < limit))
            @(negedge clk);
        if (cycle >= limit)
            fail($sformatf("%s: reads did not finish, %0d list reads and %0d/%0d load beats left", phase,
                           list_expect.size(), cal_left, lim_left));
        stray_phases = stray_phases + 1;
    endtask

    task automatic stray_sequence();
        int     lists_before;
        int     cal_before;
        int     lim_before;
        longint limit;

        // Nothing outstanding
        send_strays('{1, 2, 3, 2, 3});
        if ((list_done != 0) || (cal_loads != 0) || (lim_loads != 0)) fail("stray beat routed with nothing requested");
        stray_phases = stray_phases + 1;

        // Requests taken, their AR held back
        @(negedge clk);
        ar_hold      = 1'b1;
        repeat (4) @(negedge clk);
        lists_before = list_done;
        cal_before   = cal_loads;
        lim_before   = lim_loads;
        cal_go_addr  = 64'h20_0000 * 4096 + 16 * 250;
        cal_go_beats = 21;
        lim_go_addr  = 64'h20_0100 * 4096;
        lim_go_beats = 5;
        list_go      = 1'b1;
        cal_go       = 1'b1;
        lim_go       = 1'b1;
        limit        = cycle + 100;
        while (((cal_loads == cal_before) || (lim_loads == lim_before) || (list_expect.size() == 0))
               && (cycle < limit))
            @(negedge clk);
        if (cycle >= limit) fail("directed requests not taken");
        repeat (8) @(negedge clk);
        if ((ar_count[1] + ar_count[2] + ar_count[3]) != 0) fail("read address accepted while held");
        send_strays('{2, 3, 1, 3, 2});
        ar_hold = 1'b0;
        wait_loads_done("requests before AR");
        if (list_done != lists_before + 1) fail("list read not answered once");

        // Between two bursts of one load
        cal_go_addr       = 64'h20_0200 * 4096;
        cal_go_beats      = 40;
        ar_hold_after_cal = 1'b1;
        cal_go            = 1'b1;
        limit             = cycle + 2000;
        while ((!ar_hold || (ar_by_id[2].size() != 0)) && (cycle < limit)) @(negedge clk);
        if (cycle >= limit) fail("first calibration burst did not return");
        send_strays('{2, 2, 3, 1});
        ar_hold = 1'b0;
        wait_loads_done("between bursts");

        // Everything returned
        send_strays('{3, 1, 2});
        stray_phases = stray_phases + 1;
    endtask

    initial begin
        int     resets_done;
        longint next_reset;
        longint watchdog;

        if (!$value$plusargs("test=%s", test_name)) test_name = "random";
        if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
        write_err_permille = 0;
        read_err_permille  = 0;
        stall_mode         = 1'b0;
        reset_mode         = 1'b0;
        rate_mode          = 1'b0;
        shrink_mode        = 1'b0;
        answer_mode        = 1'b0;
        stray_mode         = 1'b0;
        storm_mode         = 1'b0;
        target_mode        = 1'b0;
        case (test_name)
            "errors": begin
                write_err_permille = 15;
                read_err_permille  = 20;
            end
            "stall": stall_mode = 1'b1;
            "reset": reset_mode = 1'b1;
            "rate": rate_mode = 1'b1;
            "shrink": shrink_mode = 1'b1;
            "tail_answer": answer_mode = 1'b1;
            "stray": stray_mode = 1'b1;
            "storm": begin
                storm_mode         = 1'b1;
                write_err_permille = 8;
                read_err_permille  = 20;
            end
            "reset_hs": begin
                target_mode        = 1'b1;
                write_err_permille = 15;
                read_err_permille  = 20;
            end
            default: ;
        endcase

        cycle           = 0;
        errors          = 0;
        traffic_on      = 1'b0;
        stall_until     = -100000;
        delivered_total = 0;
        consumed_total  = 0;
        discarded_total = 0;
        halts_total     = 0;
        full_seen       = 0;
        writes_total    = 0;
        reads_beats     = 0;
        list_done       = 0;
        cal_loads       = 0;
        lim_loads       = 0;
        resets_done     = 0;
        tail_writes     = 0;
        window_takes    = 0;
        beyond_room     = 0;
        credit_mismatches = 0;
        answer_hits     = 0;
        answer_misses   = 0;
        directed_on     = 1'b0;
        stray_random    = 1'b0;
        strays_sent     = 0;
        strays_accepted = 0;
        stray_phases    = 0;
        ar_hold         = 1'b0;
        ar_hold_after_cal = 1'b0;
        list_go         = 1'b0;
        cal_go          = 1'b0;
        lim_go          = 1'b0;
        for (int i = 0; i < 4; i++) ar_count[i] = 0;
        for (int k = 0; k < 5; k++) chan_stall_until[k] = 0;
        for (int t = 0; t < TARGETS; t++) target_hits[t] = 0;
        target_now         = 0;
        target_misses      = 0;
        target_from        = 2000;
        target_give_up     = target_from + 40000;
        after_reset_checks = 0;
        written_beyond     = 0;
        carried_writes     = 0;
        beyond_most        = 0;
        list_blocked       = 0;
        for (int c = 0; c < CN; c++) place_ring(c);

        rst_n = 1'b0;
        repeat (4) @(posedge clk);
        #0.2 rst_n = 1'b1;
        traffic_on = !shrink_mode && !answer_mode && !stray_mode;

        if (stray_mode) begin
            stray_sequence();
            stray_random = 1'b1;
            traffic_on   = 1'b1;
        end

        while (shrink_mode && (cycle < run_cycles)) begin
            shrink_round($urandom_range(CN - 1), 1'($urandom_range(1)), $urandom_range(2));
        end

        while (answer_mode && (cycle < run_cycles)) begin
            answer_round($urandom_range(CN - 1));
        end

        next_reset = cycle + 3000 + $urandom_range(6000);
        while (!shrink_mode && !answer_mode && (cycle < run_cycles)) begin
            @(posedge clk);
            if (reset_mode && (cycle >= next_reset)) begin
                #0.2 rst_n = 1'b0;
                repeat (1 + $urandom_range(3)) @(posedge clk);
                #0.2 rst_n = 1'b1;
                resets_done = resets_done + 1;
                next_reset  = cycle + 3000 + $urandom_range(6000);
                check_after_reset();
            end
        end

        traffic_on = 1'b0;
        watchdog   = cycle + 200000;
        while (!drained() && (cycle < watchdog)) @(posedge clk);
        repeat (20) @(posedge clk);

        if (!drained()) begin
            fail("watchdog: traffic did not drain");
            $display("state: pipe %0d withdraws %0d db valid %0d inflight %b credits free %0d lists %0d loads %0d/%0d",
                     pipe.size(), withdraws.size(), s_db_valid, ctx_inflight, credits_free(), list_expect.size(),
                     cal_left, lim_left);
            for (int c = 0; c < CN; c++)
                $display("state: ctx %0d head %0d tail %0d recovering %0d halted %0d credit %0d", c,
                         ring_head[c*HW+:HW], tail_of[c], recovering[c], ring_halted[c], ring_credit[c]);
        end
        for (int c = 0; c < CN; c++) begin
            if (next_check[c] != seq_model[c])
                fail($sformatf("ctx %0d: %0d records handed over, %0d checked", c, seq_model[c], next_check[c]));
        end
        if (consumed_total == 0) fail("no record was checked");
        if ((test_name == "errors") && (halts_total == 0)) fail("no ring halted");
        if (reset_mode && (resets_done == 0)) fail("no reset was applied");
        if (target_mode) begin
            for (int t = 0; t < TARGETS; t++) begin
                if (target_hits[t] == 0) fail($sformatf("no reset landed on: %s", target_name(t)));
            end
        end
        if (storm_mode && (carried_writes == 0)) fail("no record was written past a 4 MB boundary");
        if (((test_name == "errors") || storm_mode || target_mode) && (written_beyond == 0))
            fail("no record was written beyond a failed one");

        if (!rate_mode && !answer_mode && (full_seen == 0)) fail("no ring was ever full");
        if (answer_mode && (answer_hits == 0)) fail("no tail write landed with the head on the answered slot");
        if (shrink_mode && (tail_writes == 0)) fail("no tail write took the room away");
        if (stray_mode && (stray_phases != 4)) fail($sformatf("%0d of 4 stray phases completed", stray_phases));
        if (stray_mode && (strays_accepted != strays_sent))
            fail($sformatf("%0d stray beats sent, %0d accepted", strays_sent, strays_accepted));
        if (rate_mode && (delivered_total * 64 <= run_cycles)) fail($sformatf("%0d records in %0d cycles, fewer than one per 64 cycles", delivered_total, run_cycles));
        if (target_mode) begin
            for (int t = 0; t < TARGETS; t++) $display("reset on %s: %0d", target_name(t), target_hits[t]);
            $display("figures: targeted resets %0d, missed targets %0d, checks after reset %0d, records %0d checked %0d halts %0d written beyond a failed record %0d (most %0d)",
                     target_hits.sum(), target_misses, after_reset_checks, delivered_total, consumed_total, halts_total,
                     written_beyond, beyond_most);
        end else if (storm_mode)
            $display("figures: %0.1f cycles per record, records %0d checked %0d discarded %0d halts %0d written beyond a failed record %0d (most %0d) records past a 4 MB boundary %0d full-ring cycles %0d read beats %0d lists %0d loads %0d/%0d, cycles a list request waited behind an AR %0d",
                     real'(run_cycles) / ((delivered_total > 0) ? delivered_total : 1), delivered_total, consumed_total, discarded_total, halts_total,
                     written_beyond, beyond_most, carried_writes, full_seen, reads_beats, list_done, cal_loads, lim_loads, list_blocked);
        else if (answer_mode)
            $display("figures: tail writes onto the answered slot %0d, missed %0d, credit mismatches %0d, records %0d checked %0d",
                     answer_hits, answer_misses, credit_mismatches, delivered_total, consumed_total);
        else if (stray_mode)
            $display("figures: stray beats %0d, directed phases %0d, read beats %0d lists %0d loads %0d/%0d, records %0d checked %0d",
                     strays_accepted, stray_phases, reads_beats, list_done, cal_loads, lim_loads, delivered_total, consumed_total);
        else if (shrink_mode)
            $display("figures: tail writes %0d, takes beyond the room %0d, credit mismatches %0d, records %0d checked %0d",
                     tail_writes, beyond_room, credit_mismatches, delivered_total, consumed_total);
        else
            $display("figures: %0.1f cycles per record, records %0d checked %0d discarded %0d halts %0d written beyond a failed record %0d (most %0d) full-ring cycles %0d writes %0d read beats %0d lists %0d loads %0d/%0d resets %0d",
                     real'(run_cycles) / ((delivered_total > 0) ? delivered_total : 1), delivered_total, consumed_total, discarded_total, halts_total,
                     written_beyond, beyond_most, full_seen, writes_total, reads_beats, list_done, cal_loads, lim_loads, resets_done);
        if (errors == 0) $display("TEST PASS %s", test_name);
        else $display("TEST FAIL %s errors %0d", test_name, errors);
        $finish;
    end

endmodule
