// ============================================================================
// tnx_ctx_engine.v
// Descriptor queues, sweep start and shared divider jobs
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

    // Sweep state and discard
    input wire [`TNX_CTX_N-1:0] i_running,
    input wire                  i_discard_valid,
    input wire [`TNX_CTX_W-1:0] i_discard_ctx,

    // Sweep load and preparation results
    output wire                     o_load_valid,
    output wire [   `TNX_CTX_W-1:0] o_load_ctx,
    output wire [            255:0] o_load_desc,
    output wire                     o_prep_valid,
    output wire [   `TNX_CTX_W-1:0] o_prep_ctx,
    output wire [   `TNX_INC_W-1:0] o_prep_inc,
    output wire [   `TNX_FCW_W-1:0] o_prep_quot,
    output wire [`TNX_POINTS_W-1:0] o_prep_rem,
    output wire [`TNX_POINTS_W-1:0] o_prep_last_index,
    output wire                     o_prep_down,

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
    localparam HALF_W = 24;
    localparam RN = `TNX_RAMP_LOG2_MAX + 1;
    localparam [`TNX_SETTLE_W-1:0] SETTLE_ONE = 1;

    // Engine states
    localparam [3:0] ST_IDLE = 4'd0;
    localparam [3:0] ST_READ = 4'd1;
    localparam [3:0] ST_LOAD = 4'd2;
    localparam [3:0] ST_DIFF_LOW = 4'd3;
    localparam [3:0] ST_DIFF_HIGH = 4'd4;
    localparam [3:0] ST_WAIT_INC = 4'd5;
    localparam [3:0] ST_WAIT_STEP = 4'd6;
    localparam [3:0] ST_PREP = 4'd7;
    localparam [3:0] ST_CAL_NORM = 4'd8;
    localparam [3:0] ST_CAL_DIV = 4'd9;
    localparam [3:0] ST_CAL_WAIT = 4'd10;

    // ------------------------------------------------------------------------
    // Queue pointers and line metadata
    // ------------------------------------------------------------------------
    reg [1:0] rd_ptr_reg[0:CONTEXTS-1];
    reg [2:0] count_reg[0:CONTEXTS-1];
    reg slot_lim_reg[0:CONTEXTS*QD-1];
    reg [3:0] slot_line_reg[0:CONTEXTS*QD-1];
    reg [LN-1:0] line_used_reg;
    reg [`TNX_RAMP_W-1:0] slot_settle_reg[0:CONTEXTS*QD-1];

    reg [3:0] state_reg;
    reg [CW-1:0] ctx_reg;
    reg [CW-1:0] rr_reg;

    wire ram_read = (state_reg == ST_READ);
    wire submit_write = i_submit_valid && !ram_read;
    wire [1:0] submit_slot = rd_ptr_reg[i_submit_ctx] + count_reg[i_submit_ctx][1:0];
    wire pop = (state_reg == ST_LOAD);

    wire [4:0] ram_addr = ram_read ? {ctx_reg, rd_ptr_reg[ctx_reg]} : {i_submit_ctx, submit_slot};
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
        .i_en   (ram_read || submit_write),
        .i_we   (submit_write),
        .i_addr (ram_addr),
        .i_wdata(i_submit_desc),
        .o_rdata(ram_rdata)
    );


    always @(posedge clk) begin : p_queue
        integer c;
        if (!rst_n) begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                rd_ptr_reg[c] <= 2'd0;
                count_reg[c]  <= 3'd0;
            end
        end else begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                if (i_discard_valid && i_discard_ctx == c[CW-1:0]) begin
                    count_reg[c] <= 3'd0;
                end else begin
                    if (pop && ctx_reg == c[CW-1:0]) rd_ptr_reg[c] <= rd_ptr_reg[c] + 2'd1;
                    count_reg[c] <= count_reg[c]
                        + {2'b00, submit_write && i_submit_ctx == c[CW-1:0]}
                        - {2'b00, pop && ctx_reg == c[CW-1:0]};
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

    // Line and settle metadata of queued slots
    always @(posedge clk) begin
        if (submit_write) begin
            slot_lim_reg[{i_submit_ctx, submit_slot}]    <= i_submit_desc[`TNX_D0_LIM_EN];
            slot_line_reg[{i_submit_ctx, submit_slot}]   <= i_submit_desc[`TNX_D0_LINE];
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
    // Start selection, round robin
    // ------------------------------------------------------------------------
    reg [CN-1:0] start_want;

    always @(*) begin : p_start_want
        integer c;
        start_want = {CN{1'b0}};
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            start_want[c] = !i_running[c] && (count_reg[c] != 3'd0)
                && !(i_discard_valid && i_discard_ctx == c[CW-1:0]);
        end
    end

    reg          start_found;
    reg [CW-1:0] start_ctx;
    reg [CW-1:0] probe;

    always @(*) begin : p_start_pick
        integer c;
        start_found = 1'b0;
        start_ctx   = {CW{1'b0}};
        for (c = CN - 1; c >= 0; c = c - 1) begin
            probe = rr_reg + c[CW-1:0];
            if (start_want[probe]) begin
                start_found = 1'b1;
                start_ctx   = probe;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Divider jobs
    // ------------------------------------------------------------------------
    reg cal_pending_reg;
    reg [FW-1:0] cal_step_reg;
    reg [FW-1:0] cal_rem_init_reg;
    reg [5:0] cal_bits_reg;

    reg [FW-1:0] start_reg;
    reg [FW-1:0] stop_reg;
    reg [PW-1:0] last_index_reg;
    reg list_reg;
    reg [HALF_W:0] up_low_reg;
    reg [HALF_W:0] down_low_reg;
    reg [FW-1:0] span_reg;
    reg down_reg;
    reg [`TNX_INC_W-1:0] inc_reg;
    reg [FW-1:0] quot_reg;
    reg [PW-1:0] rem_reg;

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

    wire            own_discard = i_discard_valid && i_discard_ctx == ctx_reg
                                  && state_reg != ST_IDLE && state_reg < ST_CAL_NORM;

    always @(*) begin
        div_start    = 1'b0;
        div_wide     = 1'b0;
        div_divisor  = {FW{1'b0}};
        div_rem_init = {FW{1'b0}};
        div_dividend = {FW{1'b0}};
        div_count    = 6'd0;

        case (state_reg)
            // Window increment floor(2^32 / D)
            ST_LOAD: begin
                div_start    = 1'b1;
                div_divisor  = {{FW - 21{1'b0}}, ram_rdata[6*32+:21]};
                div_rem_init = {{FW - 1{1'b0}}, 1'b1};
                div_count    = 6'd32;
            end

            // Linear step |f_stop - f_start| / (P - 1)
            ST_WAIT_INC: begin
                div_start    = div_done && !list_reg && last_index_reg != {PW{1'b0}};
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
    reg prep_valid_reg;
    reg cal_done_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= ST_IDLE;
            ctx_reg         <= {CW{1'b0}};
            rr_reg          <= {CW{1'b0}};
            cal_pending_reg <= 1'b0;
            prep_valid_reg  <= 1'b0;
            cal_done_reg    <= 1'b0;
        end else begin
            prep_valid_reg <= 1'b0;
            cal_done_reg   <= 1'b0;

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
                        end else if (start_found) begin
                            state_reg <= ST_READ;
                            ctx_reg   <= start_ctx;
                            rr_reg    <= start_ctx + 1'b1;
                        end
                    end

                    ST_READ: state_reg <= ST_LOAD;

                    ST_LOAD: begin
                        state_reg      <= ST_DIFF_LOW;
                        list_reg       <= ram_rdata[`TNX_D0_LIST];
                        last_index_reg <= ram_word1[`TNX_D1_POINTS] - 1'b1;
                        start_reg      <= {ram_rdata[3*32+:16], ram_rdata[2*32+:32]};
                        stop_reg       <= {ram_rdata[5*32+:16], ram_rdata[4*32+:32]};
                    end

                    ST_DIFF_LOW: begin
                        state_reg <= ST_DIFF_HIGH;
                        up_low_reg <= {1'b0, stop_reg[HALF_W-1:0]} - {1'b0, start_reg[HALF_W-1:0]};
                        down_low_reg <= {1'b0, start_reg[HALF_W-1:0]} - {1'b0, stop_reg[HALF_W-1:0]};
                    end

                    ST_DIFF_HIGH: begin
                        state_reg <= ST_WAIT_INC;
                        down_reg  <= up_high[HALF_W];
                        if (up_high[HALF_W]) begin
                            span_reg <= {down_high, down_low_reg[HALF_W-1:0]};
                        end else begin
                            span_reg <= {up_high[HALF_W-1:0], up_low_reg[HALF_W-1:0]};
                        end
                    end

                    ST_WAIT_INC: begin
                        if (div_done) begin
                            inc_reg  <= div_quotient[`TNX_INC_W-1:0];
                            quot_reg <= {FW{1'b0}};
                            rem_reg  <= {PW{1'b0}};
                            if (div_start) begin
                                state_reg <= ST_WAIT_STEP;
                            end else begin
                                state_reg <= ST_PREP;
                            end
                        end
                    end

                    ST_WAIT_STEP: begin
                        if (div_done) begin
                            quot_reg  <= div_quotient;
                            rem_reg   <= div_remainder[PW-1:0];
                            state_reg <= ST_PREP;
                        end
                    end

                    ST_PREP: begin
                        prep_valid_reg <= 1'b1;
                        state_reg      <= ST_IDLE;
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
    assign o_submit_done     = submit_write;
    assign o_queue_line_used = line_used_reg;
    assign o_queue_settle_below = settle_below;

    genvar g;
    generate
        for (g = 0; g < CONTEXTS; g = g + 1) begin : g_count
            assign o_queue_count[g*3+:3] = count_reg[g];
        end

        for (g = CONTEXTS; g < CN; g = g + 1) begin : g_count_absent
            assign o_queue_count[g*3+:3] = 3'd0;
        end
    endgenerate

    assign o_load_valid      = pop && !own_discard;
    assign o_load_ctx        = ctx_reg;
    assign o_load_desc       = ram_rdata;

    // Preparation results are held until the next sweep load
    assign o_prep_valid      = prep_valid_reg;
    assign o_prep_ctx        = ctx_reg;
    assign o_prep_inc        = inc_reg;
    assign o_prep_quot       = quot_reg;
    assign o_prep_rem        = rem_reg;
    assign o_prep_last_index = last_index_reg;
    assign o_prep_down       = down_reg;

    assign o_cal_job_done    = cal_done_reg;
    assign o_cal_mant        = div_quotient[31:0];
    assign o_cal_shift       = cal_bits_reg;

endmodule
