// ============================================================================
// tnx_dtf_tb_memory.sv
// AXI4 memory port of the distance-to-fault bench
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_dtf_tb_memory
    import tnx_tb_pkg::*;
#(
    parameter int INDEX  = 0,
    parameter int ADDR_W = 40
) (
    input  logic              clk,
    input  logic              rst_n,

    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [3:0]        s_axi_awid,
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic [7:0]        s_axi_awlen,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    input  logic [127:0]      s_axi_wdata,
    input  logic [15:0]       s_axi_wstrb,
    input  logic              s_axi_wlast,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [3:0]        s_axi_bid,
    output logic [1:0]        s_axi_bresp,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    input  logic [3:0]        s_axi_arid,
    input  logic [ADDR_W-1:0] s_axi_araddr,
    input  logic [7:0]        s_axi_arlen,
    input  logic [2:0]        s_axi_arsize,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,
    output logic [3:0]        s_axi_rid,
    output logic [127:0]      s_axi_rdata,
    output logic [1:0]        s_axi_rresp,
    output logic              s_axi_rlast
);

    localparam int QUEUE_LIMIT = 8;
    localparam int ID_ECHO     = -1;
    localparam int ID_RANDOM   = 16;

    // ------------------------------------------------------------------------
    // Settings of this bench
    // ------------------------------------------------------------------------
    // Reads and writes have their own latency ranges. In beat mode a read
    // error marks only the beats whose bytes touch the window. A response ID
    // is the request's, a fixed value or a random one from 1 to 15.
    int   read_latency_min  = 0;
    int   read_latency_max  = 0;
    int   write_latency_min = 0;
    int   write_latency_max = 0;
    bit   read_error_beats  = 1'b0;
    int   bid_mode          = ID_ECHO;
    int   rid_mode          = ID_ECHO;
    rng_t id_rng;

    // ------------------------------------------------------------------------
    // Transaction queues
    // ------------------------------------------------------------------------
    typedef struct {
        bit [3:0]        id;
        longint unsigned address;
        int              beats;
    } request_t;

    typedef struct {
        bit [127:0] data [$];
        bit [15:0]  strobe [$];
    } wburst_t;

    typedef struct {
        request_t        request;
        wburst_t         payload;
        bit [1:0]        resp;
        longint unsigned due;
    } wresp_t;

    typedef struct {
        request_t        request;
        bit [1:0]        resp [$];
        longint unsigned due;
    } rjob_t;

    request_t        aw_queue [$];
    wburst_t         w_done [$];
    wburst_t         w_open;
    wresp_t          b_queue [$];
    rjob_t           r_queue [$];
    int              r_beat;
    longint unsigned b_last_due;
    longint unsigned r_last_due;
    bit              show_requests;

    initial show_requests = $test$plusargs("axi_requests");

    initial begin
        s_axi_awready = 1'b0;
        s_axi_wready  = 1'b0;
        s_axi_bvalid  = 1'b0;
        s_axi_bid     = '0;
        s_axi_bresp   = '0;
        s_axi_arready = 1'b0;
        s_axi_rvalid  = 1'b0;
        s_axi_rid     = '0;
        s_axi_rdata   = '0;
        s_axi_rresp   = '0;
        s_axi_rlast   = 1'b0;
    end

    function automatic void seed_ids(longint unsigned seed);
        id_rng = rng_seed(seed, 48 + INDEX);
    endfunction

    function automatic longint unsigned due_cycle(ref longint unsigned last_due, input int low,
                                                  input int high);
        longint unsigned due;
        due = cycle + 64'(rng_range(port_rng[INDEX], low, high));
        if (due < last_due) due = last_due;
        last_due = due;
        return due;
    endfunction

    function automatic bit [3:0] response_id(int mode, bit [3:0] request_id);
        if (mode == ID_ECHO) return request_id;
        if (mode == ID_RANDOM) return 4'(rng_range(id_rng, 1, 15));
        return 4'(mode);
    endfunction

    // Bytes of one beat: an 8-byte single beat, or the 16-byte line of beat n
    function automatic bit beat_hit(longint unsigned address, bit [2:0] size, int beat);
        longint unsigned low;
        longint unsigned high;
        if (size == 3'd3) begin
            low  = address;
            high = address + 8;
        end else begin
            low  = (address & ~64'hF) + 64'(16 * beat);
            high = low + 16;
        end
        return (low < read_error_high) && (high > read_error_low);
    endfunction

    // ------------------------------------------------------------------------
    // Port process
    // ------------------------------------------------------------------------
    // Handshakes are taken from the values seen at the edge, and the new
    // outputs for the following cycle are scheduled with nonblocking writes.
    always @(posedge clk) begin
        request_t request;
        wresp_t   response;
        rjob_t    job;
        bit       b_free;
        bit       r_free;

        if (!rst_n) begin
            aw_queue.delete();
            w_done.delete();
            w_open.data.delete();
            w_open.strobe.delete();
            b_queue.delete();
            r_queue.delete();
            r_beat     = 0;
            b_last_due = 0;
            r_last_due = 0;
            s_axi_awready <= 1'b0;
            s_axi_wready  <= 1'b0;
            s_axi_bvalid  <= 1'b0;
            s_axi_arready <= 1'b0;
            s_axi_rvalid  <= 1'b0;
            s_axi_rlast   <= 1'b0;
        end else begin

            // Write address
            if (s_axi_awvalid && s_axi_awready) begin
                request.id      = s_axi_awid;
                request.address = 64'(s_axi_awaddr);
                request.beats   = int'(s_axi_awlen) + 1;
                aw_queue.push_back(request);
                if (show_requests)
                    $display("AW %0d %0d id %0d addr %0h beats %0d", INDEX, cycle, request.id,
                             request.address, request.beats);
            end

            // Write data, which may lead its address
            if (s_axi_wvalid && s_axi_wready) begin
                w_open.data.push_back(s_axi_wdata);
                w_open.strobe.push_back(s_axi_wstrb);
                if (s_axi_wlast) begin
                    w_done.push_back(w_open);
                    w_open.data.delete();
                    w_open.strobe.delete();
                end
            end

            // Pair addresses with data
            while (aw_queue.size() > 0 && w_done.size() > 0) begin
                response.request = aw_queue.pop_front();
                response.payload = w_done.pop_front();
                response.resp    = RESP_OKAY;
                if (write_error_on && window_hit(response.request.address, response.request.beats,
                                                 write_error_low, write_error_high))
                    response.resp = error_resp;
                response.due = due_cycle(b_last_due, write_latency_min, write_latency_max);
                b_queue.push_back(response);
            end

            // Write response
            b_free = !s_axi_bvalid;
            if (s_axi_bvalid && s_axi_bready) begin
                response = b_queue.pop_front();
                if (response.resp == RESP_OKAY)
                    foreach (response.payload.data[b])
                        memory_write((response.request.address >> 4) + 64'(b),
                                     response.payload.data[b], response.payload.strobe[b]);
                b_free = 1'b1;
            end
            if (b_free) begin
                if (b_queue.size() > 0 && b_queue[0].due <= cycle
                    && !rng_percent(port_rng[INDEX], backpressure[CHAN_B])) begin
                    s_axi_bvalid <= 1'b1;
                    s_axi_bid    <= response_id(bid_mode, b_queue[0].request.id);
                    s_axi_bresp  <= b_queue[0].resp;
                end else begin
                    s_axi_bvalid <= 1'b0;
                end
            end

            // Read address, with the response of every beat fixed here
            if (s_axi_arvalid && s_axi_arready) begin
                job.request.id      = s_axi_arid;
                job.request.address = 64'(s_axi_araddr);
                job.request.beats   = int'(s_axi_arlen) + 1;
                job.resp.delete();
                for (int beat = 0; beat < job.request.beats; beat++) begin
                    if (!read_error_on)
                        job.resp.push_back(RESP_OKAY);
                    else if (read_error_beats)
                        job.resp.push_back(beat_hit(job.request.address, s_axi_arsize, beat)
                                           ? error_resp : RESP_OKAY);
                    else
                        job.resp.push_back(window_hit(job.request.address, job.request.beats,
                                                      read_error_low, read_error_high)
                                           ? error_resp : RESP_OKAY);
                end
                job.due = due_cycle(r_last_due, read_latency_min, read_latency_max);
                r_queue.push_back(job);
                if (show_requests)
                    $display("AR %0d %0d id %0d addr %0h beats %0d", INDEX, cycle,
                             job.request.id, job.request.address, job.request.beats);
            end

            // Read data
            r_free = !s_axi_rvalid;
            if (s_axi_rvalid && s_axi_rready) begin
                r_beat++;
                if (r_beat == r_queue[0].request.beats) begin
                    void'(r_queue.pop_front());
                    r_beat = 0;
                end
                r_free = 1'b1;
            end
            if (r_free) begin
                if (r_queue.size() > 0 && r_queue[0].due <= cycle
                    && !rng_percent(port_rng[INDEX], backpressure[CHAN_R])) begin
                    s_axi_rvalid <= 1'b1;
                    s_axi_rid    <= response_id(rid_mode, r_queue[0].request.id);
                    s_axi_rresp  <= r_queue[0].resp[r_beat];
                    s_axi_rlast  <= (r_beat == r_queue[0].request.beats - 1);
                    s_axi_rdata  <= memory_read((r_queue[0].request.address >> 4) + 64'(r_beat));
                end else begin
                    s_axi_rvalid <= 1'b0;
                    s_axi_rlast  <= 1'b0;
                end
            end

            // Ready for the next cycle
            s_axi_awready <= !(cycle + 1 >= awstall_from && cycle + 1 < awstall_until)
                             && aw_queue.size() < QUEUE_LIMIT
                             && !rng_percent(port_rng[INDEX], backpressure[CHAN_AW]);
            s_axi_wready  <= !rng_percent(port_rng[INDEX], backpressure[CHAN_W]);
            s_axi_arready <= r_queue.size() < QUEUE_LIMIT
                             && !rng_percent(port_rng[INDEX], backpressure[CHAN_AR]);
        end
    end

endmodule
