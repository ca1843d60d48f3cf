// ============================================================================
// tnx_dtf_prep.v
// Input samples, window sum and chirp kernel
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_prep (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                           i_job_start,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_job_n,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_job_m,
    input wire [    `TNX_DTF_MASK_W-1:0] i_job_mask,
    input wire [  `TNX_DTF_WINDOW_W-1:0] i_job_window,
    input wire [   `TNX_DTF_CHIRP_W-1:0] i_job_a,
    input wire [   `TNX_DTF_CHIRP_W-1:0] i_job_b,
    input wire [`TNX_DTF_LOG2_LEN_W-1:0] i_job_log2_len,
    input wire [   `TNX_DTF_WSTEP_W-1:0] i_job_window_step,

    // Input entries, whose bits 55:36 are not read
    input  wire                        s_entry_valid,
    output wire                        s_entry_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`TNX_DTF_ENTRY_W-1:0] s_entry_data,
    // verilator lint_on UNUSEDSIGNAL

    // Samples of the load pass
    output wire                         m_sample_valid,
    input  wire                         m_sample_ready,
    output wire [`TNX_DTF_SAMPLE_W-1:0] m_sample_data,

    // Kernel pairs of the kernel pass
    output wire                            m_kernel_valid,
    input  wire                            m_kernel_ready,
    output wire [2*`TNX_DTF_COMPLEX_W-1:0] m_kernel_data,

    // Window sum, counts and input level
    output wire [ `TNX_DTF_WSUM_W-1:0] o_window_sum,
    output wire                        o_window_sum_valid,
    output wire [`TNX_DTF_COUNT_W-1:0] o_subst_count,
    output wire [`TNX_DTF_COUNT_W-1:0] o_clip_count,
    output wire [`TNX_DTF_LEVEL_W-1:0] o_level_shift
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam COUNT_W    = `TNX_DTF_COUNT_W;
    localparam MAG_W      = `TNX_DTF_MAG_W;
    localparam PHASE_W    = `TNX_DTF_PHASE_W;
    localparam LEVEL_W    = `TNX_DTF_LEVEL_W;
    localparam STORE_D    = `TNX_DTF_MAX_COUNT;
    localparam STORE_A_W  = $clog2(STORE_D);
    localparam STORE_W    = 1 + PHASE_W + MAG_W;
    localparam ACC_W      = `TNX_DTF_CHIRP_W + 1;
    localparam POS_W      = `TNX_DTF_WSTEP_W;
    localparam WIN_W      = `TNX_DTF_WIN_W;
    localparam WSUM_W     = `TNX_DTF_WSUM_W;
    localparam COMP_W     = `TNX_DTF_SAMPLE_COMP_W;
    localparam WORD_W     = `TNX_DTF_SAMPLE_W;
    localparam SC_PHASE_W = `TNX_SC_PHASE_W;
    localparam SC_AMP_W   = `TNX_SC_AMP_W;
    localparam DROP_W     = ACC_W - SC_PHASE_W;

    // Exponent of 10^(c / 20480) in base 2 with 24 fraction bits, as
    // c * (K_HIGH + K_LOW / 2^12) (values from rtl/gen/gen_dtf_tables.py)
    localparam CODE_W     = LEVEL_W;
    localparam K_HIGH_W   = 12;
    localparam K_LOW_W    = 11;
    localparam LOW_SHIFT  = 12;
    localparam HIGH_W     = CODE_W + K_HIGH_W + 1;
    localparam LOW_W      = CODE_W + K_LOW_W + 1;
    localparam EXP_W      = HIGH_W + 1;
    localparam EXP_FRAC_W = 24;
    localparam INT_W      = EXP_W - EXP_FRAC_W;
    localparam [K_HIGH_W-1:0] K_HIGH = 12'd2721;
    localparam [K_LOW_W-1:0]  K_LOW  = 11'd1325;

    // Window as -log2 w in 1/2^20. For the level it becomes a code in
    // 1/1024 dB as floor(w_log / 2^4 x 6165 / 2^16), and 6165 lies just
    // below 20480 / log2(10), so a windowed code errs upwards, by at most
    // three codes, and the largest sample stays clear of saturation.
    localparam WLOG_W     = 25;
    localparam WLOG_FRAC  = 20;
    localparam WLOG_ALIGN = EXP_FRAC_W - WLOG_FRAC;
    localparam DB_DROP    = 4;
    localparam DB_IN_W    = WLOG_W - DB_DROP;
    localparam DB_K_W     = 13;
    localparam DB_SHIFT   = 16;
    localparam DB_PROD_W  = DB_IN_W + DB_K_W;
    localparam DB_W       = 17;
    localparam [DB_K_W-1:0] DB_PER_OCTAVE = 13'd6165;

    // Level pipeline: codes wait WAIT_LAT cycles for their log window, and
    // the level takes the windowed code LEVEL_LAT cycles after the accept
    localparam WAIT_LAT   = 5;
    localparam WAIT_W     = 1 + MAG_W;
    localparam LEVEL_LAT  = 7;

    // 2^f table and mantissa
    localparam INDEX_W    = 8;
    localparam FRAC_W     = 16;
    localparam BASE_W     = 21;
    localparam SLOPE_W    = 13;
    localparam GUARD_W    = 2;
    localparam MANT_W     = 18;
    localparam STEP_W     = SLOPE_W;
    localparam MANT_SUM_W = BASE_W + 1;

    // Rotation of the mantissa, 1.0 at 2^17
    localparam ROT_W      = MANT_W + 1 + SC_AMP_W;

    // The rotated product carries 1.0 at 2^34, the scale of the sample, so
    // it shifts right by -I. A zero appended below it is the rounding bit.
    // Shifts from 36 leave 0 or -1, which round to zero, so the field is
    // held at 63.
    localparam SHIFT_W    = 6;
    localparam SHIFT_HOLD = (1 << SHIFT_W) - 1;
    localparam NARROW_W   = ROT_W + 1;
    localparam ROUND_W    = NARROW_W - 1;

    localparam [MAG_W-1:0]           MAG_CLIP  = `TNX_DTF_MAG_CLIP;
    localparam [LEVEL_W-1:0]         LEVEL_TOP = {1'b0, MAG_CLIP};
    localparam [LEVEL_W-1:0]         LEVEL_LOW = {1'b1, {(LEVEL_W - 1) {1'b0}}};
    localparam [MANT_W-1:0]          MANT_MAX  = {MANT_W{1'b1}};
    localparam signed [ROUND_W-1:0]  COMP_MAX  = {{(ROUND_W - COMP_W + 1) {1'b0}}, {(COMP_W - 1) {1'b1}}};
    localparam signed [ROUND_W-1:0]  COMP_MIN  = -COMP_MAX;
    localparam signed [NARROW_W-1:0] ROUND_ONE = 1;

    // Entries in flight from the store read to the FIFO input, and the FIFO
    // depth that keeps one entry per cycle with that many outstanding
    localparam PIPE_LAT   = 12;
    localparam DEPTH      = PIPE_LAT + 3;
    localparam CREDIT_W   = $clog2(DEPTH + 1);
    localparam [CREDIT_W-1:0] CREDIT_MAX = DEPTH;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Chirp kernel
    // ------------------------------------------------------------------------
    tnx_dtf_kernel u_kernel (
        .clk           (clk),
        .rst_n         (rst_n),
        .i_job_start   (i_job_start),
        .i_job_n       (i_job_n),
        .i_job_m       (i_job_m),
        .i_job_b       (i_job_b),
        .i_job_log2_len(i_job_log2_len),
        .m_kernel_valid(m_kernel_valid),
        .m_kernel_ready(m_kernel_ready),
        .m_kernel_data (m_kernel_data)
    );

    // ------------------------------------------------------------------------
    // Entry accept and counts
    // ------------------------------------------------------------------------
    reg                                active_reg;
    reg         [         COUNT_W-1:0] entry_count_reg;
    reg         [         COUNT_W-1:0] subst_count_reg;
    reg         [         COUNT_W-1:0] clip_count_reg;

    wire                               accept = s_entry_valid && s_entry_ready;

    wire signed [           MAG_W-1:0] entry_mag = s_entry_data[`TNX_DTF_ENTRY_MAG];
    wire        [`TNX_DTF_FLAGS_W-1:0] entry_flags = s_entry_data[`TNX_DTF_ENTRY_FLAGS];
    wire                               entry_subst = |(entry_flags & i_job_mask);
    wire                               entry_clip = !entry_subst && (entry_mag > $signed(MAG_CLIP));

    assign s_entry_ready = rst_n && active_reg && !i_job_start && (entry_count_reg != i_job_n);

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg      <= 1'b0;
            entry_count_reg <= {COUNT_W{1'b0}};
            subst_count_reg <= {COUNT_W{1'b0}};
            clip_count_reg  <= {COUNT_W{1'b0}};
        end else if (i_job_start) begin
            active_reg      <= 1'b1;
            entry_count_reg <= {COUNT_W{1'b0}};
            subst_count_reg <= {COUNT_W{1'b0}};
            clip_count_reg  <= {COUNT_W{1'b0}};
        end else if (accept) begin
            entry_count_reg <= entry_count_reg + 1'b1;
            if (entry_subst) begin
                subst_count_reg <= subst_count_reg + 1'b1;
            end
            if (entry_clip) begin
                clip_count_reg <= clip_count_reg + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Entry store
    // ------------------------------------------------------------------------
    // Entries are stored as codes, and are read back once the job's largest
    // windowed code is known. The read adds level_shift_reg to every code,
    // which puts the largest windowed sample at full scale, so the error
    // floor follows P. The post unit takes the shift off the output code.
    reg                        store_valid_reg;
    reg        [STORE_A_W-1:0] store_addr_reg;
    reg                        store_subst_reg;
    reg signed [    MAG_W-1:0] store_mag_reg;
    reg        [  PHASE_W-1:0] store_phase_reg;
    reg                        stored_reg;
    wire                       stored_now;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            store_valid_reg <= 1'b0;
        end else begin
            store_valid_reg <= accept;
        end
    end

    always @(posedge clk) begin
        store_addr_reg  <= entry_count_reg[STORE_A_W-1:0];
        store_subst_reg <= entry_subst;
        store_mag_reg   <= entry_clip ? $signed(MAG_CLIP) : entry_mag;
        store_phase_reg <= s_entry_data[`TNX_DTF_ENTRY_PHASE];
    end

    // ------------------------------------------------------------------------
    // Store reads and credits
    // ------------------------------------------------------------------------
    reg  [ COUNT_W-1:0] read_count_reg;
    reg  [CREDIT_W-1:0] credit_reg;

    wire                pop = m_sample_valid && m_sample_ready;
    wire                reads_left = (read_count_reg != i_job_n);
    wire                credit_left = (credit_reg != CREDIT_MAX);
    wire                issue = stored_reg && !i_job_start && reads_left && credit_left;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            read_count_reg <= {COUNT_W{1'b0}};
            credit_reg     <= {CREDIT_W{1'b0}};
        end else begin
            if (issue) begin
                read_count_reg <= read_count_reg + 1'b1;
            end

            if (issue && !pop) begin
                credit_reg <= credit_reg + 1'b1;
            end else if (pop && !issue) begin
                credit_reg <= credit_reg - 1'b1;
            end
        end
    end

    // Writes fill the store before the first read, so the port is never
    // asked for both.
    wire [STORE_A_W-1:0] read_addr = read_count_reg[STORE_A_W-1:0];
    wire                 store_en = store_valid_reg || issue;
    wire [STORE_A_W-1:0] store_addr = store_valid_reg ? store_addr_reg : read_addr;
    wire [  STORE_W-1:0] store_data = {store_subst_reg, store_phase_reg, store_mag_reg};
    wire [  STORE_W-1:0] read_data;

    tnx_ram_sp #(
        .DEPTH(STORE_D),
        .WIDTH(STORE_W)
    ) u_store (
        .clk    (clk),
        .i_en   (store_en),
        .i_we   (store_valid_reg),
        .i_addr (store_addr),
        .i_wdata(store_data),
        .o_rdata(read_data)
    );

    // ------------------------------------------------------------------------
    // Window position
    // ------------------------------------------------------------------------
    // The log window runs at s = 2 j / (N + 1) with j = min(k + 1, N - k),
    // counted from the nearer edge so that the step's rounding stays small
    // against s. It serves the writes for the level, then restarts for the
    // reads, which never overlap them.
    reg  [  POS_W-1:0] half_reg;

    wire               advance = accept || issue;
    wire [COUNT_W-1:0] position_index = stored_reg ? read_count_reg : entry_count_reg;
    wire [  COUNT_W:0] position_twice = {position_index, 1'b0} + {{(COUNT_W - 1) {1'b0}}, 2'd2};
    wire [  COUNT_W:0] job_n_wide = {1'b0, i_job_n};

    always @(posedge clk) begin
        if (!rst_n) begin
            half_reg <= {POS_W{1'b0}};
        end else if (i_job_start || (stored_now && !stored_reg)) begin
            half_reg <= i_job_window_step;
        end else if (advance) begin
            if (position_twice < job_n_wide) begin
                half_reg <= half_reg + i_job_window_step;
            end else if (position_twice != job_n_wide) begin
                half_reg <= half_reg - i_job_window_step;
            end
        end
    end

    wire [WLOG_W-1:0] window_log;

    tnx_dtf_window_log #(
        .LOG_W(WLOG_W)
    ) u_window_log (
        .clk     (clk),
        .i_window(i_job_window),
        .i_half  (half_reg),
        .o_log   (window_log)
    );

    // ------------------------------------------------------------------------
    // Input level
    // ------------------------------------------------------------------------
    // The level is the largest windowed code among the entries kept
    reg        [      LEVEL_LAT-1:0] level_valid_reg;
    reg        [WAIT_LAT*WAIT_W-1:0] wait_reg;
    reg        [           DB_W-1:0] window_db_reg;
    reg                              windowed_subst_reg;
    reg signed [        LEVEL_W-1:0] windowed_reg;
    reg signed [        LEVEL_W-1:0] level_reg;
    reg        [        LEVEL_W-1:0] level_shift_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            level_valid_reg <= {LEVEL_LAT{1'b0}};
        end else begin
            level_valid_reg <= {level_valid_reg[LEVEL_LAT-2:0], accept};
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire        [DB_PROD_W-1:0] window_db_product = window_log[WLOG_W-1-:DB_IN_W] * DB_PER_OCTAVE;
    // verilator lint_on UNUSEDSIGNAL
    wire        [   WAIT_W-1:0] waited = wait_reg[WAIT_LAT*WAIT_W-1-:WAIT_W];
    wire signed [    MAG_W-1:0] waited_mag = waited[MAG_W-1:0];

    always @(posedge clk) begin
        wait_reg           <= {wait_reg[(WAIT_LAT-1)*WAIT_W-1:0], store_subst_reg, store_mag_reg};
        window_db_reg      <= window_db_product[DB_SHIFT+:DB_W];
        windowed_subst_reg <= waited[MAG_W];
        windowed_reg       <= {waited_mag[MAG_W-1], waited_mag} - {{(LEVEL_W - DB_W) {1'b0}}, window_db_reg};
    end

    // The level is final once the last write has left the pipeline, and the
    // shift is taken from it in that cycle.
    assign stored_now = active_reg && (entry_count_reg == i_job_n) && !(|level_valid_reg);

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            level_reg       <= LEVEL_LOW;
            level_shift_reg <= {LEVEL_W{1'b0}};
            stored_reg      <= 1'b0;
        end else if (!stored_reg) begin
            if (level_valid_reg[LEVEL_LAT-1] && !windowed_subst_reg && (windowed_reg > level_reg)) begin
                level_reg <= windowed_reg;
            end
            level_shift_reg <= LEVEL_TOP - level_reg;
            stored_reg      <= stored_now;
        end
    end

    // ------------------------------------------------------------------------
    // Valid chain
    // ------------------------------------------------------------------------
    // Bit 0 is the store read, bit 1 its register and bit s + 2 the valid of
    // stage s. A new job clears every stage.
    reg [PIPE_LAT-1:0] valid_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            valid_reg <= {PIPE_LAT{1'b0}};
        end else begin
            valid_reg <= {valid_reg[PIPE_LAT-2:0], issue};
        end
    end

    // ------------------------------------------------------------------------
    // Read register
    // ------------------------------------------------------------------------
    reg                      read_subst_reg;
    reg signed [  MAG_W-1:0] read_mag_reg;
    reg        [PHASE_W-1:0] read_phase_reg;

    always @(posedge clk) begin
        read_subst_reg <= read_data[STORE_W-1];
        read_phase_reg <= read_data[MAG_W+:PHASE_W];
        read_mag_reg   <= read_data[MAG_W-1:0];
    end

    // Substitution flags follow the data
    reg [PIPE_LAT-4:0] subst_reg;

    always @(posedge clk) begin
        subst_reg <= {subst_reg[PIPE_LAT-5:0], read_subst_reg};
    end

    // ------------------------------------------------------------------------
    // Chirp and window position
    // ------------------------------------------------------------------------
    // The input chirp a k + b k^2 / 2 is kept exactly as 2 A k + B k^2 in
    // 1/2^33 turn. Its first difference starts at 2A + B and steps by 2B.
    wire [ACC_W-1:0] b_wide = {i_job_b[`TNX_DTF_CHIRP_W-1], i_job_b};
    wire             read_valid = valid_reg[1];

    reg  [ACC_W-1:0] chirp_reg;
    reg  [ACC_W-1:0] chirp_step_reg;
    reg  [POS_W-1:0] position_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            chirp_reg      <= {ACC_W{1'b0}};
            chirp_step_reg <= {ACC_W{1'b0}};
            position_reg   <= {POS_W{1'b0}};
        end else if (i_job_start) begin
            chirp_reg      <= {ACC_W{1'b0}};
            chirp_step_reg <= {i_job_a, 1'b0} + b_wide;
            position_reg   <= i_job_window_step;
        end else if (read_valid) begin
            chirp_reg      <= chirp_reg + chirp_step_reg;
            chirp_step_reg <= chirp_step_reg + {b_wide[ACC_W-2:0], 1'b0};
            position_reg   <= position_reg + i_job_window_step;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 0: code at the job's level
    // ------------------------------------------------------------------------
    // A code that is kept lands at most at full scale plus the window's own
    // attenuation. A substituted one may wrap, and its sample is zero.
    wire signed [ CODE_W-1:0] read_code = {read_mag_reg[MAG_W-1], read_mag_reg} + level_shift_reg;

    reg signed  [ CODE_W-1:0] in_code_reg;
    reg         [PHASE_W-1:0] in_phase_reg;
    reg         [  ACC_W-1:0] in_chirp_reg;
    reg         [  POS_W-1:0] in_position_reg;

    always @(posedge clk) begin
        in_code_reg     <= read_code;
        in_phase_reg    <= read_phase_reg;
        in_chirp_reg    <= chirp_reg;
        in_position_reg <= position_reg;
    end

    // ------------------------------------------------------------------------
    // Window for the sum
    // ------------------------------------------------------------------------
    // Four stages, so the value sits beside stage 4
    wire [WIN_W-1:0] window_value;

    tnx_dtf_window u_window (
        .clk       (clk),
        .i_window  (i_job_window),
        .i_position(in_position_reg),
        .o_window  (window_value)
    );

    // ------------------------------------------------------------------------
    // Stage 1: exponent partial products, total phase
    // ------------------------------------------------------------------------
    wire signed [HIGH_W-1:0] high_product = in_code_reg * $signed({1'b0, K_HIGH});
    wire signed [LOW_W-1:0] low_product = in_code_reg * $signed({1'b0, K_LOW});

    // Entry phase plus chirp, rounded to the sine generator phase
    wire        [SC_PHASE_W-1:0] total_phase = {in_phase_reg, {(SC_PHASE_W - PHASE_W) {1'b0}}} +
        in_chirp_reg[ACC_W-1-:SC_PHASE_W] + {{(SC_PHASE_W - 1) {1'b0}}, in_chirp_reg[DROP_W-1]};

    reg signed [HIGH_W-1:0] high_reg;
    reg signed [LOW_W-1:0] low_reg;
    reg [SC_PHASE_W-1:0] phase1_reg;

    always @(posedge clk) begin
        high_reg   <= high_product;
        low_reg    <= low_product;
        phase1_reg <= total_phase;
    end

    // Sine and cosine of the total phase, ready beside stage 6
    wire signed [SC_AMP_W-1:0] wave_cos;
    wire signed [SC_AMP_W-1:0] wave_sin;

    tnx_sincos u_sincos (
        .clk    (clk),
        .i_phase(phase1_reg),
        .o_cos  (wave_cos),
        .o_sin  (wave_sin)
    );

    // ------------------------------------------------------------------------
    // Stage 2: exponent of the code
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    wire signed [LOW_W-1:0] low_shifted = low_reg >>> LOW_SHIFT;
    // verilator lint_on UNUSEDSIGNAL
    wire signed [EXP_W-1:0] exponent = {{(EXP_W - HIGH_W) {high_reg[HIGH_W-1]}}, high_reg} +
        {{(EXP_W - LOW_W + LOW_SHIFT) {low_shifted[LOW_W-1]}}, low_shifted[LOW_W-1-LOW_SHIFT:0]};

    reg signed [EXP_W-1:0] exponent_reg;

    always @(posedge clk) begin
        exponent_reg <= exponent;
    end

    // ------------------------------------------------------------------------
    // Stage 3: window in the log domain
    // ------------------------------------------------------------------------
    // The log window of the entry leaves u_window_log in this cycle, and its
    // subtraction applies the window with the relative precision of the
    // exponent.
    reg signed [EXP_W-1:0] exponent_total_reg;

    always @(posedge clk) begin
        exponent_total_reg <= exponent_reg - {{(EXP_W - WLOG_W - WLOG_ALIGN) {1'b0}}, window_log, {WLOG_ALIGN{1'b0}}};
    end

    // ------------------------------------------------------------------------
    // Stage 4: 2^f table read, shift of the integer part
    // ------------------------------------------------------------------------
    wire signed [     INT_W-1:0] exp_int = exponent_total_reg[EXP_W-1:EXP_FRAC_W];
    wire        [EXP_FRAC_W-1:0] exp_frac = exponent_total_reg[EXP_FRAC_W-1:0];

    // -I for I of 0 or below
    wire signed [       INT_W:0] shift_full = -{exp_int[INT_W-1], exp_int};
    wire                         shift_large = shift_full > SHIFT_HOLD;
    wire        [   SHIFT_W-1:0] shift_clamped = shift_large ? SHIFT_HOLD[SHIFT_W-1:0] : shift_full[SHIFT_W-1:0];

    wire        [    BASE_W-1:0] rom_base;
    wire        [   SLOPE_W-1:0] rom_slope;

    tnx_dtf_exp_rom u_exp_rom (
        .i_index(exp_frac[EXP_FRAC_W-1-:INDEX_W]),
        .o_base (rom_base),
        .o_slope(rom_slope)
    );

    reg [ BASE_W-1:0] table_base_reg;
    reg [SLOPE_W-1:0] table_slope_reg;
    reg [ FRAC_W-1:0] table_frac_reg;
    reg [SHIFT_W-1:0] shift4_reg;

    always @(posedge clk) begin
        table_base_reg  <= rom_base;
        table_slope_reg <= rom_slope;
        table_frac_reg  <= exp_frac[EXP_FRAC_W-1-INDEX_W-:FRAC_W];
        shift4_reg      <= shift_clamped;
    end

    // ------------------------------------------------------------------------
    // Stage 5: slope times fraction
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    wire [SLOPE_W+FRAC_W-1:0] slope_product = table_slope_reg * table_frac_reg;
    // verilator lint_on UNUSEDSIGNAL

    reg [BASE_W-1:0] step_base_reg;
    reg [STEP_W-1:0] step_reg;
    reg [SHIFT_W-1:0] shift5_reg;

    always @(posedge clk) begin
        step_base_reg <= table_base_reg;
        step_reg      <= slope_product[FRAC_W+:STEP_W];
        shift5_reg    <= shift4_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 6: mantissa
    // ------------------------------------------------------------------------
    // The top segment can round up to 2^18, which is held at all ones.
    // verilator lint_off UNUSEDSIGNAL
    wire [MANT_SUM_W-1:0] mant_sum = {1'b0, step_base_reg} + {{(MANT_SUM_W - STEP_W) {1'b0}}, step_reg};
    // verilator lint_on UNUSEDSIGNAL

    reg [MANT_W-1:0] mant_reg;
    reg [SHIFT_W-1:0] shift6_reg;

    always @(posedge clk) begin
        mant_reg   <= mant_sum[GUARD_W+MANT_W] ? MANT_MAX : mant_sum[GUARD_W+:MANT_W];
        shift6_reg <= shift5_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 7: rotation
    // ------------------------------------------------------------------------
    reg signed [  ROT_W-1:0] rot_re_reg;
    reg signed [  ROT_W-1:0] rot_im_reg;
    reg        [SHIFT_W-1:0] shift7_reg;

    always @(posedge clk) begin
        rot_re_reg <= $signed({1'b0, mant_reg}) * wave_cos;
        rot_im_reg <= $signed({1'b0, mant_reg}) * wave_sin;
        shift7_reg <= shift6_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 8: shift by the integer part of the exponent
    // ------------------------------------------------------------------------
    wire signed [NARROW_W-1:0] re_extended = {rot_re_reg, 1'b0};
    wire signed [NARROW_W-1:0] im_extended = {rot_im_reg, 1'b0};

    reg signed  [NARROW_W-1:0] narrow_re_reg;
    reg signed  [NARROW_W-1:0] narrow_im_reg;

    always @(posedge clk) begin
        narrow_re_reg <= re_extended >>> shift7_reg;
        narrow_im_reg <= im_extended >>> shift7_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 9: round, saturate, substitute
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    wire signed [NARROW_W-1:0] re_plus = narrow_re_reg + ROUND_ONE;
    wire signed [NARROW_W-1:0] im_plus = narrow_im_reg + ROUND_ONE;
    // verilator lint_on UNUSEDSIGNAL
    wire signed [ ROUND_W-1:0] re_round = re_plus[NARROW_W-1:1];
    wire signed [ ROUND_W-1:0] im_round = im_plus[NARROW_W-1:1];

    function [COMP_W-1:0] saturate;
        input signed [ROUND_W-1:0] value;
        begin
            if (value > COMP_MAX) begin
                saturate = COMP_MAX[COMP_W-1:0];
            end else if (value < COMP_MIN) begin
                saturate = COMP_MIN[COMP_W-1:0];
            end else begin
                saturate = value[COMP_W-1:0];
            end
        end
    endfunction

    reg [WORD_W-1:0] sample_reg;

    always @(posedge clk) begin
        if (subst_reg[PIPE_LAT-4]) begin
            sample_reg <= {WORD_W{1'b0}};
        end else begin
            sample_reg <= {saturate(im_round), saturate(re_round)};
        end
    end

    // ------------------------------------------------------------------------
    // Window sum
    // ------------------------------------------------------------------------
    reg  [ WSUM_W-1:0] window_sum_reg;
    reg  [COUNT_W-1:0] window_count_reg;
    reg                window_done_reg;

    wire               window_add = valid_reg[6];

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            window_sum_reg   <= {WSUM_W{1'b0}};
            window_count_reg <= {COUNT_W{1'b0}};
            window_done_reg  <= 1'b0;
        end else if (window_add) begin
            window_sum_reg   <= window_sum_reg + {{(WSUM_W - WIN_W) {1'b0}}, window_value};
            window_count_reg <= window_count_reg + 1'b1;
            if (window_count_reg == i_job_n - 1'b1) begin
                window_done_reg <= 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Output FIFO
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDSIGNAL
    // The credit counter bounds the FIFO, so its ready and count are only
    // read by the bound checker.
    wire                fifo_ready;
    wire [CREDIT_W-1:0] fifo_count;
    // verilator lint_on UNUSEDSIGNAL

    tnx_fifo #(
        .WIDTH(WORD_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n && !i_job_start),
        .s_valid(valid_reg[PIPE_LAT-1]),
        .s_ready(fifo_ready),
        .s_data (sample_reg),
        .m_valid(m_sample_valid),
        .m_ready(m_sample_ready),
        .m_data (m_sample_data),
        .o_count(fifo_count)
    );

    assign o_window_sum       = window_sum_reg;
    assign o_window_sum_valid = window_done_reg;
    assign o_subst_count      = subst_count_reg;
    assign o_clip_count       = clip_count_reg;
    assign o_level_shift      = level_shift_reg;

endmodule
