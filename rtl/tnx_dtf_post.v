// ============================================================================
// tnx_dtf_post.v
// Profile bins to output entries, peak and threshold
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_post (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                        i_job_start,
    input wire [`TNX_DTF_COUNT_W-1:0] i_job_m,
    input wire [`TNX_DTF_CHIRP_W-1:0] i_job_b,
    input wire [`TNX_DTF_CHIRP_W-1:0] i_job_g0,
    input wire [`TNX_DTF_CHIRP_W-1:0] i_job_g1,
    input wire [ `TNX_DTF_LOSS_W-1:0] i_job_loss_start,
    input wire [ `TNX_DTF_STEP_W-1:0] i_job_loss_step,
    input wire [ `TNX_DTF_LOSS_W-1:0] i_job_threshold,

    // Window sum and input level from the prep unit
    input wire [ `TNX_DTF_WSUM_W-1:0] i_window_sum,
    input wire                        i_window_sum_valid,
    input wire [`TNX_DTF_LEVEL_W-1:0] i_level_shift,

    // Bins
    input  wire                  s_bin_valid,
    output wire                  s_bin_ready,
    input  wire [`TNX_BFP_W-1:0] s_bin_data,

    // Output entries
    output wire                        m_entry_valid,
    input  wire                        m_entry_ready,
    output wire [`TNX_DTF_ENTRY_W-1:0] m_entry_data,

    // Results
    output wire [`TNX_DTF_BIN_W-1:0] o_peak_bin,
    output wire [`TNX_DTF_MAG_W-1:0] o_peak_mag,
    output wire [`TNX_DTF_BIN_W-1:0] o_first_bin,
    output wire                      o_first_none
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam COUNT_W    = `TNX_DTF_COUNT_W;
    localparam BIN_W      = `TNX_DTF_BIN_W;
    localparam MAG_W      = `TNX_DTF_MAG_W;
    localparam PHASE_W    = `TNX_DTF_PHASE_W;
    localparam LOSS_W     = `TNX_DTF_LOSS_W;
    localparam LEVEL_W    = `TNX_DTF_LEVEL_W;
    localparam STEP_W     = `TNX_DTF_STEP_W;
    localparam WSUM_W     = `TNX_DTF_WSUM_W;
    localparam BFP_W      = `TNX_BFP_W;
    localparam MANT_W     = `TNX_BFP_MANT_W;
    localparam ENTRY_W    = `TNX_DTF_ENTRY_W;
    localparam ACC_W      = `TNX_DTF_CHIRP_W + 1;

    // CORDIC and log converter of the engine
    localparam EXP_W      = 9;
    localparam CMAG_W     = 29;
    localparam ANGLE_W    = 24;
    localparam LOG_W      = 28;
    localparam LOG_FRAC_W = 18;
    localparam CORE_LAT   = 26;

    // Window sums from 2^23 up are passed as (sum / 64) x 2^6
    localparam WSUM_SHIFT = 6;
    localparam [7:0]        WSUM_EXP = 8'd6;
    localparam [WSUM_W-1:0] SUM_HALF = 1 << (WSUM_SHIFT - 1);

    // log2 of |X| / W with 18 fraction bits, and 20 log10(2) in 1/1024 dB
    // with 8 fraction bits, 1578264 = 770 x 2^11 + 1304
    localparam DIFF_W     = LOG_W + 1;
    localparam HIGH_C_W   = 11;
    localparam LOW_C_W    = 12;
    localparam HIGH_P_W   = DIFF_W + HIGH_C_W;
    localparam LOW_P_W    = DIFF_W + LOW_C_W;
    localparam HIGH_DROP  = 9;
    localparam LOW_DROP   = 20;
    localparam CODE_FRAC  = 6;
    localparam SUM_W      = 31;
    localparam ROUND_W    = SUM_W - CODE_FRAC;
    localparam LACC_W     = 28;
    localparam TOTAL_W    = LACC_W + 1;
    localparam [HIGH_C_W-1:0]     DB_HIGH      = 11'd770;
    localparam [LOW_C_W-1:0]      DB_LOW       = 12'd1304;
    localparam signed [LOG_W-1:0] WSUM_ONE_LOG = 17 <<< LOG_FRAC_W;

    localparam [ACC_W-1:0]          PHASE_HALF = 1 << (ACC_W - PHASE_W - 1);
    localparam signed [SUM_W-1:0]   CODE_HALF  = 1 <<< (CODE_FRAC - 1);
    localparam signed [TOTAL_W-1:0] MAG_HIGH   = 524287;
    localparam signed [TOTAL_W-1:0] MAG_LOW    = -524287;
    localparam [MAG_W-1:0]          MAG_ZERO   = `TNX_DTF_MAG_ZERO;

    // Bins in flight from the CORDIC input to the FIFO input, and the FIFO
    // depth that keeps one bin per cycle with that many outstanding
    localparam POST_LAT   = 7;
    localparam PIPE_LAT   = CORE_LAT + POST_LAT;
    localparam DEPTH      = PIPE_LAT + 3;
    localparam CREDIT_W   = $clog2(DEPTH + 1);
    localparam [CREDIT_W-1:0] CREDIT_MAX = DEPTH;
    localparam DRAIN_W    = 6;
    localparam [DRAIN_W-1:0] DRAIN_CYCLES = CORE_LAT + 2;
    localparam FIFO_W     = 2 + PHASE_W + MAG_W;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Job state
    // ------------------------------------------------------------------------
    // The CORDIC and log pipelines cannot be cleared, so a new job waits
    // until every value of an earlier job has left them and ignores those.
    reg active_reg;
    reg [DRAIN_W-1:0] drain_reg;
    reg sum_seen_reg;
    reg sum_sent_reg;
    reg sum_ready_reg;
    reg [COUNT_W-1:0] bin_count_reg;
    reg [CREDIT_W-1:0] credit_reg;
    reg [BFP_W-1:0] sum_value_reg;

    wire drained = (drain_reg == {DRAIN_W{1'b0}});
    wire pop = m_entry_valid && m_entry_ready;
    wire accept = s_bin_valid && s_bin_ready;
    wire inject = active_reg && drained && sum_seen_reg && !sum_sent_reg && !i_job_start;

    assign s_bin_ready = rst_n && active_reg && drained && sum_ready_reg && !i_job_start && (bin_count_reg != i_job_m) &&
        (credit_reg != CREDIT_MAX);

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg    <= 1'b0;
            drain_reg     <= {DRAIN_W{1'b0}};
            sum_seen_reg  <= 1'b0;
            sum_sent_reg  <= 1'b0;
            bin_count_reg <= {COUNT_W{1'b0}};
            credit_reg    <= {CREDIT_W{1'b0}};
        end else if (i_job_start) begin
            active_reg    <= 1'b1;
            drain_reg     <= DRAIN_CYCLES;
            sum_seen_reg  <= 1'b0;
            sum_sent_reg  <= 1'b0;
            bin_count_reg <= {COUNT_W{1'b0}};
            credit_reg    <= {CREDIT_W{1'b0}};
        end else begin
            if (!drained) begin
                drain_reg <= drain_reg - 1'b1;
            end
            sum_seen_reg <= i_window_sum_valid;
            if (inject) begin
                sum_sent_reg <= 1'b1;
            end
            if (accept) begin
                bin_count_reg <= bin_count_reg + 1'b1;
            end
            if (accept && !pop) begin
                credit_reg <= credit_reg + 1'b1;
            end else if (pop && !accept) begin
                credit_reg <= credit_reg - 1'b1;
            end
        end
    end

    // Window sum as a block-floating value
    // verilator lint_off UNUSEDSIGNAL
    wire [WSUM_W-1:0] sum_rounded = i_window_sum + SUM_HALF;
    // verilator lint_on UNUSEDSIGNAL
    wire              sum_large = |i_window_sum[WSUM_W-1:MANT_W-1];

    always @(posedge clk) begin
        sum_value_reg[`TNX_BFP_IM] <= {MANT_W{1'b0}};
        if (sum_large) begin
            sum_value_reg[`TNX_BFP_EXP] <= WSUM_EXP;
            sum_value_reg[`TNX_BFP_RE] <= {
                {(MANT_W - WSUM_W + WSUM_SHIFT) {1'b0}}, sum_rounded[WSUM_W-1:WSUM_SHIFT]
            };
        end else begin
            sum_value_reg[`TNX_BFP_EXP] <= 8'd0;
            sum_value_reg[`TNX_BFP_RE]  <= i_window_sum[MANT_W-1:0];
        end
    end

    // ------------------------------------------------------------------------
    // Magnitude, angle and log
    // ------------------------------------------------------------------------
    // The window sum goes through the same CORDIC and log converter once per
    // job, ahead of the first bin, marked by the den flag.
    wire                      cordic_valid;
    wire                      cordic_den;
    wire                      cordic_zero;
    wire        [ CMAG_W-1:0] cordic_magnitude;
    wire        [ANGLE_W-1:0] cordic_angle;
    wire signed [  EXP_W-1:0] cordic_exp;

    tnx_db_cordic #(
        .EXP_W  (EXP_W),
        .MAG_W  (CMAG_W),
        .ANGLE_W(ANGLE_W)
    ) u_cordic (
        .clk        (clk),
        .rst_n      (rst_n),
        .i_valid    (accept || inject),
        .i_den      (inject),
        .i_value    (inject ? sum_value_reg : s_bin_data),
        .o_valid    (cordic_valid),
        .o_den      (cordic_den),
        .o_zero     (cordic_zero),
        .o_magnitude(cordic_magnitude),
        .o_angle    (cordic_angle),
        .o_exp      (cordic_exp)
    );

    wire                      log_valid;
    wire                      log_den;
    wire                      log_zero;
    wire signed [  LOG_W-1:0] log_value;
    wire        [ANGLE_W-1:0] log_angle;

    tnx_db_log #(
        .EXP_W  (EXP_W),
        .MAG_W  (CMAG_W),
        .ANGLE_W(ANGLE_W),
        .LOG_W  (LOG_W)
    ) u_log (
        .clk        (clk),
        .rst_n      (rst_n),
        .i_valid    (cordic_valid),
        .i_den      (cordic_den),
        .i_zero     (cordic_zero),
        .i_magnitude(cordic_magnitude),
        .i_angle    (cordic_angle),
        .i_exp      (cordic_exp),
        .o_valid    (log_valid),
        .o_den      (log_den),
        .o_zero     (log_zero),
        .o_log      (log_value),
        .o_angle    (log_angle)
    );

    wire log_take = log_valid && drained && active_reg;
    wire log_bin = log_take && !log_den;

    // Log of the window sum less 17, since a window value of 1.0 is 2^17
    reg signed [LOG_W-1:0] sum_log_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            sum_ready_reg <= 1'b0;
        end else if (log_take && log_den) begin
            sum_ready_reg <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (log_take && log_den) begin
            sum_log_reg <= log_value - WSUM_ONE_LOG;
        end
    end

    // ------------------------------------------------------------------------
    // Output chirp and loss compensation
    // ------------------------------------------------------------------------
    // The phase g0 + g1 m + b m^2 / 2 is kept exactly in 1/2^33 turn, with
    // the rounding half of the 16-bit phase code added at the start.
    wire [ ACC_W-1:0] b_wide = {i_job_b[`TNX_DTF_CHIRP_W-1], i_job_b};

    reg  [ ACC_W-1:0] chirp_reg;
    reg  [ ACC_W-1:0] chirp_step_reg;
    reg  [LACC_W-1:0] loss_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            chirp_reg      <= {ACC_W{1'b0}};
            chirp_step_reg <= {ACC_W{1'b0}};
            loss_reg       <= {LACC_W{1'b0}};
        end else if (i_job_start) begin
            chirp_reg      <= {i_job_g0, 1'b0} + PHASE_HALF;
            chirp_step_reg <= {i_job_g1, 1'b0} + b_wide;
            loss_reg       <= {{(LACC_W - LOSS_W) {i_job_loss_start[LOSS_W-1]}}, i_job_loss_start};
        end else if (log_bin) begin
            chirp_reg <= chirp_reg + chirp_step_reg;
            chirp_step_reg <= chirp_step_reg + {b_wide[ACC_W-2:0], 1'b0};
            loss_reg       <= loss_reg + {{(LACC_W - STEP_W) {i_job_loss_step[STEP_W-1]}}, i_job_loss_step};
        end
    end

    // ------------------------------------------------------------------------
    // Valid chain
    // ------------------------------------------------------------------------
    reg [POST_LAT-1:0] valid_reg;
    reg [POST_LAT-2:0] zero_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            valid_reg <= {POST_LAT{1'b0}};
        end else begin
            valid_reg <= {valid_reg[POST_LAT-2:0], log_bin};
        end
    end

    always @(posedge clk) begin
        zero_reg <= {zero_reg[POST_LAT-3:0], log_zero};
    end

    // ------------------------------------------------------------------------
    // Stage 1: log ratio, total phase, loss less input level
    // ------------------------------------------------------------------------
    // The level shift of the prep unit is held from the end of the load, long
    // before the first bin.
    // verilator lint_off UNUSEDSIGNAL
    wire       [  ACC_W-1:0] phase_total = chirp_reg + {log_angle, {(ACC_W - ANGLE_W) {1'b0}}};
    // verilator lint_on UNUSEDSIGNAL

    reg signed [ DIFF_W-1:0] diff_reg;
    reg        [PHASE_W-1:0] phase1_reg;
    reg signed [ LACC_W-1:0] loss1_reg;

    always @(posedge clk) begin
        diff_reg   <= {log_value[LOG_W-1], log_value} - {sum_log_reg[LOG_W-1], sum_log_reg};
        phase1_reg <= phase_total[ACC_W-1-:PHASE_W];
        loss1_reg  <= loss_reg - {{(LACC_W - LEVEL_W) {1'b0}}, i_level_shift};
    end

    // ------------------------------------------------------------------------
    // Stage 2: partial products of the dB scale
    // ------------------------------------------------------------------------
    reg signed [HIGH_P_W-1:0] high_reg;
    reg signed [ LOW_P_W-1:0] low_reg;
    reg        [ PHASE_W-1:0] phase2_reg;
    reg signed [  LACC_W-1:0] loss2_reg;

    always @(posedge clk) begin
        high_reg   <= diff_reg * $signed({1'b0, DB_HIGH});
        low_reg    <= diff_reg * $signed({1'b0, DB_LOW});
        phase2_reg <= phase1_reg;
        loss2_reg  <= loss1_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: code with six fraction bits
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    wire signed [HIGH_P_W-1:0] high_shifted = high_reg >>> HIGH_DROP;
    wire signed [ LOW_P_W-1:0] low_shifted = low_reg >>> LOW_DROP;
    // verilator lint_on UNUSEDSIGNAL

    reg signed  [   SUM_W-1:0] sum_reg;
    reg         [ PHASE_W-1:0] phase3_reg;
    reg signed  [  LACC_W-1:0] loss3_reg;

    always @(posedge clk) begin
        sum_reg    <= high_shifted[SUM_W-1:0] + low_shifted[SUM_W-1:0];
        phase3_reg <= phase2_reg;
        loss3_reg  <= loss2_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: round half up
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    wire signed [  SUM_W-1:0] sum_half = sum_reg + CODE_HALF;
    // verilator lint_on UNUSEDSIGNAL

    reg signed  [ROUND_W-1:0] code_reg;
    reg         [PHASE_W-1:0] phase4_reg;
    reg signed  [ LACC_W-1:0] loss4_reg;

    always @(posedge clk) begin
        code_reg   <= sum_half[SUM_W-1:CODE_FRAC];
        phase4_reg <= phase3_reg;
        loss4_reg  <= loss3_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 5: loss compensation
    // ------------------------------------------------------------------------
    reg signed [TOTAL_W-1:0] total_reg;
    reg        [PHASE_W-1:0] phase5_reg;

    always @(posedge clk) begin
        total_reg  <= {{(TOTAL_W - ROUND_W) {code_reg[ROUND_W-1]}}, code_reg} + {loss4_reg[LACC_W-1], loss4_reg};
        phase5_reg <= phase4_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 6: saturate
    // ------------------------------------------------------------------------
    reg signed [  MAG_W-1:0] mag_reg;
    reg        [PHASE_W-1:0] phase6_reg;

    always @(posedge clk) begin
        if (total_reg > MAG_HIGH) begin
            mag_reg <= MAG_HIGH[MAG_W-1:0];
        end else if (total_reg < MAG_LOW) begin
            mag_reg <= MAG_LOW[MAG_W-1:0];
        end else begin
            mag_reg <= total_reg[MAG_W-1:0];
        end
        phase6_reg <= phase5_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 7: zero result and threshold
    // ------------------------------------------------------------------------
    wire              mark_zero = zero_reg[POST_LAT-2];

    reg  [FIFO_W-1:0] mark_reg;

    always @(posedge clk) begin
        if (mark_zero) begin
            mark_reg <= {1'b1, 1'b0, {PHASE_W{1'b0}}, MAG_ZERO};
        end else begin
            mark_reg <= {1'b0, (mag_reg >= $signed(i_job_threshold)), phase6_reg, mag_reg};
        end
    end

    // ------------------------------------------------------------------------
    // Output FIFO and entry packing
    // ------------------------------------------------------------------------
    wire [  FIFO_W-1:0] head;

    // verilator lint_off UNUSEDSIGNAL
    // The credit counter bounds the FIFO, so its ready and count are only
    // read by the bound checker.
    wire                fifo_ready;
    wire [CREDIT_W-1:0] fifo_count;
    // verilator lint_on UNUSEDSIGNAL

    tnx_fifo #(
        .WIDTH(FIFO_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n && !i_job_start),
        .s_valid(valid_reg[POST_LAT-1]),
        .s_ready(fifo_ready),
        .s_data (mark_reg),
        .m_valid(m_entry_valid),
        .m_ready(m_entry_ready),
        .m_data (head),
        .o_count(fifo_count)
    );

    wire head_zero = head[FIFO_W-1];
    wire head_above = head[FIFO_W-2];
    wire [PHASE_W-1:0] head_phase = head[MAG_W+:PHASE_W];
    wire [MAG_W-1:0] head_mag = head[MAG_W-1:0];

    wire [`TNX_DTF_FLAGS_W-1:0] head_flags = {
        {(`TNX_DTF_FLAGS_W - 2) {1'b0}}, head_zero, head_above
    };

    assign m_entry_data = {
        head_flags, {(ENTRY_W - `TNX_DTF_FLAGS_W - PHASE_W - MAG_W) {1'b0}}, head_phase, head_mag
    };

    // ------------------------------------------------------------------------
    // Peak and first bin over the entries handed on
    // ------------------------------------------------------------------------
    // A later bin replaces the peak only with a larger code, so the lowest
    // bin wins among equal codes.
    reg [BIN_W-1:0] out_bin_reg;
    reg [BIN_W-1:0] peak_bin_reg;
    reg [MAG_W-1:0] peak_mag_reg;
    reg [BIN_W-1:0] first_bin_reg;
    reg             first_none_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            out_bin_reg    <= {BIN_W{1'b0}};
            peak_bin_reg   <= {BIN_W{1'b0}};
            peak_mag_reg   <= MAG_ZERO;
            first_bin_reg  <= {BIN_W{1'b0}};
            first_none_reg <= 1'b1;
        end else if (pop) begin
            out_bin_reg <= out_bin_reg + 1'b1;
            if ($signed(head_mag) > $signed(peak_mag_reg)) begin
                peak_bin_reg <= out_bin_reg;
                peak_mag_reg <= head_mag;
            end
            if (first_none_reg && head_above) begin
                first_bin_reg  <= out_bin_reg;
                first_none_reg <= 1'b0;
            end
        end
    end

    assign o_peak_bin   = peak_bin_reg;
    assign o_peak_mag   = peak_mag_reg;
    assign o_first_bin  = first_bin_reg;
    assign o_first_none = first_none_reg;

endmodule
