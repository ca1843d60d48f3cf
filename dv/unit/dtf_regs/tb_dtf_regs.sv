// ============================================================================
// tb_dtf_regs.sv
// Unit testbench of the registers, job queue and memory sides
// ============================================================================

`timescale 1ns / 1ps
`include "tnx_dtf_defs.vh"

// The transform units are replaced by a stub sequencer that takes every input
// entry, checks it against the address it must come from, and hands the write
// side one numbered entry per bin. Bench state lives in blocking variables.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module tb_dtf_regs;

    localparam AXI_ADDR_W = 40;

    localparam logic [1:0] OKAY   = 2'b00;
    localparam logic [1:0] SLVERR = 2'b10;

    // ------------------------------------------------------------------------
    // Clock, reset and settings
    // ------------------------------------------------------------------------
    logic clk = 1'b0;
    logic rst_n;

    always #1 clk = ~clk;

    string  test_name;
    int     job_total;
    longint cycle;
    int     errors;

    // Memory behaviour, in percent or cycles
    int     arready_percent;
    int     rgap_percent;
    int     awready_percent;
    int     wready_percent;
    int     latency_min;
    int     latency_max;
    int     read_err_permille;
    int     write_err_permille;

    // Stub behaviour
    int     take_percent;
    int     give_percent;
    bit     hold_jobs;

    task automatic fail(input string message);
        errors = errors + 1;
        if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endtask

    function automatic bit chance(input int percent);
        return $urandom_range(99) < percent;
    endfunction

    always @(posedge clk) cycle <= cycle + 1;

    // Entry read from an input address, and the entry written for a bin
    function automatic logic [63:0] pattern(input longint unsigned address);
        return {24'hC0FFEE, address[39:0]};
    endfunction

    function automatic logic [63:0] bin_entry(input int number, input int bin);
        return {16'(number), 16'hA5A5, 32'(bin)};
    endfunction

    // ------------------------------------------------------------------------
    // Units under test
    // ------------------------------------------------------------------------
    logic        s_axil_awvalid = 1'b0;
    logic        s_axil_awready;
    logic [11:0] s_axil_awaddr = '0;
    logic        s_axil_wvalid = 1'b0;
    logic        s_axil_wready;
    logic [31:0] s_axil_wdata = '0;
    logic        s_axil_bvalid;
    logic        s_axil_bready = 1'b0;
    logic [ 1:0] s_axil_bresp;
    logic        s_axil_arvalid = 1'b0;
    logic        s_axil_arready;
    logic [11:0] s_axil_araddr = '0;
    logic        s_axil_rvalid;
    logic        s_axil_rready = 1'b0;
    logic [31:0] s_axil_rdata;
    logic [ 1:0] s_axil_rresp;
    logic        irq;

    logic                  job_start;
    logic                  job_abort;
    logic                  job_halt;
    logic [AXI_ADDR_W-1:0] job_in_addr;
    logic [          12:0] job_stride;
    logic [           4:0] job_ring;
    logic [          15:0] job_first;
    logic [          11:0] job_n;
    logic [           7:0] job_mask;
    logic [           1:0] job_window;
    logic [          31:0] job_a;
    logic [          31:0] job_b;
    logic [          31:0] job_g0;
    logic [          31:0] job_g1;
    logic [          11:0] job_m;
    logic [AXI_ADDR_W-1:0] job_out_addr;
    logic [          19:0] job_loss_start;
    logic [          15:0] job_loss_step;
    logic [          19:0] job_threshold;
    logic [           3:0] job_log2_len;
    logic [          31:0] job_window_step;

    logic                  job_end = 1'b0;
    logic [           2:0] end_code = '0;
    logic [           2:0] pass = '0;
    logic [          10:0] peak_bin = '0;
    logic [          19:0] peak_mag = '0;
    logic [          10:0] first_bin = '0;
    logic                  first_none = 1'b0;
    logic [          11:0] subst_count = '0;
    logic [          11:0] clip_count = '0;
    logic                  job_stop = 1'b0;

    logic                  m_axi_arvalid;
    logic                  m_axi_arready = 1'b0;
    logic [           3:0] m_axi_arid;
    logic [AXI_ADDR_W-1:0] m_axi_araddr;
    logic [           7:0] m_axi_arlen;
    logic [           2:0] m_axi_arsize;
    logic [           1:0] m_axi_arburst;
    logic [           3:0] m_axi_arcache;
    logic [           2:0] m_axi_arprot;
    logic                  m_axi_rvalid = 1'b0;
    logic                  m_axi_rready;
    logic [         127:0] m_axi_rdata = '0;
    logic [           1:0] m_axi_rresp = '0;
    logic                  m_axi_rlast = 1'b0;

    logic                  m_axi_awvalid;
    logic                  m_axi_awready = 1'b0;
    logic [           3:0] m_axi_awid;
    logic [AXI_ADDR_W-1:0] m_axi_awaddr;
    logic [           7:0] m_axi_awlen;
    logic [           2:0] m_axi_awsize;
    logic [           1:0] m_axi_awburst;
    logic [           3:0] m_axi_awcache;
    logic [           2:0] m_axi_awprot;
    logic                  m_axi_wvalid;
    logic                  m_axi_wready = 1'b0;
    logic [         127:0] m_axi_wdata;
    logic [          15:0] m_axi_wstrb;
    logic                  m_axi_wlast;
    logic                  m_axi_bvalid = 1'b0;
    logic                  m_axi_bready;
    logic [           1:0] m_axi_bresp = '0;

    logic                  in_valid;
    logic                  in_ready = 1'b0;
    logic [          63:0] in_data;
    logic                  fetch_error;
    logic                  fetch_idle;
    logic                  out_valid = 1'b0;
    logic                  out_ready;
    logic [          63:0] out_data = '0;
    logic                  wr_error;
    logic                  wr_idle;
    logic                  wr_done;
    logic [          11:0] written_count;

    tnx_dtf_regs #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_regs (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axil_awvalid   (s_axil_awvalid),
        .s_axil_awready   (s_axil_awready),
        .s_axil_awaddr    (s_axil_awaddr),
        .s_axil_wvalid    (s_axil_wvalid),
        .s_axil_wready    (s_axil_wready),
        .s_axil_wdata     (s_axil_wdata),
        .s_axil_bvalid    (s_axil_bvalid),
        .s_axil_bready    (s_axil_bready),
        .s_axil_bresp     (s_axil_bresp),
        .s_axil_arvalid   (s_axil_arvalid),
        .s_axil_arready   (s_axil_arready),
        .s_axil_araddr    (s_axil_araddr),
        .s_axil_rvalid    (s_axil_rvalid),
        .s_axil_rready    (s_axil_rready),
        .s_axil_rdata     (s_axil_rdata),
        .s_axil_rresp     (s_axil_rresp),
        .o_job_start      (job_start),
        .o_job_abort      (job_abort),
        .o_job_halt       (job_halt),
        .o_job_in_addr    (job_in_addr),
        .o_job_stride     (job_stride),
        .o_job_ring       (job_ring),
        .o_job_first      (job_first),
        .o_job_n          (job_n),
        .o_job_mask       (job_mask),
        .o_job_window     (job_window),
        .o_job_a          (job_a),
        .o_job_b          (job_b),
        .o_job_g0         (job_g0),
        .o_job_g1         (job_g1),
        .o_job_m          (job_m),
        .o_job_out_addr   (job_out_addr),
        .o_job_loss_start (job_loss_start),
        .o_job_loss_step  (job_loss_step),
        .o_job_threshold  (job_threshold),
        .o_job_log2_len   (job_log2_len),
        .o_job_window_step(job_window_step),
        .i_job_end        (job_end),
        .i_end_code       (end_code),
        .i_pass           (pass),
        .i_peak_bin       (peak_bin),
        .i_peak_mag       (peak_mag),
        .i_first_bin      (first_bin),
        .i_first_none     (first_none),
        .i_subst_count    (subst_count),
        .i_clip_count     (clip_count),
        .i_written_count  (written_count),
        .irq              (irq)
    );

    tnx_dtf_fetch #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_fetch (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_job_start  (job_start),
        .i_job_stop   (job_stop),
        .i_job_halt   (job_halt),
        .i_job_in_addr(job_in_addr),
        .i_job_stride (job_stride),
        .i_job_ring   (job_ring),
        .i_job_first  (job_first),
        .i_job_n      (job_n),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .m_axi_rid    (4'd0),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast),
        .m_entry_valid(in_valid),
        .m_entry_ready(in_ready),
        .m_entry_data (in_data),
        .o_fetch_error(fetch_error),
        .o_fetch_idle (fetch_idle)
    );

    tnx_dtf_wr #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_wr (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_job_start    (job_start),
        .i_job_stop     (job_stop),
        .i_job_halt     (job_halt),
        .i_job_out_addr (job_out_addr),
        .i_job_m        (job_m),
        .s_entry_valid  (out_valid),
        .s_entry_ready  (out_ready),
        .s_entry_data   (out_data),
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
        .m_axi_bid      (4'd0),
        .m_axi_bresp    (m_axi_bresp),
        .o_wr_error     (wr_error),
        .o_wr_idle      (wr_idle),
        .o_wr_done      (wr_done),
        .o_written_count(written_count)
    );

    // ------------------------------------------------------------------------
    // Register port monitor
    // ------------------------------------------------------------------------
    int          aw_seen;
    int          w_seen;
    int          b_seen;
    int          ar_seen;
    int          r_seen;
    logic [ 1:0] b_resp_seen;
    logic [31:0] r_data_seen;
    logic [ 1:0] r_resp_seen;

    // An abort stops new requests within one cycle of its write handshake
    longint      abort_cut;
    logic        aw_got;
    logic        w_got;
    logic [11:0] aw_got_addr;
    logic [31:0] w_got_data;
    logic        prev_arvalid;
    logic        prev_awvalid;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_got = 1'b0;
            w_got  = 1'b0;
        end
        if (s_axil_awvalid && s_axil_awready) begin
            aw_got      = 1'b1;
            aw_got_addr = s_axil_awaddr;
        end
        if (s_axil_wvalid && s_axil_wready) begin
            w_got      = 1'b1;
            w_got_data = s_axil_wdata;
        end
        if (!rst_n || job_start) begin
            abort_cut = -1;
        end else begin
            if (aw_got && w_got) begin
                if ((aw_got_addr == `TNX_DTF_REG_CTRL) && w_got_data[1] && u_regs.running) abort_cut = cycle;
                aw_got = 1'b0;
                w_got  = 1'b0;
            end
            if ((abort_cut >= 0) && (cycle > abort_cut + 1)) begin
                if (m_axi_arvalid && !prev_arvalid) fail("AR raised after the abort");
                if (m_axi_awvalid && !prev_awvalid) fail("AW raised after the abort");
            end
        end
        prev_arvalid = m_axi_arvalid;
        prev_awvalid = m_axi_awvalid;
    end

    always @(posedge clk) begin
        if (s_axil_awvalid && s_axil_awready) aw_seen <= aw_seen + 1;
        if (s_axil_wvalid && s_axil_wready) w_seen <= w_seen + 1;
        if (s_axil_bvalid && s_axil_bready) begin
            b_seen      <= b_seen + 1;
            b_resp_seen <= s_axil_bresp;
        end
        if (s_axil_arvalid && s_axil_arready) ar_seen <= ar_seen + 1;
        if (s_axil_rvalid && s_axil_rready) begin
            r_seen      <= r_seen + 1;
            r_data_seen <= s_axil_rdata;
            r_resp_seen <= s_axil_rresp;
        end
    end

    // AW and W in either order, then the response after a random wait
    task automatic reg_write(input logic [11:0] address, input logic [31:0] data, output logic [1:0] resp);
        int aw_start;
        int w_start;
        int b_start;
        int order;
        aw_start = aw_seen;
        w_start  = w_seen;
        b_start  = b_seen;
        order    = $urandom_range(2);
        @(negedge clk);
        s_axil_awaddr = address;
        s_axil_wdata  = data;
        if (order != 2) s_axil_awvalid = 1'b1;
        if (order != 1) s_axil_wvalid = 1'b1;
        while ((aw_seen == aw_start) || (w_seen == w_start)) begin
            @(negedge clk);
            if (aw_seen != aw_start) s_axil_awvalid = 1'b0;
            if (w_seen != w_start) s_axil_wvalid = 1'b0;
            if ((aw_seen != aw_start) && (w_seen == w_start)) s_axil_wvalid = 1'b1;
            if ((w_seen != w_start) && (aw_seen == aw_start)) s_axil_awvalid = 1'b1;
        end
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
        repeat ($urandom_range(2)) @(negedge clk);
        s_axil_bready = 1'b1;
        while (b_seen == b_start) @(negedge clk);
        s_axil_bready = 1'b0;
        resp = b_resp_seen;
    endtask

    task automatic reg_read(input logic [11:0] address, output logic [31:0] data, output logic [1:0] resp);
        int ar_start;
        int r_start;
        ar_start = ar_seen;
        r_start  = r_seen;
        @(negedge clk);
        s_axil_araddr  = address;
        s_axil_arvalid = 1'b1;
        while (ar_seen == ar_start) @(negedge clk);
        s_axil_arvalid = 1'b0;
        repeat ($urandom_range(2)) @(negedge clk);
        s_axil_rready = 1'b1;
        while (r_seen == r_start) @(negedge clk);
        s_axil_rready = 1'b0;
        data = r_data_seen;
        resp = r_resp_seen;
    endtask

    task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
        logic [1:0] resp;
        reg_write(address, data, resp);
        if (resp != OKAY) fail($sformatf("write 0x%03h = 0x%08h answered %0d", address, data, resp));
    endtask

    task automatic expect_read(input logic [11:0] address, input logic [31:0] value, input logic [1:0] want);
        logic [31:0] data;
        logic [ 1:0] resp;
        reg_read(address, data, resp);
        if ((data !== value) || (resp !== want))
            fail($sformatf("read 0x%03h: 0x%08h resp %0d, expected 0x%08h resp %0d", address, data, resp, value,
                           want));
    endtask

    task automatic read_value(input logic [11:0] address, output logic [31:0] data);
        logic [1:0] resp;
        reg_read(address, data, resp);
        if (resp != OKAY) fail($sformatf("read 0x%03h answered %0d", address, resp));
    endtask

    // ------------------------------------------------------------------------
    // Memory model: reads
    // ------------------------------------------------------------------------
    typedef struct {
        longint unsigned address;
        int              beats;
        bit              wide;
        bit              error;
        longint          due;
    } read_t;

    read_t read_queue[$];
    int    read_beat;
    int    read_errors_sent;

    always @(posedge clk) begin
        read_t request;
        if (!rst_n) begin
            read_queue.delete();
            read_beat = 0;
            m_axi_arready <= 1'b0;
            m_axi_rvalid  <= 1'b0;
        end else begin
            if (m_axi_arvalid && m_axi_arready) begin
                request.address = 64'(m_axi_araddr);
                request.beats   = int'(m_axi_arlen) + 1;
                request.wide    = (m_axi_arsize == 3'd4);
                request.error   = ($urandom_range(999) < read_err_permille);
                request.due     = cycle + 1 + longint'(latency_min) + longint'($urandom_range(latency_max - latency_min));
                read_queue.push_back(request);
            end
            m_axi_arready <= chance(arready_percent);

            if (m_axi_rvalid && m_axi_rready) begin
                if (m_axi_rlast) begin
                    void'(read_queue.pop_front());
                    read_beat = 0;
                end else begin
                    read_beat = read_beat + 1;
                end
            end

            // Next beat, once the current one is taken
            if (!m_axi_rvalid || m_axi_rready) begin
                if ((read_queue.size() > 0) && (read_queue[0].due <= cycle) && !chance(rgap_percent)) begin
                    longint unsigned word;
                    request = read_queue[0];
                    word = (request.address & ~64'hF) + (request.wide ? 64'(read_beat) * 16 : 64'd0);
                    m_axi_rvalid <= 1'b1;
                    m_axi_rdata  <= {pattern(word + 8), pattern(word)};
                    m_axi_rlast  <= (read_beat == request.beats - 1);
                    m_axi_rresp  <= request.error ? SLVERR : OKAY;
                    if (request.error) read_errors_sent = read_errors_sent + 1;
                end else begin
                    m_axi_rvalid <= 1'b0;
                end
            end
        end
    end

    // Read beats requested and not yet received
    always @(posedge clk) begin
        if (!rst_n) begin
            beats_out = 0;
        end else begin
            if (m_axi_arvalid && m_axi_arready) beats_out = beats_out + int'(m_axi_arlen) + 1;
            if (m_axi_rvalid && m_axi_rready) beats_out = beats_out - 1;
            if (beats_out > beats_out_max) beats_out_max = beats_out;
        end
    end

    // ------------------------------------------------------------------------
    // Memory model: writes
    // ------------------------------------------------------------------------
    typedef struct {
        longint unsigned address;
        int              beats;
    } burst_t;

    typedef struct {
        bit     error;
        longint due;
    } reply_t;

    burst_t          aw_queue[$];
    reply_t          b_queue[$];
    logic [63:0]     memory[longint unsigned];
    int              w_beat;
    int              okay_entries;
    int              burst_entries[$];

    always @(posedge clk) begin
        burst_t request;
        reply_t reply;
        if (!rst_n) begin
            aw_queue.delete();
            b_queue.delete();
            burst_entries.delete();
            w_beat = 0;
            m_axi_awready <= 1'b0;
            m_axi_wready  <= 1'b0;
            m_axi_bvalid  <= 1'b0;
        end else begin
            if (m_axi_awvalid && m_axi_awready) begin
                request.address = 64'(m_axi_awaddr);
                request.beats   = int'(m_axi_awlen) + 1;
                aw_queue.push_back(request);
            end
            m_axi_awready <= chance(awready_percent);
            m_axi_wready  <= chance(wready_percent);

            if (m_axi_wvalid && m_axi_wready) begin
                if (aw_queue.size() == 0) begin
                    fail("W beat without an accepted AW");
                end else begin
                    longint unsigned word;
                    word = aw_queue[0].address + 64'(w_beat) * 16;
                    if (m_axi_wstrb[7:0] == 8'hFF) memory[word] = m_axi_wdata[63:0];
                    if (m_axi_wstrb[15:8] == 8'hFF) memory[word+8] = m_axi_wdata[127:64];
                    if ((m_axi_wstrb != 16'hFFFF) && (m_axi_wstrb != 16'h00FF))
                        fail($sformatf("strobe 0x%04h", m_axi_wstrb));
                    if (m_axi_wlast != (w_beat == aw_queue[0].beats - 1)) fail("WLAST out of place");
                    if (m_axi_wlast) begin
                        burst_entries.push_back(2 * aw_queue[0].beats - ((m_axi_wstrb == 16'h00FF) ? 1 : 0));
                        void'(aw_queue.pop_front());
                        reply.error = ($urandom_range(999) < write_err_permille);
                        reply.due   = cycle + 1 + longint'($urandom_range(latency_max));
                        b_queue.push_back(reply);
                        w_beat = 0;
                    end else begin
                        w_beat = w_beat + 1;
                    end
                end
            end

            if (m_axi_bvalid && m_axi_bready) begin
                if (!b_queue[0].error) okay_entries = okay_entries + burst_entries[0];
                void'(b_queue.pop_front());
                void'(burst_entries.pop_front());
            end
            if (!m_axi_bvalid || m_axi_bready) begin
                m_axi_bvalid <= (b_queue.size() > 0) && (b_queue[0].due <= cycle) && chance(70);
                m_axi_bresp  <= ((b_queue.size() > 0) && b_queue[0].error) ? SLVERR : OKAY;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Stub sequencer
    // ------------------------------------------------------------------------
    typedef enum int {
        ST_IDLE,
        ST_LOAD,
        ST_OUT,
        ST_WAIT,
        ST_DRAIN
    } stub_state_t;

    stub_state_t     stub_state;
    int              stub_taken;
    int              stub_given;
    int              stub_number;
    logic [2:0]      stub_cause;
    int              starts;
    int              ends;
    int              entry_errors;
    longint          load_first;
    longint          load_last;
    longint          give_first;
    longint          give_last;
    int              beats_out;
    int              beats_out_max;
    logic [2:0]      last_code;
    logic [31:0]     last_cycles;

    function automatic longint unsigned entry_address(input int k);
        longint unsigned index;
        index = 64'(job_first) + 64'(k);
        if (job_ring != 5'd0) index = index % (64'd1 << job_ring);
        return (64'(job_in_addr) + index * 64'(job_stride)) & ((64'd1 << AXI_ADDR_W) - 1);
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            stub_state <= ST_IDLE;
            job_end    <= 1'b0;
            job_stop   <= 1'b0;
            in_ready   <= 1'b0;
            out_valid  <= 1'b0;
            pass       <= 3'd0;
        end else begin
            job_end  <= 1'b0;
            in_ready <= (stub_state == ST_LOAD) && !hold_jobs && chance(take_percent);

            if (job_start) begin
                if ((stub_state != ST_IDLE) && !job_end) fail("job start while the stub runs a job");
                starts      = starts + 1;
                stub_number = int'(u_regs.run_number);
                begin
                    int span;
                    int log2_len;
                    span     = int'(job_n) + int'(job_m) - 1;
                    log2_len = 6;
                    while ((1 << log2_len) < span) log2_len++;
                    if (job_log2_len != 4'(log2_len))
                        fail($sformatf("N %0d M %0d: log2 L %0d, expected %0d", job_n, job_m, job_log2_len, log2_len));
                    if (job_window_step != 32'((64'd1 << 32) / (64'(job_n) + 64'd1)))
                        fail($sformatf("N %0d: window step 0x%08h", job_n, job_window_step));
                end
                stub_taken = 0;
                stub_given = 0;
                stub_cause = `TNX_DTF_END_NONE;
                job_stop   <= 1'b0;
                stub_state <= ST_LOAD;
                pass       <= `TNX_DTF_PASS_KERNEL;
            end else if (stub_state != ST_IDLE) begin
                if (in_valid && in_ready) begin
                    if (in_data !== pattern(entry_address(stub_taken))) begin
                        entry_errors = entry_errors + 1;
                        fail($sformatf("job %0d entry %0d: 0x%016h, expected from 0x%010h", stub_number, stub_taken,
                                       in_data, entry_address(stub_taken)));
                    end
                    if (stub_taken == 0) load_first = cycle;
                    load_last  = cycle;
                    stub_taken = stub_taken + 1;
                    if (stub_taken > int'(job_n)) fail("more entries than N");
                end
                if (out_valid && out_ready) begin
                    if (stub_given == 0) give_first = cycle;
                    give_last  = cycle;
                    stub_given = stub_given + 1;
                end

                // First cause of a stop, an abort winning a tie
                if ((stub_cause == `TNX_DTF_END_NONE) && (stub_state != ST_DRAIN)) begin
                    if (job_abort) stub_cause = `TNX_DTF_END_ABORTED;
                    else if (fetch_error) stub_cause = `TNX_DTF_END_READ;
                    else if (wr_error) stub_cause = `TNX_DTF_END_WRITE;
                end

                if ((stub_cause != `TNX_DTF_END_NONE) && (stub_state != ST_DRAIN)) begin
                    job_stop   <= 1'b1;
                    stub_state <= ST_DRAIN;
                    pass       <= `TNX_DTF_PASS_ENDING;
                    in_ready   <= 1'b0;
                end else begin
                    case (stub_state)
                        ST_LOAD: begin
                            if (stub_taken == int'(job_n)) begin
                                stub_state <= ST_OUT;
                                pass       <= `TNX_DTF_PASS_OUTPUT;
                                in_ready   <= 1'b0;
                            end
                        end
                        ST_OUT: begin
                            if (stub_given == int'(job_m)) begin
                                stub_state <= ST_WAIT;
                                pass       <= `TNX_DTF_PASS_ENDING;
                            end
                        end
                        ST_WAIT: begin
                            if (wr_done) begin
                                job_end    <= 1'b1;
                                end_code   <= `TNX_DTF_END_DONE;
                                stub_state <= ST_IDLE;
                                pass       <= 3'd0;
                            end
                        end
                        ST_DRAIN: begin
                            if (fetch_idle && wr_idle) begin
                                job_end    <= 1'b1;
                                end_code   <= stub_cause;
                                stub_state <= ST_IDLE;
                                pass       <= 3'd0;
                            end
                        end
                        default: ;
                    endcase
                end

                // Results the registers keep only for a done job
                peak_bin    <= 11'(job_m - 1);
                peak_mag    <= 20'(stub_number * 3 + 1);
                first_bin   <= 11'(stub_number % 7);
                first_none  <= (stub_number % 3) == 0;
                subst_count <= 12'(stub_taken);
                clip_count  <= 12'(stub_taken / 2);
            end

            if (job_end) ends = ends + 1;

            // Output entries in bin order, held while the writer waits
            if (!out_valid || out_ready) begin
                out_valid <= (stub_state == ST_OUT) && !job_start && (stub_given < int'(job_m))
                           && chance(give_percent);
                out_data  <= bin_entry(stub_number, stub_given);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Job tasks
    // ------------------------------------------------------------------------
    typedef struct {
        longint unsigned in_addr;
        int              stride;
        int              ring;
        int              first;
        int              n;
        int              m;
        longint unsigned out_addr;
        bit              irq_on_done;
    } job_t;

    task automatic stage(input job_t job);
        write_ok(`TNX_DTF_REG_IN_ADDR_LO, job.in_addr[31:0]);
        write_ok(`TNX_DTF_REG_IN_ADDR_HI, 32'(job.in_addr[39:32]));
        write_ok(`TNX_DTF_REG_IN_STRIDE, 32'(job.stride));
        write_ok(`TNX_DTF_REG_IN_RING, 32'(job.ring));
        write_ok(`TNX_DTF_REG_IN_START, 32'(job.first));
        write_ok(`TNX_DTF_REG_IN_COUNT, 32'(job.n));
        write_ok(`TNX_DTF_REG_OUT_ADDR_LO, job.out_addr[31:0]);
        write_ok(`TNX_DTF_REG_OUT_ADDR_HI, 32'(job.out_addr[39:32]));
        write_ok(`TNX_DTF_REG_OUT_COUNT, 32'(job.m));
        write_ok(`TNX_DTF_REG_JOB_CTRL, job.irq_on_done ? 32'h100 : 32'h0);
    endtask

    task automatic submit(output logic [1:0] resp);
        reg_write(`TNX_DTF_REG_CTRL, 32'h1, resp);
    endtask

    function automatic job_t random_job();
        job_t job;
        longint unsigned page;
        int offset;
        job.n = chance(10) ? 2048 : 2 + $urandom_range(chance(50) ? 40 : 400);
        job.m = chance(10) ? 2048 : 1 + $urandom_range(chance(50) ? 40 : 400);
        job.stride = chance(55) ? 8 : 8 * (1 + $urandom_range(chance(50) ? 4 : 511));
        job.ring = chance(50) ? 0 : 1 + $urandom_range(chance(70) ? 7 : 15);
        job.first = (job.ring == 0) ? $urandom_range(chance(50) ? 10 : 65535)
                                    : $urandom_range((1 << job.ring) - 1);
        page = {$urandom_range(255), $urandom} & 64'hFF_FFFF_F000;
        offset = chance(60) ? 4096 - 8 * (1 + int'($urandom_range(20))) : 8 * int'($urandom_range(511));
        job.in_addr = page + longint'(offset);
        page = {$urandom_range(255), $urandom} & 64'hFF_FFFF_F000;
        job.out_addr = page + 64'(256 * $urandom_range(15));
        job.irq_on_done = chance(50);
        return job;
    endfunction

    task automatic wait_idle(input int limit);
        int waited;
        waited = 0;
        while (((stub_state != ST_IDLE) || u_regs.running || u_regs.waiting) && (waited < limit)) begin
            @(negedge clk);
            waited = waited + 1;
        end
        if (waited >= limit) fail("watchdog: job did not end");
        repeat (4) @(negedge clk);
    endtask

    // Written entries of a done job, and nothing past them in the last burst
    task automatic check_output(input job_t job, input int number);
        for (int m = 0; m < job.m; m++) begin
            longint unsigned address;
            address = job.out_addr + 64'(8 * m);
            if (!memory.exists(address)) begin
                fail($sformatf("job %0d bin %0d not written", number, m));
                break;
            end else if (memory[address] !== bin_entry(number, m)) begin
                fail($sformatf("job %0d bin %0d: 0x%016h", number, m, memory[address]));
                break;
            end
        end
        if (memory.exists(job.out_addr + 64'(8 * job.m))) fail($sformatf("job %0d wrote past M", number));
    endtask

    // ------------------------------------------------------------------------
    // Tests
    // ------------------------------------------------------------------------
    task automatic test_regs();
        logic [31:0] data;
        logic [ 1:0] resp;
        logic [11:0] refused[9];

        refused = '{12'h000, 12'h008, 12'h00C, 12'h018, 12'h0C0, 12'h0DC, 12'h020, 12'h088, 12'hFF0};

        // Reset values
        expect_read(`TNX_DTF_REG_ID, `TNX_DTF_ID_VALUE, OKAY);
        expect_read(`TNX_DTF_REG_CTRL, 0, OKAY);
        expect_read(`TNX_DTF_REG_STATUS, 0, OKAY);
        expect_read(`TNX_DTF_REG_SUBMIT_ERR, 0, OKAY);
        expect_read(`TNX_DTF_REG_IRQ_STATUS, 0, OKAY);
        expect_read(`TNX_DTF_REG_IRQ_ENABLE, 0, OKAY);
        expect_read(`TNX_DTF_REG_JOB_COUNT, 0, OKAY);
        expect_read(`TNX_DTF_REG_IN_STRIDE, 8, OKAY);
        expect_read(`TNX_DTF_REG_IN_COUNT, 2, OKAY);
        expect_read(`TNX_DTF_REG_OUT_COUNT, 1, OKAY);
        for (int a = 'h040; a <= 'h084; a += 4) begin
            if ((a != 'h048) && (a != 'h054) && (a != 'h078)) expect_read(12'(a), 0, OKAY);
        end
        for (int a = 'h0C0; a <= 'h0DC; a += 4) expect_read(12'(a), 0, OKAY);

        // Unmapped and read-only
        expect_read(12'h01C, 0, SLVERR);
        expect_read(12'h0E0, 0, SLVERR);
        expect_read(12'hFFC, 0, SLVERR);
        foreach (refused[i]) begin
            logic [11:0] address;
            address = refused[i];
            reg_write(address, 32'hFFFF_FFFF, resp);
            if (resp != SLVERR) fail($sformatf("write to 0x%03h answered %0d", address, resp));
        end
        expect_read(`TNX_DTF_REG_ID, `TNX_DTF_ID_VALUE, OKAY);
        expect_read(`TNX_DTF_REG_JOB_COUNT, 0, OKAY);

        // Field widths, with address bits 1:0 ignored
        write_ok(`TNX_DTF_REG_IN_ADDR_LO + 3, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IN_ADDR_LO + 2, 32'hFFFF_FFFF, OKAY);
        write_ok(`TNX_DTF_REG_IN_ADDR_HI, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IN_ADDR_HI, 32'hFF, OKAY);
        write_ok(`TNX_DTF_REG_IN_STRIDE, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IN_STRIDE, 32'h1FFF, OKAY);
        write_ok(`TNX_DTF_REG_IN_RING, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IN_RING, 32'h1F, OKAY);
        write_ok(`TNX_DTF_REG_IN_START, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IN_START, 32'hFFFF, OKAY);
        write_ok(`TNX_DTF_REG_IN_COUNT, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IN_COUNT, 32'hFFF, OKAY);
        write_ok(`TNX_DTF_REG_IN_MASK, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IN_MASK, 32'hFF, OKAY);
        write_ok(`TNX_DTF_REG_JOB_CTRL, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_JOB_CTRL, 32'h107, OKAY);
        write_ok(`TNX_DTF_REG_CHIRP_B, 32'h8000_0001);
        expect_read(`TNX_DTF_REG_CHIRP_B, 32'h8000_0001, OKAY);
        write_ok(`TNX_DTF_REG_OUT_COUNT, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_OUT_COUNT, 32'hFFF, OKAY);
        write_ok(`TNX_DTF_REG_LOSS_START, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_LOSS_START, 32'hF_FFFF, OKAY);
        write_ok(`TNX_DTF_REG_LOSS_STEP, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_LOSS_STEP, 32'hFFFF, OKAY);
        write_ok(`TNX_DTF_REG_THRESHOLD, 32'hFFF8_0000);
        expect_read(`TNX_DTF_REG_THRESHOLD, 32'h8_0000, OKAY);
        write_ok(`TNX_DTF_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IRQ_ENABLE, 32'h7, OKAY);
        write_ok(`TNX_DTF_REG_IRQ_STATUS, 32'hFFFF_FFFF);
        expect_read(`TNX_DTF_REG_IRQ_STATUS, 32'h0, OKAY);
        write_ok(`TNX_DTF_REG_CTRL, 32'h0);
        write_ok(`TNX_DTF_REG_CTRL, 32'h2);
        expect_read(`TNX_DTF_REG_STATUS, 0, OKAY);
        if (irq) fail("irq without a status bit");
    endtask

    task automatic test_checks();
        job_t        base;
        logic [ 1:0] resp;
        logic [31:0] data;

        base = '{in_addr: 64'h12_3456_7000, stride: 8, ring: 0, first: 0, n: 16, m: 16,
                 out_addr: 64'h0A_0000_0000, irq_on_done: 0};

        // One failing field at a time, then the lowest of several
        for (int code = 3; code <= 10; code++) begin
            stage(base);
            case (code)
                3: write_ok(`TNX_DTF_REG_IN_COUNT, chance(50) ? 1 : 2049);
                4: write_ok(`TNX_DTF_REG_OUT_COUNT, chance(50) ? 0 : 2049);
                5: write_ok(`TNX_DTF_REG_IN_ADDR_LO, 32'h3456_7004);
                6: write_ok(`TNX_DTF_REG_OUT_ADDR_LO, 32'h0000_0040);
                7: write_ok(`TNX_DTF_REG_IN_STRIDE, chance(30) ? 0 : (chance(50) ? 4104 : 12));
                8: write_ok(`TNX_DTF_REG_IN_RING, 17);
                9: begin
                    write_ok(`TNX_DTF_REG_IN_RING, 3);
                    write_ok(`TNX_DTF_REG_IN_START, 8);
                end
                default: write_ok(`TNX_DTF_REG_JOB_CTRL, 4 + $urandom_range(3));
            endcase
            submit(resp);
            if (resp != SLVERR) fail($sformatf("code %0d: submit answered %0d", code, resp));
            expect_read(`TNX_DTF_REG_SUBMIT_ERR, 32'(code), OKAY);
            expect_read(`TNX_DTF_REG_JOB_COUNT, 0, OKAY);
            expect_read(`TNX_DTF_REG_STATUS, 0, OKAY);
        end
        stage(base);
        write_ok(`TNX_DTF_REG_IN_RING, 20);
        write_ok(`TNX_DTF_REG_IN_COUNT, 0);
        submit(resp);
        expect_read(`TNX_DTF_REG_SUBMIT_ERR, 3, OKAY);

        // Submit and abort in one write
        stage(base);
        reg_write(`TNX_DTF_REG_CTRL, 32'h3, resp);
        if (resp != SLVERR) fail("submit with abort accepted");
        expect_read(`TNX_DTF_REG_SUBMIT_ERR, 2, OKAY);
        if (starts != 0) fail("a refused submit started a job");

        // Limits that pass
        base.n = 2048;
        base.m = 2048;
        base.stride = 4096;
        base.ring = 16;
        base.first = 65535;
        stage(base);
        write_ok(`TNX_DTF_REG_JOB_CTRL, 3);
        submit(resp);
        if (resp != OKAY) fail("submit at the upper limits refused");
        expect_read(`TNX_DTF_REG_SUBMIT_ERR, 0, OKAY);
        wait_idle(400000);
        expect_read(`TNX_DTF_REG_RESULT_CODE, {16'd0, 16'(`TNX_DTF_END_DONE)}, OKAY);
        base.n = 2;
        base.m = 1;
        base.stride = 8;
        base.ring = 1;
        base.first = 1;
        stage(base);
        submit(resp);
        if (resp != OKAY) fail("submit at the lower limits refused");
        wait_idle(20000);
        expect_read(`TNX_DTF_REG_RESULT_CODE, {16'd1, 16'(`TNX_DTF_END_DONE)}, OKAY);
        expect_read(`TNX_DTF_REG_RESULT_WRITTEN, 1, OKAY);
        expect_read(`TNX_DTF_REG_JOB_COUNT, 2, OKAY);
        if (job_log2_len != 4'd6) fail($sformatf("log2 L %0d for N 2 M 1", job_log2_len));
        if (job_window_step != 32'h5555_5555) fail($sformatf("window step 0x%08h for N 2", job_window_step));
    endtask

    task automatic test_queue();
        job_t        job;
        logic [ 1:0] resp;
        logic [31:0] data;
        int          okay_cycle;

        job = '{in_addr: 64'h00_0000_1000, stride: 8, ring: 0, first: 0, n: 100, m: 70,
                out_addr: 64'h00_0010_0000, irq_on_done: 1};
        write_ok(`TNX_DTF_REG_IRQ_ENABLE, 32'h7);

        // Running, waiting, full
        hold_jobs = 1'b1;
        stage(job);
        submit(resp);
        okay_cycle = int'(cycle);
        while ((starts == 0) && (int'(cycle) < okay_cycle + 100)) @(negedge clk);
        if (int'(cycle) > okay_cycle + 64) fail("job started later than 64 cycles after its submit");
        expect_read(`TNX_DTF_REG_STATUS, {25'd0, 3'(`TNX_DTF_PASS_KERNEL), 4'b0001}, OKAY);
        job.n = 33;
        stage(job);
        submit(resp);
        if (resp != OKAY) fail("second submit refused");
        expect_read(`TNX_DTF_REG_STATUS, {25'd0, 3'(`TNX_DTF_PASS_KERNEL), 4'b0011}, OKAY);
        submit(resp);
        if (resp != SLVERR) fail("submit to a full queue accepted");
        expect_read(`TNX_DTF_REG_SUBMIT_ERR, 1, OKAY);
        expect_read(`TNX_DTF_REG_JOB_COUNT, 2, OKAY);

        // Abort ends the running job and drops the waiting one
        write_ok(`TNX_DTF_REG_CTRL, 32'h2);
        hold_jobs = 1'b0;
        wait_idle(20000);
        expect_read(`TNX_DTF_REG_RESULT_CODE, {16'd0, 16'(`TNX_DTF_END_ABORTED)}, OKAY);
        expect_read(`TNX_DTF_REG_RESULT_PEAK, 0, OKAY);
        expect_read(`TNX_DTF_REG_RESULT_FIRST, 32'h8000_0000, OKAY);
        expect_read(`TNX_DTF_REG_IRQ_STATUS, 32'h4, OKAY);
        if (!irq) fail("no irq for an aborted job");
        if (starts != 1) fail($sformatf("%0d jobs started, the waiting one was not dropped", starts));
        write_ok(`TNX_DTF_REG_IRQ_STATUS, 32'h4);
        if (irq) fail("irq after the clear");
        write_ok(`TNX_DTF_REG_CTRL, 32'h2);

        // The next job takes number 2 and raises done
        job.n = 40;
        stage(job);
        submit(resp);
        wait_idle(20000);
        expect_read(`TNX_DTF_REG_RESULT_CODE, {16'd2, 16'(`TNX_DTF_END_DONE)}, OKAY);
        expect_read(`TNX_DTF_REG_RESULT_WRITTEN, 70, OKAY);
        expect_read(`TNX_DTF_REG_RESULT_PEAK, 69, OKAY);
        expect_read(`TNX_DTF_REG_RESULT_SUBST, 40, OKAY);
        expect_read(`TNX_DTF_REG_RESULT_CLIP, 20, OKAY);
        expect_read(`TNX_DTF_REG_IRQ_STATUS, 32'h1, OKAY);
        read_value(`TNX_DTF_REG_RESULT_CYCLES, data);
        if ((data < 100) || (data > 20000)) fail($sformatf("RESULT_CYCLES %0d", data));
        check_output(job, 2);
        if (!irq) fail("no irq for a done job");
        write_ok(`TNX_DTF_REG_IRQ_ENABLE, 32'h6);
        @(negedge clk);
        if (irq) fail("irq with its enable off");
        write_ok(`TNX_DTF_REG_IRQ_STATUS, 32'h1);

        // Back to back, in submit order
        stage(job);
        submit(resp);
        job.irq_on_done = 0;
        stage(job);
        submit(resp);
        wait_idle(40000);
        expect_read(`TNX_DTF_REG_RESULT_CODE, {16'd4, 16'(`TNX_DTF_END_DONE)}, OKAY);
        expect_read(`TNX_DTF_REG_IRQ_STATUS, 32'h1, OKAY);
        expect_read(`TNX_DTF_REG_JOB_COUNT, 5, OKAY);
        if (starts != 4) fail($sformatf("%0d jobs started, expected 4", starts));
    endtask

    // Random jobs, some queued behind a running one, some aborted
    task automatic test_traffic(input bit aborts);
        job_t        job;
        job_t        first_job;
        logic [ 1:0] resp;
        logic [31:0] data;
        int          number;
        int          checked;
        int          queued;
        int          codes[5];
        bit          pair;

        number  = 0;
        checked = 0;
        queued  = 0;
        codes   = '{default: 0};
        for (int j = 0; j < job_total; j++) begin
            // Without errors, a second job sometimes waits behind the first
            pair = !aborts && (read_err_permille == 0) && (write_err_permille == 0) && chance(30);
            job  = random_job();
            if (pair) begin
                first_job = job;
                stage(first_job);
                submit(resp);
                if (resp != OKAY) fail($sformatf("job %0d refused", number));
                number = number + 1;
                job    = random_job();
                job.out_addr = first_job.out_addr ^ 64'h80_0000_0000;
            end
            stage(job);
            submit(resp);
            if (resp != OKAY) fail($sformatf("job %0d refused", number));
            if (pair && u_regs.waiting) queued = queued + 1;
            if (aborts && chance(40)) begin
                repeat ($urandom_range(3000)) @(negedge clk);
                write_ok(`TNX_DTF_REG_CTRL, 32'h2);
            end
            wait_idle(400000);
            read_value(`TNX_DTF_REG_RESULT_CODE, data);
            if (data[31:16] != 16'(number)) fail($sformatf("result of job %0d, expected %0d", data[31:16], number));
            if (data[2:0] <= 3'd4) codes[data[2:0]] = codes[data[2:0]] + 1;
            if (pair) begin
                check_output(first_job, number - 1);
                checked = checked + 1;
            end
            if (data[2:0] == `TNX_DTF_END_DONE) begin
                check_output(job, number);
                checked = checked + 1;
                expect_read(`TNX_DTF_REG_RESULT_WRITTEN, 32'(job.m), OKAY);
            end else if (data[2:0] == `TNX_DTF_END_WRITE) begin
                expect_read(`TNX_DTF_REG_RESULT_WRITTEN, 32'(okay_entries), OKAY);
            end else if ((data[2:0] != `TNX_DTF_END_READ) && (data[2:0] != `TNX_DTF_END_ABORTED)) begin
                fail($sformatf("job %0d ended with code %0d", number, data[2:0]));
            end
            if ((data[2:0] == `TNX_DTF_END_READ) && (okay_entries != 0)) fail("entries written after a read error");
            okay_entries = 0;
            memory.delete();
            write_ok(`TNX_DTF_REG_IRQ_STATUS, 32'h7);
            number = number + 1;
        end
        $display("figures: %0d jobs in %0d rounds, %0d outputs checked, %0d queued behind another, last ends done %0d aborted %0d read error %0d write error %0d, %0d entry mismatches",
                 number, job_total, checked, queued, codes[1], codes[2], codes[3], codes[4], entry_errors);
        if (checked == 0) fail("no job was checked");
        if (!aborts && (read_err_permille == 0) && (queued == 0)) fail("no job waited behind another");
        if (aborts && (codes[2] == 0)) fail("no job ended aborted");
        if ((read_err_permille != 0) && (codes[3] == 0)) fail("no job ended with a read error");
        if ((write_err_permille != 0) && (codes[4] == 0)) fail("no job ended with a write error");
    endtask

    // Resets at random points of random jobs, each followed by a register
    // access presented in the first cycle after the reset
    task automatic test_reset();
        job_t        job;
        logic [ 1:0] resp;
        logic [31:0] data;
        int          resets;
        resets = 0;
        for (int j = 0; j < job_total; j++) begin
            job = random_job();
            stage(job);
            submit(resp);
            repeat ($urandom_range(4000)) @(negedge clk);
            rst_n = 1'b0;
            repeat (1 + $urandom_range(3)) @(negedge clk);
            s_axil_araddr  = `TNX_DTF_REG_IN_COUNT;
            s_axil_arvalid = 1'b1;
            @(posedge clk);
            #0.2 rst_n = 1'b1;
            resets = resets + 1;
            @(negedge clk);
            if (!s_axil_arready) fail("read address refused in the first cycle after reset");
            @(negedge clk);
            s_axil_arvalid = 1'b0;
            s_axil_rready  = 1'b1;
            while (!s_axil_rvalid) @(negedge clk);
            if ((s_axil_rdata != 32'd2) || (s_axil_rresp != OKAY))
                fail($sformatf("first read after reset: 0x%08h resp %0d", s_axil_rdata, s_axil_rresp));
            @(negedge clk);
            s_axil_rready = 1'b0;
            okay_entries  = 0;
            memory.delete();
            expect_read(`TNX_DTF_REG_STATUS, 0, OKAY);
            expect_read(`TNX_DTF_REG_JOB_COUNT, 0, OKAY);
            expect_read(`TNX_DTF_REG_RESULT_CODE, 0, OKAY);

            // A job after the reset runs to its end
            job = random_job();
            stage(job);
            submit(resp);
            wait_idle(400000);
            expect_read(`TNX_DTF_REG_RESULT_CODE, {16'd0, 16'(`TNX_DTF_END_DONE)}, OKAY);
            check_output(job, 0);
            memory.delete();
            okay_entries = 0;
        end
        $display("figures: %0d resets in mid-job", resets);
    endtask

    // Load rate with memory answering after a fixed latency and no stalls
    task automatic rate_job(input int stride, input int n, input int m, input int latency, output real rate,
                            output int outstanding, output real out_rate);
        job_t        job;
        logic [ 1:0] resp;
        latency_min   = latency;
        latency_max   = latency;
        beats_out_max = 0;
        job = '{in_addr: 64'h01_0000_0000, stride: stride, ring: 0, first: 0, n: n, m: m,
                out_addr: 64'h02_0000_0000, irq_on_done: 0};
        stage(job);
        submit(resp);
        wait_idle(200000);
        rate        = real'(n - 1) / real'(load_last - load_first);
        outstanding = beats_out_max;
        out_rate    = real'(m - 1) / real'(give_last - give_first);
        memory.delete();
    endtask

    task automatic test_rate();
        real rate_short;
        real rate_long;
        real rate_single;
        int  out_short;
        int  out_long;
        int  out_single;
        real write_rate;
        real unused_rate;
        rate_job(8, 2048, 2048, 16, rate_short, out_short, write_rate);
        rate_job(8, 2048, 4, 64, rate_long, out_long, unused_rate);
        rate_job(24, 512, 4, 64, rate_single, out_single, unused_rate);
        $display("figures: stride 8 at latency 16 %0.3f entries/cycle (%0d beats out), at latency 64 %0.3f (%0d out), single beats at latency 64 %0.3f (%0d out), writes %0.3f entries/cycle",
                 rate_short, out_short, rate_long, out_long, rate_single, out_single, write_rate);
        if (rate_short < 0.95) fail($sformatf("stride 8 load at %0.3f entries per cycle", rate_short));
        if ((out_long != 16) || (out_single != 16)) fail("fewer than 16 read beats outstanding at latency 64");
    endtask

    // ------------------------------------------------------------------------
    // Main
    // ------------------------------------------------------------------------
    initial begin
        if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
        if (!$value$plusargs("jobs=%d", job_total)) job_total = 20;
        cycle              = 0;
        errors             = 0;
        aw_seen            = 0;
        w_seen             = 0;
        b_seen             = 0;
        ar_seen            = 0;
        r_seen             = 0;
        starts             = 0;
        ends               = 0;
        entry_errors       = 0;
        okay_entries       = 0;
        stub_number        = 0;
        hold_jobs          = 1'b0;
        arready_percent    = 70;
        rgap_percent       = 20;
        awready_percent    = 70;
        wready_percent     = 70;
        latency_min        = 0;
        latency_max        = 40;
        read_err_permille  = 0;
        write_err_permille = 0;
        take_percent       = 80;
        give_percent       = 80;
        case (test_name)
            "fast": begin
                arready_percent = 100;
                rgap_percent    = 0;
                awready_percent = 100;
                wready_percent  = 100;
                latency_max     = 2;
                take_percent    = 100;
                give_percent    = 100;
            end
            "rate": begin
                arready_percent = 100;
                rgap_percent    = 0;
                awready_percent = 100;
                wready_percent  = 100;
                take_percent    = 100;
                give_percent    = 100;
            end
            "errors": begin
                read_err_permille  = 8;
                write_err_permille = 100;
            end
            default: ;
        endcase

        rst_n = 1'b0;
        repeat (4) @(posedge clk);
        #0.2 rst_n = 1'b1;

        case (test_name)
            "regs":   test_regs();
            "checks": test_checks();
            "queue":  test_queue();
            "rate":   test_rate();
            "reset":  test_reset();
            "abort":  test_traffic(1'b1);
            default:  test_traffic(1'b0);
        endcase

        repeat (10) @(negedge clk);
        if (errors == 0) $display("TEST PASS %s", test_name);
        else $display("TEST FAIL %s errors %0d", test_name, errors);
        $finish;
    end

    // Cycle watchdog
    initial begin
        #(2 * 4_000_000);
        $display("ERROR cycle watchdog expired");
        $display("TEST FAIL %s watchdog", test_name);
        $finish;
    end

endmodule
