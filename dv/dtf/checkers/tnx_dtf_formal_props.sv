// ============================================================================
// tnx_dtf_formal_props.sv
// Simulation forms of the queue and buffer proofs
// ============================================================================

`include "tnx_dtf_defs.vh"

// ----------------------------------------------------------------------------
// Job queue
// ----------------------------------------------------------------------------
module tnx_dtf_queue_props (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           i_submit,
    input wire                           i_abort,
    input wire                           div_done,
    input wire                           start_reg,
    input wire                           wait_valid_reg,
    input wire                           run_valid_reg,
    input wire                           end_now,
    input wire                           o_job_start,
    input wire                           o_job_abort,
    input wire [                   15:0] o_run_number,
    input wire [                   15:0] i_stage_number,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_stage_n,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_stage_m,
    input wire [  `TNX_DTF_WINDOW_W-1:0] i_stage_window,
    input wire [   `TNX_DTF_COUNT_W-1:0] o_job_n,
    input wire [   `TNX_DTF_COUNT_W-1:0] o_job_m,
    input wire [  `TNX_DTF_WINDOW_W-1:0] o_job_window,
    input wire [`TNX_DTF_LOG2_LEN_W-1:0] o_job_log2_len
);

    localparam COUNT_W = `TNX_DTF_COUNT_W;
    localparam LEN_W = `TNX_DTF_LOG2_LEN_W;

    // ------------------------------------------------------------------------
    // Shadow queue
    // ------------------------------------------------------------------------
    // head is the oldest accepted job that has neither started nor been
    // discarded. Fields are kept by the low bits of the job number.
    reg                started_reg;
    reg  [       15:0] head_reg;
    reg  [       15:0] run_number_reg;
    reg                pend_reg;
    reg  [COUNT_W-1:0] field_n_reg     [0:3];
    reg  [COUNT_W-1:0] field_m_reg     [0:3];
    reg  [        1:0] field_window_reg[0:3];

    wire [       15:0] owed = i_stage_number - head_reg;
    wire [        1:0] held = {1'b0, pend_reg} + {1'b0, wait_valid_reg} + {1'b0, start_reg};
    wire [        1:0] slot = o_run_number[1:0];

    always @(posedge clk) begin
        if (!rst_n) begin
            started_reg <= 1'b0;
            head_reg    <= 16'd0;
            pend_reg    <= 1'b0;
        end else begin
            if (o_job_start) begin
                started_reg    <= 1'b1;
                run_number_reg <= o_run_number;
                head_reg       <= o_run_number + 1'b1;
            end else if (end_now) begin
                started_reg <= 1'b0;
            end
            if (i_abort) begin
                head_reg <= i_stage_number;
            end
            if (i_submit) begin
                pend_reg <= 1'b1;
            end else if (div_done) begin
                pend_reg <= 1'b0;
            end
        end
        if (i_submit) begin
            field_n_reg[i_stage_number[1:0]]      <= i_stage_n;
            field_m_reg[i_stage_number[1:0]]      <= i_stage_m;
            field_window_reg[i_stage_number[1:0]] <= i_stage_window;
        end
    end

    function automatic [LEN_W-1:0] length_of;
        input [COUNT_W-1:0] n;
        input [COUNT_W-1:0] m;
        reg [COUNT_W-1:0] span_less_one;
        begin
            span_less_one = n + m - 12'd2;
            if (span_less_one[11]) length_of = 4'd12;
            else if (span_less_one[10]) length_of = 4'd11;
            else if (span_less_one[9]) length_of = 4'd10;
            else if (span_less_one[8]) length_of = 4'd9;
            else if (span_less_one[7]) length_of = 4'd8;
            else if (span_less_one[6]) length_of = 4'd7;
            else length_of = 4'd6;
        end
    endfunction

    wire [LEN_W-1:0] start_len = length_of(o_job_n, o_job_m);

    // ------------------------------------------------------------------------
    // Rules, named as in the proof
    // ------------------------------------------------------------------------
    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    a_job_accounted: assert property (owed == {14'd0, held});

    a_queue_bound: assert property ((owed <= 16'd2) && ({1'b0, started_reg} + owed[1:0] <= 2'd2));

    a_wait_behind_run: assert property (wait_valid_reg |-> run_valid_reg);

    a_run_state: assert property (run_valid_reg == (started_reg || start_reg));

    a_submit_room: assert property (i_submit |-> !pend_reg && !(run_valid_reg && wait_valid_reg));

    a_abort_not_divided: assert property (i_abort |-> !pend_reg);

    a_start_from_idle: assert property (o_job_start |-> !started_reg);

    a_start_owed: assert property (o_job_start |-> owed != 16'd0);

    a_start_number: assert property (o_job_start |-> o_run_number == head_reg);

    a_start_fields: assert property (
        o_job_start |-> (o_job_n == field_n_reg[slot]) && (o_job_m == field_m_reg[slot])
                        && (o_job_window == field_window_reg[slot])
                        && (o_job_log2_len == start_len));

    a_start_ranges: assert property (
        o_job_start |-> (o_job_n >= 12'd2) && (o_job_n <= 12'd2048) && (o_job_m >= 12'd1)
                        && (o_job_m <= 12'd2048));

    a_end_number: assert property (end_now |-> o_run_number == run_number_reg);

    a_abort_started: assert property (o_job_abort |-> started_reg && !o_job_start);

endmodule

// ----------------------------------------------------------------------------
// Buffer ownership and pass progress
// ----------------------------------------------------------------------------
module tnx_dtf_fft_props (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           i_job_start,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_job_n,
    input wire [   `TNX_DTF_COUNT_W-1:0] i_job_m,
    input wire [`TNX_DTF_LOG2_LEN_W-1:0] i_job_log2_len,
    input wire                           s_kernel_valid,
    input wire                           s_sample_valid,
    input wire                           s_sample_ready,
    input wire                           i_fetch_idle,
    input wire                           i_wr_idle,
    input wire                           i_wr_done,
    input wire                           m_bin_valid,
    input wire                           m_bin_ready,
    input wire                           o_job_stop,
    input wire                           o_job_end,
    input wire [    `TNX_DTF_PASS_W-1:0] o_pass,
    input wire [                    1:0] src_id,
    input wire [                    1:0] coef_id,
    input wire [                    1:0] dst_id,
    input wire [                    1:0] out_id,
    input wire                           read_valid,
    input wire                           write_valid,
    input wire                           load_valid,
    input wire                           out_read_valid,
    input wire [                    1:0] read_bank_a,
    input wire [                    1:0] read_bank_b,
    input wire [                    1:0] read_bank_c,
    input wire [                    1:0] write_bank_a,
    input wire [                    1:0] write_bank_b,
    input wire [                    1:0] write_bank_c,
    input wire [                    3:0] state,
    input wire [`TNX_DTF_LOG2_LEN_W-1:0] stage,
    input wire                           issue,
    input wire                           stream,
    input wire                           load_done,
    input wire                           out_more,
    input wire                           out_issue
);

    // verilog_format: off
    localparam COUNT_W  = `TNX_DTF_COUNT_W;
    localparam LEN_W    = `TNX_DTF_LOG2_LEN_W;
    localparam PASS_W   = `TNX_DTF_PASS_W;
    localparam WORDS_W  = 13;
    localparam FLIGHT_W = 5;
    localparam OWN_W    = 16;
    localparam TAG_W    = PASS_W + LEN_W + WORDS_W;

    localparam [PASS_W-1:0] TAG_LOAD = 3'd7;
    localparam [PASS_W-1:0] TAG_NONE = 3'd6;

    localparam [3:0] ST_ISSUE  = 4'd2;
    localparam [3:0] ST_LOAD   = 4'd4;
    localparam [3:0] ST_OUTPUT = 4'd5;
    localparam [3:0] ST_FINISH = 4'd6;
    localparam [3:0] ST_STOP   = 4'd7;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Job fields and history
    // ------------------------------------------------------------------------
    reg                job_reg;
    reg  [COUNT_W-1:0] job_n_reg;
    reg  [COUNT_W-1:0] job_m_reg;
    reg  [  LEN_W-1:0] job_len_reg;
    reg  [ PASS_W-1:0] pass_prev_reg;
    reg                start_prev_reg;
    reg                past_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            job_reg <= 1'b0;
        end else if (i_job_start) begin
            job_reg <= 1'b1;
        end else if (o_job_end) begin
            job_reg <= 1'b0;
        end
        if (i_job_start) begin
            job_n_reg   <= i_job_n;
            job_m_reg   <= i_job_m;
            job_len_reg <= i_job_log2_len;
        end
        pass_prev_reg  <= o_pass;
        start_prev_reg <= i_job_start;
        past_reg       <= rst_n;
    end

    wire [WORDS_W-1:0] length = 13'd1 << job_len_reg;

    // ------------------------------------------------------------------------
    // Shadow buffer contents
    // ------------------------------------------------------------------------
    // Each buffer is tagged with the pass and stage of its last writer in
    // this job and counts the words written under that tag.
    reg  [TAG_W-1:0] tag_reg   [0:2];
    reg  [FLIGHT_W-1:0] flight_reg;
    reg                 take_reg;

    wire [1:0] write_bank[0:2];

    assign write_bank[0] = write_bank_a;
    assign write_bank[1] = write_bank_b;
    assign write_bank[2] = write_bank_c;

    integer b;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            flight_reg <= {FLIGHT_W{1'b0}};
            take_reg   <= 1'b0;
            for (b = 0; b < 3; b = b + 1) begin
                tag_reg[b] <= {TAG_NONE, {LEN_W{1'b0}}, {WORDS_W{1'b0}}};
            end
        end else begin
            take_reg   <= s_sample_valid && s_sample_ready;
            flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} - {{(FLIGHT_W - 1) {1'b0}}, write_valid};
            for (b = 0; b < 3; b = b + 1) begin
                if (write_bank[b] != 2'b00) begin
                    if ((b == 2) && load_valid && !(write_valid && (dst_id == 2'd2))) begin
                        tag_reg[b] <= {TAG_LOAD, {LEN_W{1'b0}},
                                       (tag_reg[b][TAG_W-1-:PASS_W] == TAG_LOAD) ? tag_reg[b][WORDS_W-1:0] + 1'b1
                                                                                 : 13'd1};
                    end else begin
                        tag_reg[b] <= {o_pass, stage,
                                       ((tag_reg[b][TAG_W-1:WORDS_W] == {o_pass, stage}) ? tag_reg[b][WORDS_W-1:0]
                                                                                         : 13'd0)
                                       + {12'd0, write_bank[b][1]} + {12'd0, write_bank[b][0]}};
                    end
                end
            end
        end
    end

    function automatic tag_is;
        input [1:0] id;
        input [PASS_W-1:0] want_pass;
        input [LEN_W-1:0] want_stage;
        input [WORDS_W-1:0] want_words;
        begin
            tag_is = (id != 2'd3) && (tag_reg[id] == {want_pass, want_stage, want_words});
        end
    endfunction

    wire [ LEN_W-1:0] stage_one = {{(LEN_W - 1) {1'b0}}, 1'b1};
    wire              first_stage = (stage == stage_one);
    wire              product = (o_pass == `TNX_DTF_PASS_INVERSE) && first_stage;
    wire              kernel_stream = (o_pass == `TNX_DTF_PASS_KERNEL) && first_stage;
    wire [PASS_W-1:0] want_src_pass = !first_stage ? o_pass :
                                      (o_pass == `TNX_DTF_PASS_INPUT) ? TAG_LOAD : `TNX_DTF_PASS_INPUT;
    wire [ LEN_W-1:0] want_src_stage = !first_stage ? stage - 1'b1 :
                                       (o_pass == `TNX_DTF_PASS_INPUT) ? {LEN_W{1'b0}} : job_len_reg;
    wire [WORDS_W-1:0] want_src_words = (want_src_pass == TAG_LOAD) ? {1'b0, job_n_reg} : length;

    // ------------------------------------------------------------------------
    // Own cycles of the running pass
    // ------------------------------------------------------------------------
    // Cycles spent waiting for a kernel pair, the last sample, room for a
    // bin, the write side's done or the idle read and write sides are left
    // out.
    wire             env_wait = ((state == ST_ISSUE) && stream && !s_kernel_valid)
                             || ((state == ST_LOAD) && !load_done)
                             || ((state == ST_OUTPUT) && ((out_more && !out_issue)
                                                          || (!out_more && m_bin_valid && !m_bin_ready)))
                             || ((state == ST_FINISH) && !i_wr_done)
                             || ((state == ST_STOP) && !(i_fetch_idle && i_wr_idle));
    wire             own = !env_wait;
    wire             pass_change = (o_pass != pass_prev_reg);
    wire [OWN_W-1:0] stage_limit = ({3'd0, length} >> 1) + 16'd32;
    wire [OWN_W-1:0] pass_limit = (o_pass == `TNX_DTF_PASS_OUTPUT) ? {4'd0, job_m_reg} + 16'd16 :
                                  (o_pass == `TNX_DTF_PASS_ENDING) ? 16'd4 :
                                  {12'd0, job_len_reg} * stage_limit;
    reg  [OWN_W-1:0] pass_own_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            pass_own_reg <= {OWN_W{1'b0}};
        end else begin
            pass_own_reg <= pass_change ? {{(OWN_W - 1) {1'b0}}, own} : pass_own_reg + own;
        end
    end

    // ------------------------------------------------------------------------
    // Rules, named as in the proof
    // ------------------------------------------------------------------------
    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    a_bank_once_a: assert property ((read_bank_a & write_bank_a) == 2'b00);

    a_bank_once_b: assert property ((read_bank_b & write_bank_b) == 2'b00);

    a_bank_once_c: assert property ((read_bank_c & write_bank_c) == 2'b00);

    a_read_roles: assert property (!(read_valid && out_read_valid && ((src_id == out_id) || (coef_id == out_id))));

    a_write_roles: assert property (!(write_valid && load_valid && (dst_id == 2'd2)));

    a_src_not_dst: assert property (read_valid |-> (src_id != dst_id) && (coef_id != dst_id));

    // A stopped job's last reads are dropped, so they are not checked
    a_source_ready: assert property (
        read_valid && !o_job_stop && !kernel_stream |-> tag_is(src_id, want_src_pass, want_src_stage, want_src_words));

    a_kernel_kept: assert property (
        read_valid && !o_job_stop && product |->
            (coef_id == 2'd0) && tag_is(2'd0, `TNX_DTF_PASS_KERNEL, job_len_reg, length));

    a_no_coef: assert property (read_valid && !o_job_stop && !product |-> coef_id == 2'd3);

    a_output_ready: assert property (
        out_read_valid && !o_job_stop |-> tag_is(out_id, `TNX_DTF_PASS_INVERSE, job_len_reg, length));

    a_write_issued: assert property (write_valid && !i_job_start |-> flight_reg != {FLIGHT_W{1'b0}});

    a_load_taken: assert property (load_valid && !i_job_start |-> take_reg);

    a_pass_known: assert property (o_pass <= `TNX_DTF_PASS_ENDING);

    a_stage_range: assert property (
        (o_pass != `TNX_DTF_PASS_IDLE) && (o_pass < `TNX_DTF_PASS_OUTPUT) |->
            (stage >= stage_one) && (stage <= job_len_reg));

    a_end_once: assert property (o_job_end |-> job_reg);

    // The first cycle after a reset compares with a pass from before it
    a_pass_order: assert property (
        !past_reg || !pass_change || (o_pass == `TNX_DTF_PASS_ENDING)
        || (start_prev_reg && (o_pass == `TNX_DTF_PASS_KERNEL))
        || ((pass_prev_reg == `TNX_DTF_PASS_KERNEL) && (o_pass == `TNX_DTF_PASS_INPUT))
        || ((pass_prev_reg == `TNX_DTF_PASS_INPUT) && (o_pass == `TNX_DTF_PASS_INVERSE))
        || ((pass_prev_reg == `TNX_DTF_PASS_INVERSE) && (o_pass == `TNX_DTF_PASS_OUTPUT))
        || ((pass_prev_reg == `TNX_DTF_PASS_ENDING) && (o_pass == `TNX_DTF_PASS_IDLE) && o_job_end));

    a_pass_bound: assert property (
        past_reg && job_reg && !pass_change && (o_pass != `TNX_DTF_PASS_IDLE) |-> pass_own_reg <= pass_limit);

endmodule

bind tnx_dtf_regs_queue tnx_dtf_queue_props u_queue_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_submit      (i_submit),
    .i_abort       (i_abort),
    .div_done      (div_done),
    .start_reg     (start_reg),
    .wait_valid_reg(wait_valid_reg),
    .run_valid_reg (run_valid_reg),
    .end_now       (end_now),
    .o_job_start   (o_job_start),
    .o_job_abort   (o_job_abort),
    .o_run_number  (o_run_number),
    .i_stage_number(i_stage_number),
    .i_stage_n     (i_stage_n),
    .i_stage_m     (i_stage_m),
    .i_stage_window(i_stage_window),
    .o_job_n       (o_job_n),
    .o_job_m       (o_job_m),
    .o_job_window  (o_job_window),
    .o_job_log2_len(o_job_log2_len)
);

bind tnx_dtf_fft tnx_dtf_fft_props u_fft_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_job_start   (i_job_start),
    .i_job_n       (i_job_n),
    .i_job_m       (i_job_m),
    .i_job_log2_len(i_job_log2_len),
    .s_kernel_valid(s_kernel_valid),
    .s_sample_valid(s_sample_valid),
    .s_sample_ready(s_sample_ready),
    .i_fetch_idle  (i_fetch_idle),
    .i_wr_idle     (i_wr_idle),
    .i_wr_done     (i_wr_done),
    .m_bin_valid   (m_bin_valid),
    .m_bin_ready   (m_bin_ready),
    .o_job_stop    (o_job_stop),
    .o_job_end     (o_job_end),
    .o_pass        (o_pass),
    .src_id        (src_id),
    .coef_id       (coef_id),
    .dst_id        (dst_id),
    .out_id        (out_id),
    .read_valid    (read_valid),
    .write_valid   (write_valid),
    .load_valid    (load_valid),
    .out_read_valid(out_read_valid),
    .read_bank_a   (buffer_read[0]),
    .read_bank_b   (buffer_read[1]),
    .read_bank_c   (buffer_read[2]),
    .write_bank_a  (buffer_write[0]),
    .write_bank_b  (buffer_write[1]),
    .write_bank_c  (buffer_write[2]),
    .state         (u_seq.state_reg),
    .stage         (u_seq.stage_reg),
    .issue         (u_seq.issue),
    .stream        (u_seq.stream_reg),
    .load_done     (u_seq.load_done_reg),
    .out_more      (u_seq.out_more),
    .out_issue     (u_seq.out_issue)
);
