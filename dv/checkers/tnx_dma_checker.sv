// ============================================================================
// tnx_dma_checker.sv
// AXI4 master, ring and credit assertions
// ============================================================================

`include "tnx_defs.vh"

module tnx_dma_checker #(
    parameter AXI_ADDR_W = 40
) (
    input wire                                clk,
    input wire                                rst_n,

    // AXI4 master
    input wire                                m_axi_awvalid,
    input wire                                m_axi_awready,
    input wire [                       3:0]   m_axi_awid,
    input wire [            AXI_ADDR_W-1:0]   m_axi_awaddr,
    input wire [                       7:0]   m_axi_awlen,
    input wire [                       2:0]   m_axi_awsize,
    input wire [                       1:0]   m_axi_awburst,
    input wire                                m_axi_wvalid,
    input wire                                m_axi_wready,
    input wire [                     127:0]   m_axi_wdata,
    input wire [                      15:0]   m_axi_wstrb,
    input wire                                m_axi_wlast,
    input wire                                m_axi_bvalid,
    input wire                                m_axi_bready,
    input wire                                m_axi_arvalid,
    input wire                                m_axi_arready,
    input wire [                       3:0]   m_axi_arid,
    input wire [            AXI_ADDR_W-1:0]   m_axi_araddr,
    input wire [                       7:0]   m_axi_arlen,
    input wire [                       2:0]   m_axi_arsize,
    input wire [                       1:0]   m_axi_arburst,
    input wire                                m_axi_rvalid,
    input wire                                m_axi_rready,
    input wire [                       3:0]   m_axi_rid,
    input wire                                m_axi_rlast,

    // Records
    input wire                                s_db_valid,
    input wire                                s_db_ready,
    input wire [              `TNX_PT_W-1:0]  s_db_point,

    // Rings and credits
    input wire [`TNX_CTX_N*`TNX_RSIZE_W-1:0]  i_ring_size_log2,
    input wire [`TNX_CTX_N*`TNX_HEAD_W-1:0]   i_ring_tail,
    input wire [             `TNX_CTX_N-1:0]  i_ring_reset,
    input wire [`TNX_CTX_N*`TNX_HEAD_W-1:0]   o_ring_head,
    input wire [             `TNX_CTX_N-1:0]  o_ring_halted,
    input wire [             `TNX_CTX_N-1:0]  o_ring_credit,
    input wire [             `TNX_CTX_N-1:0]  o_ctx_inflight,
    input wire                                i_ring_take_valid,
    input wire [             `TNX_CTX_W-1:0]  i_ring_take_ctx,
    input wire                                i_ring_return_valid,
    input wire [             `TNX_CTX_W-1:0]  i_ring_return_ctx,
    input wire                                o_credit_return,
    input wire                                o_rec_done_valid,
    input wire [             `TNX_CTX_W-1:0]  o_rec_done_ctx,
    input wire                                o_rec_done_err,

    // Reads
    input wire                                s_list_req_valid,
    input wire                                s_list_req_ready,
    input wire [             `TNX_CTX_W-1:0]  s_list_req_ctx,
    input wire [            AXI_ADDR_W-1:0]   s_list_req_addr,
    input wire                                m_list_rsp_valid,
    input wire                                s_cal_req_valid,
    input wire                                s_cal_req_ready,
    input wire [            AXI_ADDR_W-1:0]   s_cal_req_addr,
    input wire [                      15:0]   s_cal_req_beats,
    input wire                                m_cal_rd_valid,
    input wire                                m_cal_rd_ready,
    input wire [                     127:0]   m_cal_rd_data,
    input wire                                m_cal_rd_last,
    input wire                                m_cal_rd_err,
    input wire                                s_lim_req_valid,
    input wire                                s_lim_req_ready,
    input wire [            AXI_ADDR_W-1:0]   s_lim_req_addr,
    input wire [                      15:0]   s_lim_req_beats,
    input wire                                m_lim_rd_valid,
    input wire                                m_lim_rd_ready,
    input wire [                     127:0]   m_lim_rd_data,
    input wire                                m_lim_rd_last,
    input wire                                m_lim_rd_err,

    // Internal
    input wire                                discard_valid,
    input wire [             `TNX_CTX_W-1:0]  discard_ctx,
    input wire                                wfifo_push,
    input wire                                wfifo_ready,
    input wire [                       3:0]   used_slots,
    input wire                                r_pop,
    input wire                                r_routed,
    input wire                                list_tag_valid,
    input wire [           `TNX_CTX_N*5-1:0]  inflight_count
);

    localparam CN = `TNX_CTX_N;
    localparam HW = `TNX_HEAD_W;
    localparam SW = `TNX_RSIZE_W;
    localparam CW = `TNX_CTX_W;

    // Quiet cycles within which a record or credit leaves
    localparam PROGRESS_LIMIT = 24;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // ------------------------------------------------------------------------
    // Nothing moves during reset
    // ------------------------------------------------------------------------
    a_reset_quiet: assert property (disable iff (1'b0)
        !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
                && !m_axi_bready && !m_axi_rready && !s_db_ready
                && !s_list_req_ready && !s_cal_req_ready && !s_lim_req_ready
                && !m_list_rsp_valid && !m_cal_rd_valid && !m_lim_rd_valid
                && !o_credit_return && !o_rec_done_valid && (o_ring_credit == '0)
                && (o_ctx_inflight == '0));

    // ------------------------------------------------------------------------
    // Write address channel
    // ------------------------------------------------------------------------
    a_aw_hold: assert property (
        m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr));

    a_aw_fields: assert property (
        m_axi_awvalid |-> (m_axi_awid == 4'd0) && (m_axi_awlen == 8'd3)
                       && (m_axi_awsize == 3'd4) && (m_axi_awburst == 2'b01)
                       && (m_axi_awaddr[5:0] == 6'd0));

    // ------------------------------------------------------------------------
    // Write data channel
    // ------------------------------------------------------------------------
    logic [1:0] w_beat;
    int         aw_count;
    int         wlast_count;
    int         b_count;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            w_beat      <= '0;
            aw_count    <= 0;
            wlast_count <= 0;
            b_count     <= 0;
        end else begin
            if (m_axi_wvalid && m_axi_wready) w_beat <= w_beat + 1'b1;
            if (m_axi_awvalid && m_axi_awready) aw_count <= aw_count + 1;
            if (m_axi_wvalid && m_axi_wready && m_axi_wlast) wlast_count <= wlast_count + 1;
            if (m_axi_bvalid && m_axi_bready) b_count <= b_count + 1;
        end
    end

    a_w_hold: assert property (
        m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast));

    a_w_last: assert property (m_axi_wvalid |-> (m_axi_wlast == (w_beat == 2'd3)));

    a_w_strobe: assert property (m_axi_wvalid |-> (m_axi_wstrb == 16'hFFFF));

    a_w_after_aw: assert property (m_axi_wvalid |-> (aw_count > wlast_count));

    // ------------------------------------------------------------------------
    // Write responses
    // ------------------------------------------------------------------------
    a_outstanding: assert property ((aw_count - b_count) <= 4);

    a_b_expected: assert property (m_axi_bvalid && m_axi_bready |-> (wlast_count > b_count));

    a_b_ready: assert property ((aw_count != b_count) |-> m_axi_bready);

    // ------------------------------------------------------------------------
    // Read address channel
    // ------------------------------------------------------------------------
    a_ar_hold: assert property (
        m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr)
                                         && $stable(m_axi_arlen) && $stable(m_axi_arid));

    a_ar_fields: assert property (
        m_axi_arvalid |-> (m_axi_arsize == 3'd4) && (m_axi_arburst == 2'b01)
                       && (m_axi_arlen <= 8'd15) && (m_axi_arid >= 4'd1) && (m_axi_arid <= 4'd3));

    a_ar_list_single: assert property (m_axi_arvalid && (m_axi_arid == 4'd1) |-> (m_axi_arlen == 8'd0));

    a_ar_page: assert property (
        m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen}) <= 9'd255);

    a_ar_load_aligned: assert property (
        m_axi_arvalid && (m_axi_arid != 4'd1) |-> (m_axi_araddr[3:0] == 4'd0));

    // ------------------------------------------------------------------------
    // Read clients
    // ------------------------------------------------------------------------
    int cal_left;
    int lim_left;
    int list_pending;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            cal_left     <= 0;
            lim_left     <= 0;
            list_pending <= 0;
        end else begin
            if (s_cal_req_valid && s_cal_req_ready) cal_left <= int'(s_cal_req_beats);
            else if (m_cal_rd_valid && m_cal_rd_ready) cal_left <= cal_left - 1;
            if (s_lim_req_valid && s_lim_req_ready) lim_left <= int'(s_lim_req_beats);
            else if (m_lim_rd_valid && m_lim_rd_ready) lim_left <= lim_left - 1;
            list_pending <= list_pending + int'(s_list_req_valid && s_list_req_ready)
                          - int'(m_list_rsp_valid);
        end
    end

    a_cal_req: assert property (s_cal_req_valid |-> (s_cal_req_beats != 16'd0));
    a_lim_req: assert property (s_lim_req_valid |-> (s_lim_req_beats != 16'd0));

    a_cal_last: assert property (m_cal_rd_valid |-> (cal_left > 0) && (m_cal_rd_last == (cal_left == 1)));
    a_lim_last: assert property (m_lim_rd_valid |-> (lim_left > 0) && (m_lim_rd_last == (lim_left == 1)));

    a_cal_hold: assert property (
        m_cal_rd_valid && !m_cal_rd_ready |=> m_cal_rd_valid && $stable(m_cal_rd_data)
                                           && $stable(m_cal_rd_err) && $stable(m_cal_rd_last));
    a_lim_hold: assert property (
        m_lim_rd_valid && !m_lim_rd_ready |=> m_lim_rd_valid && $stable(m_lim_rd_data)
                                           && $stable(m_lim_rd_err) && $stable(m_lim_rd_last));

    a_list_rsp: assert property (m_list_rsp_valid |-> (list_pending > 0));

    a_list_tag: assert property (m_list_rsp_valid |-> list_tag_valid);

    // A beat accepted while its ID has a burst open from an AR handshake is
    // routed to its client, and every other beat is dropped. The flags follow
    // the beats through the read data FIFO in order.
    int open_bursts[4];
    bit keep_flags[$];

    always @(posedge clk) begin
        bit keep;
        int id;

        if (!rst_n) begin
            for (int i = 0; i < 4; i++) open_bursts[i] = 0;
            keep_flags.delete();
        end else begin
            if (r_pop) begin
                keep = (keep_flags.size() != 0) && keep_flags.pop_front();
                a_r_routed: assert (r_routed == keep)
                else if (keep) $error("read beat of an open burst dropped");
                else $error("read beat of no open burst routed");
            end

            if (m_axi_rvalid && m_axi_rready) begin
                id   = int'(m_axi_rid);
                keep = (id >= 1) && (id <= 3) && (open_bursts[id&3] > 0);
                keep_flags.push_back(keep);
                if (keep && ((id == 1) || m_axi_rlast)) open_bursts[id&3] = open_bursts[id&3] - 1;
            end

            if (m_axi_arvalid && m_axi_arready) begin
                open_bursts[int'(m_axi_arid)&3] = open_bursts[int'(m_axi_arid)&3] + 1;
            end
        end
    end

    // Client obligations
    a_list_req_hold: assert property (
        s_list_req_valid && !s_list_req_ready |=> s_list_req_valid && $stable(s_list_req_addr)
                                               && $stable(s_list_req_ctx));
    a_cal_req_hold: assert property (
        s_cal_req_valid && !s_cal_req_ready |=> s_cal_req_valid && $stable(s_cal_req_addr)
                                             && $stable(s_cal_req_beats));
    a_lim_req_hold: assert property (
        s_lim_req_valid && !s_lim_req_ready |=> s_lim_req_valid && $stable(s_lim_req_addr)
                                             && $stable(s_lim_req_beats));
    a_db_hold: assert property (
        s_db_valid && !s_db_ready |=> s_db_valid && $stable(s_db_point));

    // ------------------------------------------------------------------------
    // Record buffer
    // ------------------------------------------------------------------------
    int records_held;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            records_held <= 0;
        end else begin
            records_held <= records_held + int'(s_db_valid && s_db_ready) - int'(o_credit_return);
        end
    end

    a_records_held: assert property ((records_held >= 0) && (records_held <= 8));

    // A pipeline credit goes back only for a record that still holds one
    a_return_owed: assert property (o_credit_return |-> (records_held > 0));

    a_wfifo_room: assert property (wfifo_push |-> wfifo_ready);

    a_slots: assert property (used_slots <= 4'd8);

    // ------------------------------------------------------------------------
    // Record order and sequence numbers
    // ------------------------------------------------------------------------
    // Each context's records are numbered in arrival order, and the point
    // index of the last 16 arrivals is kept to match the header that leaves.
    logic [`TNX_POINTS_W-1:0] point_index [CN][16];
    logic [             31:0] arrived     [CN];
    logic [             31:0] next_out    [CN];
    logic [           CW-1:0] in_ctx;
    logic                     header;
    logic [           CW-1:0] out_ctx;
    logic [             31:0] out_seq;
    logic [`TNX_POINTS_W-1:0] out_index;

    assign in_ctx    = s_db_point[`TNX_PT_CTX];
    assign header    = m_axi_wvalid && m_axi_wready && (w_beat == 2'd0);
    assign out_ctx   = m_axi_wdata[`TNX_RH_CTX];
    assign out_seq   = 32'(m_axi_wdata[`TNX_RH_SEQ]);
    assign out_index = m_axi_wdata[`TNX_RH_INDEX];

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            for (int c = 0; c < CN; c++) begin
                arrived[c]  <= '0;
                next_out[c] <= '0;
            end
        end else begin
            if (s_db_valid && s_db_ready) begin
                point_index[in_ctx][arrived[in_ctx][3:0]] <= s_db_point[`TNX_PT_INDEX];
                arrived[in_ctx] <= arrived[in_ctx] + 1'b1;
            end
            if (header) next_out[out_ctx] <= out_seq + 1'b1;
        end
    end

    // A record leaves after the earlier ones of its context and only once
    a_record_order: assert property (
        header |-> (out_seq >= next_out[out_ctx]) && (out_seq < arrived[out_ctx]));

    // Its number is its place among the context's arrivals, so none is skipped or reused
    a_record_seq: assert property (header |-> (out_index == point_index[out_ctx][out_seq[3:0]]));

    // ------------------------------------------------------------------------
    // Drain: quiet cycles with a ready slave and no new point
    // ------------------------------------------------------------------------
    logic             db_held;
    logic             b_owed;
    logic             quiet;
    logic             work;
    logic             moved;
    logic [CN*HW-1:0] tail_last;
    int               stall_count;
    int               empty_count;
    logic [   CN-1:0] pending_zero;

    assign b_owed = (aw_count > b_count) && (wlast_count > b_count);
    assign quiet  = !i_ring_take_valid && !i_ring_return_valid && (i_ring_reset == '0)
                 && (i_ring_tail == tail_last) && !(s_db_valid && !db_held)
                 && !(m_axi_awvalid && !m_axi_awready) && !(m_axi_wvalid && !m_axi_wready)
                 && !(b_owed && !m_axi_bvalid);
    assign work   = db_held || (records_held != 0) || !(&pending_zero);
    assign moved  = (s_db_valid && s_db_ready) || o_rec_done_valid || discard_valid || o_credit_return;

    always_ff @(posedge clk) begin
        db_held   <= rst_n && s_db_valid && !s_db_ready;
        tail_last <= i_ring_tail;
        if (!rst_n || !quiet || !work || moved) begin
            stall_count <= 0;
        end else if (stall_count < PROGRESS_LIMIT) begin
            stall_count <= stall_count + 1;
        end
        if (!rst_n || !quiet || work) begin
            empty_count <= 0;
        end else if (empty_count < 2) begin
            empty_count <= empty_count + 1;
        end
    end

    // While nothing new comes in, a record or a credit leaves at least every
    // PROGRESS_LIMIT cycles until none is inside
    a_drain_progress: assert property (stall_count < PROGRESS_LIMIT);

    // ------------------------------------------------------------------------
    // Rings and credits, per context
    // ------------------------------------------------------------------------
    genvar g;
    generate
        for (g = 0; g < CN; g = g + 1) begin : g_ctx
            logic [HW-1:0] head;
            logic [HW-1:0] tail;
            logic [HW-1:0] mask;
            logic [HW-1:0] occupancy;
            int            inflight;
            logic          ok_done;
            logic          err_done;

            assign head      = o_ring_head[g*HW+:HW];
            assign tail      = i_ring_tail[g*HW+:HW];
            assign mask      = HW'((32'd1 << i_ring_size_log2[g*SW+:SW]) - 1);
            assign occupancy = (head - tail) & mask;
            assign ok_done   = o_rec_done_valid && (o_rec_done_ctx == g) && !o_rec_done_err;
            assign err_done  = o_rec_done_valid && (o_rec_done_ctx == g) && o_rec_done_err;

            always_ff @(posedge clk) begin
                if (!rst_n) begin
                    inflight <= 0;
                end else begin
                    inflight <= inflight
                              + int'(i_ring_take_valid && (i_ring_take_ctx == g))
                              - int'(i_ring_return_valid && (i_ring_return_ctx == g))
                              - int'(discard_valid && (discard_ctx == g))
                              - int'(o_rec_done_valid && (o_rec_done_ctx == g));
                end
            end

            logic [HW-1:0] head_last;
            logic          ok_done_last;
            logic          err_done_last;
            logic          reset_last;
            logic          halted_last;
            int            inflight_last;
            int            settle;
            logic [HW-1:0] room;

            always_ff @(posedge clk) begin
                head_last     <= head;
                ok_done_last  <= ok_done && !o_ring_halted[g];
                err_done_last <= err_done;
                reset_last    <= i_ring_reset[g] || !rst_n;
                halted_last   <= o_ring_halted[g];
                inflight_last <= inflight;
                settle        <= (!rst_n || i_ring_reset[g]) ? 6 : (settle > 0) ? settle - 1 : 0;
            end

            assign room = (tail + ~head) & mask;

            // The head moves only by one, only after an OKAY and only while running
            a_head_move: assert property (
                (head != head_last) |->
                    (reset_last && (head == '0))
                    || (ok_done_last && (head == ((head_last + 1'b1) & mask))));

            a_halt_rise: assert property (o_ring_halted[g] && !halted_last |-> err_done_last);

            a_inflight_bounds: assert property ((inflight >= 0) && (inflight <= 15));

            // Responses leave the flag one cycle after they leave this count
            a_inflight_set: assert property ((inflight != 0) |-> o_ctx_inflight[g]);

            a_inflight_clear: assert property (
                (inflight == 0) && (inflight_last == 0) |-> !o_ctx_inflight[g]);

            a_credit_halted: assert property (o_ring_halted[g] |-> !o_ring_credit[g]);

            // A credit is never offered beyond the room left by the points in
            // flight, counted with the head as it stands. Size and tail settle
            // for a few cycles after a restart of an idle ring. The restart
            // cycle itself is left out, because settle is armed from the
            // pulse one cycle late while the head and the registered credit
            // still belong to the old ring.
            a_credit_room: assert property (
                o_ring_credit[g] && (settle == 0) && !i_ring_reset[g] |-> (int'(room) > inflight));

            // Records handed over and not yet discarded or answered
            int            pending;
            logic          discard_hit;
            logic          done_hit;
            logic          done_hit_last;
            logic          run_last;
            logic [HW-1:0] room_last;

            assign discard_hit     = discard_valid && (discard_ctx == g);
            assign done_hit        = o_rec_done_valid && (o_rec_done_ctx == g);
            assign pending_zero[g] = (pending == 0);

            always_ff @(posedge clk) begin
                if (!rst_n) begin
                    pending       <= 0;
                    done_hit_last <= 1'b0;
                end else begin
                    pending       <= pending + int'(s_db_valid && s_db_ready && (in_ctx == g))
                                   - int'(discard_hit) - int'(done_hit);
                    done_hit_last <= done_hit;
                end
                run_last  <= rst_n && !i_ring_reset[g] && !o_ring_halted[g] && (settle == 0);
                room_last <= room;
            end

            // Each record retires its ring credit once
            a_retire_owed: assert property ((int'(discard_hit) + int'(done_hit)) <= pending);

            // The credit unit counts exactly the points in flight, and an answer
            // leaves its count one cycle after it leaves this one
            a_count_exact: assert property (
                int'(inflight_count[g*5+:5]) == inflight + int'(done_hit_last));

            // A ring with room gets its credit whatever the other rings hold.
            // Room that the tail or a restart takes away is withheld from the
            // cycle the new tail shows, room it adds is offered a cycle later.
            // This holds also for a tail written onto the slot past the head
            // in the cycle the head moves there, which empties the ring.
            a_credit_own: assert property (
                run_last && !o_ring_halted[g] && !i_ring_reset[g]
                && (int'(room_last) > inflight + int'(done_hit_last)) && (int'(room) > inflight)
                |-> o_ring_credit[g]);

            // Tail writes that met the head on the slot it moved to, for the run's log
            int meets;

            initial meets = 0;

            always @(posedge clk) begin
                if (run_last && ok_done_last && (head != head_last) && (tail == head)
                    && (tail != tail_last[g*HW+:HW])) begin
                    meets <= meets + 1;
                    if (meets < 4)
                        $display("tnx_dma_checker: ctx %0d, tail write landed on the slot the head moved to at %0t",
                                 g, $time);
                end
            end

            final begin
                if (meets > 0)
                    $display("tnx_dma_checker: ctx %0d, %0d tail writes landed on the slot the head moved to", g, meets);
            end

            // Two quiet cycles after the last record left, every ring with room has credit
            a_drain_offer: assert property (
                quiet && !work && (empty_count >= 2)
                |-> (o_ring_credit[g] == (!o_ring_halted[g] && (int'(room) > inflight))));

            a_take_credit: assert property (
                i_ring_take_valid && (i_ring_take_ctx == g) |-> o_ring_credit[g]);

            // Tail written back onto slots that points in flight hold
            // Such a write counts records that were never written as read, so
            // the occupancy from head and tail is not the ring's content
            // until the head has caught up with the tail again.
            logic tail_overrun;
            logic overfull;
            logic overfull_by_tail;

            assign overfull         = (int'(occupancy) + inflight) > int'(mask);
            assign overfull_by_tail = tail_overrun || (overfull && (tail != tail_last[g*HW+:HW]));

            always_ff @(posedge clk) begin
                if (!rst_n || i_ring_reset[g] || !overfull) begin
                    tail_overrun <= 1'b0;
                end else if (tail != tail_last[g*HW+:HW]) begin
                    tail_overrun <= 1'b1;
                end
            end

            // The ring never holds more than size - 1 records with those in flight
            a_no_overflow: assert property (
                !o_ring_halted[g] && !overfull_by_tail |-> !overfull);
        end
    endgenerate

endmodule

bind tnx_dma tnx_dma_checker #(
    .AXI_ADDR_W (AXI_ADDR_W)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rlast         (m_axi_rlast),
    .s_db_valid          (s_db_valid),
    .s_db_ready          (s_db_ready),
    .s_db_point          (s_db_point),
    .i_ring_size_log2    (i_ring_size_log2),
    .i_ring_tail         (i_ring_tail),
    .i_ring_reset        (i_ring_reset),
    .o_ring_head         (o_ring_head),
    .o_ring_halted       (o_ring_halted),
    .o_ring_credit       (o_ring_credit),
    .o_ctx_inflight      (o_ctx_inflight),
    .i_ring_take_valid   (i_ring_take_valid),
    .i_ring_take_ctx     (i_ring_take_ctx),
    .i_ring_return_valid (i_ring_return_valid),
    .i_ring_return_ctx   (i_ring_return_ctx),
    .o_credit_return     (o_credit_return),
    .o_rec_done_valid    (o_rec_done_valid),
    .o_rec_done_ctx      (o_rec_done_ctx),
    .o_rec_done_err      (o_rec_done_err),
    .s_list_req_valid    (s_list_req_valid),
    .s_list_req_ready    (s_list_req_ready),
    .s_list_req_ctx      (s_list_req_ctx),
    .s_list_req_addr     (s_list_req_addr),
    .m_list_rsp_valid    (m_list_rsp_valid),
    .s_cal_req_valid     (s_cal_req_valid),
    .s_cal_req_ready     (s_cal_req_ready),
    .s_cal_req_addr      (s_cal_req_addr),
    .s_cal_req_beats     (s_cal_req_beats),
    .m_cal_rd_valid      (m_cal_rd_valid),
    .m_cal_rd_ready      (m_cal_rd_ready),
    .m_cal_rd_data       (m_cal_rd_data),
    .m_cal_rd_last       (m_cal_rd_last),
    .m_cal_rd_err        (m_cal_rd_err),
    .s_lim_req_valid     (s_lim_req_valid),
    .s_lim_req_ready     (s_lim_req_ready),
    .s_lim_req_addr      (s_lim_req_addr),
    .s_lim_req_beats     (s_lim_req_beats),
    .m_lim_rd_valid      (m_lim_rd_valid),
    .m_lim_rd_ready      (m_lim_rd_ready),
    .m_lim_rd_data       (m_lim_rd_data),
    .m_lim_rd_last       (m_lim_rd_last),
    .m_lim_rd_err        (m_lim_rd_err),
    .discard_valid       (u_writer.o_discard_valid),
    .discard_ctx         (u_writer.o_discard_ctx),
    .wfifo_push          (u_writer.read_pending_reg),
    .wfifo_ready         (u_writer.wfifo_ready),
    .used_slots          (u_writer.used_reg),
    .r_pop               (u_reader.r_pop),
    .r_routed            (u_reader.list_hit || u_reader.cal_hit || u_reader.lim_hit),
    .list_tag_valid      (u_reader.tag_valid),
    .inflight_count      ({u_credit.g_ctx[7].inflight_reg, u_credit.g_ctx[6].inflight_reg,
                           u_credit.g_ctx[5].inflight_reg, u_credit.g_ctx[4].inflight_reg,
                           u_credit.g_ctx[3].inflight_reg, u_credit.g_ctx[2].inflight_reg,
                           u_credit.g_ctx[1].inflight_reg, u_credit.g_ctx[0].inflight_reg})
);
