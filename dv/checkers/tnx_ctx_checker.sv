// ============================================================================
// tnx_ctx_checker.sv
// Bound assertions for the context unit
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_checker (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    // Selection and abort
    input logic [`TNX_CTX_N-1:0] o_head_valid,
    input logic [`TNX_CTX_N*`TNX_PT_W-1:0] o_head_point,
    input logic [`TNX_RAMP_W-1:0] o_ramp_log2,
    input logic [`TNX_CTX_N-1:0] i_take,
    input logic                  o_abort_valid,
    input logic [`TNX_CTX_W-1:0] o_abort_ctx,

    // List requests
    input logic                  m_list_req_valid,
    input logic                  m_list_req_ready,
    input logic [`TNX_CTX_W-1:0] m_list_req_ctx,
    input logic [          39:0] m_list_req_addr,

    // Internal state
    input logic [`TNX_CTX_N*3-1:0] queue_count,
    input logic [`TNX_CTX_N*3-1:0] list_count,
    input logic [  `TNX_CTX_N-1:0] running,
    input logic                    submit_done,
    input logic [  `TNX_CTX_W-1:0] submit_ctx,
    input logic [  `TNX_CTX_N-1:0] pop,
    input logic [  `TNX_CTX_N-1:0] next_valid,
    input logic [  `TNX_CTX_N-1:0] prep_wait,
    input logic                    pending_full
);

    localparam CN = `TNX_CTX_N;

    // ------------------------------------------------------------------------
    // AXI4-Lite handshakes
    // ------------------------------------------------------------------------
    a_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
        s_axil_awaddr
    ));
    a_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
        s_axil_wdata
    ));
    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
        s_axil_araddr
    ));
    a_b_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
        s_axil_bresp
    ));
    a_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    ));

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------
    a_reset_quiet :
    assert property (@(posedge clk)
        !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
                   && !s_axil_rvalid && o_head_valid == '0 && !o_abort_valid
                   && !m_list_req_valid);

    // ------------------------------------------------------------------------
    // List requests
    // ------------------------------------------------------------------------
    a_list_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_list_req_valid && !m_list_req_ready |=> m_list_req_valid
                                                 && $stable(
        m_list_req_addr
    ) && $stable(
        m_list_req_ctx
    ));
    a_list_align :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_list_req_valid |-> m_list_req_addr[3:0] == 4'd0);

    // ------------------------------------------------------------------------
    // Abort
    // ------------------------------------------------------------------------
    a_abort_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) o_abort_valid |=> !o_abort_valid);

    // ------------------------------------------------------------------------
    // Submit into a full queue
    // ------------------------------------------------------------------------
    a_submit_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        submit_done |-> queue_count[submit_ctx*3+:3] < 3'd4);

    a_counter_room :
    assert property (@(posedge clk) disable iff (!rst_n) !pending_full);

    // ------------------------------------------------------------------------
    // Sweep start after a submit to an idle context
    // ------------------------------------------------------------------------
    // A descriptor submitted to a context with nothing queued or running
    // leaves the queue 1 to START_BOUND cycles after the cycle in which the
    // submit's write response rises, unless an abort discards it first. The
    // register port serves one write at a time, so the first response to
    // rise after the submit is its own.
    localparam int START_BOUND = 1120;

    logic          bvalid_last;
    logic [CN-1:0] start_armed;
    logic [CN-1:0] start_waiting;
    int            start_age       [CN];
    int            start_worst;
    int            start_seen;

    wire           bvalid_rise = s_axil_bvalid && !bvalid_last;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            bvalid_last   <= 1'b0;
            start_armed   <= '0;
            start_waiting <= '0;
        end else begin
            bvalid_last <= s_axil_bvalid;
            for (int c = 0; c < CN; c++) begin
                if (o_abort_valid && (int'(o_abort_ctx) == c)) begin
                    start_armed[c]   <= 1'b0;
                    start_waiting[c] <= 1'b0;
                end else if (start_waiting[c]) begin
                    if (pop[c]) start_waiting[c] <= 1'b0;
                    start_age[c] <= start_age[c] + 1;
                end else if (start_armed[c] && bvalid_rise) begin
                    start_armed[c]   <= 1'b0;
                    start_waiting[c] <= 1'b1;
                    start_age[c]     <= 1;
                end else if (submit_done && (int'(submit_ctx) == c) && (queue_count[c*3+:3] == 3'd0)
                             && !running[c]) begin
                    start_armed[c] <= 1'b1;
                end
            end
        end
    end

    // Starts measured, for the run's log
    initial begin
        start_worst = 0;
        start_seen  = 0;
    end

    always @(posedge clk) begin
        for (int c = 0; c < CN; c++) begin
            if (rst_n && pop[c] && start_waiting[c]) begin
                start_seen = start_seen + 1;
                if (start_age[c] > start_worst) begin
                    start_worst = start_age[c];
                    $display("tnx_ctx_checker: sweep start %0d cycles after the submit response, the longest so far, bound %0d",
                             start_age[c], START_BOUND);
                end
            end
        end
    end

    final begin
        if (start_seen > 0)
            $display("tnx_ctx_checker: %0d starts after a submit to an idle context, worst %0d cycles after the response, bound %0d",
                     start_seen, start_worst, START_BOUND);
    end

    // ------------------------------------------------------------------------
    // Preparation of a queue head
    // ------------------------------------------------------------------------
    // A head that has been next in its queue for PREP_BOUND cycles behind a
    // prepared sweep is prepared itself, so the end that starts it swaps it
    // in at once. The time behind a sweep that waits for its own preparation
    // does not count.
    localparam int PREP_BOUND = 1051;

    int head_age[CN];

    always_ff @(posedge clk) begin
        for (int c = 0; c < CN; c++) begin
            if (!rst_n || pop[c] || (o_abort_valid && (int'(o_abort_ctx) == c))
                || (queue_count[c*3+:3] == 3'd0) || prep_wait[c]) begin
                head_age[c] <= 0;
            end else if (head_age[c] < PREP_BOUND) begin
                head_age[c] <= head_age[c] + 1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Per-context rules
    // ------------------------------------------------------------------------
    genvar c;
    generate
        for (c = 0; c < CN; c = c + 1) begin : g_ctx
            logic [`TNX_PT_W-1:0] head;
            assign head = o_head_point[c*`TNX_PT_W+:`TNX_PT_W];

            a_take_valid :
            assert property (@(posedge clk) disable iff (!rst_n) i_take[c] |-> o_head_valid[c]);
            a_take_drop :
            assert property (@(posedge clk) disable iff (!rst_n) i_take[c] |=> !o_head_valid[c]);
            a_abort_drop :
            assert property (@(posedge clk) disable iff (!rst_n)
                o_abort_valid && o_abort_ctx == c |=> !o_head_valid[c]);
            a_abort_no_take :
            assert property (@(posedge clk) disable iff (!rst_n)
                o_abort_valid && o_abort_ctx == c |-> !i_take[c]);
            // A head point never settles for less than the ramp length
            a_head_settle :
            assert property (@(posedge clk) disable iff (!rst_n)
                o_head_valid[c] |-> head[`TNX_PT_SETTLE] >= (`TNX_SETTLE_W'(1) << o_ramp_log2));
            a_head_running :
            assert property (@(posedge clk) disable iff (!rst_n) o_head_valid[c] |-> running[c]);
            a_queue_range :
            assert property (@(posedge clk) disable iff (!rst_n) queue_count[c*3+:3] <= 3'd4);
            a_list_range :
            assert property (@(posedge clk) disable iff (!rst_n) list_count[c*3+:3] <= 3'd4);
            a_start_bound :
            assert property (@(posedge clk) disable iff (!rst_n)
                start_waiting[c] |-> start_age[c] <= START_BOUND);
            a_start_after_response :
            assert property (@(posedge clk) disable iff (!rst_n) pop[c] |-> !start_armed[c]);

            // The take of a sweep's last point starts the next queued one
            a_start_at_last_take :
            assert property (@(posedge clk) disable iff (!rst_n)
                i_take[c] && head[`TNX_PT_LAST] && queue_count[c*3+:3] != 3'd0 |-> pop[c]);
            a_head_prepared :
            assert property (@(posedge clk) disable iff (!rst_n)
                pop[c] && running[c] && head_age[c] >= PREP_BOUND |-> next_valid[c]);

            a_pop_queued :
            assert property (@(posedge clk) disable iff (!rst_n) pop[c] |-> queue_count[c*3+:3] != 3'd0);
        end
    endgenerate

endmodule

bind tnx_ctx tnx_ctx_checker u_tnx_ctx_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_araddr   (s_axil_araddr),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .o_head_valid    (o_head_valid),
    .o_head_point    (o_head_point),
    .o_ramp_log2     (o_ramp_log2),
    .i_take          (i_take),
    .o_abort_valid   (o_abort_valid),
    .o_abort_ctx     (o_abort_ctx),
    .m_list_req_valid(m_list_req_valid),
    .m_list_req_ready(m_list_req_ready),
    .m_list_req_ctx  (m_list_req_ctx),
    .m_list_req_addr (m_list_req_addr[39:0]),
    .queue_count     (queue_count),
    .list_count      (list_count),
    .running         (running),
    .submit_done     (submit_done),
    .submit_ctx      (submit_ctx),
    .pop             (pop),
    .next_valid      (next_valid),
    .prep_wait       (prep_wait),
    .pending_full    (pending_full)
);

// ----------------------------------------------------------------------------
// Shared divider
// ----------------------------------------------------------------------------
module tnx_ctx_div_checker (
    input wire clk,
    input wire rst_n,
    input wire i_clear,
    input wire o_done,
    input wire busy_reg
);

    // A result only ever follows a busy step, never a reset or a clear
    a_done_after_step :
    assert property (@(posedge clk) disable iff (!rst_n) o_done |-> $past(busy_reg) && $past(rst_n) && !$past(i_clear));

endmodule

bind tnx_ctx_div tnx_ctx_div_checker u_tnx_ctx_div_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .i_clear (i_clear),
    .o_done  (o_done),
    .busy_reg(busy_reg)
);

// ----------------------------------------------------------------------------
// Sweep starts and the point generator
// ----------------------------------------------------------------------------
module tnx_ctx_sweep_checker #(
    parameter CONTEXTS = `TNX_CTX_N
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`TNX_CTX_N-1:0] o_pop,
    input logic [`TNX_CTX_N-1:0] o_running,
    input logic [`TNX_CTX_N-1:0] o_head_valid,
    input logic                  i_discard_valid,
    input logic [`TNX_CTX_W-1:0] i_discard_ctx,
    input logic                  i_prep_valid,
    input logic [`TNX_CTX_W-1:0] i_prep_ctx,
    input logic                  i_prep_list,
    input logic [  CONTEXTS-1:0] late_first_reg,
    input logic [`TNX_CTX_N-1:0] late_want,
    input logic                  grant_found,
    input logic [`TNX_CTX_W-1:0] grant_ctx
);

    localparam CN = `TNX_CTX_N;

    // A linear sweep started on an idle context has its first point ready
    // at most IDLE_FIRST_BOUND cycles after its start. A list sweep also
    // waits for its first entry, so it is exempt once its preparation shows
    // the list.
    localparam int IDLE_FIRST_BOUND = 60;

    logic [CN-1:0] idle_wait;
    logic [CN-1:0] prep_seen;
    logic [CN-1:0] prep_list;
    int            idle_age  [CN];

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            idle_wait <= '0;
            prep_seen <= '0;
        end else begin
            for (int c = 0; c < CN; c++) begin
                if (i_discard_valid && (int'(i_discard_ctx) == c)) begin
                    idle_wait[c] <= 1'b0;
                end else if (o_pop[c]) begin
                    idle_wait[c] <= !o_running[c];
                    prep_seen[c] <= 1'b0;
                    idle_age[c]  <= 1;
                end else if (idle_wait[c]) begin
                    if (o_head_valid[c]) idle_wait[c] <= 1'b0;
                    idle_age[c] <= idle_age[c] + 1;
                    if (i_prep_valid && (int'(i_prep_ctx) == c) && !prep_seen[c]) begin
                        prep_seen[c] <= 1'b1;
                        prep_list[c] <= i_prep_list;
                    end
                end
            end
        end
    end

    genvar gc;
    generate
        for (gc = 0; gc < CN; gc = gc + 1) begin : g_ctx
            a_idle_first_bound :
            assert property (@(posedge clk) disable iff (!rst_n)
                idle_wait[gc] && idle_age[gc] >= IDLE_FIRST_BOUND
                |-> o_head_valid[gc] || (prep_seen[gc] && prep_list[gc]));
        end
    endgenerate

    // A first point after a late swap is granted as soon as it asks, which
    // needs it to be the only one
    a_late_first_single :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(late_first_reg));

    a_late_first_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        late_want != '0 |-> grant_found && late_want[grant_ctx]);

endmodule

bind tnx_ctx_sweep tnx_ctx_sweep_checker #(
    .CONTEXTS(CONTEXTS)
) u_tnx_ctx_sweep_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .o_pop          (o_pop),
    .o_running      (o_running),
    .o_head_valid   (o_head_valid),
    .i_discard_valid(i_discard_valid),
    .i_discard_ctx  (i_discard_ctx),
    .i_prep_valid   (i_prep_valid),
    .i_prep_ctx     (i_prep_ctx),
    .i_prep_list    (i_prep_list),
    .late_first_reg (late_first_reg),
    .late_want      (late_want),
    .grant_found    (grant_found),
    .grant_ctx      (grant_ctx)
);
