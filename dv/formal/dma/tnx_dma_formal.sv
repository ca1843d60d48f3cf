// ============================================================================
// tnx_dma_formal.sv
// Result rings and credits, formal harness
// ============================================================================

`include "tnx_defs.vh"

module tnx_dma_formal #(
    parameter PIPE_CREDITS = 5,
    parameter REC_SLOTS    = 4,
    parameter PROGRESS_LIMIT = 24,
    parameter SIZE_MIN     = 2,
    parameter SIZE_MAX     = 5,
    parameter SIZE_BACK    = 4
) (
    input wire clk,

    // Free choices of the environment
    input wire                                take_in,
    input wire [             `TNX_CTX_W-1:0]  take_ctx_in,
    input wire                                withdraw_in,
    input wire [             `TNX_CTX_W-1:0]  withdraw_ctx_in,
    input wire                                db_in,
    input wire [             `TNX_CTX_W-1:0]  db_ctx_in,
    input wire                                awready_in,
    input wire                                wready_in,
    input wire                                bvalid_in,
    input wire                                berr_in,
    input wire [`TNX_CTX_N*`TNX_HEAD_W-1:0]   tail_step_in,
    input wire [             `TNX_CTX_N-1:0]  tail_back_in,
    input wire [             `TNX_CTX_N-1:0]  restart_in,
    input wire [`TNX_CTX_N*`TNX_RSIZE_W-1:0]  size_in,
    input wire                                stop_in
);

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam CN      = `TNX_CTX_N;
    localparam CW      = `TNX_CTX_W;
    localparam HW      = `TNX_HEAD_W;
    localparam SW      = `TNX_RSIZE_W;
    localparam QW      = `TNX_SEQ_W;
    localparam ADDR_W  = 16;
    localparam COUNT_W = 5;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg       rst_n = 1'b0;
    reg [1:0] age_reg = 2'd0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
        if (rst_n && (age_reg != 2'd3)) begin
            age_reg <= age_reg + 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Drain: after stop no new point, a ready slave and frozen rings
    // ------------------------------------------------------------------------
    reg stop_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            stop_reg <= 1'b0;
        end else if (stop_in) begin
            stop_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Device under proof
    // ------------------------------------------------------------------------
    wire                      db_valid;
    wire                      db_ready;
    reg  [   `TNX_PT_W-1:0]   db_point;
    wire [      CN*HW-1:0]    ring_head;
    wire [         CN-1:0]    ring_halted;
    wire [         CN-1:0]    ring_credit;
    wire [         CN-1:0]    ctx_inflight;
    wire [      CN*HW-1:0]    ring_tail;
    wire [      CN*SW-1:0]    ring_size;
    wire [         CN-1:0]    ring_reset;
    wire                      take;
    wire [         CW-1:0]    take_ctx;
    wire                      withdraw;
    wire                      credit_return;
    wire                      done_valid;
    wire [         CW-1:0]    done_ctx;

    wire                      awvalid;
    wire                      awready;
    wire                      wvalid;
    wire                      wready;
    wire [          127:0]    wdata;
    wire                      wlast;
    wire                      bvalid;
    wire                      bready;

    // The order proof answers every write with OKAY, so no record is discarded
`ifdef ORDER
    wire                      berr = 1'b0;
`else
    wire                      berr = berr_in;
`endif

    tnx_dma #(
        .AXI_ADDR_W(ADDR_W),
        .REC_SLOTS (REC_SLOTS)
    ) u_dma (
        .clk                (clk),
        .rst_n              (rst_n),
        .m_axi_awvalid      (awvalid),
        .m_axi_awready      (awready),
        .m_axi_awid         (),
        .m_axi_awaddr       (),
        .m_axi_awlen        (),
        .m_axi_awsize       (),
        .m_axi_awburst      (),
        .m_axi_awcache      (),
        .m_axi_awprot       (),
        .m_axi_wvalid       (wvalid),
        .m_axi_wready       (wready),
        .m_axi_wdata        (wdata),
        .m_axi_wstrb        (),
        .m_axi_wlast        (wlast),
        .m_axi_bvalid       (bvalid),
        .m_axi_bready       (bready),
        .m_axi_bid          (4'd0),
        .m_axi_bresp        (berr ? `TNX_RESP_SLVERR : `TNX_RESP_OKAY),
        .m_axi_arvalid      (),
        .m_axi_arready      (1'b0),
        .m_axi_arid         (),
        .m_axi_araddr       (),
        .m_axi_arlen        (),
        .m_axi_arsize       (),
        .m_axi_arburst      (),
        .m_axi_arcache      (),
        .m_axi_arprot       (),
        .m_axi_rvalid       (1'b0),
        .m_axi_rready       (),
        .m_axi_rid          (4'd0),
        .m_axi_rdata        (128'd0),
        .m_axi_rresp        (2'd0),
        .m_axi_rlast        (1'b0),
        .s_db_valid         (db_valid),
        .s_db_ready         (db_ready),
        .s_db_point         (db_point),
        .s_db_ch            ({(`TNX_CHAN_N * `TNX_CH_W) {1'b0}}),
        .s_db_pflags        ({`TNX_PF_W{1'b0}}),
        .i_ring_base        ({(CN * ADDR_W) {1'b0}}),
        .i_ring_size_log2   (ring_size),
        .i_ring_tail        (ring_tail),
        .i_ring_reset       (ring_reset),
        .o_ring_head        (ring_head),
        .o_ring_halted      (ring_halted),
        .o_ring_credit      (ring_credit),
        .o_ctx_inflight     (ctx_inflight),
        .i_ring_take_valid  (take),
        .i_ring_take_ctx    (take_ctx),
        .i_ring_return_valid(withdraw),
        .i_ring_return_ctx  (withdraw_ctx_in),
        .o_credit_return    (credit_return),
        .o_rec_done_valid   (done_valid),
        .o_rec_done_ctx     (done_ctx),
        .o_rec_done_last    (),
        .o_rec_done_irq     (),
        .o_rec_done_err     (),
        .s_list_req_valid   (1'b0),
        .s_list_req_ready   (),
        .s_list_req_ctx     ({CW{1'b0}}),
        .s_list_req_addr    ({ADDR_W{1'b0}}),
        .m_list_rsp_valid   (),
        .m_list_rsp_ctx     (),
        .m_list_rsp_data    (),
        .m_list_rsp_err     (),
        .s_cal_req_valid    (1'b0),
        .s_cal_req_ready    (),
        .s_cal_req_addr     ({ADDR_W{1'b0}}),
        .s_cal_req_beats    (16'd0),
        .m_cal_rd_valid     (),
        .m_cal_rd_ready     (1'b0),
        .m_cal_rd_data      (),
        .m_cal_rd_last      (),
        .m_cal_rd_err       (),
        .s_lim_req_valid    (1'b0),
        .s_lim_req_ready    (),
        .s_lim_req_addr     ({ADDR_W{1'b0}}),
        .s_lim_req_beats    (16'd0),
        .m_lim_rd_valid     (),
        .m_lim_rd_ready     (1'b0),
        .m_lim_rd_data      (),
        .m_lim_rd_last      (),
        .m_lim_rd_err       ()
    );

    // ------------------------------------------------------------------------
    // Write slave, ready and answering at once after stop
    // ------------------------------------------------------------------------
    reg  [2:0] aw_open_reg;
    reg  [2:0] wlast_open_reg;

    wire       aw_fire = awvalid && awready;
    wire       w_fire = wvalid && wready;
    wire       b_due = (aw_open_reg != 3'd0) && (wlast_open_reg != 3'd0);
    wire       b_fire = bvalid && bready;

    assign awready = stop_reg || awready_in;
    assign wready  = stop_reg || wready_in;
    assign bvalid  = b_due && (stop_reg || bvalid_in);

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_open_reg    <= 3'd0;
            wlast_open_reg <= 3'd0;
        end else begin
            aw_open_reg    <= aw_open_reg + {2'd0, aw_fire} - {2'd0, b_fire};
            wlast_open_reg <= wlast_open_reg + {2'd0, w_fire && wlast} - {2'd0, b_fire};
        end
    end

    // ------------------------------------------------------------------------
    // Points and records of the scheduler side
    // ------------------------------------------------------------------------
    // taken: ring credit held by a point not yet handed over as a record
    // pend: record handed over and not yet retired by a discard or response
    reg  [COUNT_W-1:0] taken_reg    [0:CN-1];
    reg  [COUNT_W-1:0] pend_reg     [0:CN-1];
    reg  [     QW-1:0] next_tag_reg [0:CN-1];
    reg  [     CN-1:0] done_last_reg;
    reg  [        3:0] pipe_pend_reg;
    reg                hold_reg;
    reg  [     CW-1:0] hold_ctx_reg;
    reg  [     CN-1:0] restart_reg;
    reg  [     CN-1:0] overrun_seen_reg;

    wire [     CN-1:0] restart_req;
    wire [        4:0] pipe_held;
    wire               pipe_free;
    wire [     CW-1:0] db_ctx;
    wire               db_fire;

    assign pipe_held = {1'b0, pipe_pend_reg} + taken_reg[0] + taken_reg[1];
    assign pipe_free = (pipe_held < PIPE_CREDITS);

    assign take_ctx = take_ctx_in;
    assign take     = rst_n && !stop_reg && take_in && pipe_free && ring_credit[take_ctx_in]
                   && !restart_req[take_ctx_in] && !restart_reg[take_ctx_in];

    // A record waiting for ready holds its point, which can then not be withdrawn
    assign withdraw = rst_n && !stop_reg && withdraw_in
                   && (taken_reg[withdraw_ctx_in] > {{(COUNT_W - 1) {1'b0}}, db_valid && (db_ctx == withdraw_ctx_in)});

    assign db_ctx   = hold_reg ? hold_ctx_reg : db_ctx_in;
    assign db_valid = hold_reg || (rst_n && !stop_reg && db_in && (taken_reg[db_ctx_in] != {COUNT_W{1'b0}}));
    assign db_fire  = db_valid && db_ready;

    // The point index carries the record's arrival number within its context
    always @(*) begin
        db_point                  = {`TNX_PT_W{1'b0}};
        db_point[`TNX_PT_CTX]     = {{(3 - CW) {1'b0}}, db_ctx};
        db_point[`TNX_PT_INDEX]   = {{(`TNX_POINTS_W - QW) {1'b0}}, next_tag_reg[db_ctx]};
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            hold_reg <= 1'b0;
        end else begin
            hold_reg <= db_valid && !db_ready;
        end
        hold_ctx_reg <= db_ctx;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            pipe_pend_reg <= 4'd0;
        end else begin
            pipe_pend_reg <= pipe_pend_reg + {3'd0, db_fire} - {3'd0, credit_return};
        end
    end

    // ------------------------------------------------------------------------
    // Per-context bookkeeping and rings
    // ------------------------------------------------------------------------
    wire [CN*HW-1:0] room_flat;
    wire [   CN-1:0] discard_hit;
    wire [   CN-1:0] done_hit;
    wire [   CN-1:0] idle;

    genvar g;
    generate
        for (g = 0; g < CN; g = g + 1) begin : g_ctx
            localparam [CW-1:0] CTX = g;

            reg  [SW-1:0] size_reg;
            reg  [HW-1:0] tail_reg;
            wire [SW-1:0] size_pick;
            wire [HW-1:0] mask;
            wire [HW-1:0] head;
            wire [HW-1:0] occupancy;
            wire [HW-1:0] room;
            wire [HW-1:0] step;
            wire          tail_free;
            wire          back;
            wire          overrun;
            wire          take_hit;
            wire          withdraw_hit;
            wire          fire_hit;

            assign size_pick = ((size_in[g*SW+:SW] >= SIZE_MIN) && (size_in[g*SW+:SW] <= SIZE_MAX))
                             ? size_in[g*SW+:SW] : SIZE_MIN[SW-1:0];
            assign mask      = (({{(HW - 1) {1'b0}}, 1'b1}) << size_reg) - 1'b1;
            assign head      = ring_head[g*HW+:HW];
            assign occupancy = (head - tail_reg) & mask;
            assign room      = (tail_reg + ~head) & mask;
            assign step      = tail_step_in[g*HW+:HW];

            assign take_hit       = take && (take_ctx == CTX);
            assign withdraw_hit   = withdraw && (withdraw_ctx_in == CTX);
            assign fire_hit       = db_fire && (db_ctx == CTX);
            assign discard_hit[g] = u_dma.discard_valid && (u_dma.discard_ctx == CTX);
            assign done_hit[g]    = done_valid && (done_ctx == CTX);

            // A ring restarts only while its context is idle, as the register
            // block accepts a base or size write only then
            assign idle[g] = (taken_reg[g] == {COUNT_W{1'b0}}) && (pend_reg[g] == {COUNT_W{1'b0}})
                          && !ctx_inflight[g];
            assign restart_req[g] = rst_n && !stop_reg && restart_in[g] && idle[g];

            // Firmware moves the tail on over records in the ring or, on rings
            // of SIZE_BACK and more, back by any step. A step back onto a slot
            // that a point in flight or a take of this cycle holds overruns
            // the ring, and the hardware cannot give that slot back.
            assign tail_free = !stop_reg && !restart_reg[g];
            assign back      = tail_free && tail_back_in[g] && (size_reg >= SIZE_BACK);
            assign overrun   = back && ({2'd0, room} < {2'd0, taken_reg[g]} + {2'd0, pend_reg[g]}
                                                       + {6'd0, take_hit} + {2'd0, step});

            always @(posedge clk) begin
                if (!rst_n) begin
                    size_reg            <= size_pick;
                    tail_reg            <= {HW{1'b0}};
                    restart_reg[g]      <= 1'b0;
                    overrun_seen_reg[g] <= 1'b0;
                end else begin
                    restart_reg[g]      <= restart_req[g];
                    overrun_seen_reg[g] <= !restart_req[g] && (overrun_seen_reg[g] || overrun);
                    if (restart_req[g]) begin
                        size_reg <= size_pick;
                        tail_reg <= {HW{1'b0}};
                    end else if (back) begin
                        tail_reg <= (tail_reg - step) & mask;
                    end else if (tail_free && !tail_back_in[g] && (step <= occupancy)) begin
                        tail_reg <= (tail_reg + step) & mask;
                    end
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    taken_reg[g]     <= {COUNT_W{1'b0}};
                    pend_reg[g]      <= {COUNT_W{1'b0}};
                    next_tag_reg[g]  <= {QW{1'b0}};
                    done_last_reg[g] <= 1'b0;
                end else begin
                    taken_reg[g] <= taken_reg[g] + {{(COUNT_W - 1) {1'b0}}, take_hit}
                                  - {{(COUNT_W - 1) {1'b0}}, withdraw_hit}
                                  - {{(COUNT_W - 1) {1'b0}}, fire_hit};
                    pend_reg[g]  <= pend_reg[g] + {{(COUNT_W - 1) {1'b0}}, fire_hit}
                                  - {{(COUNT_W - 1) {1'b0}}, discard_hit[g]}
                                  - {{(COUNT_W - 1) {1'b0}}, done_hit[g]};
                    next_tag_reg[g]  <= next_tag_reg[g] + {{(QW - 1) {1'b0}}, fire_hit};
                    done_last_reg[g] <= done_hit[g];
                end
            end

`ifdef CREDIT
            // Ring invariants that the credit properties rest on
            always @(posedge clk) begin
                if (rst_n && !restart_reg[g]) begin
                    size_range: assert ((size_reg >= SIZE_MIN) && (size_reg <= SIZE_MAX));
                    ring_masked: assert (((head & ~mask) == {HW{1'b0}}) && ((tail_reg & ~mask) == {HW{1'b0}}));
                    mask_in_step: assert ((age_reg < 2'd2) || (u_dma.ring_mask_reg[g*HW+:HW] == mask));
                    no_overflow: assert (overrun_seen_reg[g] || ({1'b0, room} >= taken_reg[g] + pend_reg[g]));
                end
            end
`endif

            assign ring_size[g*SW+:SW] = size_reg;
            assign ring_tail[g*HW+:HW] = tail_reg;
            assign ring_reset[g]       = restart_reg[g];
            assign room_flat[g*HW+:HW] = room;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Where every record stands in the writer
    // ------------------------------------------------------------------------
    // These invariants make the accounting below provable by induction. A
    // record holds its ring credit from assembly until it is discarded or
    // answered, and its pipeline credit until its last W beat or discard.
`ifdef INVARIANTS
    localparam SLOT_W = $clog2(REC_SLOTS);

    reg [COUNT_W-1:0] held_in_writer [0:CN-1];
    reg [        5:0] pipe_in_writer;
    reg [        1:0] wfifo_lasts;
    reg [        2:0] slot_index;
    reg [        2:0] fifo_index;
    integer           c;
    integer           i;

    wire       asm_busy  = (u_dma.u_writer.asm_state_reg != 2'd0);
    wire [1:0] wfifo_rd  = u_dma.u_writer.u_wfifo.rd_ptr_reg;
    wire [1:0] wfifo_cnt = u_dma.u_writer.u_wfifo.count_reg;
    wire [1:0] binfo_rd  = u_dma.u_writer.u_binfo.rd_ptr_reg;
    wire [2:0] binfo_cnt = u_dma.u_writer.u_binfo.count_reg;

    always @(*) begin
        for (c = 0; c < CN; c = c + 1) begin
            held_in_writer[c] = {COUNT_W{1'b0}};
            if (asm_busy && (u_dma.u_writer.asm_ctx_reg == c)) begin
                held_in_writer[c] = held_in_writer[c] + 1'b1;
            end
            if (u_dma.u_writer.discard_reg && (u_dma.u_writer.discard_ctx_reg == c)) begin
                held_in_writer[c] = held_in_writer[c] + 1'b1;
            end
            for (i = 0; i < REC_SLOTS; i = i + 1) begin
                slot_index = u_dma.u_writer.aw_slot_reg + i;
                if ((i < u_dma.u_writer.aw_wait_reg)
                    && (u_dma.u_writer.slot_info_reg[slot_index[SLOT_W-1:0]][CW-1:0] == c)) begin
                    held_in_writer[c] = held_in_writer[c] + 1'b1;
                end
            end
            for (i = 0; i < 4; i = i + 1) begin
                fifo_index = binfo_rd + i;
                if ((i < binfo_cnt) && (u_dma.u_writer.u_binfo.mem_reg[fifo_index[1:0]][CW-1:0] == c)) begin
                    held_in_writer[c] = held_in_writer[c] + 1'b1;
                end
            end
            if (u_dma.u_writer.done_reg && (u_dma.u_writer.done_ctx_reg == c)) begin
                held_in_writer[c] = held_in_writer[c] + 1'b1;
            end
        end

        wfifo_lasts = 2'd0;
        for (i = 0; i < 3; i = i + 1) begin
            fifo_index = wfifo_rd + i;
            if (fifo_index >= 3'd3) begin
                fifo_index = fifo_index - 3'd3;
            end
            if ((i < wfifo_cnt) && u_dma.u_writer.u_wfifo.mem_reg[fifo_index[1:0]][128]) begin
                wfifo_lasts = wfifo_lasts + 1'b1;
            end
        end
        pipe_in_writer = {5'd0, asm_busy} + {5'd0, u_dma.u_writer.discard_reg}
                       + u_dma.u_writer.used_reg + {5'd0, u_dma.u_writer.read_last_reg}
                       + u_dma.u_writer.return_count_reg + {4'd0, wfifo_lasts};
    end

    wire [5:0] slots_in_use = u_dma.u_writer.aw_wait_reg + u_dma.u_writer.w_wait_reg
                            + {5'd0, u_dma.u_writer.awvalid_reg} + {5'd0, u_dma.u_writer.w_beat_reg != 2'd0};
    wire [SLOT_W-1:0] alloc_from_aw = u_dma.u_writer.aw_slot_reg + u_dma.u_writer.aw_wait_reg[SLOT_W-1:0];
    wire [SLOT_W-1:0] alloc_from_w  = u_dma.u_writer.w_slot_reg + u_dma.u_writer.used_reg[SLOT_W-1:0];
    wire [1:0]        wfifo_wr_expect = (wfifo_rd + wfifo_cnt >= 3) ? wfifo_rd + wfifo_cnt - 2'd3
                                                                     : wfifo_rd + wfifo_cnt;

    // Beat position of the next W beat, and the last flags that follow from it
    reg  [1:0] w_pos_reg;
    reg        lasts_ok;
    reg  [1:0] beat_pos;
    reg  [2:0] last_index;
    integer    n;

    always @(posedge clk) begin
        if (!rst_n) begin
            w_pos_reg <= 2'd0;
        end else if (w_fire) begin
            w_pos_reg <= w_pos_reg + 1'b1;
        end
    end

    always @(*) begin
        lasts_ok = 1'b1;
        for (n = 0; n < 3; n = n + 1) begin
            beat_pos   = w_pos_reg + n;
            last_index = wfifo_rd + n;
            if (last_index >= 3'd3) begin
                last_index = last_index - 3'd3;
            end
            if ((n < wfifo_cnt) && (u_dma.u_writer.u_wfifo.mem_reg[last_index[1:0]][128] != (beat_pos == 2'd3))) begin
                lasts_ok = 1'b0;
            end
        end
        beat_pos = w_pos_reg + wfifo_cnt;
        if (u_dma.u_writer.read_pending_reg && (u_dma.u_writer.read_last_reg != (beat_pos == 2'd3))) begin
            lasts_ok = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            beat_in_step: assert (u_dma.u_writer.w_beat_reg
                                  == w_pos_reg + wfifo_cnt + {1'b0, u_dma.u_writer.read_pending_reg});
            last_in_step: assert (lasts_ok);

            // Env bookkeeping
            pipe_bound: assert ((pipe_held <= PIPE_CREDITS) && (pipe_pend_reg <= PIPE_CREDITS)
                                && (taken_reg[0] <= PIPE_CREDITS) && (taken_reg[1] <= PIPE_CREDITS));
            hold_has_point: assert (!hold_reg || (taken_reg[hold_ctx_reg] != {COUNT_W{1'b0}}));
            slave_open: assert ((aw_open_reg <= 3'd4)
                                && ({3'd0, aw_open_reg} == {3'd0, wlast_open_reg} + u_dma.u_writer.w_wait_reg
                                    + {5'd0, u_dma.u_writer.w_beat_reg != 2'd0}
                                    + {5'd0, u_dma.u_writer.read_last_reg} + {4'd0, wfifo_lasts}));

            // Records in the writer
            held_0: assert (pend_reg[0] == held_in_writer[0]);
            held_1: assert (pend_reg[1] == held_in_writer[1]);
            pipe_held_writer: assert ({2'd0, pipe_pend_reg} == pipe_in_writer);

            // Slots and queues
            slots_used: assert ((u_dma.u_writer.used_reg <= REC_SLOTS)
                                && (u_dma.u_writer.used_reg == slots_in_use));
            slot_free_for_asm: assert (!asm_busy || (u_dma.u_writer.used_reg < REC_SLOTS));
            alloc_aw: assert (u_dma.u_writer.alloc_slot_reg == alloc_from_aw);
            alloc_w: assert (u_dma.u_writer.alloc_slot_reg == alloc_from_w);
            binfo_open: assert ((binfo_cnt <= 3'd4) && (binfo_cnt == aw_open_reg + {2'd0, u_dma.u_writer.awvalid_reg}));
            binfo_ptr: assert (u_dma.u_writer.u_binfo.wr_ptr_reg == binfo_rd + binfo_cnt[1:0]);
            wfifo_ptr: assert ((wfifo_rd < 2'd3) && (u_dma.u_writer.u_wfifo.wr_ptr_reg == wfifo_wr_expect));
            wfifo_room: assert ({1'b0, wfifo_cnt} + {2'd0, u_dma.u_writer.read_pending_reg} <= 3'd3);
            read_last_pending: assert (!u_dma.u_writer.read_last_reg || u_dma.u_writer.read_pending_reg);
            discard_from_idle: assert (!u_dma.u_writer.discard_reg || !asm_busy || (u_dma.u_writer.asm_state_reg == 2'd1));
        end
    end
`endif

    // ------------------------------------------------------------------------
    // Credit accounting
    // ------------------------------------------------------------------------
`ifdef CREDIT
    always @(posedge clk) begin
        if (rst_n) begin
            // Pipeline credits: a return only for a record still holding one
            return_owed: assert (!credit_return || (pipe_pend_reg != 4'd0));

            // Ring credits: each retired once, counted exactly
            retire_owed_0: assert ({4'd0, discard_hit[0]} + {4'd0, done_hit[0]} <= pend_reg[0]);
            retire_owed_1: assert ({4'd0, discard_hit[1]} + {4'd0, done_hit[1]} <= pend_reg[1]);
        end
    end

    reg [CN-1:0] ran_last_reg;
    reg [HW-1:0] room_last_reg [0:CN-1];

    always @(posedge clk) begin : p_last
        integer c;
        for (c = 0; c < CN; c = c + 1) begin
            ran_last_reg[c]  <= (age_reg >= 2'd2) && !restart_reg[c] && !ring_halted[c];
            room_last_reg[c] <= room_flat[c*HW+:HW];
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            done_in_step: assert ((u_dma.u_credit.done_delay_reg == (done_last_reg != {CN{1'b0}}))
                                  && (!u_dma.u_credit.done_delay_reg
                                      || done_last_reg[u_dma.u_credit.done_delay_ctx_reg]));
            count_exact_0: assert (u_dma.u_credit.g_ctx[0].inflight_reg
                                   == taken_reg[0] + pend_reg[0] + {4'd0, done_last_reg[0]});
            count_exact_1: assert (u_dma.u_credit.g_ctx[1].inflight_reg
                                   == taken_reg[1] + pend_reg[1] + {4'd0, done_last_reg[1]});

            // A credit only with room, and always with room, from the own ring
            // alone. Room taken away by the tail or a restart counts from the
            // cycle the new tail shows, room added from the cycle after.
            credit_room_0: assert (!ring_credit[0] || restart_reg[0]
                                   || ({1'b0, room_flat[0+:HW]} > taken_reg[0] + pend_reg[0]));
            credit_room_1: assert (!ring_credit[1] || restart_reg[1]
                                   || ({1'b0, room_flat[HW+:HW]} > taken_reg[1] + pend_reg[1]));
            credit_own_0: assert (!(ran_last_reg[0] && !ring_halted[0] && !restart_reg[0]
                                    && ({1'b0, room_last_reg[0]}
                                        > taken_reg[0] + pend_reg[0] + {4'd0, done_last_reg[0]})
                                    && ({1'b0, room_flat[0+:HW]} > taken_reg[0] + pend_reg[0]))
                                  || ring_credit[0]);
            credit_own_1: assert (!(ran_last_reg[1] && !ring_halted[1] && !restart_reg[1]
                                    && ({1'b0, room_last_reg[1]}
                                        > taken_reg[1] + pend_reg[1] + {4'd0, done_last_reg[1]})
                                    && ({1'b0, room_flat[HW+:HW]} > taken_reg[1] + pend_reg[1]))
                                  || ring_credit[1]);
        end
    end
`endif

    // ------------------------------------------------------------------------
    // Nothing lost: progress after stop
    // ------------------------------------------------------------------------
`ifdef DRAIN
    // After stop, a record or a credit leaves at least every PROGRESS_LIMIT
    // cycles while any is inside. The counts are bounded, so everything
    // leaves. Soon after nothing is inside, every ring with room is offered
    // credit, whatever the other ring holds.
    reg [4:0] stall_count_reg;
    reg [1:0] empty_count_reg;

    wire      work  = hold_reg || (pend_reg[0] != {COUNT_W{1'b0}}) || (pend_reg[1] != {COUNT_W{1'b0}})
                   || (pipe_pend_reg != 4'd0);
    wire      moved = db_fire || done_valid || u_dma.discard_valid || credit_return;

    always @(posedge clk) begin
        if (!rst_n || !stop_reg || !work || moved) begin
            stall_count_reg <= 5'd0;
        end else if (stall_count_reg != 5'd31) begin
            stall_count_reg <= stall_count_reg + 1'b1;
        end
        if (!rst_n || !stop_reg || work) begin
            empty_count_reg <= 2'd0;
        end else if (empty_count_reg != 2'd3) begin
            empty_count_reg <= empty_count_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            drain_progress: assert (stall_count_reg < PROGRESS_LIMIT);
        end
        // A restart in the cycle of stop delays the credit by two cycles
        if (rst_n && stop_reg && !work && (empty_count_reg >= 2'd2)) begin
            drain_offer_0: assert (ring_credit[0]
                                   == (!ring_halted[0] && ({1'b0, room_flat[0+:HW]} > taken_reg[0])));
            drain_offer_1: assert (ring_credit[1]
                                   == (!ring_halted[1] && ({1'b0, room_flat[HW+:HW]} > taken_reg[1])));
        end
    end
`endif

    // ------------------------------------------------------------------------
    // Order and sequence numbers of the records written
    // ------------------------------------------------------------------------
`ifdef ORDER
    reg [   1:0] w_beat_reg;
    reg [QW-1:0] last_out_reg [0:CN-1];

    wire          header = w_fire && (w_beat_reg == 2'd0);
    wire [CW-1:0] out_ctx = wdata[96+:CW];
    wire [QW-1:0] out_tag = wdata[80+:QW];
    wire [QW-1:0] out_seq = wdata[0+:QW];
    wire [QW-1:0] out_after = out_tag - last_out_reg[out_ctx] - 1'b1;
    wire [QW-1:0] arrived_after = next_tag_reg[out_ctx] - last_out_reg[out_ctx] - 1'b1;

    always @(posedge clk) begin : p_order
        integer c;
        if (!rst_n) begin
            w_beat_reg <= 2'd0;
            for (c = 0; c < CN; c = c + 1) begin
                last_out_reg[c] <= {QW{1'b1}};
            end
        end else begin
            if (w_fire) begin
                w_beat_reg <= w_beat_reg + 1'b1;
            end
            for (c = 0; c < CN; c = c + 1) begin
                if (header && (out_ctx == c)) begin
                    last_out_reg[c] <= out_tag;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst_n && header) begin
            record_in_order: assert (out_after < arrived_after);
            sequence_number: assert (out_seq == out_tag);
        end
    end

    // Headers still inside, oldest first: W FIFO, RAM output, slots, assembly
    localparam QUEUE_N = 3 + 1 + REC_SLOTS + 1;
    localparam RSLOT_W = $clog2(REC_SLOTS);

    reg [   QUEUE_N-1:0] queue_valid;
    reg [        CW-1:0] queue_ctx [0:QUEUE_N-1];
    reg [        QW-1:0] queue_tag [0:QUEUE_N-1];
    reg [        QW-1:0] queue_seq [0:QUEUE_N-1];
    reg [           1:0] position;
    reg [           2:0] entry;
    reg [RSLOT_W+2:0]    slot_addr;
    reg [         127:0] beat;
    reg [        QW-1:0] distance;
    reg                  queue_ok;
    reg                  seq_ok;
    integer              k;
    integer              q;
    integer              oc;

    wire [1:0] asm_state = u_dma.u_writer.asm_state_reg;
    wire [1:0] fifo_rd   = u_dma.u_writer.u_wfifo.rd_ptr_reg;
    wire [1:0] fifo_cnt  = u_dma.u_writer.u_wfifo.count_reg;

    always @(*) begin
        for (k = 0; k < 3; k = k + 1) begin
            position = w_beat_reg + k;
            entry    = fifo_rd + k;
            if (entry >= 3'd3) begin
                entry = entry - 3'd3;
            end
            beat           = u_dma.u_writer.u_wfifo.mem_reg[entry[1:0]][127:0];
            queue_valid[k] = (k < fifo_cnt) && (position == 2'd0);
            queue_ctx[k]   = beat[96+:CW];
            queue_tag[k]   = beat[80+:QW];
            queue_seq[k]   = beat[0+:QW];
        end

        position       = w_beat_reg + fifo_cnt;
        beat           = u_dma.u_writer.u_buffer.rdata_reg;
        queue_valid[3] = u_dma.u_writer.read_pending_reg && (position == 2'd0);
        queue_ctx[3]   = beat[96+:CW];
        queue_tag[3]   = beat[80+:QW];
        queue_seq[3]   = beat[0+:QW];

        for (k = 0; k < REC_SLOTS; k = k + 1) begin
            slot_addr          = {u_dma.u_writer.w_slot_reg + k[RSLOT_W-1:0], 2'b00};
            beat               = u_dma.u_writer.u_buffer.mem_reg[slot_addr[RSLOT_W+1:0]];
            queue_valid[4 + k] = (k < u_dma.u_writer.used_reg)
                              && !((k == 0) && (u_dma.u_writer.w_beat_reg != 2'd0));
            queue_ctx[4 + k]   = beat[96+:CW];
            queue_tag[4 + k]   = beat[80+:QW];
            queue_seq[4 + k]   = beat[0+:QW];
        end

        queue_valid[QUEUE_N-1] = (asm_state == 2'd2) || (asm_state == 2'd3);
        queue_ctx[QUEUE_N-1]   = u_dma.u_writer.asm_ctx_reg;
        queue_tag[QUEUE_N-1]   = u_dma.u_writer.asm_index_reg[QW-1:0];
        queue_seq[QUEUE_N-1]   = u_dma.u_writer.seq_sel_reg;

        // A header already written for the record in assembly
        slot_addr = {u_dma.u_writer.alloc_slot_reg, 2'b00};
        beat      = u_dma.u_writer.u_buffer.mem_reg[slot_addr[RSLOT_W+1:0]];
        queue_ok  = !((asm_state == 2'd3) && (u_dma.u_writer.asm_beat_reg != 2'd0))
                 || ((beat[96+:CW] == queue_ctx[QUEUE_N-1]) && (beat[80+:QW] == queue_tag[QUEUE_N-1])
                     && (beat[0+:QW] == queue_seq[QUEUE_N-1]));

        // With nothing discarded, a context's records inside carry the
        // numbers that follow its last one out, one apart
        for (oc = 0; oc < CN; oc = oc + 1) begin
            distance = {QW{1'b0}};
            for (q = 0; q < QUEUE_N; q = q + 1) begin
                if (queue_valid[q] && (queue_ctx[q] == oc)) begin
                    if ((queue_seq[q] != queue_tag[q])
                        || (queue_tag[q] - last_out_reg[oc] - 1'b1 != distance)) begin
                        queue_ok = 1'b0;
                    end
                    distance = distance + 1'b1;
                end
            end
            if ((asm_state == 2'd1) && (u_dma.u_writer.asm_ctx_reg == oc)) begin
                distance = distance + 1'b1;
            end
            if (distance != next_tag_reg[oc] - last_out_reg[oc] - 1'b1) begin
                queue_ok = 1'b0;
            end
        end

        // Sequence counters run one behind the arrivals while a record is
        // between its arrival and its update
        seq_ok = 1'b1;
        for (oc = 0; oc < CN; oc = oc + 1) begin
            if (u_dma.u_writer.seq_flat[oc*QW+:QW] != next_tag_reg[oc]
                - {{(QW - 1) {1'b0}}, ((asm_state == 2'd1) || (asm_state == 2'd2))
                                      && (u_dma.u_writer.asm_ctx_reg == oc)}) begin
                seq_ok = 1'b0;
            end
        end
        if ((asm_state == 2'd1) && (u_dma.u_writer.asm_index_reg[QW-1:0]
                                    != next_tag_reg[u_dma.u_writer.asm_ctx_reg] - 1'b1)) begin
            seq_ok = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            beat_position: assert (u_dma.u_writer.w_beat_reg
                                   == w_beat_reg + fifo_cnt + {1'b0, u_dma.u_writer.read_pending_reg});
            queue_in_order: assert (queue_ok);
            sequence_ahead: assert (seq_ok);
        end
    end
`endif

endmodule
