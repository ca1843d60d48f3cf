// ============================================================================
// tnx_tb_axi_mem.sv
// AXI4 slave port onto the shared memory model
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_tb_axi_mem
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

    // Left open by benches whose reads are all 16-byte beats
    input  logic [2:0]        s_axi_arsize = SIZE_16_BYTES,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,
    output logic [3:0]        s_axi_rid,
    output logic [127:0]      s_axi_rdata,
    output logic [1:0]        s_axi_rresp,
    output logic              s_axi_rlast
);

    localparam int QUEUE_LIMIT = 8;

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
        bit              held;
    } wresp_t;

    typedef struct {
        request_t        request;
        bit [1:0]        resp;
        bit [255:0]      failed;
        int              sent;
        longint unsigned due;
    } rjob_t;

    request_t        aw_queue [$];
    wburst_t         w_done [$];
    wburst_t         w_open;
    wresp_t          b_queue [$];
    rjob_t           r_queue [$];
    int              r_sending;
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

    function automatic int latency_draw(chan_t channel);
        if (!latency_split)
            return rng_range(port_rng[INDEX], latency_min, latency_max);
        if (channel == CHAN_R)
            return rng_range(port_rng[INDEX], read_latency_min, read_latency_max);
        return rng_range(port_rng[INDEX], write_latency_min, write_latency_max);
    endfunction

    function automatic longint unsigned due_cycle(ref longint unsigned last_due,
                                                  input chan_t channel);
        longint unsigned due;
        due = cycle + 64'(latency_draw(channel));
        if (due < last_due) due = last_due;
        last_due = due;
        return due;
    endfunction

    function automatic bit [3:0] response_id(int mode, bit [3:0] request_id);
        if (mode == ID_ECHO) return request_id;
        if (mode == ID_RANDOM) return 4'(rng_range(id_rng[INDEX], 1, 15));
        return 4'(mode);
    endfunction

    // Bytes of one read beat: the 8 bytes of a single narrow beat, or the
    // 16-byte line that the beat returns
    function automatic bit beat_hit(longint unsigned address, bit [2:0] size, int beat);
        longint unsigned low;
        longint unsigned high;
        if (size == SIZE_8_BYTES) begin
            low  = address;
            high = address + 8;
        end else begin
            low  = (address & ~64'hF) + 64'(16 * beat);
            high = low + 16;
        end
        return (low < read_error_high) && (high > read_error_low);
    endfunction

    // Burst whose beat goes out next, or -1. With reordering on, the oldest
    // due burst of each ID is a candidate, so one ID keeps its order.
    function automatic int read_pick();
        int candidates [$];
        bit seen [16];

        if (r_queue.size() == 0) return -1;
        if (read_order != ORDER_BEAT)
            foreach (r_queue[n])
                if (r_queue[n].sent > 0) return n;
        if (read_order == ORDER_KEEP) return (r_queue[0].due <= cycle) ? 0 : -1;

        foreach (seen[k]) seen[k] = 1'b0;
        foreach (r_queue[n]) begin
            if (!seen[r_queue[n].request.id] && r_queue[n].due <= cycle) candidates.push_back(n);
            seen[r_queue[n].request.id] = 1'b1;
        end
        if (candidates.size() == 0) return -1;
        return candidates[rng_range(port_rng[INDEX], 0, candidates.size() - 1)];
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
            r_sending  = 0;
            b_last_due = 0;
            r_last_due = 0;
            hold_state[INDEX] = HOLD_OFF;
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
                if (write_error_count[INDEX] > 0) begin
                    write_error_count[INDEX]--;
                    if (write_error_count[INDEX] == 0) response.resp = error_resp;
                end
                response.due  = due_cycle(b_last_due, CHAN_B);
                response.held = 1'b0;
                if (hold_state[INDEX] == HOLD_ARMED && response.request.beats == RECORD_BEATS
                    && int'(response.payload.data[0][98:96]) == hold_ctx[INDEX]) begin
                    response.held     = 1'b1;
                    hold_state[INDEX] = HOLD_MARKED;
                end
                b_queue.push_back(response);
            end

            // Write response
            b_free = !s_axi_bvalid;
            if (s_axi_bvalid && s_axi_bready) begin
                response = b_queue.pop_front();
                if (response.held) begin
                    hold_state[INDEX] = HOLD_TAKEN;
                    hold_taken[INDEX] = cycle;
                end
                if (response.resp == RESP_OKAY)
                    foreach (response.payload.data[b])
                        memory_write((response.request.address >> 4) + 64'(b),
                                     response.payload.data[b], response.payload.strobe[b]);
                note_write_burst(INDEX, response.request.id, response.request.address,
                                 response.payload.data.size(),
                                 response.resp, response.payload.data);
                b_free = 1'b1;
            end
            // A held response goes out exactly in its release cycle,
            // without backpressure
            if (b_free && b_queue.size() > 0 && b_queue[0].held) begin
                if (hold_state[INDEX] == HOLD_MARKED && b_queue[0].due <= cycle)
                    hold_state[INDEX] = HOLD_WAITING;
                if (hold_state[INDEX] == HOLD_RELEASED && cycle + 1 >= hold_release[INDEX]) begin
                    s_axi_bvalid <= 1'b1;
                    s_axi_bid    <= response_id(bid_mode, b_queue[0].request.id);
                    s_axi_bresp  <= b_queue[0].resp;
                end else begin
                    s_axi_bvalid <= 1'b0;
                end
            end else if (b_free) begin
                if (b_queue.size() > 0 && b_queue[0].due <= cycle
                    && !rng_percent(port_rng[INDEX], backpressure[CHAN_B])) begin
                    s_axi_bvalid <= 1'b1;
                    s_axi_bid    <= response_id(bid_mode, b_queue[0].request.id);
                    s_axi_bresp  <= b_queue[0].resp;
                end else begin
                    s_axi_bvalid <= 1'b0;
                end
            end

            // Read address
            if (s_axi_arvalid && s_axi_arready) begin
                job.request.id      = s_axi_arid;
                job.request.address = 64'(s_axi_araddr);
                job.request.beats   = int'(s_axi_arlen) + 1;
                job.resp            = error_resp;
                job.failed          = '0;
                job.sent            = 0;
                if (read_error_on)
                    for (int b = 0; b < job.request.beats; b++)
                        job.failed[b] = read_error_beats
                                        ? beat_hit(job.request.address, s_axi_arsize, b)
                                        : window_hit(job.request.address, job.request.beats,
                                                     read_error_low, read_error_high);
                if (job.request.id == LIST_ID && read_error_count[INDEX] > 0) begin
                    read_error_count[INDEX]--;
                    if (read_error_count[INDEX] == 0) job.failed = '1;
                end

                // Reordered reads draw their latency alone
                if (read_order == ORDER_KEEP) begin
                    job.due = due_cycle(r_last_due, CHAN_R);
                end else begin
                    job.due    = cycle + 64'(latency_draw(CHAN_R));
                    r_last_due = job.due;
                end
                r_queue.push_back(job);
                if (show_requests)
                    $display("AR %0d %0d id %0d addr %0h beats %0d resp %0d", INDEX, cycle,
                             job.request.id, job.request.address, job.request.beats,
                             job.failed != '0 ? job.resp : RESP_OKAY);
            end

            // Read data
            r_free = !s_axi_rvalid;
            if (s_axi_rvalid && s_axi_rready) begin
                job = r_queue[r_sending];
                if (s_axi_rresp != RESP_OKAY && errors_fd != 0)
                    $fdisplay(errors_fd, "R %0d %0d %0d %0h %0d", INDEX, cycle, job.request.id,
                              job.request.address + 64'(job.sent) * 16, s_axi_rresp);
                r_queue[r_sending].sent++;
                if (r_queue[r_sending].sent == job.request.beats) r_queue.delete(r_sending);
                r_free = 1'b1;
            end
            if (r_free) begin
                int pick;
                bit open_elsewhere;
                pick           = read_pick();
                open_elsewhere = 1'b0;
                if (pick >= 0 && !rng_percent(port_rng[INDEX], backpressure[CHAN_R])) begin
                    job = r_queue[pick];
                    if (job.sent == 0 && pick > 0) read_overtakes++;
                    foreach (r_queue[n])
                        if (n != pick && r_queue[n].sent > 0) open_elsewhere = 1'b1;
                    if (open_elsewhere) read_interleaves++;
                    r_sending    = pick;
                    s_axi_rvalid <= 1'b1;
                    s_axi_rid    <= response_id(rid_mode, job.request.id);
                    s_axi_rresp  <= job.failed[job.sent] ? job.resp : RESP_OKAY;
                    s_axi_rlast  <= (job.sent == job.request.beats - 1);
                    s_axi_rdata  <= memory_read((job.request.address >> 4) + 64'(job.sent));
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
