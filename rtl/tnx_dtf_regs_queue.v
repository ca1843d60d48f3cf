// ============================================================================
// tnx_dtf_regs_queue.v
// Two-entry job queue and window step divider
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_regs_queue #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // Staged job
    input wire [                 39:0] i_stage_in_addr,
    input wire [`TNX_DTF_STRIDE_W-1:0] i_stage_stride,
    input wire [  `TNX_DTF_RING_W-1:0] i_stage_ring,
    input wire [ `TNX_DTF_START_W-1:0] i_stage_first,
    input wire [ `TNX_DTF_COUNT_W-1:0] i_stage_n,
    input wire [  `TNX_DTF_MASK_W-1:0] i_stage_mask,
    input wire [`TNX_DTF_WINDOW_W-1:0] i_stage_window,
    input wire                         i_stage_irq,
    input wire [ `TNX_DTF_CHIRP_W-1:0] i_stage_a,
    input wire [ `TNX_DTF_CHIRP_W-1:0] i_stage_b,
    input wire [ `TNX_DTF_CHIRP_W-1:0] i_stage_g0,
    input wire [ `TNX_DTF_CHIRP_W-1:0] i_stage_g1,
    input wire [ `TNX_DTF_COUNT_W-1:0] i_stage_m,
    input wire [                 39:0] i_stage_out_addr,
    input wire [  `TNX_DTF_LOSS_W-1:0] i_stage_loss_start,
    input wire [  `TNX_DTF_STEP_W-1:0] i_stage_loss_step,
    input wire [  `TNX_DTF_LOSS_W-1:0] i_stage_threshold,
    input wire [                 15:0] i_stage_number,

    // Register requests
    input  wire i_submit,
    output wire o_submit_done,
    input  wire i_abort,

    // Queue state
    output wire        o_running,
    output wire        o_waiting,
    output wire        o_end,
    output wire        o_run_irq,
    output wire [15:0] o_run_number,
    output wire [31:0] o_run_cycles,

    // Running job
    output wire                           o_job_start,
    output wire                           o_job_abort,
    output wire [         AXI_ADDR_W-1:0] o_job_in_addr,
    output wire [  `TNX_DTF_STRIDE_W-1:0] o_job_stride,
    output wire [    `TNX_DTF_RING_W-1:0] o_job_ring,
    output wire [   `TNX_DTF_START_W-1:0] o_job_first,
    output wire [   `TNX_DTF_COUNT_W-1:0] o_job_n,
    output wire [    `TNX_DTF_MASK_W-1:0] o_job_mask,
    output wire [  `TNX_DTF_WINDOW_W-1:0] o_job_window,
    output wire [   `TNX_DTF_CHIRP_W-1:0] o_job_a,
    output wire [   `TNX_DTF_CHIRP_W-1:0] o_job_b,
    output wire [   `TNX_DTF_CHIRP_W-1:0] o_job_g0,
    output wire [   `TNX_DTF_CHIRP_W-1:0] o_job_g1,
    output wire [   `TNX_DTF_COUNT_W-1:0] o_job_m,
    output wire [         AXI_ADDR_W-1:0] o_job_out_addr,
    output wire [    `TNX_DTF_LOSS_W-1:0] o_job_loss_start,
    output wire [    `TNX_DTF_STEP_W-1:0] o_job_loss_step,
    output wire [    `TNX_DTF_LOSS_W-1:0] o_job_threshold,
    output wire [`TNX_DTF_LOG2_LEN_W-1:0] o_job_log2_len,
    output wire [   `TNX_DTF_WSTEP_W-1:0] o_job_window_step,
    input  wire                           i_job_end
);

    // ------------------------------------------------------------------------
    // Job word layout
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam STAGE_ADDR_W  = 40;
    localparam NUMBER_W      = 16;
    localparam CYCLES_W      = 32;
    localparam LEN_W         = `TNX_DTF_LOG2_LEN_W;
    localparam STEP_W        = `TNX_DTF_WSTEP_W;

    localparam IN_ADDR_LSB   = 0;
    localparam STRIDE_LSB    = IN_ADDR_LSB + STAGE_ADDR_W;
    localparam RING_LSB      = STRIDE_LSB + `TNX_DTF_STRIDE_W;
    localparam FIRST_LSB     = RING_LSB + `TNX_DTF_RING_W;
    localparam N_LSB         = FIRST_LSB + `TNX_DTF_START_W;
    localparam MASK_LSB      = N_LSB + `TNX_DTF_COUNT_W;
    localparam WINDOW_LSB    = MASK_LSB + `TNX_DTF_MASK_W;
    localparam IRQ_LSB       = WINDOW_LSB + `TNX_DTF_WINDOW_W;
    localparam A_LSB         = IRQ_LSB + 1;
    localparam B_LSB         = A_LSB + `TNX_DTF_CHIRP_W;
    localparam G0_LSB        = B_LSB + `TNX_DTF_CHIRP_W;
    localparam G1_LSB        = G0_LSB + `TNX_DTF_CHIRP_W;
    localparam M_LSB         = G1_LSB + `TNX_DTF_CHIRP_W;
    localparam OUT_ADDR_LSB  = M_LSB + `TNX_DTF_COUNT_W;
    localparam LOSS_LSB      = OUT_ADDR_LSB + STAGE_ADDR_W;
    localparam STEP_LSB      = LOSS_LSB + `TNX_DTF_LOSS_W;
    localparam THRESH_LSB    = STEP_LSB + `TNX_DTF_STEP_W;
    localparam NUMBER_LSB    = THRESH_LSB + `TNX_DTF_LOSS_W;
    localparam JOB_W         = NUMBER_LSB + NUMBER_W;

    // Divider set-up for floor(2^32 / (N + 1)): the dividend 2^32 sits at the
    // top of the 48-bit shift register and 33 steps bring its bits in
    localparam DIV_W         = 48;

    localparam [5:0]       DIV_STEPS = 6'd33;
    localparam [DIV_W-1:0] DIVIDEND  = {1'b1, {(DIV_W - 1) {1'b0}}};
    localparam [LEN_W-1:0] MIN_LEN   = `TNX_DTF_MIN_LOG2_LEN;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Staged job word
    // ------------------------------------------------------------------------
    wire [JOB_W-1:0] stage_job;

    assign stage_job = {
        i_stage_number,
        i_stage_threshold,
        i_stage_loss_step,
        i_stage_loss_start,
        i_stage_out_addr,
        i_stage_m,
        i_stage_g1,
        i_stage_g0,
        i_stage_b,
        i_stage_a,
        i_stage_irq,
        i_stage_window,
        i_stage_mask,
        i_stage_n,
        i_stage_first,
        i_stage_ring,
        i_stage_stride,
        i_stage_in_addr
    };

    // ------------------------------------------------------------------------
    // Window step divider
    // ------------------------------------------------------------------------
    // The divider runs between the submit and its response, so every queued
    // job already holds its step and length.
    wire             div_done;
    // The narrow divide leaves the remainder and the top quotient bits unused
    // verilator lint_off UNUSEDSIGNAL
    wire [DIV_W-1:0] div_quotient;
    wire [DIV_W-1:0] div_remainder;
    // verilator lint_on UNUSEDSIGNAL

    tnx_ctx_div u_div (
        .clk        (clk),
        .rst_n      (rst_n),
        .i_clear    (1'b0),
        .i_start    (i_submit),
        .i_wide     (1'b0),
        .i_divisor  ({{(DIV_W - `TNX_DTF_COUNT_W) {1'b0}}, i_stage_n} + 1'b1),
        .i_rem_init ({DIV_W{1'b0}}),
        .i_dividend (DIVIDEND),
        .i_count    (DIV_STEPS),
        .o_done     (div_done),
        .o_quotient (div_quotient),
        .o_remainder(div_remainder)
    );

    // ------------------------------------------------------------------------
    // Transform length of the pending job
    // ------------------------------------------------------------------------
    // A submit is refused while both slots are taken, so the waiting slot is
    // free when it takes the copy and holds it until the divide is done.
    reg  [           JOB_W-1:0] wait_job_reg;

    wire [`TNX_DTF_COUNT_W-1:0] pend_n = wait_job_reg[N_LSB+:`TNX_DTF_COUNT_W];
    wire [`TNX_DTF_COUNT_W-1:0] pend_m = wait_job_reg[M_LSB+:`TNX_DTF_COUNT_W];
    // Spans below 64 all take the shortest length
    // verilator lint_off UNUSEDSIGNAL
    wire [`TNX_DTF_COUNT_W-1:0] span_less_one;
    // verilator lint_on UNUSEDSIGNAL
    reg  [           LEN_W-1:0] pend_len;

    always @(posedge clk) begin
        if (i_submit) begin
            wait_job_reg <= stage_job;
        end
    end

    // L is 2^(bit length of N + M - 2), at least 64
    assign span_less_one = pend_n + pend_m - {{(`TNX_DTF_COUNT_W - 2) {1'b0}}, 2'd2};

    always @(*) begin
        if (span_less_one[11]) begin
            pend_len = 4'd12;
        end else if (span_less_one[10]) begin
            pend_len = 4'd11;
        end else if (span_less_one[9]) begin
            pend_len = 4'd10;
        end else if (span_less_one[8]) begin
            pend_len = 4'd9;
        end else if (span_less_one[7]) begin
            pend_len = 4'd8;
        end else if (span_less_one[6]) begin
            pend_len = 4'd7;
        end else begin
            pend_len = MIN_LEN;
        end
    end

    // ------------------------------------------------------------------------
    // Running and waiting slots
    // ------------------------------------------------------------------------
    reg               run_valid_reg;
    reg  [ JOB_W-1:0] run_job_reg;
    reg  [STEP_W-1:0] run_step_reg;
    reg  [ LEN_W-1:0] run_len_reg;
    reg               wait_valid_reg;
    reg  [STEP_W-1:0] wait_step_reg;
    reg  [ LEN_W-1:0] wait_len_reg;
    reg               start_reg;
    reg               abort_reg;
    reg               done_reg;

    wire              end_now;
    wire              promote;
    wire              arrive_run;
    wire              arrive_wait;

    // A job that ends frees the running slot in the same cycle, and an abort
    // in that cycle still discards the waiting job
    assign end_now     = i_job_end && run_valid_reg;
    assign promote     = end_now && wait_valid_reg && !i_abort;
    assign arrive_run  = div_done && (!run_valid_reg || end_now);
    assign arrive_wait = div_done && run_valid_reg && !end_now;

    always @(posedge clk) begin
        if (!rst_n) begin
            run_valid_reg  <= 1'b0;
            wait_valid_reg <= 1'b0;
            start_reg      <= 1'b0;
            abort_reg      <= 1'b0;
            done_reg       <= 1'b0;
        end else begin
            start_reg <= promote || arrive_run;
            abort_reg <= i_abort && run_valid_reg && !end_now;
            done_reg  <= div_done;

            if (promote || arrive_run) begin
                run_valid_reg <= 1'b1;
            end else if (end_now) begin
                run_valid_reg <= 1'b0;
            end

            if (arrive_wait) begin
                wait_valid_reg <= 1'b1;
            end else if (end_now || i_abort) begin
                wait_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (promote) begin
            run_job_reg  <= wait_job_reg;
            run_step_reg <= wait_step_reg;
            run_len_reg  <= wait_len_reg;
        end else if (arrive_run) begin
            run_job_reg  <= wait_job_reg;
            run_step_reg <= div_quotient[STEP_W-1:0];
            run_len_reg  <= pend_len;
        end
    end

    always @(posedge clk) begin
        if (arrive_wait) begin
            wait_step_reg <= div_quotient[STEP_W-1:0];
            wait_len_reg  <= pend_len;
        end
    end

    // ------------------------------------------------------------------------
    // Cycles of the running job
    // ------------------------------------------------------------------------
    reg [CYCLES_W-1:0] cycles_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            cycles_reg <= {CYCLES_W{1'b0}};
        end else if (promote || arrive_run) begin
            cycles_reg <= {CYCLES_W{1'b0}};
        end else if (run_valid_reg && (cycles_reg != {CYCLES_W{1'b1}})) begin
            cycles_reg <= cycles_reg + 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    // Address bits above the port width are kept for read-back only
    // verilator lint_off UNUSEDSIGNAL
    wire [AXI_ADDR_W+STAGE_ADDR_W-1:0] in_addr_wide;
    wire [AXI_ADDR_W+STAGE_ADDR_W-1:0] out_addr_wide;
    // verilator lint_on UNUSEDSIGNAL

    assign in_addr_wide      = {{AXI_ADDR_W{1'b0}}, run_job_reg[IN_ADDR_LSB+:STAGE_ADDR_W]};
    assign out_addr_wide     = {{AXI_ADDR_W{1'b0}}, run_job_reg[OUT_ADDR_LSB+:STAGE_ADDR_W]};

    assign o_submit_done     = done_reg;
    assign o_running         = run_valid_reg;
    assign o_waiting         = wait_valid_reg;
    assign o_end             = end_now;
    assign o_run_irq         = run_job_reg[IRQ_LSB];
    assign o_run_number      = run_job_reg[NUMBER_LSB+:NUMBER_W];
    assign o_run_cycles      = cycles_reg;

    assign o_job_start       = start_reg;
    assign o_job_abort       = abort_reg;
    assign o_job_in_addr     = in_addr_wide[AXI_ADDR_W-1:0];
    assign o_job_stride      = run_job_reg[STRIDE_LSB+:`TNX_DTF_STRIDE_W];
    assign o_job_ring        = run_job_reg[RING_LSB+:`TNX_DTF_RING_W];
    assign o_job_first       = run_job_reg[FIRST_LSB+:`TNX_DTF_START_W];
    assign o_job_n           = run_job_reg[N_LSB+:`TNX_DTF_COUNT_W];
    assign o_job_mask        = run_job_reg[MASK_LSB+:`TNX_DTF_MASK_W];
    assign o_job_window      = run_job_reg[WINDOW_LSB+:`TNX_DTF_WINDOW_W];
    assign o_job_a           = run_job_reg[A_LSB+:`TNX_DTF_CHIRP_W];
    assign o_job_b           = run_job_reg[B_LSB+:`TNX_DTF_CHIRP_W];
    assign o_job_g0          = run_job_reg[G0_LSB+:`TNX_DTF_CHIRP_W];
    assign o_job_g1          = run_job_reg[G1_LSB+:`TNX_DTF_CHIRP_W];
    assign o_job_m           = run_job_reg[M_LSB+:`TNX_DTF_COUNT_W];
    assign o_job_out_addr    = out_addr_wide[AXI_ADDR_W-1:0];
    assign o_job_loss_start  = run_job_reg[LOSS_LSB+:`TNX_DTF_LOSS_W];
    assign o_job_loss_step   = run_job_reg[STEP_LSB+:`TNX_DTF_STEP_W];
    assign o_job_threshold   = run_job_reg[THRESH_LSB+:`TNX_DTF_LOSS_W];
    assign o_job_log2_len    = run_len_reg;
    assign o_job_window_step = run_step_reg;

endmodule
