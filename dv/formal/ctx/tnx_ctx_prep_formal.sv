// ============================================================================
// tnx_ctx_prep_formal.sv
// Preparation spacing and descriptor read wait
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_prep_formal (
    input wire clk,
    input wire rst_n_in,

    // Free choices of the environment
    input wire                               submit_in,
    input wire [             `TNX_CTX_W-1:0] submit_ctx_in,
    input wire [                      255:0] submit_desc_in,
    input wire [             `TNX_CTX_N-1:0] pop_in,
    input wire [             `TNX_CTX_N-1:0] next_valid_in,
    input wire [             `TNX_CTX_N-1:0] prep_wait_in,
    input wire [             `TNX_CTX_N-1:0] running_in,
    input wire [`TNX_CTX_N*`TNX_FCW_W-1:0]   run_fcw_in,
    input wire [`TNX_CTX_N*`TNX_DWELL_W-1:0] run_dwell_in,
    input wire                               discard_in,
    input wire [             `TNX_CTX_W-1:0] discard_ctx_in,
    input wire                               cal_job_in,
    input wire [             `TNX_FCW_W-1:0] cal_step_in
);

    localparam CN = `TNX_CTX_N;
    localparam PREP_SPACING = 29;
    localparam READ_WAIT = 2;

    localparam [3:0] ST_READ = 4'd1;
    localparam [3:0] ST_LOAD = 4'd2;
    localparam [3:0] ST_DIFF_LOW = 4'd3;
    localparam [3:0] ST_WAIT = 4'd6;
    localparam [3:0] ST_CAL_NORM = 4'd8;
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
    // Queue engine
    // ------------------------------------------------------------------------
    wire [CN-1:0] read_now;
    wire          prep_valid;

    tnx_ctx_engine u_engine (
        .clk                 (clk),
        .rst_n               (rst_n),
        .i_submit_valid      (submit_in && rst_n),
        .i_submit_ctx        (submit_ctx_in),
        .i_submit_desc       (submit_desc_in),
        .o_submit_done       (),
        .o_queue_count       (),
        .o_queue_line_used   (),
        .o_queue_settle_below(),
        .o_head_lim_en       (),
        .o_head_line         (),
        .o_head_settle_log2  (),
        .o_head_weight       (),
        .o_job_load          (),
        .i_pop               (pop_in),
        .i_next_valid        (next_valid_in),
        .i_prep_wait         (prep_wait_in),
        .i_running           (running_in),
        .i_run_fcw           (run_fcw_in),
        .i_run_dwell         (run_dwell_in),
        .i_discard_valid     (discard_in && rst_n),
        .i_discard_ctx       (discard_ctx_in),
        .o_read_now          (read_now),
        .o_load_valid        (),
        .o_load_ctx          (),
        .o_load_desc         (),
        .o_prep_valid        (prep_valid),
        .o_prep_ctx          (),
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
    // Cycles since the last preparation, and cycles a read has waited
    // ------------------------------------------------------------------------
    reg [4:0] prep_gap_reg;
    reg [2:0] read_wait_reg [0:CN-1];
    reg       prep_seen_reg;
    reg [5:0] prep_age_reg;

    integer c;

    always @(posedge clk) begin
        if (!rst_n) prep_gap_reg <= PREP_SPACING[4:0];
        else if (prep_valid) prep_gap_reg <= 5'd1;
        else if (prep_gap_reg < PREP_SPACING[4:0]) prep_gap_reg <= prep_gap_reg + 5'd1;

        if (!rst_n) prep_seen_reg <= 1'b0;
        else if (prep_valid) prep_seen_reg <= 1'b1;

        if (!rst_n || prep_valid) prep_age_reg <= 6'd1;
        else if (prep_age_reg != 6'd63) prep_age_reg <= prep_age_reg + 6'd1;

        for (c = 0; c < CN; c = c + 1) begin
            if (!rst_n || !u_engine.load_pending_reg[c] || read_now[c]) read_wait_reg[c] <= 3'd0;
            else if (read_wait_reg[c] != 3'd7) read_wait_reg[c] <= read_wait_reg[c] + 3'd1;
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    wire [3:0] state = u_engine.state_reg;
    wire       inc_busy = u_engine.inc_busy_reg;
    wire [4:0] inc_count = u_engine.inc_count_reg;
    wire       step_state = (state >= ST_DIFF_LOW) && (state <= ST_WAIT);

    always @(posedge clk) begin
        if (rst_n) begin
            prep_spacing: assert (!prep_valid || (prep_gap_reg >= PREP_SPACING[4:0]));
            read_wait_0: assert (read_wait_reg[0] <= READ_WAIT);
            read_wait_1: assert (read_wait_reg[1] <= READ_WAIT);

            // Inductive support: a job is read, loaded, then runs the window
            // increment for 25 cycles before it can end
            state_range: assert ((state <= ST_WAIT) || ((state >= ST_CAL_NORM) && (state <= ST_CAL_WAIT)));
            gap_read: assert ((state != ST_READ) || (prep_gap_reg >= 5'd2));
            gap_load: assert ((state != ST_LOAD) || (prep_gap_reg >= 5'd3));
            busy_state: assert (!inc_busy || step_state);
            busy_count: assert (!inc_busy || ((inc_count >= 5'd1) && (inc_count <= 5'd25)));
            gap_busy: assert (!inc_busy || ({1'b0, prep_gap_reg} + {1'b0, inc_count} >= 6'd29));
            gap_step: assert (!step_state || inc_busy || (prep_gap_reg >= PREP_SPACING[4:0]));

            // The bounds are reached
            spacing_reached: cover (prep_valid && prep_seen_reg && (prep_age_reg == 6'd29));
            read_wait_reached: cover (read_now[0] && (read_wait_reg[0] == READ_WAIT));
        end
    end

endmodule
