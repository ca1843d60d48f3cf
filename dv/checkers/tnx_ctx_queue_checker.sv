// ============================================================================
// tnx_ctx_queue_checker.sv
// Descriptor queue order and aborts, bound into tnx_ctx_engine
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_queue_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      i_submit_valid,
    input logic [    `TNX_CTX_W-1:0] i_submit_ctx,
    input logic [             255:0] i_submit_desc,
    input logic                      o_submit_done,
    input logic [  `TNX_CTX_N*3-1:0] o_queue_count,
    input logic [`TNX_LIM_LINES-1:0] o_queue_line_used,
    input logic [    `TNX_CTX_N-1:0] i_pop,
    input logic [    `TNX_CTX_N-1:0] i_next_valid,
    input logic [    `TNX_CTX_N-1:0] i_prep_wait,
    input logic                      i_discard_valid,
    input logic [    `TNX_CTX_W-1:0] i_discard_ctx,
    input logic [    `TNX_CTX_N-1:0] o_read_now,
    input logic                      o_load_valid,
    input logic [    `TNX_CTX_W-1:0] o_load_ctx,
    input logic [             255:0] o_load_desc,
    input logic                      o_prep_valid,
    input logic [    `TNX_CTX_W-1:0] o_prep_ctx,
    input logic                      inc_busy_reg,
    input logic                      job_done
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam QD = `TNX_QUEUE_DEPTH;
    localparam LN = `TNX_LIM_LINES;

    // ------------------------------------------------------------------------
    // Shadow queues
    // ------------------------------------------------------------------------
    // Sequence numbers per context run modulo 8, positions modulo 4. A pop
    // moves the head on and keeps the descriptor until its load. An abort
    // moves the head past every queued descriptor of its context.
    logic [  2:0] submit_seq  [CN];
    logic [  2:0] head_seq    [CN];
    logic [  2:0] held        [CN];
    logic [255:0] shadow_desc [CN][QD];
    logic [255:0] popped_desc [CN];
    logic [ CN-1:0] load_open;
    logic [ CN-1:0] read_seen;
    int             load_age    [CN];
    logic [ LN-1:0] line_expect;
    logic [ LN-1:0] line_expect_reg;

    always_comb begin
        line_expect = '0;
        for (int c = 0; c < CN; c++) begin
            held[c] = submit_seq[c] - head_seq[c];
            for (int s = 0; s < QD; s++) begin
                if ((3'(s) < held[c]) && shadow_desc[c][2'(head_seq[c]+3'(s))][`TNX_D0_LIM_EN]) begin
                    line_expect[shadow_desc[c][2'(head_seq[c]+3'(s))][`TNX_D0_LINE]] = 1'b1;
                end
            end
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            for (int c = 0; c < CN; c++) begin
                submit_seq[c] <= '0;
                head_seq[c]   <= '0;
            end
            load_open       <= '0;
            read_seen       <= '0;
            line_expect_reg <= '0;
        end else begin
            line_expect_reg <= line_expect;
            for (int c = 0; c < CN; c++) begin
                if (o_submit_done && (i_submit_ctx == CW'(c))) begin
                    submit_seq[c] <= submit_seq[c] + 3'd1;
                    shadow_desc[c][submit_seq[c][1:0]] <= i_submit_desc;
                end
                if (i_discard_valid && (i_discard_ctx == CW'(c))) begin
                    head_seq[c]  <= submit_seq[c];
                    load_open[c] <= 1'b0;
                    read_seen[c] <= 1'b0;
                end else if (i_pop[c]) begin
                    head_seq[c]    <= head_seq[c] + 3'd1;
                    popped_desc[c] <= shadow_desc[c][head_seq[c][1:0]];
                    load_open[c]   <= 1'b1;
                    read_seen[c]   <= 1'b0;
                    load_age[c]    <= 1;
                end else begin
                    if (load_open[c]) load_age[c] <= load_age[c] + 1;
                    if (o_read_now[c]) read_seen[c] <= 1'b1;
                    if (o_load_valid && (o_load_ctx == CW'(c))) begin
                        load_open[c] <= 1'b0;
                        read_seen[c] <= 1'b0;
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Register block rules
    // ------------------------------------------------------------------------
    a_submit_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) o_submit_done |-> (held[i_submit_ctx] < QD));

    a_submit_not_aborted :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_submit_done && i_discard_valid |-> (i_submit_ctx != i_discard_ctx));

    // ------------------------------------------------------------------------
    // First in, first out, and an abort stops its own load
    // ------------------------------------------------------------------------
    a_load_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_load_valid |-> load_open[o_load_ctx] && read_seen[o_load_ctx]
                         && (o_load_desc == popped_desc[o_load_ctx]));

    // Descriptor reads take turns and a job read comes at most once in ten
    // cycles, so a popped descriptor is loaded within LOAD_BOUND cycles of
    // its pop, however many contexts pop together
    localparam int LOAD_BOUND = 10;

    a_load_not_aborted :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_load_valid && i_discard_valid |-> (o_load_ctx != i_discard_ctx));

    // A preparation is for a queued head or a sweep waiting for it, and a
    // linear step never ends before the window increment
    a_prep_wanted :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_prep_valid |-> !i_next_valid[o_prep_ctx] && (i_prep_wait[o_prep_ctx] || held[o_prep_ctx] != 0));

    a_prep_increment_done :
    assert property (@(posedge clk) disable iff (!rst_n) job_done |-> !inc_busy_reg);

    // Preparations end at least PREP_SPACING cycles apart, which the sweep
    // block relies on to serve a first point after a late swap at once
    localparam int PREP_SPACING = 29;

    int prep_gap;

    always_ff @(posedge clk) begin
        if (!rst_n) prep_gap <= PREP_SPACING;
        else if (o_prep_valid) prep_gap <= 1;
        else if (prep_gap < PREP_SPACING) prep_gap <= prep_gap + 1;
    end

    a_prep_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) o_prep_valid |-> prep_gap >= PREP_SPACING);

    // Lines of queued descriptors
    a_lines_used :
    assert property (@(posedge clk) disable iff (!rst_n) o_queue_line_used == line_expect_reg);

    // ------------------------------------------------------------------------
    // Nothing lost or duplicated, an abort drains only its own context
    // ------------------------------------------------------------------------
    genvar gc;
    generate
        for (gc = 0; gc < CN; gc = gc + 1) begin : g_ctx
            a_count_exact :
            assert property (@(posedge clk) disable iff (!rst_n) o_queue_count[gc*3+:3] == held[gc]);

            a_count_bound :
            assert property (@(posedge clk) disable iff (!rst_n) o_queue_count[gc*3+:3] <= QD);

            // A popped descriptor is read before the context pops again
            a_pop_after_load :
            assert property (@(posedge clk) disable iff (!rst_n) i_pop[gc] |-> !load_open[gc]);

            a_load_bound :
            assert property (@(posedge clk) disable iff (!rst_n)
                load_open[gc] |-> load_age[gc] <= LOAD_BOUND);

            a_pop_held :
            assert property (@(posedge clk) disable iff (!rst_n) i_pop[gc] |-> held[gc] != 0);

            a_pop_not_aborted :
            assert property (@(posedge clk) disable iff (!rst_n)
                i_pop[gc] |-> !(i_discard_valid && i_discard_ctx == CW'(gc)));
        end
    endgenerate

endmodule

bind tnx_ctx_engine tnx_ctx_queue_checker u_ctx_queue_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .i_submit_valid   (i_submit_valid),
    .i_submit_ctx     (i_submit_ctx),
    .i_submit_desc    (i_submit_desc),
    .o_submit_done    (o_submit_done),
    .o_queue_count    (o_queue_count),
    .o_queue_line_used(o_queue_line_used),
    .i_pop            (i_pop),
    .i_next_valid     (i_next_valid),
    .i_prep_wait      (i_prep_wait),
    .i_discard_valid  (i_discard_valid),
    .i_discard_ctx    (i_discard_ctx),
    .o_read_now       (o_read_now),
    .o_load_valid     (o_load_valid),
    .o_load_ctx       (o_load_ctx),
    .o_load_desc      (o_load_desc),
    .o_prep_valid     (o_prep_valid),
    .o_prep_ctx       (o_prep_ctx),
    .inc_busy_reg     (inc_busy_reg),
    .job_done         (job_done)
);
