// ============================================================================
// tnx_dtf_kernel.v
// Chirp kernel pairs in circular order
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_kernel (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                           i_job_start,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_job_n,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_job_m,
    input wire [   `TNX_DTF_CHIRP_W-1:0] i_job_b,
    input wire [`TNX_DTF_LOG2_LEN_W-1:0] i_job_log2_len,

    // Kernel pairs
    output wire                            m_kernel_valid,
    input  wire                            m_kernel_ready,
    output wire [2*`TNX_DTF_COMPLEX_W-1:0] m_kernel_data
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam ACC_W      = `TNX_DTF_CHIRP_W + 1;
    localparam LEN_W      = `TNX_DTF_ADDR_W + 1;
    localparam PAIR_W     = `TNX_DTF_ADDR_W - 1;
    localparam COUNT_W    = `TNX_DTF_COUNT_W;
    localparam LOG2_W     = `TNX_DTF_LOG2_LEN_W;
    localparam SC_PHASE_W = `TNX_SC_PHASE_W;
    localparam SC_AMP_W   = `TNX_SC_AMP_W;
    localparam COMP_W     = `TNX_DTF_COMP_W;
    localparam WORD_W     = `TNX_DTF_COMPLEX_W;
    localparam DROP_W     = ACC_W - SC_PHASE_W;
    localparam AMP_SHIFT  = COMP_W - SC_AMP_W - 1;

    // Pairs in flight from issue to the FIFO input, and the FIFO depth that
    // keeps one pair per cycle with that many outstanding.
    localparam PIPE_LAT   = 2 + `TNX_SC_LAT;
    localparam DEPTH      = PIPE_LAT + 3;
    localparam CREDIT_W   = $clog2(DEPTH + 1);

    localparam [ACC_W-1:0]    ROUND_HALF = 1 << (DROP_W - 1);
    localparam [CREDIT_W-1:0] CREDIT_MAX = DEPTH;

    localparam STATE_W     = 2;
    localparam [STATE_W-1:0] STATE_IDLE  = 2'd0;
    localparam [STATE_W-1:0] STATE_SHIFT = 2'd1;
    localparam [STATE_W-1:0] STATE_SEED  = 2'd2;
    localparam [STATE_W-1:0] STATE_RUN   = 2'd3;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Job setup
    // ------------------------------------------------------------------------
    // Each word follows n^2 b / 2 as B n^2 in 1/2^33 turn with a second-order
    // accumulator. The low word runs n = i upwards and n = L - i downwards,
    // the high word n = L/2 + i upwards and n = L/2 - i downwards, and every
    // first difference steps by 2B.
    wire [   ACC_W-1:0] b_wide = {i_job_b[`TNX_DTF_CHIRP_W-1], i_job_b};
    wire [    LOG2_W:0] log2_twice = {i_job_log2_len, 1'b0};

    reg  [ STATE_W-1:0] state_reg;
    reg  [  PAIR_W-1:0] pair_reg;
    reg  [  PAIR_W-1:0] pair_last_reg;
    reg  [   LEN_W-1:0] wrap_limit_reg;
    reg  [   LEN_W-1:0] half_len_reg;
    reg  [CREDIT_W-1:0] credit_reg;

    reg  [   ACC_W-1:0] shift_full_reg;
    reg  [   ACC_W-1:0] shift_quarter_reg;
    reg  [   ACC_W-1:0] shift_len_reg;

    reg  [   ACC_W-1:0] low_up_reg;
    reg  [   ACC_W-1:0] low_up_step_reg;
    reg  [   ACC_W-1:0] low_down_reg;
    reg  [   ACC_W-1:0] low_down_step_reg;
    reg  [   ACC_W-1:0] high_up_reg;
    reg  [   ACC_W-1:0] high_up_step_reg;
    reg  [   ACC_W-1:0] high_down_reg;
    reg  [   ACC_W-1:0] high_down_step_reg;

    wire                pop = m_kernel_valid && m_kernel_ready;
    wire                issue = (state_reg == STATE_RUN) && (credit_reg != CREDIT_MAX);
    wire [   ACC_W-1:0] b_twice = {b_wide[ACC_W-2:0], 1'b0};

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg  <= STATE_IDLE;
            pair_reg   <= {PAIR_W{1'b0}};
            credit_reg <= {CREDIT_W{1'b0}};
        end else if (i_job_start) begin
            state_reg  <= STATE_SHIFT;
            pair_reg   <= {PAIR_W{1'b0}};
            credit_reg <= {CREDIT_W{1'b0}};
        end else begin
            case (state_reg)
                STATE_SHIFT: state_reg <= STATE_SEED;
                STATE_SEED: state_reg <= STATE_RUN;
                STATE_RUN: begin
                    if (issue) begin
                        pair_reg <= pair_reg + 1'b1;
                        if (pair_reg == pair_last_reg) begin
                            state_reg <= STATE_IDLE;
                        end
                    end
                end
                default: state_reg <= STATE_IDLE;
            endcase

            if (issue && !pop) begin
                credit_reg <= credit_reg + 1'b1;
            end else if (pop && !issue) begin
                credit_reg <= credit_reg - 1'b1;
            end
        end
    end

    // Shifted chirp words
    always @(posedge clk) begin
        shift_full_reg    <= b_wide << log2_twice;
        shift_quarter_reg <= b_wide << (log2_twice - 5'd2);
        shift_len_reg     <= b_wide << i_job_log2_len;
        half_len_reg      <= {{(LEN_W - 1) {1'b0}}, 1'b1} << (i_job_log2_len - 1'b1);
        pair_last_reg     <= ({{(PAIR_W - 1) {1'b0}}, 1'b1} << (i_job_log2_len - 1'b1)) - 1'b1;
        wrap_limit_reg    <= ({{(LEN_W - 1) {1'b0}}, 1'b1} << i_job_log2_len) - {1'b0, i_job_n};
    end

    // Accumulators
    always @(posedge clk) begin
        if (state_reg == STATE_SEED) begin
            low_up_reg         <= {ACC_W{1'b0}};
            low_up_step_reg    <= b_wide;
            low_down_reg       <= shift_full_reg;
            low_down_step_reg  <= b_wide - {shift_len_reg[ACC_W-2:0], 1'b0};
            high_up_reg        <= shift_quarter_reg;
            high_up_step_reg   <= shift_len_reg + b_wide;
            high_down_reg      <= shift_quarter_reg;
            high_down_step_reg <= b_wide - shift_len_reg;
        end else if (issue) begin
            low_up_reg         <= low_up_reg + low_up_step_reg;
            low_up_step_reg    <= low_up_step_reg + b_twice;
            low_down_reg       <= low_down_reg + low_down_step_reg;
            low_down_step_reg  <= low_down_step_reg + b_twice;
            high_up_reg        <= high_up_reg + high_up_step_reg;
            high_up_step_reg   <= high_up_step_reg + b_twice;
            high_down_reg      <= high_down_reg + high_down_step_reg;
            high_down_step_reg <= high_down_step_reg + b_twice;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 1: select the branch of each position
    // ------------------------------------------------------------------------
    // Position p takes n = p below M and n = L - p above L - N, and the two
    // ranges never meet because L >= N + M - 1.
    wire [LEN_W-1:0] pair_wide = {{(LEN_W - PAIR_W) {1'b0}}, pair_reg};
    wire [LEN_W-1:0] m_wide = {{(LEN_W - COUNT_W) {1'b0}}, i_job_m};
    wire [LEN_W-1:0] high_position = half_len_reg + pair_wide;
    wire             low_up = pair_wide < m_wide;
    wire             low_down = pair_wide > wrap_limit_reg;
    wire             high_up = high_position < m_wide;
    wire             high_down = high_position > wrap_limit_reg;

    reg              select_valid_reg;
    reg  [ACC_W-1:0] select_low_reg;
    reg  [ACC_W-1:0] select_high_reg;
    reg              select_low_zero_reg;
    reg              select_high_zero_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            select_valid_reg <= 1'b0;
        end else begin
            select_valid_reg <= issue;
        end
    end

    always @(posedge clk) begin
        select_low_reg       <= low_up ? low_up_reg : low_down_reg;
        select_high_reg      <= high_up ? high_up_reg : high_down_reg;
        select_low_zero_reg  <= !low_up && !low_down;
        select_high_zero_reg <= !high_up && !high_down;
    end

    // ------------------------------------------------------------------------
    // Stage 2: negate and round to the sine generator phase
    // ------------------------------------------------------------------------
    // The kernel turns by -B n^2, and ~Q + 1 + half is its rounded negation.
    // verilator lint_off UNUSEDSIGNAL
    wire [     ACC_W-1:0] low_negated = ~select_low_reg + ROUND_HALF + 1'b1;
    wire [     ACC_W-1:0] high_negated = ~select_high_reg + ROUND_HALF + 1'b1;
    // verilator lint_on UNUSEDSIGNAL

    reg                   phase_valid_reg;
    reg  [SC_PHASE_W-1:0] phase_low_reg;
    reg  [SC_PHASE_W-1:0] phase_high_reg;
    reg                   phase_low_zero_reg;
    reg                   phase_high_zero_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            phase_valid_reg <= 1'b0;
        end else begin
            phase_valid_reg <= select_valid_reg;
        end
    end

    always @(posedge clk) begin
        phase_low_reg       <= low_negated[ACC_W-1-:SC_PHASE_W];
        phase_high_reg      <= high_negated[ACC_W-1-:SC_PHASE_W];
        phase_low_zero_reg  <= select_low_zero_reg;
        phase_high_zero_reg <= select_high_zero_reg;
    end

    // ------------------------------------------------------------------------
    // Sine and cosine
    // ------------------------------------------------------------------------
    wire signed [SC_AMP_W-1:0] low_cos;
    wire signed [SC_AMP_W-1:0] low_sin;
    wire signed [SC_AMP_W-1:0] high_cos;
    wire signed [SC_AMP_W-1:0] high_sin;

    tnx_sincos u_low_sincos (
        .clk    (clk),
        .i_phase(phase_low_reg),
        .o_cos  (low_cos),
        .o_sin  (low_sin)
    );

    tnx_sincos u_high_sincos (
        .clk    (clk),
        .i_phase(phase_high_reg),
        .o_cos  (high_cos),
        .o_sin  (high_sin)
    );

    reg [`TNX_SC_LAT-1:0] wave_valid_reg;
    reg [`TNX_SC_LAT-1:0] wave_low_zero_reg;
    reg [`TNX_SC_LAT-1:0] wave_high_zero_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            wave_valid_reg <= {`TNX_SC_LAT{1'b0}};
        end else begin
            wave_valid_reg <= {wave_valid_reg[`TNX_SC_LAT-2:0], phase_valid_reg};
        end
    end

    always @(posedge clk) begin
        wave_low_zero_reg  <= {wave_low_zero_reg[`TNX_SC_LAT-2:0], phase_low_zero_reg};
        wave_high_zero_reg <= {wave_high_zero_reg[`TNX_SC_LAT-2:0], phase_high_zero_reg};
    end

    // ------------------------------------------------------------------------
    // Pair words and output FIFO
    // ------------------------------------------------------------------------
    // The generator amplitude is 2^17 - 1, so the shift leaves 1.0 at
    // 2^22 - 32.
    wire low_zero = wave_low_zero_reg[`TNX_SC_LAT-1];
    wire high_zero = wave_high_zero_reg[`TNX_SC_LAT-1];
    wire [WORD_W-1:0] low_word = low_zero ? {WORD_W{1'b0}} : {
        low_sin[SC_AMP_W-1], low_sin, {AMP_SHIFT{1'b0}}, low_cos[SC_AMP_W-1], low_cos, {AMP_SHIFT{1'b0}}
    };
    wire [WORD_W-1:0] high_word = high_zero ? {WORD_W{1'b0}} : {
        high_sin[SC_AMP_W-1], high_sin, {AMP_SHIFT{1'b0}}, high_cos[SC_AMP_W-1], high_cos, {AMP_SHIFT{1'b0}}
    };

    // verilator lint_off UNUSEDSIGNAL
    // The credit counter bounds the FIFO, so its ready and count are only
    // read by the bound checker.
    wire fifo_ready;
    wire [CREDIT_W-1:0] fifo_count;
    // verilator lint_on UNUSEDSIGNAL

    tnx_fifo #(
        .WIDTH(2 * WORD_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n && !i_job_start),
        .s_valid(wave_valid_reg[`TNX_SC_LAT-1]),
        .s_ready(fifo_ready),
        .s_data ({high_word, low_word}),
        .m_valid(m_kernel_valid),
        .m_ready(m_kernel_ready),
        .m_data (m_kernel_data),
        .o_count(fifo_count)
    );

endmodule
