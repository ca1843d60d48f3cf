// ============================================================================
// tnx_ctx_sweep.v
// Running sweeps, sweep starts, point generation and head points
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_sweep #(
    parameter CONTEXTS = `TNX_CTX_N
) (
    input wire clk,
    input wire rst_n,

    // Queue heads and sweep starts
    input  wire [            `TNX_CTX_N*3-1:0] i_queue_count,
    input  wire [              `TNX_CTX_N-1:0] i_head_lim_en,
    input  wire [            `TNX_CTX_N*4-1:0] i_head_line,
    input  wire [  `TNX_CTX_N*`TNX_RAMP_W-1:0] i_head_settle_log2,
    input  wire [`TNX_CTX_N*`TNX_WEIGHT_W-1:0] i_head_weight,
    input  wire [              `TNX_CTX_N-1:0] i_job_load,
    output wire [              `TNX_CTX_N-1:0] o_pop,
    output wire [              `TNX_CTX_N-1:0] o_next_valid,
    output wire [              `TNX_CTX_N-1:0] o_prep_wait,

    // Descriptor load and preparation results
    input wire [   `TNX_CTX_N-1:0] i_read_now,
    input wire                     i_load_valid,
    input wire [   `TNX_CTX_W-1:0] i_load_ctx,
    // verilator lint_off UNUSEDSIGNAL
    // The stop word, list address and fields taken at the start are unused.
    input wire [            255:0] i_load_desc,
    // verilator lint_on UNUSEDSIGNAL
    input wire                     i_prep_valid,
    input wire [   `TNX_CTX_W-1:0] i_prep_ctx,
    input wire [   `TNX_INC_W-1:0] i_prep_inc,
    input wire [   `TNX_FCW_W-1:0] i_prep_quot,
    input wire [`TNX_POINTS_W-1:0] i_prep_rem,
    input wire [`TNX_POINTS_W-1:0] i_prep_last_index,
    input wire                     i_prep_down,
    input wire                     i_prep_list,

    // Selection and discard
    input wire [`TNX_CTX_N-1:0] i_take,
    input wire                  i_discard_valid,
    input wire [`TNX_CTX_W-1:0] i_discard_ctx,

    // List buffer heads
    input  wire [         `TNX_CTX_N*3-1:0] i_list_count,
    input  wire [`TNX_CTX_N*`TNX_FCW_W-1:0] i_list_entry,
    input  wire [         `TNX_CTX_N*2-1:0] i_list_code,
    output wire [           `TNX_CTX_N-1:0] o_list_pop,

    // Calibration banks
    input wire       i_active_bank,
    input wire [1:0] i_bank_valid,

    // Head points
    output wire [              `TNX_CTX_N-1:0] o_head_valid,
    output wire [    `TNX_CTX_N*`TNX_PT_W-1:0] o_head_point,
    output wire [`TNX_CTX_N*`TNX_WEIGHT_W-1:0] o_head_weight,

    // Sweep state
    output wire [    `TNX_CTX_N-1:0] o_running,
    output wire [               1:0] o_bank_used,
    output wire [`TNX_LIM_LINES-1:0] o_line_used,
    output wire [`TNX_RAMP_LOG2_MAX:0] o_settle_below,

    // Runtime list errors
    output wire                  o_err_valid,
    output wire [`TNX_CTX_W-1:0] o_err_ctx,
    output wire [`TNX_ERR_W-1:0] o_err_code,
    output wire [`TNX_CTX_N-1:0] o_err_flush
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam FW = `TNX_FCW_W;
    localparam PW = `TNX_POINTS_W;
    localparam LN = `TNX_LIM_LINES;
    localparam HALF_W = 24;
    localparam RN = `TNX_RAMP_LOG2_MAX + 1;

    // List entry codes
    localparam [1:0] ENTRY_OK = 2'd0;
    localparam [1:0] ENTRY_HIGH = 2'd1;

    // ------------------------------------------------------------------------
    // Per-context state
    // ------------------------------------------------------------------------
    reg                      running_reg                     [0:CONTEXTS-1];
    reg                      head_valid_reg                  [0:CONTEXTS-1];
    reg                      gen_pending_reg                 [0:CONTEXTS-1];
    reg                      gen_busy_reg                    [0:CONTEXTS-1];
    reg                      first_reg                       [0:CONTEXTS-1];

    reg  [              1:0] kind_reg                        [0:CONTEXTS-1];
    reg  [              2:0] std_reg                         [0:CONTEXTS-1];
    reg  [              3:0] mask_reg                        [0:CONTEXTS-1];
    reg                      list_reg                        [0:CONTEXTS-1];
    reg                      irq_reg                         [0:CONTEXTS-1];
    reg                      lim_en_reg                      [0:CONTEXTS-1];
    reg  [              3:0] line_reg                        [0:CONTEXTS-1];
    reg  [`TNX_WEIGHT_W-1:0] weight_reg                      [0:CONTEXTS-1];
    reg  [`TNX_PHASE0_W-1:0] phase_reg                       [0:CONTEXTS-1];
    reg  [ `TNX_DWELL_W-1:0] dwell_reg                       [0:CONTEXTS-1];
    reg  [`TNX_SETTLE_W-1:0] settle_reg                      [0:CONTEXTS-1];

    reg  [   `TNX_INC_W-1:0] inc_reg                         [0:CONTEXTS-1];
    reg  [           FW-1:0] quot_reg                        [0:CONTEXTS-1];
    reg  [           PW-1:0] step_rem_reg                    [0:CONTEXTS-1];
    reg  [           PW-1:0] last_index_reg                  [0:CONTEXTS-1];
    reg                      down_reg                        [0:CONTEXTS-1];

    reg  [           FW-1:0] fcw_reg                         [0:CONTEXTS-1];
    reg  [           PW-1:0] index_reg                       [0:CONTEXTS-1];
    reg  [           PW-1:0] acc_reg                         [0:CONTEXTS-1];
    reg                      last_reg                        [0:CONTEXTS-1];

    reg                      bank_reg                        [0:CONTEXTS-1];
    reg                      bank_valid_reg                  [0:CONTEXTS-1];
    reg  [  `TNX_RAMP_W-1:0] settle_log2_reg                 [0:CONTEXTS-1];

    // Start state and the prepared queue head
    reg                      desc_wait_reg                   [0:CONTEXTS-1];
    reg                      prep_wait_reg                   [0:CONTEXTS-1];
    reg                      next_valid_reg                  [0:CONTEXTS-1];
    reg  [   `TNX_INC_W-1:0] next_inc_reg                    [0:CONTEXTS-1];
    reg  [           FW-1:0] next_quot_reg                   [0:CONTEXTS-1];
    reg  [           PW-1:0] next_rem_reg                    [0:CONTEXTS-1];
    reg  [           PW-1:0] next_last_index_reg             [0:CONTEXTS-1];
    reg                      next_down_reg                   [0:CONTEXTS-1];
    reg                      next_list_reg                   [0:CONTEXTS-1];

    // verilator lint_off UNUSEDSIGNAL
    wire [             31:0] load_word1 = i_load_desc[63:32];
    // verilator lint_on UNUSEDSIGNAL
    wire [           FW-1:0] load_start = {i_load_desc[3*32+:16], i_load_desc[2*32+:32]};

    // ------------------------------------------------------------------------
    // Generator request and grant
    // ------------------------------------------------------------------------
    reg  [           CN-1:0] gen_want;
    reg  [           CN-1:0] late_want;
    reg  [           CN-1:0] first_want;
    reg  [           CN-1:0] class_want;
    reg  [     CONTEXTS-1:0] late_first_reg;
    reg  [           CW-1:0] gen_rr_reg;
    reg                      grant_found;
    reg  [           CW-1:0] grant_ctx;
    reg  [           CW-1:0] probe;

    always @(*) begin : p_gen_want
        integer c;
        gen_want   = {CN{1'b0}};
        late_want  = {CN{1'b0}};
        first_want = {CN{1'b0}};
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            gen_want[c] = gen_pending_reg[c] && !gen_busy_reg[c]
                && (!desc_wait_reg[c] || i_read_now[c])
                && (!list_reg[c] || i_list_count[c*3+:3] != 3'd0)
                && !(i_discard_valid && i_discard_ctx == c[CW-1:0]);
            late_want[c]  = gen_want[c] && late_first_reg[c];
            first_want[c] = gen_want[c] && first_reg[c] && !list_reg[c];
        end
    end

    // Linear first points go ahead of the round robin, those after a late
    // swap ahead of all, to hold the specification's first-point bounds. An
    // idle start asks for the generator 54 cycles after its start and is due
    // 60 cycles after it.
    always @(*) begin : p_gen_class
        if (late_want != {CN{1'b0}}) class_want = late_want;
        else if (first_want != {CN{1'b0}}) class_want = first_want;
        else class_want = gen_want;
    end

    always @(*) begin : p_grant
        integer c;
        grant_found = 1'b0;
        grant_ctx   = {CW{1'b0}};
        for (c = CN - 1; c >= 0; c = c - 1) begin
            probe = gen_rr_reg + c[CW-1:0];
            if (class_want[probe]) begin
                grant_found = 1'b1;
                grant_ctx   = probe;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Generator pipeline
    // ------------------------------------------------------------------------
    // Stage registers: s0 grant, s1 operands, s2 remainder sum, s3 carry
    // decision, s4 low half, then write back with the high half.
    reg               s0_valid_reg;
    reg [     CW-1:0] s0_ctx_reg;

    reg               s1_valid_reg;
    reg [     CW-1:0] s1_ctx_reg;
    reg               s1_first_reg;
    reg               s1_list_reg;
    reg               s1_down_reg;
    reg [        1:0] s1_code_reg;
    reg [     FW-1:0] s1_fcw_reg;
    reg [     FW-1:0] s1_quot_reg;
    reg [     PW-1:0] s1_step_rem_reg;
    reg [     PW-1:0] s1_acc_reg;
    reg [     PW-1:0] s1_index_reg;
    reg [     PW-1:0] s1_last_index_reg;

    reg               s2_valid_reg;
    reg [     CW-1:0] s2_ctx_reg;
    reg               s2_first_reg;
    reg               s2_list_reg;
    reg               s2_down_reg;
    reg [        1:0] s2_code_reg;
    reg [     FW-1:0] s2_fcw_reg;
    reg [     FW-1:0] s2_quot_reg;
    reg [       PW:0] s2_acc_sum_reg;
    reg [     PW-1:0] s2_index_reg;
    reg [     PW-1:0] s2_last_index_reg;

    reg               s3_valid_reg;
    reg [     CW-1:0] s3_ctx_reg;
    reg               s3_list_reg;
    reg               s3_down_reg;
    reg [        1:0] s3_code_reg;
    reg [     FW-1:0] s3_fcw_reg;
    reg [     FW-1:0] s3_quot_reg;
    reg               s3_carry_reg;
    reg [     PW-1:0] s3_acc_reg;
    reg [     PW-1:0] s3_index_reg;
    reg               s3_last_reg;

    reg               s4_valid_reg;
    reg [     CW-1:0] s4_ctx_reg;
    reg               s4_list_reg;
    reg               s4_down_reg;
    reg [        1:0] s4_code_reg;
    reg [     FW-1:0] s4_fcw_reg;
    reg [FW-1:HALF_W] s4_quot_reg;
    reg [   HALF_W:0] s4_low_reg;
    reg [     PW-1:0] s4_acc_reg;
    reg [     PW-1:0] s4_index_reg;
    reg               s4_last_reg;

    function automatic kill;
        input valid;
        input [CW-1:0] ctx;
        begin
            kill = valid && i_discard_valid && i_discard_ctx == ctx;
        end
    endfunction

    // Remainder accumulator and carry into the tuning word
    wire [PW+1:0] acc_diff = {1'b0, s2_acc_sum_reg} - {2'b00, s2_last_index_reg};
    wire acc_carry = !s2_first_reg && !acc_diff[PW+1];

    // Signed step in two halves, carry registered between them
    wire [HALF_W-1:0] step_low = s3_down_reg ? ~s3_quot_reg[HALF_W-1:0] : s3_quot_reg[HALF_W-1:0];
    wire [HALF_W-1:0] step_high = s4_down_reg ? ~s4_quot_reg[FW-1:HALF_W] : s4_quot_reg[FW-1:HALF_W];
    wire low_carry_in = s3_down_reg ? !s3_carry_reg : s3_carry_reg;
    wire [HALF_W:0]   sum_low = {1'b0, s3_fcw_reg[HALF_W-1:0]} + {1'b0, step_low}
                                + {{HALF_W{1'b0}}, low_carry_in};
    wire [HALF_W-1:0] sum_high = s4_fcw_reg[FW-1:HALF_W] + step_high
                                 + {{HALF_W-1{1'b0}}, s4_low_reg[HALF_W]};

    wire [FW-1:0] write_fcw = s4_list_reg ? s4_fcw_reg : {sum_high, s4_low_reg[HALF_W-1:0]};
    wire write_valid = s4_valid_reg && !kill(s4_valid_reg, s4_ctx_reg);
    wire write_error = s4_list_reg && s4_code_reg != ENTRY_OK;

    always @(posedge clk) begin
        if (!rst_n) begin
            gen_rr_reg   <= {CW{1'b0}};
            s0_valid_reg <= 1'b0;
            s1_valid_reg <= 1'b0;
            s2_valid_reg <= 1'b0;
            s3_valid_reg <= 1'b0;
            s4_valid_reg <= 1'b0;
        end else begin
            s0_valid_reg <= grant_found;
            s1_valid_reg <= s0_valid_reg && !kill(s0_valid_reg, s0_ctx_reg);
            s2_valid_reg <= s1_valid_reg && !kill(s1_valid_reg, s1_ctx_reg);
            s3_valid_reg <= s2_valid_reg && !kill(s2_valid_reg, s2_ctx_reg);
            s4_valid_reg <= s3_valid_reg && !kill(s3_valid_reg, s3_ctx_reg);
            if (grant_found) gen_rr_reg <= grant_ctx + 1'b1;
        end
    end

    always @(posedge clk) begin
        // Grant
        s0_ctx_reg <= grant_ctx;

        // Operands
        s1_ctx_reg <= s0_ctx_reg;
        s1_first_reg <= first_reg[s0_ctx_reg];
        s1_list_reg <= list_reg[s0_ctx_reg];
        s1_down_reg <= down_reg[s0_ctx_reg];
        s1_code_reg <= i_list_code[s0_ctx_reg*2+:2];
        // The first point of a started sweep may be granted as its descriptor
        // is read, so the start word comes from the load in that case.
        if (list_reg[s0_ctx_reg]) s1_fcw_reg <= i_list_entry[s0_ctx_reg*FW+:FW];
        else if (i_load_valid && i_load_ctx == s0_ctx_reg) s1_fcw_reg <= load_start;
        else s1_fcw_reg <= fcw_reg[s0_ctx_reg];
        s1_quot_reg <= quot_reg[s0_ctx_reg];
        s1_step_rem_reg <= step_rem_reg[s0_ctx_reg];
        s1_acc_reg <= acc_reg[s0_ctx_reg];
        s1_index_reg <= index_reg[s0_ctx_reg];
        s1_last_index_reg <= last_index_reg[s0_ctx_reg];

        // Remainder sum and index
        s2_ctx_reg <= s1_ctx_reg;
        s2_first_reg <= s1_first_reg;
        s2_list_reg <= s1_list_reg;
        s2_down_reg <= s1_down_reg;
        s2_code_reg <= s1_code_reg;
        s2_fcw_reg <= s1_fcw_reg;
        s2_quot_reg <= s1_first_reg ? {FW{1'b0}} : s1_quot_reg;
        s2_acc_sum_reg    <= s1_first_reg ? {(PW + 1) {1'b0}} : {1'b0, s1_acc_reg} + {1'b0, s1_step_rem_reg};
        s2_index_reg <= s1_first_reg ? {PW{1'b0}} : s1_index_reg + 1'b1;
        s2_last_index_reg <= s1_last_index_reg;

        // Carry decision and last flag
        s3_ctx_reg <= s2_ctx_reg;
        s3_list_reg <= s2_list_reg;
        s3_down_reg <= s2_down_reg;
        s3_code_reg <= s2_code_reg;
        s3_fcw_reg <= s2_fcw_reg;
        s3_quot_reg <= s2_quot_reg;
        s3_carry_reg <= acc_carry;
        s3_acc_reg <= acc_carry ? acc_diff[PW-1:0] : s2_acc_sum_reg[PW-1:0];
        s3_index_reg <= s2_index_reg;
        s3_last_reg <= s2_index_reg == s2_last_index_reg;

        // Low half of the tuning word
        s4_ctx_reg <= s3_ctx_reg;
        s4_list_reg <= s3_list_reg;
        s4_down_reg <= s3_down_reg;
        s4_code_reg <= s3_code_reg;
        s4_fcw_reg <= s3_fcw_reg;
        s4_quot_reg <= s3_quot_reg[FW-1:HALF_W];
        s4_low_reg <= sum_low;
        s4_acc_reg <= s3_acc_reg;
        s4_index_reg <= s3_index_reg;
        s4_last_reg <= s3_last_reg;
    end

    // ------------------------------------------------------------------------
    // Sweep ends and starts
    // ------------------------------------------------------------------------
    // A sweep ends with the take of its last point or with a list error in
    // place of a point. The next queued descriptor leaves the queue in the
    // same cycle and binds the active bank. A prepared head is swapped in at
    // once, an unprepared one runs without points until its results arrive.
    // An idle context starts its head when the job for it has read it.
    reg [CONTEXTS-1:0] queued;
    reg [CONTEXTS-1:0] job_load;

    always @(*) begin : p_queued
        integer c;
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            queued[c]   = i_queue_count[c*3+:3] != 3'd0;
            job_load[c] = i_job_load[c];
        end
    end

    wire [CONTEXTS-1:0] take_hit;
    wire [CONTEXTS-1:0] sweep_end;
    wire [CONTEXTS-1:0] discard_hit;
    wire [CONTEXTS-1:0] start_swap;
    wire [CONTEXTS-1:0] start_wait;
    wire [CONTEXTS-1:0] late_swap;

    genvar g;
    generate
        for (g = 0; g < CONTEXTS; g = g + 1) begin : g_start
            assign take_hit[g] = i_take[g] && head_valid_reg[g];
            assign sweep_end[g] = (take_hit[g] && last_reg[g])
                || (write_valid && write_error && s4_ctx_reg == g[CW-1:0]);
            assign discard_hit[g] = i_discard_valid && i_discard_ctx == g[CW-1:0];
            assign start_swap[g] = next_valid_reg[g] && !prep_wait_reg[g] && sweep_end[g]
                && !discard_hit[g];
            assign start_wait[g] = !next_valid_reg[g] && queued[g]
                && (sweep_end[g] || (!running_reg[g] && job_load[g])) && !discard_hit[g];
            assign late_swap[g] = next_valid_reg[g] && prep_wait_reg[g] && !discard_hit[g];
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Context state update
    // ------------------------------------------------------------------------
    always @(posedge clk) begin : p_context
        integer c;
        if (!rst_n) begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                running_reg[c]     <= 1'b0;
                head_valid_reg[c]  <= 1'b0;
                gen_pending_reg[c] <= 1'b0;
                gen_busy_reg[c]    <= 1'b0;
                first_reg[c]       <= 1'b0;
                late_first_reg[c]  <= 1'b0;
                list_reg[c]        <= 1'b0;
                lim_en_reg[c]      <= 1'b0;
                weight_reg[c]      <= {`TNX_WEIGHT_W{1'b0}};
                desc_wait_reg[c]   <= 1'b0;
                prep_wait_reg[c]   <= 1'b0;
                next_valid_reg[c]  <= 1'b0;
            end
        end else begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                if (discard_hit[c]) begin
                    running_reg[c]     <= 1'b0;
                    head_valid_reg[c]  <= 1'b0;
                    gen_pending_reg[c] <= 1'b0;
                    gen_busy_reg[c]    <= 1'b0;
                    late_first_reg[c]  <= 1'b0;
                    desc_wait_reg[c]   <= 1'b0;
                    prep_wait_reg[c]   <= 1'b0;
                    next_valid_reg[c]  <= 1'b0;
                end else begin
                    // Preparation of the queue head or of a waiting sweep
                    if (i_prep_valid && i_prep_ctx == c[CW-1:0]) begin
                        next_valid_reg[c]      <= 1'b1;
                        next_inc_reg[c]        <= i_prep_inc;
                        next_quot_reg[c]       <= i_prep_quot;
                        next_rem_reg[c]        <= i_prep_rem;
                        next_last_index_reg[c] <= i_prep_last_index;
                        next_down_reg[c]       <= i_prep_down;
                        next_list_reg[c]       <= i_prep_list;
                    end

                    // Descriptor fields of a started sweep
                    if (i_load_valid && i_load_ctx == c[CW-1:0]) begin
                        desc_wait_reg[c] <= 1'b0;
                        kind_reg[c]      <= i_load_desc[`TNX_D0_KIND];
                        std_reg[c]       <= i_load_desc[`TNX_D0_STD];
                        mask_reg[c]      <= i_load_desc[`TNX_D0_MASK];
                        irq_reg[c]       <= i_load_desc[`TNX_D0_IRQ];
                        phase_reg[c]     <= load_word1[`TNX_D1_PHASE];
                        fcw_reg[c]       <= load_start;
                        dwell_reg[c]     <= i_load_desc[6*32+:`TNX_DWELL_W];
                        settle_reg[c]    <= i_load_desc[7*32+:`TNX_SETTLE_W];
                    end

                    // Grant
                    if (grant_found && grant_ctx == c[CW-1:0]) begin
                        gen_pending_reg[c] <= 1'b0;
                        gen_busy_reg[c]    <= 1'b1;
                        late_first_reg[c]  <= 1'b0;
                    end

                    // Write back
                    if (write_valid && s4_ctx_reg == c[CW-1:0]) begin
                        gen_busy_reg[c] <= 1'b0;
                        first_reg[c]    <= 1'b0;
                        if (write_error) begin
                            running_reg[c] <= 1'b0;
                        end else begin
                            head_valid_reg[c] <= 1'b1;
                            fcw_reg[c]        <= write_fcw;
                            index_reg[c]      <= s4_index_reg;
                            acc_reg[c]        <= s4_acc_reg;
                            last_reg[c]       <= s4_last_reg;
                        end
                    end

                    // Take
                    if (take_hit[c]) begin
                        head_valid_reg[c] <= 1'b0;
                        if (last_reg[c]) begin
                            running_reg[c] <= 1'b0;
                        end else begin
                            gen_pending_reg[c] <= 1'b1;
                        end
                    end

                    // Start, bound to the bank active in this cycle
                    if (start_swap[c] || start_wait[c]) begin
                        running_reg[c]     <= 1'b1;
                        head_valid_reg[c]  <= 1'b0;
                        first_reg[c]       <= 1'b1;
                        desc_wait_reg[c]   <= 1'b1;
                        bank_reg[c]        <= i_active_bank;
                        bank_valid_reg[c]  <= i_bank_valid[i_active_bank];
                        lim_en_reg[c]      <= i_head_lim_en[c];
                        line_reg[c]        <= i_head_line[c*4+:4];
                        settle_log2_reg[c] <= i_head_settle_log2[c*`TNX_RAMP_W+:`TNX_RAMP_W];
                        weight_reg[c]      <= i_head_weight[c*`TNX_WEIGHT_W+:`TNX_WEIGHT_W];
                        gen_pending_reg[c] <= start_swap[c];
                        prep_wait_reg[c]   <= start_wait[c];
                    end

                    // Prepared results into the running sweep
                    if (start_swap[c] || late_swap[c]) begin
                        next_valid_reg[c]  <= 1'b0;
                        inc_reg[c]         <= next_inc_reg[c];
                        quot_reg[c]        <= next_quot_reg[c];
                        step_rem_reg[c]    <= next_rem_reg[c];
                        last_index_reg[c]  <= next_last_index_reg[c];
                        down_reg[c]        <= next_down_reg[c];
                        list_reg[c]        <= next_list_reg[c];
                    end

                    // Preparations end at least 29 cycles apart, so at most
                    // one context holds a late first point at a time.
                    if (late_swap[c]) begin
                        prep_wait_reg[c]   <= 1'b0;
                        gen_pending_reg[c] <= 1'b1;
                        late_first_reg[c]  <= !next_list_reg[c];
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Bank and line use
    // ------------------------------------------------------------------------
    // A sweep marks its bank and line up to the take of its last point. The
    // scheduler reports that point in flight from the next cycle on.
    reg [   1:0] bank_used_reg;
    reg [LN-1:0] line_used_reg;
    reg [   1:0] bank_used_next;
    reg [LN-1:0] line_used_next;

    always @(*) begin : p_use
        integer c;
        bank_used_next = 2'b00;
        line_used_next = {LN{1'b0}};
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            if (running_reg[c]) bank_used_next[bank_reg[c]] = 1'b1;
            if (running_reg[c] && lim_en_reg[c]) line_used_next[line_reg[c]] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            bank_used_reg <= 2'b00;
            line_used_reg <= {LN{1'b0}};
        end else begin
            bank_used_reg <= bank_used_next;
            line_used_reg <= line_used_next;
        end
    end

    // ------------------------------------------------------------------------
    // Settle of running sweeps against ramp lengths
    // ------------------------------------------------------------------------
    reg [RN-1:0] settle_below;

    always @(*) begin : p_settle
        integer c;
        integer k;
        settle_below = {RN{1'b0}};
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            for (k = 0; k < RN; k = k + 1) begin
                if (running_reg[c] && settle_log2_reg[c] < k[`TNX_RAMP_W-1:0]) begin
                    settle_below[k] = 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // List errors
    // ------------------------------------------------------------------------
    reg                  err_valid_reg;
    reg [        CW-1:0] err_ctx_reg;
    reg [`TNX_ERR_W-1:0] err_code_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            err_valid_reg <= 1'b0;
        end else begin
            err_valid_reg <= write_valid && write_error;
        end
        err_ctx_reg  <= s4_ctx_reg;
        err_code_reg <= (s4_code_reg == ENTRY_HIGH) ? `TNX_ERR_LIST_ENTRY : `TNX_ERR_LIST_READ;
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    generate
        for (g = 0; g < CONTEXTS; g = g + 1) begin : g_out
            wire [`TNX_PT_W-1:0] point;

            assign point[`TNX_PT_CTX] = g[CW-1:0];
            assign point[`TNX_PT_SLOT] = {`TNX_SLOT_W{1'b0}};
            assign point[`TNX_PT_FCW] = fcw_reg[g];
            assign point[`TNX_PT_PHASE] = phase_reg[g];
            assign point[`TNX_PT_DWELL] = dwell_reg[g];
            assign point[`TNX_PT_SETTLE] = settle_reg[g];
            assign point[`TNX_PT_INC] = inc_reg[g];
            assign point[`TNX_PT_GUARD] = {`TNX_GUARD_W{1'b0}};
            assign point[`TNX_PT_KIND] = kind_reg[g];
            assign point[`TNX_PT_STD] = std_reg[g];
            assign point[`TNX_PT_MASK] = mask_reg[g];
            assign point[`TNX_PT_LIM_EN] = lim_en_reg[g];
            assign point[`TNX_PT_LINE] = line_reg[g];
            assign point[`TNX_PT_INDEX] = index_reg[g];
            assign point[`TNX_PT_DEFERRED] = 1'b0;
            assign point[`TNX_PT_LAST] = last_reg[g];
            assign point[`TNX_PT_IRQ] = irq_reg[g];
            assign point[`TNX_PT_BANK] = bank_reg[g];
            assign point[`TNX_PT_BANK_VALID] = bank_valid_reg[g];

            assign o_head_valid[g] = head_valid_reg[g];
            assign o_head_point[g*`TNX_PT_W+:`TNX_PT_W] = point;
            // Idle contexts weigh nothing in the scheduler's deficit clamp
            assign o_head_weight[g*`TNX_WEIGHT_W+:`TNX_WEIGHT_W] =
                running_reg[g] ? weight_reg[g] : {`TNX_WEIGHT_W{1'b0}};
            assign o_running[g] = running_reg[g];
            assign o_pop[g] = start_swap[g] || start_wait[g];
            assign o_next_valid[g] = next_valid_reg[g];
            assign o_prep_wait[g] = prep_wait_reg[g];
            assign o_list_pop[g] = s0_valid_reg && s0_ctx_reg == g[CW-1:0] && list_reg[g];
            assign o_err_flush[g] = write_valid && write_error && s4_ctx_reg == g[CW-1:0];
        end

        for (g = CONTEXTS; g < CN; g = g + 1) begin : g_out_absent
            assign o_head_valid[g] = 1'b0;
            assign o_head_point[g*`TNX_PT_W+:`TNX_PT_W] = {`TNX_PT_W{1'b0}};
            assign o_head_weight[g*`TNX_WEIGHT_W+:`TNX_WEIGHT_W] = {`TNX_WEIGHT_W{1'b0}};
            assign o_running[g] = 1'b0;
            assign o_pop[g] = 1'b0;
            assign o_next_valid[g] = 1'b0;
            assign o_prep_wait[g] = 1'b0;
            assign o_list_pop[g] = 1'b0;
            assign o_err_flush[g] = 1'b0;
        end
    endgenerate

    assign o_bank_used = bank_used_reg;
    assign o_line_used = line_used_reg;
    assign o_settle_below = settle_below;
    assign o_err_valid = err_valid_reg;
    assign o_err_ctx   = err_ctx_reg;
    assign o_err_code  = err_code_reg;

endmodule
