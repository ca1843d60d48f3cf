// ============================================================================
// tb_ctx.sv
// Unit testbench for the context unit
// ============================================================================

`include "tnx_defs.vh"

module tb_ctx;

    localparam AW          = 40;
    localparam CN          = `TNX_CTX_N;
    localparam PTW         = `TNX_PT_W;
    localparam INSTANCE    = 2;
    localparam WATCHDOG    = 2_000_000;
    localparam logic [47:0] FCW_MAX = `TNX_FCW_MAX;

    // ------------------------------------------------------------------------
    // Clock, reset and DUT signals
    // ------------------------------------------------------------------------
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1.111 clk = ~clk;

    logic                       awvalid = 0;
    logic                       awready;
    logic [15:0]                awaddr = 0;
    logic                       wvalid = 0;
    logic                       wready;
    logic [31:0]                wdata = 0;
    logic                       bvalid;
    logic                       bready = 0;
    logic [1:0]                 bresp;
    logic                       arvalid = 0;
    logic                       arready;
    logic [15:0]                araddr = 0;
    logic                       rvalid;
    logic                       rready = 0;
    logic [31:0]                rdata;
    logic [1:0]                 rresp;

    logic                       enable;
    logic [3:0]                 ramp_log2;
    logic [9:0]                 lat;
    logic [31:0]                guard_min;
    logic [7:0]                 guard_bins;
    logic                       guard_write;
    logic [CN-1:0]              head_valid;
    logic [CN*PTW-1:0]          head_point;
    logic [CN*4-1:0]            head_weight;
    logic [CN-1:0]              take = '0;
    logic [CN-1:0]              defer_inc = '0;
    logic [CN-1:0]              ovf_inc = '0;
    logic                       busy = 0;
    logic [1:0]                 bank_busy = '0;
    logic [15:0]                line_busy = '0;
    logic                       abort_valid;
    logic [2:0]                 abort_ctx;
    logic [CN*AW-1:0]           ring_base;
    logic [CN*5-1:0]            ring_size_log2;
    logic [CN*16-1:0]           ring_tail;
    logic [CN-1:0]              ring_reset;
    logic [CN*16-1:0]           ring_head = '0;
    logic [CN-1:0]              ring_halted = '0;
    logic [CN-1:0]              ctx_inflight = '0;
    logic                       rec_valid = 0;
    logic [2:0]                 rec_ctx = 0;
    logic                       rec_last = 0;
    logic                       rec_irq = 0;
    logic                       rec_err = 0;
    logic                       margin_valid = 0;
    logic [2:0]                 margin_ctx = 0;
    logic [19:0]                margin_value = 0;
    logic                       list_req_valid;
    logic                       list_req_ready = 0;
    logic [2:0]                 list_req_ctx;
    logic [AW-1:0]              list_req_addr;
    logic                       list_rsp_valid = 0;
    logic [2:0]                 list_rsp_ctx = 0;
    logic [127:0]               list_rsp_data = 0;
    logic                       list_rsp_err = 0;
    logic                       cal_load_start;
    logic                       cal_load_bank;
    logic [AW-1:0]              cal_load_addr;
    logic [10:0]                cal_load_points;
    logic                       cal_load_done = 0;
    logic                       cal_load_err = 0;
    logic [95:0]                cal_f0;
    logic [63:0]                cal_recip_mant;
    logic [11:0]                cal_recip_shift;
    logic [21:0]                cal_points;
    logic                       lim_load_start;
    logic [3:0]                 lim_load_line;
    logic [AW-1:0]              lim_load_addr;
    logic                       lim_load_done = 0;
    logic                       lim_load_err = 0;
    logic                       irq;

    tnx_ctx #(
        .AXI_ADDR_W (AW)
    ) dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_instance_id     (2'(INSTANCE)),
        .s_axil_awvalid    (awvalid),
        .s_axil_awready    (awready),
        .s_axil_awaddr     (awaddr),
        .s_axil_awprot     (3'b000),
        .s_axil_wvalid     (wvalid),
        .s_axil_wready     (wready),
        .s_axil_wdata      (wdata),
        .s_axil_wstrb      (4'hF),
        .s_axil_bvalid     (bvalid),
        .s_axil_bready     (bready),
        .s_axil_bresp      (bresp),
        .s_axil_arvalid    (arvalid),
        .s_axil_arready    (arready),
        .s_axil_araddr     (araddr),
        .s_axil_arprot     (3'b000),
        .s_axil_rvalid     (rvalid),
        .s_axil_rready     (rready),
        .s_axil_rdata      (rdata),
        .s_axil_rresp      (rresp),
        .o_enable          (enable),
        .o_ramp_log2       (ramp_log2),
        .o_lat             (lat),
        .o_guard_min       (guard_min),
        .o_guard_bins      (guard_bins),
        .o_guard_write     (guard_write),
        .o_head_valid      (head_valid),
        .o_head_point      (head_point),
        .o_head_weight     (head_weight),
        .i_take            (take),
        .i_defer_inc       (defer_inc),
        .i_ovf_inc         (ovf_inc),
        .i_busy            (busy),
        .i_bank_busy       (bank_busy),
        .i_line_busy       (line_busy),
        .o_abort_valid     (abort_valid),
        .o_abort_ctx       (abort_ctx),
        .o_ring_base       (ring_base),
        .o_ring_size_log2  (ring_size_log2),
        .o_ring_tail       (ring_tail),
        .o_ring_reset      (ring_reset),
        .i_ring_head       (ring_head),
        .i_ring_halted     (ring_halted),
        .i_ctx_inflight    (ctx_inflight),
        .i_rec_done_valid  (rec_valid),
        .i_rec_done_ctx    (rec_ctx),
        .i_rec_done_last   (rec_last),
        .i_rec_done_irq    (rec_irq),
        .i_rec_done_err    (rec_err),
        .i_margin_valid    (margin_valid),
        .i_margin_ctx      (margin_ctx),
        .i_margin_value    (margin_value),
        .m_list_req_valid  (list_req_valid),
        .m_list_req_ready  (list_req_ready),
        .m_list_req_ctx    (list_req_ctx),
        .m_list_req_addr   (list_req_addr),
        .s_list_rsp_valid  (list_rsp_valid),
        .s_list_rsp_ctx    (list_rsp_ctx),
        .s_list_rsp_data   (list_rsp_data),
        .s_list_rsp_err    (list_rsp_err),
        .o_cal_load_start  (cal_load_start),
        .o_cal_load_bank   (cal_load_bank),
        .o_cal_load_addr   (cal_load_addr),
        .o_cal_load_points (cal_load_points),
        .i_cal_load_done   (cal_load_done),
        .i_cal_load_err    (cal_load_err),
        .o_cal_f0          (cal_f0),
        .o_cal_recip_mant  (cal_recip_mant),
        .o_cal_recip_shift (cal_recip_shift),
        .o_cal_points      (cal_points),
        .o_lim_load_start  (lim_load_start),
        .o_lim_load_line   (lim_load_line),
        .o_lim_load_addr   (lim_load_addr),
        .i_lim_load_done   (lim_load_done),
        .i_lim_load_err    (lim_load_err),
        .o_irq             (irq)
    );

    // ------------------------------------------------------------------------
    // Bookkeeping
    // ------------------------------------------------------------------------
    int          errors = 0;
    int          checks = 0;
    longint      cycle = 0;
    string       test_name;

    always @(posedge clk) cycle <= cycle + 1;

    task automatic check(input bit cond, input string msg);
        checks++;
        if (!cond) begin
            errors++;
            if (errors <= 30) $display("[%0d] ERROR %s", cycle, msg);
        end
    endtask

    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("ERROR watchdog expired after %0d cycles", WATCHDOG);
        $display("TEST FAIL %s", test_name);
        $finish;
    end

    function automatic logic [15:0] creg(input int c, input logic [7:0] offset);
        return `TNX_CTX_BASE + 16'(c) * `TNX_CTX_STRIDE + 16'(offset);
    endfunction

    // ------------------------------------------------------------------------
    // Guard settings write flag
    // ------------------------------------------------------------------------
    bit          guard_pending = 1'b0;
    logic [15:0] guard_pending_addr = '0;
    logic [31:0] guard_pending_data = '0;
    int          guard_flags = 0;
    int          guard_accepted = 0;
    int          guard_refused = 0;
    int          guard_changes = 0;
    bit          guard_last_valid = 1'b0;
    logic [31:0] guard_min_last;
    logic [7:0]  guard_bins_last;

    function automatic bit is_guard_setting(input logic [15:0] addr);
        return (addr & 16'hFFFC) == `TNX_REG_GUARD_MIN || (addr & 16'hFFFC) == `TNX_REG_GUARD_BINS;
    endfunction

    // The flag is high exactly in the first cycle of the written value
    always @(posedge clk) begin
        if (rst_n && guard_last_valid && (guard_min != guard_min_last || guard_bins != guard_bins_last)) begin
            guard_changes++;
            check(guard_write, $sformatf("guard settings %h/%h became %h/%h without the write flag",
                                         guard_min_last, guard_bins_last, guard_min, guard_bins));
        end
        if (rst_n && guard_write) begin
            guard_flags++;
            if (!guard_pending) begin
                check(1'b0, "guard write flag without a guard settings write on the bus");
            end else if (guard_pending_addr == `TNX_REG_GUARD_MIN) begin
                check(guard_last_valid && guard_min == guard_pending_data && guard_bins == guard_bins_last,
                      $sformatf("guard write flag with %h/%h, GUARD_MIN write of %h from %h/%h", guard_min,
                                guard_bins, guard_pending_data, guard_min_last, guard_bins_last));
            end else begin
                check(guard_last_valid && guard_bins == guard_pending_data[7:0] && guard_min == guard_min_last,
                      $sformatf("guard write flag with %h/%h, GUARD_BINS write of %h from %h/%h", guard_min,
                                guard_bins, guard_pending_data, guard_min_last, guard_bins_last));
            end
        end
        guard_last_valid = rst_n;
        guard_min_last   = guard_min;
        guard_bins_last  = guard_bins;
    end

    // ------------------------------------------------------------------------
    // AXI4-Lite master
    // ------------------------------------------------------------------------
    int axi_gap = 3;

    task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp);
        int order;
        int flags_before;
        bit guard_target;
        order        = $urandom_range(0, 2);
        guard_target = is_guard_setting(addr);
        flags_before = guard_flags;
        guard_pending      = guard_target;
        guard_pending_addr = addr & 16'hFFFC;
        guard_pending_data = data;
        @(negedge clk);
        fork
            begin
                if (order == 1) repeat ($urandom_range(1, axi_gap)) @(negedge clk);
                awvalid = 1'b1;
                awaddr  = addr;
                #0.1;
                while (!awready) begin
                    @(negedge clk);
                    #0.1;
                end
                @(negedge clk);
                awvalid = 1'b0;
            end
            begin
                if (order == 2) repeat ($urandom_range(1, axi_gap)) @(negedge clk);
                wvalid = 1'b1;
                wdata  = data;
                #0.1;
                while (!wready) begin
                    @(negedge clk);
                    #0.1;
                end
                @(negedge clk);
                wvalid = 1'b0;
            end
        join
        repeat ($urandom_range(0, axi_gap)) @(negedge clk);
        bready = 1'b1;
        #0.1;
        while (!bvalid) begin
            @(negedge clk);
            #0.1;
        end
        resp = bresp;
        @(negedge clk);
        bready = 1'b0;

        // One flag for an accepted guard write, none for anything else
        check(guard_flags - flags_before == ((guard_target && resp == `TNX_RESP_OKAY) ? 1 : 0),
              $sformatf("write %h <= %h answered %0d: %0d guard write flags", addr, data, resp,
                        guard_flags - flags_before));
        if (guard_target && resp == `TNX_RESP_OKAY) guard_accepted++;
        if (guard_target && resp != `TNX_RESP_OKAY) guard_refused++;
        guard_pending = 1'b0;
    endtask

    task automatic axi_read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
        @(negedge clk);
        arvalid = 1'b1;
        araddr  = addr;
        #0.1;
        while (!arready) begin
            @(negedge clk);
            #0.1;
        end
        @(negedge clk);
        arvalid = 1'b0;
        repeat ($urandom_range(0, axi_gap)) @(negedge clk);
        rready = 1'b1;
        #0.1;
        while (!rvalid) begin
            @(negedge clk);
            #0.1;
        end
        data = rdata;
        resp = rresp;
        @(negedge clk);
        rready = 1'b0;
    endtask

    task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic [1:0] expect_resp,
                      input string what);
        logic [1:0] resp;
        axi_write(addr, data, resp);
        check(resp == expect_resp, $sformatf("%s: write %h <= %h answered %0d, expected %0d",
                                             what, addr, data, resp, expect_resp));
    endtask

    task automatic rd(input logic [15:0] addr, output logic [31:0] data);
        logic [1:0] resp;
        axi_read(addr, data, resp);
        check(resp == `TNX_RESP_OKAY, $sformatf("read %h answered %0d", addr, resp));
    endtask

    task automatic rd_expect(input logic [15:0] addr, input logic [31:0] expect_data,
                             input logic [1:0] expect_resp, input string what);
        logic [31:0] data;
        logic [1:0]  resp;
        axi_read(addr, data, resp);
        check(data == expect_data && resp == expect_resp,
              $sformatf("%s: read %h = %h/%0d, expected %h/%0d", what, addr, data, resp,
                        expect_data, expect_resp));
    endtask

    // ------------------------------------------------------------------------
    // Reference model of the points of a sweep
    // ------------------------------------------------------------------------
    typedef logic [31:0] desc_t[8];

    logic [PTW-1:0] expected_q[CN][$];
    logic [PTW-1:0] bank_field_mask;

    initial begin
        bank_field_mask = '0;
        bank_field_mask[`TNX_PT_BANK] = 1'b1;
        bank_field_mask[`TNX_PT_BANK_VALID] = 1'b1;
    end

    function automatic logic [PTW-1:0] model_point(input int c, input desc_t d, input int index,
                                                   input logic [47:0] fcw, input bit last);
        logic [PTW-1:0] p;
        logic [20:0]    dwell;
        p = '0;
        dwell = d[6][20:0];
        p[`TNX_PT_CTX]    = 3'(c);
        p[`TNX_PT_FCW]    = fcw;
        p[`TNX_PT_PHASE]  = d[1][15:0];
        p[`TNX_PT_DWELL]  = dwell;
        p[`TNX_PT_SETTLE] = d[7][20:0];
        p[`TNX_PT_INC]    = 25'((64'd1 << 32) / 64'(dwell));
        p[`TNX_PT_KIND]   = d[0][1:0];
        p[`TNX_PT_STD]    = d[0][4:2];
        p[`TNX_PT_MASK]   = d[0][11:8];
        p[`TNX_PT_LIM_EN] = d[0][14];
        p[`TNX_PT_LINE]   = d[0][19:16];
        p[`TNX_PT_INDEX]  = 16'(index);
        p[`TNX_PT_LAST]   = last;
        p[`TNX_PT_IRQ]    = d[0][13];
        return p;
    endfunction

    // Exact linear points with wide integer arithmetic
    task automatic model_linear(input int c, input desc_t d);
        logic [47:0]  f_start;
        logic [47:0]  f_stop;
        logic [47:0]  span;
        logic [127:0] offset;
        logic [47:0]  fcw;
        int           points;
        f_start = {d[3][15:0], d[2]};
        f_stop  = {d[5][15:0], d[4]};
        points  = int'(d[1][31:16]);
        span    = (f_stop >= f_start) ? f_stop - f_start : f_start - f_stop;
        for (int i = 0; i < points; i++) begin
            offset = (points == 1) ? 128'd0 : (128'(i) * 128'(span)) / 128'(points - 1);
            fcw    = (f_stop >= f_start) ? f_start + offset[47:0] : f_start - offset[47:0];
            expected_q[c].push_back(model_point(c, d, i, fcw, i == points - 1));
        end
    endtask

    // ------------------------------------------------------------------------
    // Frequency list memory
    // ------------------------------------------------------------------------
    logic [63:0] list_mem[logic [AW-1:0]];
    bit          list_bad_beat[logic [AW-1:0]];
    int          list_latency_max = 20;
    bit          list_hold = 1'b0;

    typedef struct {
        longint          due;
        logic [2:0]      ctx;
        logic [AW-1:0]   addr;
    } list_req_t;

    list_req_t list_pending[$];
    int        list_requests = 0;

    function automatic logic [63:0] list_word(input logic [AW-1:0] addr);
        if (list_mem.exists(addr)) return list_mem[addr];
        return 64'hDEAD_0000_0000_0000;
    endfunction

    // Ready is chosen at the falling edge, so a request seen with it then is
    // the one the unit hands over at the next rising edge.
    always @(negedge clk) begin
        bit ready_next;
        list_rsp_valid <= 1'b0;
        if (!rst_n) begin
            list_pending.delete();
            list_req_ready <= 1'b0;
        end else begin
            ready_next = ($urandom_range(0, 3) != 0);
            list_req_ready <= ready_next;
            if (list_req_valid && ready_next) begin
                list_req_t r;
                r.due  = cycle + longint'($urandom_range(2, list_latency_max));
                r.ctx  = list_req_ctx;
                r.addr = list_req_addr;
                if (list_pending.size() > 0 && list_pending[$].due > r.due) r.due = list_pending[$].due;
                list_pending.push_back(r);
                list_requests++;
            end
            if (!list_hold && list_pending.size() > 0 && list_pending[0].due <= cycle) begin
                list_req_t r;
                r = list_pending.pop_front();
                list_rsp_valid <= 1'b1;
                list_rsp_ctx   <= r.ctx;
                list_rsp_data  <= {list_word(r.addr + 8), list_word(r.addr)};
                list_rsp_err   <= list_bad_beat.exists(r.addr);
            end
        end
    end

    // Expected list points, ending before the first bad entry
    task automatic model_list(input int c, input desc_t d, output int error_code);
        logic [AW-1:0] base;
        logic [63:0]   entry;
        int            points;
        base       = {d[3][AW-33:0], d[2]};
        points     = int'(d[1][31:16]);
        error_code = 0;
        for (int i = 0; i < points; i++) begin
            logic [AW-1:0] addr;
            addr  = base + AW'(8 * i);
            entry = list_word(addr);
            if (list_bad_beat.exists({addr[AW-1:4], 4'h0})) begin
                error_code = `TNX_ERR_LIST_READ;
                break;
            end
            if (entry[47:0] > FCW_MAX) begin
                error_code = `TNX_ERR_LIST_ENTRY;
                break;
            end
            expected_q[c].push_back(model_point(c, d, i, entry[47:0], i == points - 1));
        end
    endtask

    // ------------------------------------------------------------------------
    // Scheduler stand-in: claims head points, takes them and checks them
    // ------------------------------------------------------------------------
    // With claim_cycles above zero the bundle is copied when the claim is
    // raised and taken that many cycles later, as the scheduler does while
    // the DAC is still busy. The copied bundle is the one checked.
    bit             take_enable = 1'b1;
    int             take_pct = 30;
    bit [CN-1:0]    take_hold = '0;
    int             taken[CN];
    int             claim_cycles = 0;
    int             claim_ctx = -1;
    int             claim_wait = 0;
    logic [PTW-1:0] claim_point;
    int             take_once = -1;
    bit             busy_follow = 1'b0;
    int             busy_cycles = 40;
    int             busy_left = 0;
    bit             model_active_bank = 1'b0;
    bit [1:0]       model_bank_valid = 2'b00;
    bit             bound_bank[CN];
    bit             bound_valid[CN];

    // A sweep binds in the cycle its descriptor leaves the queue
    always @(posedge clk) begin
        for (int c = 0; c < CN; c++) begin
            if (rst_n && dut.pop[c]) begin
                bound_bank[c]  = model_active_bank;
                bound_valid[c] = model_bank_valid[model_active_bank];
            end
        end
    end

    task automatic take_point(input int c, input logic [PTW-1:0] got);
        take[c] = 1'b1;
        taken[c]++;
        if (expected_q[c].size() == 0) begin
            check(1'b0, $sformatf("ctx %0d: unexpected point index %0d fcw %h", c,
                                  got[`TNX_PT_INDEX], got[`TNX_PT_FCW]));
        end else begin
            logic [PTW-1:0] want;
            want = expected_q[c].pop_front();
            check((got & ~bank_field_mask) == want,
                  $sformatf("ctx %0d point %0d: got fcw %h index %0d last %0d inc %h, want fcw %h index %0d last %0d inc %h (diff %h)",
                            c, want[`TNX_PT_INDEX], got[`TNX_PT_FCW], got[`TNX_PT_INDEX],
                            got[`TNX_PT_LAST], got[`TNX_PT_INC], want[`TNX_PT_FCW],
                            want[`TNX_PT_INDEX], want[`TNX_PT_LAST], want[`TNX_PT_INC],
                            (got & ~bank_field_mask) ^ want));
            check(got[`TNX_PT_BANK] == bound_bank[c] && got[`TNX_PT_BANK_VALID] == bound_valid[c],
                  $sformatf("ctx %0d point %0d: bank %0d/%0d, want %0d/%0d", c,
                            want[`TNX_PT_INDEX], got[`TNX_PT_BANK], got[`TNX_PT_BANK_VALID],
                            bound_bank[c], bound_valid[c]));
        end
    endtask

    always @(negedge clk) begin
        take = '0;

        // Claims end with a reset, an abort or a lost head
        if (claim_ctx >= 0 && (!rst_n || !head_valid[claim_ctx]
                               || (abort_valid && abort_ctx == 3'(claim_ctx)))) begin
            claim_ctx = -1;
        end

        if (rst_n && take_once >= 0) begin
            if (head_valid[take_once]) take_point(take_once, head_point[take_once*PTW+:PTW]);
            take_once = -1;
        end else if (claim_ctx >= 0) begin
            if (claim_wait > 0) begin
                claim_wait--;
            end else if (take_enable) begin
                take_point(claim_ctx, claim_point);
                claim_ctx = -1;
            end
        end else if (rst_n && take_enable && $urandom_range(0, 99) < take_pct) begin
            int candidates[$];
            candidates.delete();
            for (int c = 0; c < CN; c++) begin
                if (head_valid[c] && !take_hold[c] && !(abort_valid && abort_ctx == 3'(c))) candidates.push_back(c);
            end
            if (candidates.size() > 0) begin
                int c;
                c = candidates[$urandom_range(0, candidates.size() - 1)];
                if (claim_cycles > 0) begin
                    claim_ctx   = c;
                    claim_wait  = claim_cycles;
                    claim_point = head_point[c*PTW+:PTW];
                end else begin
                    take_point(c, head_point[c*PTW+:PTW]);
                end
            end
        end

        // Points in flight from the cycle after the take
        if (busy_follow) begin
            busy = busy_left > 0;
            if (take != '0) busy_left = busy_cycles;
            else if (busy_left > 0) busy_left--;
        end
    end

    // Settings never move at the edge that registers a take
    bit          settings_race = 1'b0;
    int          settings_hits = 0;
    bit          settings_check = 1'b0;
    logic [53:0] settings_taken;

    always @(posedge clk) begin
        if (settings_check) begin
            check({lat, guard_min, guard_bins, ramp_log2} == settings_taken,
                  "a setting changed at the edge of a take");
        end
        settings_check = rst_n && take != '0;
        settings_taken = {lat, guard_min, guard_bins, ramp_log2};
        if (settings_race && take != '0 && dut.u_regs.exec) settings_hits++;
    end

    // Table load starts
    int            lim_starts = 0;
    logic [3:0]    lim_start_line;
    logic [AW-1:0] lim_start_addr;

    always @(posedge clk) begin
        if (rst_n && lim_load_start) begin
            lim_starts++;
            lim_start_line <= lim_load_line;
            lim_start_addr <= lim_load_addr;
        end
    end

    // Aborts discard every expected point of the context
    int aborts[CN];
    int ring_resets[CN];

    always @(posedge clk) begin
        if (rst_n && abort_valid) begin
            expected_q[abort_ctx].delete();
            aborts[abort_ctx]++;
        end
        for (int c = 0; c < CN; c++) if (rst_n && ring_reset[c]) ring_resets[c]++;
    end

    // ------------------------------------------------------------------------
    // Stimulus helpers
    // ------------------------------------------------------------------------
    function automatic desc_t linear_desc(input int c, input int kind, input logic [47:0] f_start,
                                          input logic [47:0] f_stop, input int points, input int dwell,
                                          input int settle);
        desc_t d;
        logic [3:0] mask;
        mask = (kind == 0) ? 4'(1 << INSTANCE) : 4'(4'b1011 & ~(1 << INSTANCE));
        if (kind != 0) begin
            mask = 4'($urandom_range(1, 15)) & ~4'(1 << INSTANCE);
            if (mask == 0) mask = 4'b0001;
        end
        d[0] = 32'(kind) | (32'($urandom_range(0, 4)) << 2) | (32'(mask) << 8)
               | (32'($urandom_range(0, 1)) << 13) | (32'($urandom_range(1, 15)) << 24);
        d[1] = 32'($urandom_range(0, 65535)) | (32'(points) << 16);
        d[2] = f_start[31:0];
        d[3] = {16'($urandom), f_start[47:32]};
        d[4] = f_stop[31:0];
        d[5] = {16'($urandom), f_stop[47:32]};
        d[6] = 32'(dwell);
        d[7] = 32'(settle);
        return d;
    endfunction

    function automatic logic [47:0] random_fcw();
        logic [47:0] f;
        case ($urandom_range(0, 5))
            0: f = 48'd0;
            1: f = FCW_MAX;
            2: f = 48'($urandom_range(0, 1000));
            default: f = {16'($urandom), 32'($urandom)} % (FCW_MAX + 48'd1);
        endcase
        return f;
    endfunction

    function automatic int random_points();
        case ($urandom_range(0, 5))
            0: return 1;
            1: return 2;
            2: return 3;
            default: return $urandom_range(4, 120);
        endcase
    endfunction

    task automatic submit(input int c, input desc_t d, output logic [1:0] resp);
        for (int w = 0; w < 7; w++) wr(creg(c, 8'(4 * w)), d[w], `TNX_RESP_OKAY, "staging");
        axi_write(creg(c, `TNX_CR_DESC7), d[7], resp);
    endtask

    task automatic submit_linear(input int c, input desc_t d);
        logic [1:0] resp;
        submit(c, d, resp);
        if (resp != `TNX_RESP_OKAY) begin
            logic [31:0] status;
            rd(creg(c, `TNX_CR_STATUS), status);
            check(1'b0, $sformatf("ctx %0d: linear submit refused, status %h", c, status));
        end
        if (resp == `TNX_RESP_OKAY) model_linear(c, d);
    endtask

    task automatic expect_code(input int c, input int code, input string what);
        logic [31:0] status;
        rd(creg(c, `TNX_CR_STATUS), status);
        check(status[15:8] == 8'(code), $sformatf("%s: ctx %0d error code %0d, expected %0d",
                                                  what, c, status[15:8], code));
    endtask

    task automatic queue_status(input int c, output int queued, output bit running);
        logic [31:0] status;
        rd(creg(c, `TNX_CR_STATUS), status);
        queued  = int'(status[3:1]);
        running = status[0];
    endtask

    task automatic drain(input int max_cycles);
        int n;
        n = 0;
        while (n < max_cycles) begin
            bit all_empty;
            all_empty = 1'b1;
            for (int c = 0; c < CN; c++) if (expected_q[c].size() != 0) all_empty = 1'b0;
            if (all_empty) break;
            @(negedge clk);
            n++;
        end
        for (int c = 0; c < CN; c++) begin
            check(expected_q[c].size() == 0, $sformatf("ctx %0d: %0d expected points never came",
                                                        c, expected_q[c].size()));
        end
        repeat (20) @(negedge clk);
        for (int c = 0; c < CN; c++) begin
            int q;
            bit r;
            queue_status(c, q, r);
            check(q == 0 && !r, $sformatf("ctx %0d: still busy after drain (queued %0d running %0d)", c, q, r));
            check(!head_valid[c], $sformatf("ctx %0d: head valid after drain", c));
        end
    endtask

    task automatic do_reset(input int cycles);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (cycles) @(negedge clk);
        for (int c = 0; c < CN; c++) expected_q[c].delete();
        model_active_bank = 1'b0;
        model_bank_valid  = 2'b00;
        claim_ctx = -1;
        rst_n = 1'b1;
    endtask

    // ------------------------------------------------------------------------
    // Register accesses racing events
    // ------------------------------------------------------------------------
    // Counter k is context k / 4 with selector k % 4 in register order:
    // points done, deferrals, overflows, worst margin. The clear of a counter
    // and of an interrupt bit is taken in the cycle in which it reaches the
    // counter or the status bit, and an event presented in that cycle must be
    // counted after it. Deferral and overflow pulses wait for a shared
    // incrementer, so a clear of those removes exactly the pulses that the
    // counter shows in the clear cycle, and every later one counts after it.
    localparam RACE_N    = 4 * CN;
    localparam IRQ_BITS  = 16;
    localparam int MARGIN_TOP = 32'h7FFFF;

    bit          race_on = 1'b0;
    bit          race_watch = 1'b0;
    int          race_focus = 0;
    int          race_base [RACE_N];
    longint      race_log [RACE_N][$];
    int          race_val [RACE_N][$];
    longint      race_cut [RACE_N];
    int          race_read_last [RACE_N];
    longint      race_read_cut [RACE_N];
    bit          irq_base [IRQ_BITS];
    longint      irq_log [IRQ_BITS][$];
    longint      irq_cut [IRQ_BITS];
    bit          race_write_open = 1'b0;
    int          race_write_counter = -1;
    logic [19:0] race_write_irq = '0;
    int          race_write_seen = 0;
    int          race_cuts = 0;
    int          race_same = 0;
    int          race_before = 0;
    int          race_kept = 0;
    int          irq_cuts = 0;
    int          irq_same = 0;
    int          irq_before = 0;
    int          race_reads = 0;
    int          race_reads_skipped = 0;

    function automatic int race_pick_ctx();
        return ($urandom_range(0, 1) == 0) ? race_focus : $urandom_range(0, CN - 1);
    endfunction

    // Events, each logged with the cycle in which the unit samples it. The
    // points and margin counters register their events first, so those count,
    // and meet a clear, one cycle later.
    always @(negedge clk) begin
        if (race_on && rst_n) begin
            int c;
            defer_inc    = '0;
            ovf_inc      = '0;
            rec_valid    = 1'b0;
            margin_valid = 1'b0;
            if ($urandom_range(0, 99) < 20) begin
                c = race_pick_ctx();
                defer_inc[c] = 1'b1;
                race_log[4*c+1].push_back(cycle);
            end
            if ($urandom_range(0, 99) < 10) begin
                c = race_pick_ctx();
                ovf_inc[c] = 1'b1;
                race_log[4*c+2].push_back(cycle);
            end
            if ($urandom_range(0, 99) < 50) begin
                c         = race_pick_ctx();
                rec_valid = 1'b1;
                rec_ctx   = 3'(c);
                rec_err   = ($urandom_range(0, 99) < 3);
                rec_last  = ($urandom_range(0, 99) < 40);
                rec_irq   = ($urandom_range(0, 99) < 60);
                if (rec_err) begin
                    irq_log[CN+c].push_back(cycle);
                end else begin
                    race_log[4*c].push_back(cycle + 1);
                    if (rec_last && rec_irq) irq_log[c].push_back(cycle);
                end
            end
            if ($urandom_range(0, 99) < 40) begin
                int v;
                c            = race_pick_ctx();
                v            = $urandom_range(0, (1 << 20) - 1) - (1 << 19);
                margin_valid = 1'b1;
                margin_ctx   = 3'(c);
                margin_value = 20'(v);
                race_log[4*c+3].push_back(cycle + 1);
                race_val[4*c+3].push_back(v);
            end
        end else if (race_watch) begin
            defer_inc    = '0;
            ovf_inc      = '0;
            rec_valid    = 1'b0;
            margin_valid = 1'b0;
        end
    end

    function automatic int race_value(input int k);
        int v;
        if (k % 4 == 3) begin
            v = race_base[k];
            foreach (race_val[k][i]) if (race_val[k][i] < v) v = race_val[k][i];
            return v;
        end
        return race_base[k] + race_log[k].size();
    endfunction

    // Value from the base and the events up to a cycle
    function automatic int race_value_upto(input int k, input longint last);
        int v;
        v = race_base[k];
        foreach (race_log[k][i]) begin
            if (race_log[k][i] <= last) begin
                if (k % 4 == 3) begin
                    if (race_val[k][i] < v) v = race_val[k][i];
                end else begin
                    v++;
                end
            end
        end
        return v;
    endfunction

    // Deferral or overflow count as a read taken in this cycle returns it
    function automatic int race_shown(input int k);
        int c;
        c = k / 4;
        if (k % 4 == 1) return int'(dut.u_counters.o_deferrals[c*32+:32]);
        return int'(dut.u_counters.o_overflows[c*32+:32]);
    endfunction

    // The clears, as they reach the counters and the status bits
    always @(posedge clk) begin
        if (rst_n && race_watch) begin
            if (dut.u_counters.i_clear_valid) begin
                int k;
                int removed;
                int earlier;
                k = 4 * int'(dut.u_counters.i_clear_ctx) + int'(dut.u_counters.i_clear_sel);
                race_write_seen++;
                check(race_write_open && k == race_write_counter,
                      $sformatf("clear of counter %0d with counter %0d written", k, race_write_counter));
                race_cuts++;
                earlier = 0;
                foreach (race_log[k][i]) begin
                    if (race_log[k][i] == cycle) race_same++;
                    if (race_log[k][i] == cycle - 1) race_before++;
                    if (race_log[k][i] < cycle) earlier++;
                end

                // Points and margins remove every earlier event, the shared
                // counters only those already shown
                removed = earlier;
                if (k % 4 == 1 || k % 4 == 2) begin
                    removed = race_shown(k) - race_base[k];
                    check(removed >= 0 && removed <= earlier,
                          $sformatf("counter %0d shows %0d at its clear, %0d earlier events on a base of %0d", k,
                                    race_shown(k), earlier, race_base[k]));
                    if (removed < 0) removed = 0;
                    if (removed > earlier) removed = earlier;
                    race_kept += earlier - removed;
                end
                repeat (removed) begin
                    void'(race_log[k].pop_front());
                    if (k % 4 == 3) void'(race_val[k].pop_front());
                end
                race_base[k] = (k % 4 == 3) ? MARGIN_TOP : 0;
                race_cut[k]  = cycle;
            end
            if (dut.u_regs.irq_clear != '0) begin
                race_write_seen++;
                check(race_write_open && dut.u_regs.irq_clear == race_write_irq,
                      $sformatf("interrupt clear %h with %h written", dut.u_regs.irq_clear, race_write_irq));
                for (int b = 0; b < IRQ_BITS; b++) begin
                    if (dut.u_regs.irq_clear[b]) begin
                        irq_cuts++;
                        foreach (irq_log[b][i]) begin
                            if (irq_log[b][i] == cycle) irq_same++;
                            if (irq_log[b][i] == cycle - 1) irq_before++;
                        end
                        while (irq_log[b].size() != 0 && irq_log[b][0] < cycle) void'(irq_log[b].pop_front());
                        irq_base[b] = 1'b0;
                        irq_cut[b]  = cycle;
                    end
                end
            end
        end
    end

    // Events so far go into the base
    task automatic race_fold();
        for (int k = 0; k < RACE_N; k++) begin
            race_base[k] = race_value(k);
            race_log[k].delete();
            race_val[k].delete();
        end
        for (int b = 0; b < IRQ_BITS; b++) begin
            irq_base[b] = irq_base[b] || (irq_log[b].size() != 0);
            irq_log[b].delete();
        end
    endtask

    `include "tests_ctx.svh"

    // ------------------------------------------------------------------------
    // Test selection
    // ------------------------------------------------------------------------
    initial begin
        if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
        if ($test$plusargs("dump")) begin
            $dumpfile("build/ctx/tb_ctx.fst");
            $dumpvars(0, tb_ctx);
        end
        for (int c = 0; c < CN; c++) begin
            taken[c]       = 0;
            aborts[c]      = 0;
            ring_resets[c] = 0;
        end
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        repeat (3) @(negedge clk);

        case (test_name)
            "regs":     test_regs();
            "checks":   test_checks();
            "linear":   test_linear();
            "list":     test_list();
            "abort":    test_abort();
            "cal":      test_cal();
            "limit":    test_limit();
            "counters": test_counters();
            "reset":    test_reset();
            "ramp":     test_ramp();
            "guard":    test_guard();
            "race":     test_race();
            "sweepstart": test_sweepstart();
            "bounds":   test_bounds();
            "grant":    test_grant();
            default:    check(1'b0, $sformatf("unknown test %s", test_name));
        endcase

        $display("checks %0d errors %0d cycles %0d", checks, errors, cycle);
        if (errors == 0 && checks > 0) $display("TEST PASS %s", test_name);
        else $display("TEST FAIL %s", test_name);
        $finish;
    end

endmodule
