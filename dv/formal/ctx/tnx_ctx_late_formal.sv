// ============================================================================
// tnx_ctx_late_formal.sv
// First point after a late swap granted at once
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_late_formal (
    input wire clk,
    input wire rst_n_in,

    // Free choices of the environment
    input wire [           `TNX_CTX_N*3-1:0] queue_count_in,
    input wire [             `TNX_CTX_N-1:0] head_lim_en_in,
    input wire [           `TNX_CTX_N*4-1:0] head_line_in,
    input wire [`TNX_CTX_N*`TNX_RAMP_W-1:0]  head_settle_log2_in,
    input wire [`TNX_CTX_N*`TNX_WEIGHT_W-1:0] head_weight_in,
    input wire [             `TNX_CTX_N-1:0] job_load_in,
    input wire [             `TNX_CTX_N-1:0] read_now_in,
    input wire [                      255:0] load_desc_in,
    input wire                               prep_valid_in,
    input wire [             `TNX_CTX_W-1:0] prep_ctx_in,
    input wire [             `TNX_INC_W-1:0] prep_inc_in,
    input wire [             `TNX_FCW_W-1:0] prep_quot_in,
    input wire [          `TNX_POINTS_W-1:0] prep_rem_in,
    input wire [          `TNX_POINTS_W-1:0] prep_last_index_in,
    input wire                               prep_down_in,
    input wire                               prep_list_in,
    input wire [             `TNX_CTX_N-1:0] take_in,
    input wire                               discard_in,
    input wire [             `TNX_CTX_W-1:0] discard_ctx_in,
    input wire [           `TNX_CTX_N*3-1:0] list_count_in,
    input wire [`TNX_CTX_N*`TNX_FCW_W-1:0]   list_entry_in,
    input wire [           `TNX_CTX_N*2-1:0] list_code_in,
    input wire                               active_bank_in,
    input wire [                        1:0] bank_valid_in
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam PREP_SPACING = 29;
    localparam READ_WAIT = 8;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Queue engine rules
    // ------------------------------------------------------------------------
    // Preparations end at least PREP_SPACING cycles apart. The descriptor of
    // a started sweep is read at most READ_WAIT cycles after its read becomes
    // due, which allows for eight contexts, and is loaded in the next cycle
    // unless its context is aborted. tnx_ctx_prep_formal proves both on the
    // engine, the read wait as 2 cycles at two contexts.
    wire [CN-1:0] pop;
    wire          discard = discard_in && rst_n;

    reg  [CN-1:0] read_due_reg;
    reg  [   3:0] read_wait_reg [0:CN-1];
    reg           read_valid_reg;
    reg  [CW-1:0] read_ctx_reg;
    reg  [   4:0] prep_gap_reg;
    reg  [CW-1:0] prep_last_reg;
    reg  [CN-1:0] late_seen_reg;

    reg           read_found;
    reg  [CW-1:0] read_ctx;

    integer c;
    genvar  gc;

    always @(*) begin
        read_found = 1'b0;
        read_ctx   = {CW{1'b0}};
        for (c = 0; c < CN; c = c + 1) begin
            if (read_now_in[c]) begin
                read_found = 1'b1;
                read_ctx   = c[CW-1:0];
            end
        end
    end

    wire load_valid = read_valid_reg && !(discard && (discard_ctx_in == read_ctx_reg));

    always @(posedge clk) begin
        if (!rst_n) begin
            read_due_reg   <= {CN{1'b0}};
            read_valid_reg <= 1'b0;
        end else begin
            read_valid_reg <= read_found && !(discard && (discard_ctx_in == read_ctx));
            for (c = 0; c < CN; c = c + 1) begin
                if (discard && (discard_ctx_in == c[CW-1:0])) read_due_reg[c] <= 1'b0;
                else if (pop[c]) read_due_reg[c] <= 1'b1;
                else if (read_now_in[c]) read_due_reg[c] <= 1'b0;
            end
        end
        if (read_found) read_ctx_reg <= read_ctx;

        for (c = 0; c < CN; c = c + 1) begin
            if (!rst_n || !read_due_reg[c] || read_now_in[c]) read_wait_reg[c] <= 4'd0;
            else if (read_wait_reg[c] != 4'd15) read_wait_reg[c] <= read_wait_reg[c] + 4'd1;
        end

        if (!rst_n) prep_gap_reg <= PREP_SPACING[4:0];
        else if (prep_valid_in) prep_gap_reg <= 5'd1;
        else if (prep_gap_reg < PREP_SPACING[4:0]) prep_gap_reg <= prep_gap_reg + 5'd1;
        if (prep_valid_in) prep_last_reg <= prep_ctx_in;

        if (!rst_n) late_seen_reg <= {CN{1'b0}};
        else late_seen_reg <= late_seen_reg | u_sweep.late_first_reg;
    end

    always @(*) begin
        if (rst_n) begin
            assume ((read_now_in & (read_now_in - 1'b1)) == {CN{1'b0}});
            assume ((read_now_in & ~read_due_reg) == {CN{1'b0}});
            assume (!read_due_reg[0] || (read_wait_reg[0] < READ_WAIT) || read_now_in[0]);
            assume (!read_due_reg[1] || (read_wait_reg[1] < READ_WAIT) || read_now_in[1]);
            assume (!prep_valid_in || (prep_gap_reg >= PREP_SPACING[4:0]));
        end
    end

    // ------------------------------------------------------------------------
    // Sweep block
    // ------------------------------------------------------------------------
    tnx_ctx_sweep #(
        .CONTEXTS(CN)
    ) u_sweep (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_queue_count     (queue_count_in),
        .i_head_lim_en     (head_lim_en_in),
        .i_head_line       (head_line_in),
        .i_head_settle_log2(head_settle_log2_in),
        .i_head_weight     (head_weight_in),
        .i_job_load        (job_load_in),
        .o_pop             (pop),
        .o_next_valid      (),
        .o_prep_wait       (),
        .i_read_now        (read_now_in),
        .i_load_valid      (load_valid),
        .i_load_ctx        (read_ctx_reg),
        .i_load_desc       (load_desc_in),
        .i_prep_valid      (prep_valid_in && rst_n),
        .i_prep_ctx        (prep_ctx_in),
        .i_prep_inc        (prep_inc_in),
        .i_prep_quot       (prep_quot_in),
        .i_prep_rem        (prep_rem_in),
        .i_prep_last_index (prep_last_index_in),
        .i_prep_down       (prep_down_in),
        .i_prep_list       (prep_list_in),
        .i_take            (take_in),
        .i_discard_valid   (discard),
        .i_discard_ctx     (discard_ctx_in),
        .i_list_count      (list_count_in),
        .i_list_entry      (list_entry_in),
        .i_list_code       (list_code_in),
        .o_list_pop        (),
        .i_active_bank     (active_bank_in),
        .i_bank_valid      (bank_valid_in),
        .o_head_valid      (),
        .o_head_point      (),
        .o_head_weight     (),
        .o_running         (),
        .o_bank_used       (),
        .o_line_used       (),
        .o_settle_below    (),
        .o_err_valid       (),
        .o_err_ctx         (),
        .o_err_code        (),
        .o_err_flush       ()
    );

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    wire [CN-1:0] late_first = u_sweep.late_first_reg;
    wire [CN-1:0] late_want = u_sweep.late_want;
    wire          grant_found = u_sweep.grant_found;
    wire [CW-1:0] grant_ctx = u_sweep.grant_ctx;

    always @(posedge clk) begin
        if (rst_n) begin
            late_first_single: assert (!(late_first[0] && late_first[1]));
            late_first_served: assert ((late_want == {CN{1'b0}}) || (grant_found && late_want[grant_ctx]));

            // A late first point meets another linear first point, and the
            // two contexts have late first points one after the other
            late_meets_first: cover (late_want[1] && u_sweep.first_want[0]);
            late_after_late: cover (late_first[1] && late_seen_reg[0]);
        end
    end

    // ------------------------------------------------------------------------
    // Inductive support
    // ------------------------------------------------------------------------
    // A late first point is held only while its descriptor read is due, and
    // that read comes within READ_WAIT cycles, long before the next
    // preparation can end.
    reg [CN-1:0] running;
    reg [CN-1:0] head_valid;
    reg [CN-1:0] gen_pending;
    reg [CN-1:0] gen_busy;
    reg [CN-1:0] list;
    reg [CN-1:0] desc_wait;
    reg [CN-1:0] prep_wait;
    reg [CN-1:0] next_valid;
    reg [CN-1:0] staged;
    reg [CN-1:0] staged_late;
    reg [CN-1:0] loading;
    reg [   2:0] stage_count [0:CN-1];

    always @(*) begin
        for (c = 0; c < CN; c = c + 1) begin
            running[c]     = u_sweep.running_reg[c];
            head_valid[c]  = u_sweep.head_valid_reg[c];
            gen_pending[c] = u_sweep.gen_pending_reg[c];
            gen_busy[c]    = u_sweep.gen_busy_reg[c];
            list[c]        = u_sweep.list_reg[c];
            desc_wait[c]   = u_sweep.desc_wait_reg[c];
            prep_wait[c]   = u_sweep.prep_wait_reg[c];
            next_valid[c]  = u_sweep.next_valid_reg[c];
            loading[c]     = read_valid_reg && (read_ctx_reg == c[CW-1:0]);
            staged_late[c] = (u_sweep.s1_valid_reg && (u_sweep.s1_ctx_reg == c[CW-1:0]))
                || (u_sweep.s2_valid_reg && (u_sweep.s2_ctx_reg == c[CW-1:0]))
                || (u_sweep.s3_valid_reg && (u_sweep.s3_ctx_reg == c[CW-1:0]))
                || (u_sweep.s4_valid_reg && (u_sweep.s4_ctx_reg == c[CW-1:0]));
            staged[c]      = staged_late[c] || (u_sweep.s0_valid_reg && (u_sweep.s0_ctx_reg == c[CW-1:0]));
            stage_count[c] = {2'b00, u_sweep.s0_valid_reg && (u_sweep.s0_ctx_reg == c[CW-1:0])}
                + {2'b00, u_sweep.s1_valid_reg && (u_sweep.s1_ctx_reg == c[CW-1:0])}
                + {2'b00, u_sweep.s2_valid_reg && (u_sweep.s2_ctx_reg == c[CW-1:0])}
                + {2'b00, u_sweep.s3_valid_reg && (u_sweep.s3_ctx_reg == c[CW-1:0])}
                + {2'b00, u_sweep.s4_valid_reg && (u_sweep.s4_ctx_reg == c[CW-1:0])};
        end
    end

    generate
        for (gc = 0; gc < CN; gc = gc + 1) begin : g_support
            always @(posedge clk) begin
                if (rst_n) begin
                    due_waits: assert (!read_due_reg[gc] || desc_wait[gc]);
                    wait_read: assert (!desc_wait[gc] || read_due_reg[gc] || loading[gc]);
                    due_not_loading: assert (!(read_due_reg[gc] && loading[gc]));
                    loading_waits: assert (!loading[gc] || desc_wait[gc]);
                    wait_running: assert (!desc_wait[gc] || running[gc]);
                    wait_no_head: assert (!desc_wait[gc] || !head_valid[gc]);
                    wait_no_stage: assert (!desc_wait[gc] || !staged_late[gc]);
                    wait_s0: assert (!desc_wait[gc] || !staged[gc] || loading[gc]);
                    staged_busy: assert (!staged[gc] || gen_busy[gc]);
                    staged_once: assert (stage_count[gc] <= 3'd1);
                    pending_idle: assert (!gen_pending[gc] || (!gen_busy[gc] && !head_valid[gc] && running[gc]));
                    head_idle: assert (!head_valid[gc] || (!gen_busy[gc] && running[gc]));
                    busy_running: assert (!gen_busy[gc] || running[gc]);
                    prep_wait_idle: assert (!prep_wait[gc] || (running[gc] && !gen_pending[gc] && !gen_busy[gc]
                                                               && !head_valid[gc]));
                    swap_fresh: assert (!(next_valid[gc] && prep_wait[gc]) ||
                                        ((prep_last_reg == gc[CW-1:0]) && (prep_gap_reg == 5'd1)));
                    late_ready: assert (!late_first[gc] || (gen_pending[gc] && !gen_busy[gc] && !list[gc]
                                                            && !prep_wait[gc]));
                    late_own: assert (!late_first[gc] || ((prep_last_reg == gc[CW-1:0]) && (prep_gap_reg >= 5'd2)));
                    late_due: assert (!(late_first[gc] && read_due_reg[gc]) ||
                                      ({2'b00, prep_gap_reg} <= {3'd0, read_wait_reg[gc]} + 7'd2));
                    late_loading: assert (!(late_first[gc] && desc_wait[gc] && !read_due_reg[gc]) ||
                                          (loading[gc] && (prep_gap_reg <= READ_WAIT + 3)));
                    late_loaded: assert (!late_first[gc] || desc_wait[gc] || (prep_gap_reg <= READ_WAIT + 4));
                end
            end
        end
    endgenerate

endmodule
