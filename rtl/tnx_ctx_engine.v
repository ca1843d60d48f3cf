// ============================================================================
// tnx_ctx_engine.v
// Descriptor queues, head preparation and shared divider jobs
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_engine #(
    parameter CONTEXTS = `TNX_CTX_N
) (
    input wire clk,
    input wire rst_n,

    // Submit from the register block
    input  wire                  i_submit_valid,
    input  wire [`TNX_CTX_W-1:0] i_submit_ctx,
    input  wire [         255:0] i_submit_desc,
    output wire                  o_submit_done,

    // Queue state
    output wire [  `TNX_CTX_N*3-1:0] o_queue_count,
    output wire [`TNX_LIM_LINES-1:0] o_queue_line_used,
    output wire [`TNX_RAMP_LOG2_MAX:0] o_queue_settle_below,

    // Queue head of every context
    output wire [              `TNX_CTX_N-1:0] o_head_lim_en,
    output wire [            `TNX_CTX_N*4-1:0] o_head_line,
    output wire [  `TNX_CTX_N*`TNX_RAMP_W-1:0] o_head_settle_log2,
    output wire [`TNX_CTX_N*`TNX_WEIGHT_W-1:0] o_head_weight,

    // Sweep starts and discard
    output wire [`TNX_CTX_N-1:0] o_job_load,
    input  wire [`TNX_CTX_N-1:0] i_pop,
    input wire [`TNX_CTX_N-1:0] i_next_valid,
    input wire [`TNX_CTX_N-1:0] i_prep_wait,
    input wire [`TNX_CTX_N-1:0] i_running,
    input wire                  i_discard_valid,
    input wire [`TNX_CTX_W-1:0] i_discard_ctx,

    // Tuning word and dwell of every running sweep, its start word while it
    // waits for its preparation
    input wire [  `TNX_CTX_N*`TNX_FCW_W-1:0] i_run_fcw,
    input wire [`TNX_CTX_N*`TNX_DWELL_W-1:0] i_run_dwell,

    // Descriptor of a started sweep, one cycle after its read
    output wire [`TNX_CTX_N-1:0] o_read_now,
    output wire                  o_load_valid,
    output wire [`TNX_CTX_W-1:0] o_load_ctx,
    output wire [         255:0] o_load_desc,

    // Preparation results
    output wire                     o_prep_valid,
    output wire [   `TNX_CTX_W-1:0] o_prep_ctx,
    output wire [   `TNX_INC_W-1:0] o_prep_inc,
    output wire [   `TNX_FCW_W-1:0] o_prep_quot,
    output wire [`TNX_POINTS_W-1:0] o_prep_rem,
    output wire [`TNX_POINTS_W-1:0] o_prep_last_index,
    output wire                     o_prep_down,
    output wire                     o_prep_list,

    // Calibration reciprocal
    input  wire                  i_cal_job_valid,
    input  wire [`TNX_FCW_W-1:0] i_cal_step,
    output wire                  o_cal_job_done,
    output wire [          31:0] o_cal_mant,
    output wire [           5:0] o_cal_shift
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam QD = `TNX_QUEUE_DEPTH;
    localparam FW = `TNX_FCW_W;
    localparam PW = `TNX_POINTS_W;
    localparam LN = `TNX_LIM_LINES;
    localparam IW = `TNX_INC_W;
    localparam DW = `TNX_DWELL_W;
    localparam HALF_W = 24;
    localparam RN = `TNX_RAMP_LOG2_MAX + 1;
    localparam [`TNX_SETTLE_W-1:0] SETTLE_ONE = 1;

    // Window increment floor(2^32 / D) starts from remainder 2^7 and takes
    // 25 steps. The check at submit keeps D at 256 or more, above 2^7.
    localparam [DW-1:0] INC_REM_INIT = 128;
    localparam [4:0] INC_STEPS = 5'd25;

    // Engine states
    localparam [3:0] ST_IDLE = 4'd0;
    localparam [3:0] ST_READ = 4'd1;
    localparam [3:0] ST_LOAD = 4'd2;
    localparam [3:0] ST_DIFF_LOW = 4'd3;
    localparam [3:0] ST_DIFF_HIGH = 4'd4;
    localparam [3:0] ST_STEP = 4'd5;
    localparam [3:0] ST_WAIT = 4'd6;
    localparam [3:0] ST_CAL_NORM = 4'd8;
    localparam [3:0] ST_CAL_DIV = 4'd9;
    localparam [3:0] ST_CAL_WAIT = 4'd10;

    // ------------------------------------------------------------------------
    // Queue pointers and slot metadata
    // ------------------------------------------------------------------------
    reg [1:0] rd_ptr_reg[0:CONTEXTS-1];
    reg [2:0] count_reg[0:CONTEXTS-1];
    reg load_pending_reg[0:CONTEXTS-1];
    reg slot_lim_reg[0:CONTEXTS*QD-1];
    reg [3:0] slot_line_reg[0:CONTEXTS*QD-1];
    reg [`TNX_RAMP_W-1:0] slot_settle_reg[0:CONTEXTS*QD-1];
    reg [`TNX_WEIGHT_W-1:0] slot_weight_reg[0:CONTEXTS*QD-1];
    reg [LN-1:0] line_used_reg;

    reg [3:0] state_reg;
    reg cal_pending_reg;
    reg [CW-1:0] ctx_reg;
    reg [1:0] slot_reg;
    reg held_reg;
    reg read_valid_reg;
    reg [CW-1:0] read_ctx_reg;
    reg [CW-1:0] read_rr_reg;

    // Stop word, point count and list flag of every started sweep
    reg [FW-1:0] held_stop_reg[0:CONTEXTS-1];
    reg [PW-1:0] held_points_reg[0:CONTEXTS-1];
    reg held_list_reg[0:CONTEXTS-1];

    wire prep_job = state_reg != ST_IDLE && state_reg < ST_CAL_NORM;
    wire own_discard = i_discard_valid && i_discard_ctx == ctx_reg && prep_job;

    function automatic discarded;
        input [CW-1:0] ctx;
        begin
            discarded = i_discard_valid && i_discard_ctx == ctx;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Queue RAM port
    // ------------------------------------------------------------------------
    // The job read goes first, then the descriptor of a started sweep, then a
    // submit. Jobs therefore keep fixed lengths. Descriptor reads take turns
    // over the contexts, so each is read within ten cycles of its pop.
    reg          read_found;
    reg [CW-1:0] read_ctx;
    reg [CW-1:0] read_probe;
    reg [CN-1:0] read_want;

    always @(*) begin : p_read_pick
        integer c;
        read_want = {CN{1'b0}};
        for (c = 0; c < CONTEXTS; c = c + 1) read_want[c] = load_pending_reg[c];
        read_found = 1'b0;
        read_ctx   = {CW{1'b0}};
        for (c = CN - 1; c >= 0; c = c - 1) begin
            read_probe = read_rr_reg + c[CW-1:0];
            if (read_want[read_probe]) begin
                read_found = 1'b1;
                read_ctx   = read_probe;
            end
        end
    end

    // A job for a started sweep whose descriptor has been read takes the
    // descriptor from the held fields, because its queue slot may be reused
    wire job_read = (state_reg == ST_READ) && !held_reg;
    wire load_read = read_found && !job_read;
    wire [1:0] submit_slot = rd_ptr_reg[i_submit_ctx] + count_reg[i_submit_ctx][1:0];
    wire submit_write = i_submit_valid && !job_read && !load_read;

    reg [4:0] ram_addr;

    always @(*) begin
        if (job_read) ram_addr = {ctx_reg, slot_reg};
        else if (load_read) ram_addr = {read_ctx, rd_ptr_reg[read_ctx] - 2'd1};
        else ram_addr = {i_submit_ctx, submit_slot};
    end

    wire [255:0] ram_rdata;
    // verilator lint_off UNUSEDSIGNAL
    // The queue word holds every descriptor field, only some are needed here.
    wire [31:0] ram_word1 = ram_rdata[63:32];
    // verilator lint_on UNUSEDSIGNAL

    // The queue RAM keeps every context's slots at any CONTEXTS, because it
    // maps to the smallest macro that holds them.
    tnx_ram_sp #(
        .DEPTH(CN * QD),
        .WIDTH(256)
    ) u_queue_ram (
        .clk    (clk),
        .i_en   (job_read || load_read || submit_write),
        .i_we   (submit_write),
        .i_addr (ram_addr),
        .i_wdata(i_submit_desc),
        .o_rdata(ram_rdata)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            read_valid_reg <= 1'b0;
            read_rr_reg    <= {CW{1'b0}};
        end else begin
            read_valid_reg <= load_read && !discarded(read_ctx);
            if (load_read) read_rr_reg <= read_ctx + 1'b1;
        end
        if (load_read) read_ctx_reg <= read_ctx;
    end

    // Held fields of a started sweep
    always @(posedge clk) begin
        if (read_valid_reg) begin
            held_stop_reg[read_ctx_reg]   <= {ram_rdata[5*32+:16], ram_rdata[4*32+:32]};
            held_points_reg[read_ctx_reg] <= ram_word1[`TNX_D1_POINTS];
            held_list_reg[read_ctx_reg]   <= ram_rdata[`TNX_D0_LIST];
        end
    end

    // ------------------------------------------------------------------------
    // Queue pointers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin : p_queue
        integer c;
        if (!rst_n) begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                rd_ptr_reg[c]       <= 2'd0;
                count_reg[c]        <= 3'd0;
                load_pending_reg[c] <= 1'b0;
            end
        end else begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                if (discarded(c[CW-1:0])) begin
                    count_reg[c]        <= 3'd0;
                    load_pending_reg[c] <= 1'b0;
                end else begin
                    if (i_pop[c]) rd_ptr_reg[c] <= rd_ptr_reg[c] + 2'd1;
                    count_reg[c] <= count_reg[c]
                        + {2'b00, submit_write && i_submit_ctx == c[CW-1:0]}
                        - {2'b00, i_pop[c]};
                    if (i_pop[c]) load_pending_reg[c] <= 1'b1;
                    else if (load_read && read_ctx == c[CW-1:0]) load_pending_reg[c] <= 1'b0;
                end
            end
        end
    end

    // Largest ramp log2 that a settle covers, capped at the ramp maximum
    function automatic [`TNX_RAMP_W-1:0] settle_log2;
        input [`TNX_SETTLE_W-1:0] settle;
        integer k;
        begin
            settle_log2 = {`TNX_RAMP_W{1'b0}};
            for (k = 1; k < RN; k = k + 1) begin
                if (settle >= (SETTLE_ONE << k)) settle_log2 = k[`TNX_RAMP_W-1:0];
            end
        end
    endfunction

    // Metadata of queued slots
    always @(posedge clk) begin
        if (submit_write) begin
            slot_lim_reg[{i_submit_ctx, submit_slot}]    <= i_submit_desc[`TNX_D0_LIM_EN];
            slot_line_reg[{i_submit_ctx, submit_slot}]   <= i_submit_desc[`TNX_D0_LINE];
            slot_weight_reg[{i_submit_ctx, submit_slot}] <= i_submit_desc[`TNX_D0_WEIGHT];
            slot_settle_reg[{i_submit_ctx, submit_slot}] <=
                settle_log2(i_submit_desc[7*32+:`TNX_SETTLE_W]);
        end
    end

    reg [LN-1:0] line_used_next;
    reg [RN-1:0] settle_below;
    reg [   1:0] slot_age;

    always @(*) begin : p_line_use
        integer c;
        integer s;
        integer k;
        line_used_next = {LN{1'b0}};
        settle_below   = {RN{1'b0}};
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            for (s = 0; s < QD; s = s + 1) begin
                slot_age = s[1:0] - rd_ptr_reg[c];
                if ({1'b0, slot_age} < count_reg[c]) begin
                    if (slot_lim_reg[c*QD+s]) line_used_next[slot_line_reg[c*QD+s]] = 1'b1;
                    for (k = 0; k < RN; k = k + 1) begin
                        if (slot_settle_reg[c*QD+s] < k[`TNX_RAMP_W-1:0]) settle_below[k] = 1'b1;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) line_used_reg <= {LN{1'b0}};
        else line_used_reg <= line_used_next;
    end

    // ------------------------------------------------------------------------
    // Job selection
    // ------------------------------------------------------------------------
    // A context wants a job for its queue head until that head is prepared,
    // and for its running sweep while that sweep waits for its preparation.
    // The context that has wanted longest is served first, except that a
    // running context may go ahead of idle contexts once, which keeps the
    // head behind a short sweep prepared in time.
    reg  [CN-1:0] job_want;
    reg  [CN-1:0] job_urgent;
    reg  [CN-1:0] waiting_reg;
    reg  [CN-1:0] passed_reg;
    reg  [CN-1:0] older_reg   [0:CN-1];
    reg  [CN-1:0] older       [0:CN-1];

    always @(*) begin : p_job_want
        integer c;
        job_want   = {CN{1'b0}};
        job_urgent = {CN{1'b0}};
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            job_want[c] = !i_next_valid[c] && (i_prep_wait[c] || count_reg[c] != 3'd0)
                && !discarded(c[CW-1:0]) && !(prep_job && ctx_reg == c[CW-1:0]);
            job_urgent[c] = job_want[c] && i_running[c];
        end
    end

    // Wait order, lower index first among contexts that start in one cycle
    always @(*) begin : p_older
        integer i;
        integer j;
        for (i = 0; i < CN; i = i + 1) begin
            for (j = 0; j < CN; j = j + 1) begin
                if (i == j) older[i][j] = 1'b0;
                else if (waiting_reg[i] && waiting_reg[j]) older[i][j] = older_reg[i][j];
                else if (waiting_reg[i] || waiting_reg[j]) older[i][j] = waiting_reg[i];
                else older[i][j] = (i < j);
            end
        end
    end

    reg [CN-1:0] first_want;
    reg [CN-1:0] first_urgent;

    always @(*) begin : p_first
        integer i;
        integer j;
        first_want   = job_want;
        first_urgent = job_urgent;
        for (i = 0; i < CN; i = i + 1) begin
            for (j = 0; j < CN; j = j + 1) begin
                if (job_want[j] && older[j][i]) first_want[i] = 1'b0;
                if (job_urgent[j] && older[j][i]) first_urgent[i] = 1'b0;
            end
        end
    end

    wire job_found = job_want != {CN{1'b0}};
    wire job_jump = (first_want & (i_running | passed_reg)) == {CN{1'b0}}
                    && job_urgent != {CN{1'b0}};
    wire [CN-1:0] job_pick_onehot = job_jump ? first_urgent : first_want;
    wire job_pick = state_reg == ST_IDLE && !cal_pending_reg && job_found;
    reg [CW-1:0] job_ctx;

    always @(*) begin : p_job_ctx
        integer c;
        job_ctx = {CW{1'b0}};
        for (c = 0; c < CN; c = c + 1) begin
            if (job_pick_onehot[c]) job_ctx = c[CW-1:0];
        end
    end

    always @(posedge clk) begin : p_wait_order
        integer i;
        if (!rst_n) begin
            waiting_reg <= {CN{1'b0}};
            passed_reg  <= {CN{1'b0}};
        end else begin
            waiting_reg <= job_want;
            passed_reg  <= job_want & (passed_reg | ({CN{job_pick && job_jump}} & ~i_running));
        end
        for (i = 0; i < CN; i = i + 1) older_reg[i] <= older[i];
    end

    // ------------------------------------------------------------------------
    // Divider jobs
    // ------------------------------------------------------------------------
    reg [FW-1:0] cal_step_reg;
    reg [FW-1:0] cal_rem_init_reg;
    reg [5:0] cal_bits_reg;

    reg [FW-1:0] start_reg;
    reg [FW-1:0] stop_reg;
    reg [PW-1:0] last_index_reg;
    reg list_reg;
    reg step_reg;
    reg [HALF_W:0] up_low_reg;
    reg [HALF_W:0] down_low_reg;
    reg [FW-1:0] span_reg;
    reg down_reg;

    reg div_start;
    reg div_wide;
    reg [FW-1:0] div_divisor;
    reg [FW-1:0] div_rem_init;
    reg [FW-1:0] div_dividend;
    reg [5:0] div_count;
    wire div_done;
    wire [FW-1:0] div_quotient;
    // verilator lint_off UNUSEDSIGNAL
    // The remainder of a step division is below P - 1 and fits 16 bits.
    wire [FW-1:0] div_remainder;
    // verilator lint_on UNUSEDSIGNAL

    // Span of a linear sweep, high halves
    wire [HALF_W:0] up_high = {1'b0, stop_reg[FW-1:HALF_W]} - {1'b0, start_reg[FW-1:HALF_W]}
                              - {{HALF_W{1'b0}}, up_low_reg[HALF_W]};
    wire [HALF_W-1:0] down_high = start_reg[FW-1:HALF_W] - stop_reg[FW-1:HALF_W]
                                  - {{HALF_W - 1{1'b0}}, down_low_reg[HALF_W]};

    always @(*) begin
        div_start    = 1'b0;
        div_wide     = 1'b0;
        div_divisor  = {FW{1'b0}};
        div_rem_init = {FW{1'b0}};
        div_dividend = {FW{1'b0}};
        div_count    = 6'd0;

        case (state_reg)
            // Linear step |f_stop - f_start| / (P - 1)
            ST_STEP: begin
                div_start    = step_reg;
                div_divisor  = {{FW - PW{1'b0}}, last_index_reg};
                div_dividend = span_reg;
                div_count    = 6'd48;
            end

            // Reciprocal floor((2^(e+31) - 1) / step)
            ST_CAL_DIV: begin
                div_start    = 1'b1;
                div_wide     = 1'b1;
                div_divisor  = cal_step_reg;
                div_rem_init = cal_rem_init_reg;
                div_dividend = {32'hFFFF_FFFF, 16'h0000};
                div_count    = 6'd32;
            end

            default: ;
        endcase
    end

    tnx_ctx_div u_div (
        .clk        (clk),
        .rst_n      (rst_n),
        .i_clear    (own_discard),
        .i_start    (div_start),
        .i_wide     (div_wide),
        .i_divisor  (div_divisor),
        .i_rem_init (div_rem_init),
        .i_dividend (div_dividend),
        .i_count    (div_count),
        .o_done     (div_done),
        .o_quotient (div_quotient),
        .o_remainder(div_remainder)
    );

    // Descriptor fields of the job, from the queue or held
    wire          job_list   = held_reg ? held_list_reg[ctx_reg] : ram_rdata[`TNX_D0_LIST];
    wire [PW-1:0] job_points = held_reg ? held_points_reg[ctx_reg] : ram_word1[`TNX_D1_POINTS];
    wire [FW-1:0] job_start  = held_reg ? i_run_fcw[ctx_reg*FW+:FW]
                                        : {ram_rdata[3*32+:16], ram_rdata[2*32+:32]};
    wire [FW-1:0] job_stop   = held_reg ? held_stop_reg[ctx_reg]
                                        : {ram_rdata[5*32+:16], ram_rdata[4*32+:32]};
    wire [DW-1:0] job_dwell  = held_reg ? i_run_dwell[ctx_reg*DW+:DW] : ram_rdata[6*32+:DW];

    // Window increment divider, beside the linear step
    reg          inc_busy_reg;
    reg [   4:0] inc_count_reg;
    reg [DW-1:0] inc_divisor_reg;
    reg [DW-1:0] inc_rem_reg;
    reg [IW-1:0] inc_quot_reg;

    wire [DW:0] inc_trial = {inc_rem_reg, 1'b0};
    wire [DW+1:0] inc_diff = {1'b0, inc_trial} - {2'b00, inc_divisor_reg};
    wire inc_fits = !inc_diff[DW+1];

    always @(posedge clk) begin
        if (!rst_n || own_discard) begin
            inc_busy_reg <= 1'b0;
        end else if (state_reg == ST_LOAD) begin
            inc_busy_reg <= 1'b1;
        end else if (inc_busy_reg && inc_count_reg == 5'd1) begin
            inc_busy_reg <= 1'b0;
        end

        if (state_reg == ST_LOAD) begin
            inc_count_reg   <= INC_STEPS;
            inc_divisor_reg <= job_dwell;
            inc_rem_reg     <= INC_REM_INIT;
        end else if (inc_busy_reg) begin
            inc_count_reg <= inc_count_reg - 5'd1;
            inc_rem_reg   <= inc_fits ? inc_diff[DW-1:0] : inc_trial[DW-1:0];
            inc_quot_reg  <= {inc_quot_reg[IW-2:0], inc_fits};
        end
    end

    // Bit length of the calibration step and the top of its dividend
    function automatic [5:0] bit_length;
        input [FW-1:0] value;
        integer b;
        begin
            bit_length = 6'd0;
            for (b = 0; b < FW; b = b + 1) begin
                if (value[b]) bit_length = b[5:0] + 6'd1;
            end
        end
    endfunction

    function automatic [FW-1:0] below_top;
        input [FW-1:0] value;
        integer b;
        begin
            below_top = {FW{1'b0}};
            for (b = FW - 2; b >= 0; b = b - 1) begin
                below_top[b] = below_top[b+1] | value[b+1];
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------
    reg cal_done_reg;

    wire job_done = (state_reg == ST_WAIT) && !inc_busy_reg && (!step_reg || div_done);

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= ST_IDLE;
            ctx_reg         <= {CW{1'b0}};
            slot_reg        <= 2'd0;
            held_reg        <= 1'b0;
            cal_pending_reg <= 1'b0;
            cal_done_reg    <= 1'b0;
        end else begin
            cal_done_reg <= 1'b0;

            if (i_cal_job_valid) begin
                cal_pending_reg <= 1'b1;
                cal_step_reg    <= i_cal_step;
            end

            if (own_discard) begin
                state_reg <= ST_IDLE;
            end else begin
                case (state_reg)
                    ST_IDLE: begin
                        if (cal_pending_reg) begin
                            state_reg <= ST_CAL_NORM;
                        end else if (job_found) begin
                            state_reg <= ST_READ;
                            ctx_reg   <= job_ctx;
                            slot_reg  <= rd_ptr_reg[job_ctx] - {1'b0, i_prep_wait[job_ctx]};
                            held_reg  <= i_prep_wait[job_ctx] && !load_pending_reg[job_ctx];
                        end
                    end

                    ST_READ: state_reg <= ST_LOAD;

                    ST_LOAD: begin
                        state_reg      <= ST_DIFF_LOW;
                        list_reg       <= job_list;
                        last_index_reg <= job_points - 1'b1;
                        step_reg       <= !job_list && job_points != {{PW - 1{1'b0}}, 1'b1};
                        start_reg      <= job_start;
                        stop_reg       <= job_stop;
                    end

                    ST_DIFF_LOW: begin
                        state_reg <= ST_DIFF_HIGH;
                        up_low_reg <= {1'b0, stop_reg[HALF_W-1:0]} - {1'b0, start_reg[HALF_W-1:0]};
                        down_low_reg <= {1'b0, start_reg[HALF_W-1:0]} - {1'b0, stop_reg[HALF_W-1:0]};
                    end

                    ST_DIFF_HIGH: begin
                        state_reg <= ST_STEP;
                        down_reg  <= up_high[HALF_W];
                        if (up_high[HALF_W]) begin
                            span_reg <= {down_high, down_low_reg[HALF_W-1:0]};
                        end else begin
                            span_reg <= {up_high[HALF_W-1:0], up_low_reg[HALF_W-1:0]};
                        end
                    end

                    ST_STEP: state_reg <= ST_WAIT;

                    ST_WAIT: begin
                        if (job_done) state_reg <= ST_IDLE;
                    end

                    ST_CAL_NORM: begin
                        cal_bits_reg     <= bit_length(cal_step_reg);
                        cal_rem_init_reg <= below_top(cal_step_reg);
                        state_reg        <= ST_CAL_DIV;
                    end

                    ST_CAL_DIV: begin
                        cal_pending_reg <= 1'b0;
                        state_reg       <= ST_CAL_WAIT;
                    end

                    ST_CAL_WAIT: begin
                        if (div_done) begin
                            cal_done_reg <= 1'b1;
                            state_reg    <= ST_IDLE;
                        end
                    end

                    default: state_reg <= ST_IDLE;
                endcase
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign o_submit_done        = submit_write;
    assign o_queue_line_used    = line_used_reg;
    assign o_queue_settle_below = settle_below;

    genvar g;
    generate
        for (g = 0; g < CONTEXTS; g = g + 1) begin : g_ctx
            assign o_queue_count[g*3+:3] = count_reg[g];
            assign o_head_lim_en[g] = slot_lim_reg[g*QD+rd_ptr_reg[g]];
            assign o_head_line[g*4+:4] = slot_line_reg[g*QD+rd_ptr_reg[g]];
            assign o_head_settle_log2[g*`TNX_RAMP_W+:`TNX_RAMP_W] = slot_settle_reg[g*QD+rd_ptr_reg[g]];
            assign o_head_weight[g*`TNX_WEIGHT_W+:`TNX_WEIGHT_W] = slot_weight_reg[g*QD+rd_ptr_reg[g]];
            assign o_read_now[g] = load_read && read_ctx == g[CW-1:0];
            assign o_job_load[g] = state_reg == ST_LOAD && ctx_reg == g[CW-1:0];
        end

        for (g = CONTEXTS; g < CN; g = g + 1) begin : g_ctx_absent
            assign o_queue_count[g*3+:3] = 3'd0;
            assign o_head_lim_en[g] = 1'b0;
            assign o_head_line[g*4+:4] = 4'd0;
            assign o_head_settle_log2[g*`TNX_RAMP_W+:`TNX_RAMP_W] = {`TNX_RAMP_W{1'b0}};
            assign o_head_weight[g*`TNX_WEIGHT_W+:`TNX_WEIGHT_W] = {`TNX_WEIGHT_W{1'b0}};
            assign o_read_now[g] = 1'b0;
            assign o_job_load[g] = 1'b0;
        end
    endgenerate

    assign o_load_valid      = read_valid_reg && !discarded(read_ctx_reg);
    assign o_load_ctx        = read_ctx_reg;
    assign o_load_desc       = ram_rdata;

    // Results are taken from the dividers in the cycle the job ends
    assign o_prep_valid      = job_done && !own_discard;
    assign o_prep_ctx        = ctx_reg;
    assign o_prep_inc        = inc_quot_reg;
    assign o_prep_quot       = step_reg ? div_quotient : {FW{1'b0}};
    assign o_prep_rem        = step_reg ? div_remainder[PW-1:0] : {PW{1'b0}};
    assign o_prep_last_index = last_index_reg;
    assign o_prep_down       = down_reg;
    assign o_prep_list       = list_reg;

    assign o_cal_job_done    = cal_done_reg;
    assign o_cal_mant        = div_quotient[31:0];
    assign o_cal_shift       = cal_bits_reg;

endmodule
