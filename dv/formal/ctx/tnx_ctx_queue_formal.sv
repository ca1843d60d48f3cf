// ============================================================================
// tnx_ctx_queue_formal.sv
// Descriptor queues against shadow sequence numbers
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_queue_formal (
    input wire clk,
    input wire rst_n_in,

    // Free choices of the environment
    input wire                  submit_in,
    input wire [`TNX_CTX_W-1:0] submit_ctx_in,
    input wire [         255:0] submit_desc_in,
    input wire [`TNX_CTX_N-1:0] end_in,
    input wire                  discard_in,
    input wire [`TNX_CTX_W-1:0] discard_ctx_in,
    input wire                  cal_job_in,
    input wire [`TNX_FCW_W-1:0] cal_step_in,
    input wire [`TNX_CTX_N*`TNX_FCW_W-1:0]   run_fcw_in,
    input wire [`TNX_CTX_N*`TNX_DWELL_W-1:0] run_dwell_in
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam QD = `TNX_QUEUE_DEPTH;
    localparam LN = `TNX_LIM_LINES;

    // Descriptors carry their sequence number in their context, modulo 8, in
    // the low bits of word 7, which the engine passes on without reading
    localparam TAG_LSB = 7 * 32;

    localparam [3:0] ST_IDLE = 4'd0;
    localparam [3:0] ST_READ = 4'd1;
    localparam [3:0] ST_LOAD = 4'd2;
    localparam [3:0] ST_WAIT = 4'd6;
    localparam [3:0] ST_CAL_WAIT = 4'd10;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Shadow queues
    // ------------------------------------------------------------------------
    // head_seq is the sequence number of the next descriptor to pop,
    // submit_seq that of the next one submitted, and head_ptr its position.
    // A popped descriptor keeps its number in popped_seq until its load.
    reg  [   2:0] submit_seq_reg [0:CN-1];
    reg  [   2:0] head_seq_reg   [0:CN-1];
    reg  [   1:0] head_ptr_reg   [0:CN-1];
    reg  [   2:0] popped_seq_reg [0:CN-1];
    reg           shadow_lim     [0:CN*QD-1];
    reg  [   3:0] shadow_line    [0:CN*QD-1];
    reg  [CN-1:0] load_open_reg;
    reg  [LN-1:0] line_expect_reg;
    reg  [   2:0] job_seq_reg;
    reg  [   2:0] read_seq_reg   [0:CN-1];

    wire [   2:0] held           [0:CN-1];

    genvar gc;
    generate
        for (gc = 0; gc < CN; gc = gc + 1) begin : g_held
            assign held[gc] = submit_seq_reg[gc] - head_seq_reg[gc];
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Sweep start state, as the sweep block keeps it
    // ------------------------------------------------------------------------
    // A running sweep may end in any cycle once its descriptor is loaded and
    // it has its preparation. The rest follows the sweep block's rules.
    reg  [CN-1:0] running_reg;
    reg  [CN-1:0] next_valid_reg;
    reg  [CN-1:0] prep_wait_reg;

    wire          discard = discard_in && rst_n;
    wire [CN-1:0] discard_hit = discard ? ({{CN - 1{1'b0}}, 1'b1} << discard_ctx_in) : {CN{1'b0}};
    wire [CN-1:0] sweep_end = end_in & running_reg & ~prep_wait_reg & ~load_open_reg;
    wire [CN-1:0] queued;
    wire [CN-1:0] job_load;
    wire [CN-1:0] start_swap = next_valid_reg & ~prep_wait_reg & sweep_end & ~discard_hit;
    wire [CN-1:0] start_wait = ~next_valid_reg & queued & (sweep_end | (~running_reg & job_load)) & ~discard_hit;
    wire [CN-1:0] late_swap = next_valid_reg & prep_wait_reg & ~discard_hit;
    wire [CN-1:0] pop = start_swap | start_wait;

    // Environment rules of the register block: a submit finds room and never
    // meets an abort of its own context
    wire submit_tag_ok = (submit_desc_in[TAG_LSB+:3] == submit_seq_reg[submit_ctx_in]);

    always @(*) begin
        if (rst_n) begin
            assume (!submit_in || ((held[submit_ctx_in] < QD) && submit_tag_ok));
            assume (!(submit_in && discard_in && (submit_ctx_in == discard_ctx_in)));
        end
    end

    // ------------------------------------------------------------------------
    // Unit
    // ------------------------------------------------------------------------
    wire [CN*3-1:0] queue_count;
    wire [  LN-1:0] queue_line_used;
    wire            submit_done;
    wire [  CN-1:0] read_now;
    wire            load_valid;
    wire [  CW-1:0] load_ctx;
    wire [   255:0] load_desc;
    wire            prep_valid;
    wire [  CW-1:0] prep_ctx;

    generate
        for (gc = 0; gc < CN; gc = gc + 1) begin : g_queued
            assign queued[gc] = queue_count[gc*3+:3] != 3'd0;
        end
    endgenerate

    tnx_ctx_engine u_engine (
        .clk                 (clk),
        .rst_n               (rst_n),
        .i_submit_valid      (submit_in && rst_n),
        .i_submit_ctx        (submit_ctx_in),
        .i_submit_desc       (submit_desc_in),
        .o_submit_done       (submit_done),
        .o_queue_count       (queue_count),
        .o_queue_line_used   (queue_line_used),
        .o_queue_settle_below(),
        .o_head_lim_en       (),
        .o_head_line         (),
        .o_head_settle_log2  (),
        .o_head_weight       (),
        .o_job_load          (job_load),
        .i_pop               (pop),
        .i_next_valid        (next_valid_reg),
        .i_prep_wait         (prep_wait_reg),
        .i_running           (running_reg),
        .i_run_fcw           (run_fcw_in),
        .i_run_dwell         (run_dwell_in),
        .i_discard_valid     (discard),
        .i_discard_ctx       (discard_ctx_in),
        .o_read_now          (read_now),
        .o_load_valid        (load_valid),
        .o_load_ctx          (load_ctx),
        .o_load_desc         (load_desc),
        .o_prep_valid        (prep_valid),
        .o_prep_ctx          (prep_ctx),
        .o_prep_inc          (),
        .o_prep_quot         (),
        .o_prep_rem          (),
        .o_prep_last_index   (),
        .o_prep_down         (),
        .o_prep_list         (),
        .i_cal_job_valid     (cal_job_in && rst_n),
        .i_cal_step          (cal_step_in),
        .o_cal_job_done      (),
        .o_cal_mant          (),
        .o_cal_shift         ()
    );

    // ------------------------------------------------------------------------
    // Shadow update
    // ------------------------------------------------------------------------
    wire [1:0] submit_position = head_ptr_reg[submit_ctx_in] + held[submit_ctx_in][1:0];
    wire [3:0] state = u_engine.state_reg;
    wire [CW-1:0] engine_ctx = u_engine.ctx_reg;
    wire job_pick = (state == ST_IDLE) && !u_engine.cal_pending_reg && u_engine.job_found;

    integer c;
    integer s;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (c = 0; c < CN; c = c + 1) begin
                submit_seq_reg[c] <= 3'd0;
                head_seq_reg[c]   <= 3'd0;
                head_ptr_reg[c]   <= 2'd0;
            end
            load_open_reg  <= {CN{1'b0}};
            running_reg    <= {CN{1'b0}};
            next_valid_reg <= {CN{1'b0}};
            prep_wait_reg  <= {CN{1'b0}};
        end else begin
            for (c = 0; c < CN; c = c + 1) begin
                if (submit_done && (submit_ctx_in == c[CW-1:0])) begin
                    submit_seq_reg[c] <= submit_seq_reg[c] + 1'b1;
                end
                if (discard_hit[c]) begin
                    head_seq_reg[c]   <= submit_seq_reg[c];
                    load_open_reg[c]  <= 1'b0;
                    running_reg[c]    <= 1'b0;
                    next_valid_reg[c] <= 1'b0;
                    prep_wait_reg[c]  <= 1'b0;
                end else begin
                    if (pop[c]) begin
                        head_seq_reg[c]   <= head_seq_reg[c] + 1'b1;
                        head_ptr_reg[c]   <= head_ptr_reg[c] + 1'b1;
                        popped_seq_reg[c] <= head_seq_reg[c];
                        load_open_reg[c]  <= 1'b1;
                    end else if (load_valid && (load_ctx == c[CW-1:0])) begin
                        load_open_reg[c] <= 1'b0;
                    end

                    if (prep_valid && (prep_ctx == c[CW-1:0])) next_valid_reg[c] <= 1'b1;
                    if (sweep_end[c]) running_reg[c] <= 1'b0;
                    if (pop[c]) begin
                        running_reg[c]   <= 1'b1;
                        prep_wait_reg[c] <= start_wait[c];
                    end
                    if (start_swap[c] || late_swap[c]) next_valid_reg[c] <= 1'b0;
                    if (late_swap[c]) prep_wait_reg[c] <= 1'b0;
                end
            end
            if (u_engine.read_valid_reg) begin
                read_seq_reg[u_engine.read_ctx_reg] <= u_engine.u_queue_ram.rdata_reg[TAG_LSB+:3];
            end
            if (job_pick) begin
                job_seq_reg <= prep_wait_reg[u_engine.job_ctx] ? popped_seq_reg[u_engine.job_ctx]
                                                               : head_seq_reg[u_engine.job_ctx];
            end
        end
        if (submit_done) begin
            shadow_lim[{submit_ctx_in, submit_position}]  <= submit_desc_in[`TNX_D0_LIM_EN];
            shadow_line[{submit_ctx_in, submit_position}] <= submit_desc_in[`TNX_D0_LINE];
        end
    end

    // Lines of the queued descriptors, and the stored queue words
    reg [LN-1:0] line_expect;
    reg          store_match;
    reg          popped_match;
    reg [   1:0] position;

    always @(*) begin
        line_expect  = {LN{1'b0}};
        store_match  = 1'b1;
        popped_match = 1'b1;
        for (c = 0; c < CN; c = c + 1) begin
            for (s = 0; s < QD; s = s + 1) begin
                position = head_ptr_reg[c] + s[1:0];
                if (s[2:0] < held[c]) begin
                    if (shadow_lim[c*QD+position]) begin
                        line_expect[shadow_line[c*QD+position]] = 1'b1;
                    end
                    if ((u_engine.u_queue_ram.mem_reg[c*QD+position][TAG_LSB+:3] != head_seq_reg[c] + s[2:0]) ||
                        (u_engine.slot_lim_reg[c*QD+position] != shadow_lim[c*QD+position]) ||
                        (u_engine.slot_line_reg[c*QD+position] != shadow_line[c*QD+position])) begin
                        store_match = 1'b0;
                    end
                end
            end

            // A popped word stays until it is read, and until a job that
            // reads it from the queue has passed its read
            position = head_ptr_reg[c] - 2'd1;
            if ((u_engine.load_pending_reg[c] ||
                 (prep_wait_reg[c] && state == ST_READ && !u_engine.held_reg &&
                  engine_ctx == c[CW-1:0])) &&
                (u_engine.u_queue_ram.mem_reg[c*QD+position][TAG_LSB+:3] != popped_seq_reg[c])) begin
                popped_match = 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        line_expect_reg <= rst_n ? line_expect : {LN{1'b0}};
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    wire [2:0] load_tag = load_desc[TAG_LSB+:3];
    wire [2:0] read_tag = u_engine.u_queue_ram.rdata_reg[TAG_LSB+:3];
    wire [2:0] job_word_tag = u_engine.u_queue_ram.mem_reg[{engine_ctx, u_engine.slot_reg}][TAG_LSB+:3];
    wire [CW-1:0] read_ctx = u_engine.read_ctx_reg;

    always @(posedge clk) begin
        if (rst_n) begin
            // No overflow, nothing lost or duplicated
            count_bound_0: assert (queue_count[0+:3] <= QD);
            count_bound_1: assert (queue_count[3+:3] <= QD);
            count_exact_0: assert (queue_count[0+:3] == held[0]);
            count_exact_1: assert (queue_count[3+:3] == held[1]);

            // First in, first out: a pop takes the head, its load brings it
            pop_held_0: assert (!pop[0] || held[0] != 0);
            pop_held_1: assert (!pop[1] || held[1] != 0);
            load_order: assert (!load_valid || (load_open_reg[load_ctx] && (load_tag == popped_seq_reg[load_ctx])));

            // An abort stops a load of its own context in the same cycle.
            // The counts above show that it drains no other context.
            load_not_aborted: assert (!(load_valid && discard && (discard_ctx_in == load_ctx)));

            // A preparation is for a queued head or a sweep waiting for it
            prep_wanted: assert (!prep_valid || (!next_valid_reg[prep_ctx] &&
                                                 (prep_wait_reg[prep_ctx] || held[prep_ctx] != 0)));

            // Lines of queued descriptors
            lines_used: assert (queue_line_used == line_expect_reg);

            // Inductive support
            pointer_0: assert (u_engine.rd_ptr_reg[0] == head_ptr_reg[0]);
            pointer_1: assert (u_engine.rd_ptr_reg[1] == head_ptr_reg[1]);
            stored: assert (store_match);
            popped_kept: assert (popped_match);
            state_range: assert ((state <= ST_WAIT) || ((state >= 4'd8) && (state <= ST_CAL_WAIT)));
            pending_open_0: assert (u_engine.load_pending_reg[0] == (load_open_reg[0] &&
                                    !(u_engine.read_valid_reg && read_ctx == 1'b0)));
            pending_open_1: assert (u_engine.load_pending_reg[1] == (load_open_reg[1] &&
                                    !(u_engine.read_valid_reg && read_ctx == 1'b1)));
            read_open: assert (!u_engine.read_valid_reg || (load_open_reg[read_ctx] &&
                                                             (read_tag == popped_seq_reg[read_ctx])));
            open_running_0: assert (!load_open_reg[0] || running_reg[0]);
            open_running_1: assert (!load_open_reg[1] || running_reg[1]);
            read_not_job: assert (!(u_engine.read_valid_reg && state == ST_LOAD && !u_engine.held_reg));
            next_queued_0: assert (!next_valid_reg[0] || prep_wait_reg[0] || held[0] != 0);
            next_queued_1: assert (!next_valid_reg[1] || prep_wait_reg[1] || held[1] != 0);
            wait_running_0: assert (!prep_wait_reg[0] || running_reg[0]);
            wait_running_1: assert (!prep_wait_reg[1] || running_reg[1]);
            next_running_0: assert (!next_valid_reg[0] || running_reg[0]);
            next_running_1: assert (!next_valid_reg[1] || running_reg[1]);
            job_running: assert (!u_engine.prep_job || (state == ST_READ) || (state == ST_LOAD) ||
                                 running_reg[engine_ctx]);
            job_target: assert (!u_engine.prep_job ||
                                (!next_valid_reg[engine_ctx] &&
                                 (prep_wait_reg[engine_ctx] || held[engine_ctx] != 0) &&
                                 (job_seq_reg == (prep_wait_reg[engine_ctx] ? popped_seq_reg[engine_ctx]
                                                                            : head_seq_reg[engine_ctx]))));
            job_slot: assert (!u_engine.prep_job ||
                              (u_engine.slot_reg == head_ptr_reg[engine_ctx] - {1'b0, prep_wait_reg[engine_ctx]}));
            job_read: assert ((state != ST_READ) || u_engine.held_reg || (job_word_tag == job_seq_reg));
            job_loaded: assert ((state != ST_LOAD) || u_engine.held_reg || (read_tag == job_seq_reg));

            // A job on held fields is for a started sweep whose descriptor
            // was the last one read for its context
            job_held: assert (!(u_engine.prep_job && u_engine.held_reg) ||
                              (prep_wait_reg[engine_ctx] && !load_open_reg[engine_ctx] &&
                               (read_seq_reg[engine_ctx] == job_seq_reg)));
            held_after_read_0: assert (load_open_reg[0] || !prep_wait_reg[0] ||
                                       (read_seq_reg[0] == popped_seq_reg[0]));
            held_after_read_1: assert (load_open_reg[1] || !prep_wait_reg[1] ||
                                       (read_seq_reg[1] == popped_seq_reg[1]));
        end
    end

endmodule
