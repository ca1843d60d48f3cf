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
    input wire [`TNX_CTX_N-1:0] running_in,
    input wire                  discard_in,
    input wire [`TNX_CTX_W-1:0] discard_ctx_in,
    input wire                  cal_job_in,
    input wire [`TNX_FCW_W-1:0] cal_step_in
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
    localparam [3:0] ST_DIFF_LOW = 4'd3;
    localparam [3:0] ST_PREP = 4'd7;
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
    // head_seq is the sequence number of the next descriptor to load,
    // submit_seq that of the next one submitted, and head_ptr its position
    reg  [   2:0] submit_seq_reg [0:CN-1];
    reg  [   2:0] head_seq_reg   [0:CN-1];
    reg  [   1:0] head_ptr_reg   [0:CN-1];
    reg           shadow_lim     [0:CN*QD-1];
    reg  [   3:0] shadow_line    [0:CN*QD-1];
    reg  [CN-1:0] load_open_reg;
    reg  [LN-1:0] line_expect_reg;

    wire [   2:0] held           [0:CN-1];

    genvar gc;
    generate
        for (gc = 0; gc < CN; gc = gc + 1) begin : g_held
            assign held[gc] = submit_seq_reg[gc] - head_seq_reg[gc];
        end
    endgenerate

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
    wire [  CN*3-1:0] queue_count;
    wire [    LN-1:0] queue_line_used;
    wire              submit_done;
    wire              load_valid;
    wire [    CW-1:0] load_ctx;
    wire [     255:0] load_desc;
    wire              prep_valid;
    wire [    CW-1:0] prep_ctx;

    tnx_ctx_engine u_engine (
        .clk              (clk),
        .rst_n            (rst_n),
        .i_submit_valid   (submit_in && rst_n),
        .i_submit_ctx     (submit_ctx_in),
        .i_submit_desc    (submit_desc_in),
        .o_submit_done    (submit_done),
        .o_queue_count    (queue_count),
        .o_queue_line_used(queue_line_used),
        .i_running        (running_in),
        .i_discard_valid  (discard_in && rst_n),
        .i_discard_ctx    (discard_ctx_in),
        .o_load_valid     (load_valid),
        .o_load_ctx       (load_ctx),
        .o_load_desc      (load_desc),
        .o_prep_valid     (prep_valid),
        .o_prep_ctx       (prep_ctx),
        .o_prep_inc       (),
        .o_prep_quot      (),
        .o_prep_rem       (),
        .o_prep_last_index(),
        .o_prep_down      (),
        .i_cal_job_valid  (cal_job_in && rst_n),
        .i_cal_step       (cal_step_in),
        .o_cal_job_done   (),
        .o_cal_mant       (),
        .o_cal_shift      ()
    );

    // ------------------------------------------------------------------------
    // Shadow update
    // ------------------------------------------------------------------------
    wire       discard = discard_in && rst_n;
    wire [1:0] submit_position = head_ptr_reg[submit_ctx_in] + held[submit_ctx_in][1:0];

    integer    c;
    integer    s;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (c = 0; c < CN; c = c + 1) begin
                submit_seq_reg[c] <= 3'd0;
                head_seq_reg[c]   <= 3'd0;
                head_ptr_reg[c]   <= 2'd0;
            end
            load_open_reg <= {CN{1'b0}};
        end else begin
            for (c = 0; c < CN; c = c + 1) begin
                if (submit_done && (submit_ctx_in == c[CW-1:0])) begin
                    submit_seq_reg[c] <= submit_seq_reg[c] + 1'b1;
                end
                if (discard && (discard_ctx_in == c[CW-1:0])) begin
                    head_seq_reg[c]  <= submit_seq_reg[c];
                    load_open_reg[c] <= 1'b0;
                end else if (load_valid && (load_ctx == c[CW-1:0])) begin
                    head_seq_reg[c]  <= head_seq_reg[c] + 1'b1;
                    head_ptr_reg[c]  <= head_ptr_reg[c] + 1'b1;
                    load_open_reg[c] <= 1'b1;
                end else if (prep_valid && (prep_ctx == c[CW-1:0])) begin
                    load_open_reg[c] <= 1'b0;
                end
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
    reg [   1:0] position;

    always @(*) begin
        line_expect = {LN{1'b0}};
        store_match = 1'b1;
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
        end
    end

    always @(posedge clk) begin
        line_expect_reg <= rst_n ? line_expect : {LN{1'b0}};
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    wire [2:0] load_tag = load_desc[TAG_LSB+:3];
    wire [3:0] state = u_engine.state_reg;
    wire [CW-1:0] engine_ctx = u_engine.ctx_reg;
    wire [2:0] read_tag = u_engine.u_queue_ram.rdata_reg[TAG_LSB+:3];

    always @(posedge clk) begin
        if (rst_n) begin
            // No overflow, nothing lost or duplicated
            count_bound_0: assert (queue_count[0+:3] <= QD);
            count_bound_1: assert (queue_count[3+:3] <= QD);
            count_exact_0: assert (queue_count[0+:3] == held[0]);
            count_exact_1: assert (queue_count[3+:3] == held[1]);

            // First in, first out
            load_order: assert (!load_valid || ((held[load_ctx] != 0) && (load_tag == head_seq_reg[load_ctx])));

            // An abort stops a load of its own context in the same cycle.
            // The counts above show that it drains no other context.
            load_not_aborted: assert (!(load_valid && discard && (discard_ctx_in == load_ctx)));
            prep_of_open_load: assert (!prep_valid || load_open_reg[prep_ctx]);

            // Lines of queued descriptors
            lines_used: assert (queue_line_used == line_expect_reg);

            // Inductive support
            pointer_0: assert (u_engine.rd_ptr_reg[0] == head_ptr_reg[0]);
            pointer_1: assert (u_engine.rd_ptr_reg[1] == head_ptr_reg[1]);
            stored: assert (store_match);
            state_range: assert (state <= ST_CAL_WAIT);
            read_held: assert ((state != ST_READ) || (held[engine_ctx] != 0));
            load_held: assert ((state != ST_LOAD) || ((held[engine_ctx] != 0) && (read_tag == head_seq_reg[engine_ctx])));
            prep_open: assert (!((state >= ST_DIFF_LOW) && (state <= ST_PREP)) || load_open_reg[engine_ctx]);
            prep_pending: assert (!u_engine.prep_valid_reg || (load_open_reg[engine_ctx] && (state == ST_IDLE)));
        end
    end

endmodule
