// ============================================================================
// tnx_dtf_fft_formal.sv
// Buffer ownership and pass order of the transform unit
// ============================================================================

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tnx_dtf_fft_formal (
    input wire clk,
    input wire rst_n_in,

    // Job from the register block
    input wire                           job_start_in,
    input wire                           job_abort_in,
    input wire [   `TNX_DTF_COUNT_W-1:0] job_n_in,
    input wire [   `TNX_DTF_COUNT_W-1:0] job_m_in,
    input wire [`TNX_DTF_LOG2_LEN_W-1:0] job_log2_len_in,

    // Streams and the read and write sides, every one free
    input wire                            kernel_valid_in,
    input wire [2*`TNX_DTF_COMPLEX_W-1:0] kernel_data_in,
    input wire                            sample_valid_in,
    input wire [   `TNX_DTF_SAMPLE_W-1:0] sample_data_in,
    input wire                            fetch_error_in,
    input wire                            fetch_idle_in,
    input wire                            wr_error_in,
    input wire                            wr_idle_in,
    input wire                            wr_done_in,
    input wire                            bin_ready_in
);

    // verilog_format: off
    localparam COUNT_W  = `TNX_DTF_COUNT_W;
    localparam LEN_W    = `TNX_DTF_LOG2_LEN_W;
    localparam PASS_W   = `TNX_DTF_PASS_W;
    localparam WORDS_W  = 13;
    localparam FLIGHT_W = 5;

    // Content of a buffer: the pass and stage that wrote it, or the samples
    localparam [PASS_W-1:0] TAG_LOAD = 3'd7;
    localparam [PASS_W-1:0] TAG_NONE = 3'd6;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Job fields, held from the start to the end of the job
    // ------------------------------------------------------------------------
    reg              job_reg;
    reg [COUNT_W-1:0] job_n_reg;
    reg [COUNT_W-1:0] job_m_reg;
    reg [  LEN_W-1:0] job_len_reg;

    wire              job_start = job_start_in && rst_n;
    wire              job_end;

    always @(posedge clk) begin
        if (!rst_n) begin
            job_reg <= 1'b0;
        end else if (job_start) begin
            job_reg <= 1'b1;
        end else if (job_end) begin
            job_reg <= 1'b0;
        end
        if (job_start) begin
            job_n_reg   <= job_n_in;
            job_m_reg   <= job_m_in;
            job_len_reg <= job_log2_len_in;
        end
    end

    wire [COUNT_W-1:0] job_n = job_start ? job_n_in : job_n_reg;
    wire [COUNT_W-1:0] job_m = job_start ? job_m_in : job_m_reg;
    wire [  LEN_W-1:0] job_len = job_start ? job_log2_len_in : job_len_reg;
    wire [       12:0] span = {1'b0, job_n_in} + {1'b0, job_m_in} - 13'd1;
    wire [       12:0] length_in = 13'd1 << job_log2_len_in;

    // Register block rules: a start only without a job, and L the smallest
    // power of two at least N + M - 1 and at least 64
`ifdef SMALL
    localparam [LEN_W-1:0] LEN_TOP = 4'd7;
`else
    localparam [LEN_W-1:0] LEN_TOP = 4'd12;
`endif

    always @(*) begin
        if (job_start_in && init_done) begin
            assume (!job_reg);
            assume ((job_n_in >= 12'd2) && (job_n_in <= 12'd2048));
            assume ((job_m_in >= 12'd1) && (job_m_in <= 12'd2048));
            assume ((job_log2_len_in >= 4'd6) && (job_log2_len_in <= LEN_TOP));
            assume (span <= length_in);
            assume ((job_log2_len_in == 4'd6) || ((span << 1) > length_in));
        end
        assume (!(job_abort_in && job_start_in));
    end

    // ------------------------------------------------------------------------
    // Unit
    // ------------------------------------------------------------------------
    wire [`TNX_DTF_PASS_W-1:0] pass;
    wire                       kernel_ready;
    wire                       sample_ready;
    wire                       job_stop;
    wire [ `TNX_DTF_END_W-1:0] end_code;

    tnx_dtf_fft u_fft (
        .clk           (clk),
        .rst_n         (rst_n),
        .i_job_start   (job_start),
        .i_job_abort   (job_abort_in && rst_n),
        .i_job_n       (job_n),
        .i_job_m       (job_m),
        .i_job_log2_len(job_len),
        .s_kernel_valid(kernel_valid_in),
        .s_kernel_ready(kernel_ready),
        .s_kernel_data (kernel_data_in),
        .s_sample_valid(sample_valid_in),
        .s_sample_ready(sample_ready),
        .s_sample_data (sample_data_in),
        .i_fetch_error (fetch_error_in),
        .i_fetch_idle  (fetch_idle_in),
        .i_wr_error    (wr_error_in),
        .i_wr_idle     (wr_idle_in),
        .i_wr_done     (wr_done_in),
        .o_job_stop    (job_stop),
        .o_job_end     (job_end),
        .o_end_code    (end_code),
        .o_pass        (pass),
        .m_bin_valid   (),
        .m_bin_ready   (bin_ready_in),
        .m_bin_data    ()
    );

    // ------------------------------------------------------------------------
    // Unit state under test
    // ------------------------------------------------------------------------
    wire [1:0] src_id = u_fft.src_id;
    wire [1:0] coef_id = u_fft.coef_id;
    wire [1:0] dst_id = u_fft.dst_id;
    wire [1:0] out_id = u_fft.out_id;
    wire       bfly_read = u_fft.read_valid;
    wire       bfly_write = u_fft.write_valid;
    wire       load_write = u_fft.load_valid;
    wire       out_read = u_fft.out_read_valid;
    wire       issue = u_fft.u_seq.issue;
    wire       sample_take = sample_valid_in && sample_ready;
    wire [PASS_W-1:0] seq_pass = u_fft.u_seq.pass_reg;
    wire [ LEN_W-1:0] seq_stage = u_fft.u_seq.stage_reg;
    wire [       3:0] seq_state = u_fft.u_seq.state_reg;

    wire [1:0] read_bank [0:2];
    wire [1:0] write_bank[0:2];

    assign read_bank[0]  = u_fft.buffer_read[0];
    assign read_bank[1]  = u_fft.buffer_read[1];
    assign read_bank[2]  = u_fft.buffer_read[2];
    assign write_bank[0] = u_fft.buffer_write[0];
    assign write_bank[1] = u_fft.buffer_write[1];
    assign write_bank[2] = u_fft.buffer_write[2];

    // ------------------------------------------------------------------------
    // Shadow buffer contents
    // ------------------------------------------------------------------------
    // Each buffer is tagged with the pass and stage of its last writer in
    // this job and counts the words written under that tag. A read must find
    // the tag of its producer, complete. A start clears every tag.
    reg  [ 3*PASS_W-1:0] tag_pass_reg;
    reg  [  3*LEN_W-1:0] tag_stage_reg;
    reg  [3*WORDS_W-1:0] tag_words_reg;
    reg  [ FLIGHT_W-1:0] flight_reg;
    reg                  take_reg;

    wire [  WORDS_W-1:0] length = 13'd1 << job_len;

    wire [5:0] write_words = {
        {1'b0, write_bank[2][1]} + {1'b0, write_bank[2][0]},
        {1'b0, write_bank[1][1]} + {1'b0, write_bank[1][0]},
        {1'b0, write_bank[0][1]} + {1'b0, write_bank[0][0]}
    };

    integer b;

    always @(posedge clk) begin
        if (!rst_n || job_start) begin
            flight_reg    <= {FLIGHT_W{1'b0}};
            take_reg      <= 1'b0;
            tag_pass_reg  <= {3{TAG_NONE}};
            tag_stage_reg <= {3 * LEN_W{1'b0}};
            tag_words_reg <= {3 * WORDS_W{1'b0}};
        end else begin
            take_reg   <= sample_take;
            flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} - {{(FLIGHT_W - 1) {1'b0}}, bfly_write};
            for (b = 0; b < 3; b = b + 1) begin
                if (write_bank[b] != 2'b00) begin
                    if ((b == 2) && load_write && !(bfly_write && (dst_id == 2'd2))) begin
                        if (tag_pass_reg[b*PASS_W+:PASS_W] != TAG_LOAD) begin
                            tag_words_reg[b*WORDS_W+:WORDS_W] <= 13'd1;
                        end else begin
                            tag_words_reg[b*WORDS_W+:WORDS_W] <= tag_words_reg[b*WORDS_W+:WORDS_W] + 13'd1;
                        end
                        tag_pass_reg[b*PASS_W+:PASS_W] <= TAG_LOAD;
                        tag_stage_reg[b*LEN_W+:LEN_W]  <= {LEN_W{1'b0}};
                    end else begin
                        if ((tag_pass_reg[b*PASS_W+:PASS_W] != seq_pass)
                            || (tag_stage_reg[b*LEN_W+:LEN_W] != seq_stage)) begin
                            tag_words_reg[b*WORDS_W+:WORDS_W] <= write_words[b*2+:2];
                        end else begin
                            tag_words_reg[b*WORDS_W+:WORDS_W] <= tag_words_reg[b*WORDS_W+:WORDS_W]
                                                                 + {11'd0, write_words[b*2+:2]};
                        end
                        tag_pass_reg[b*PASS_W+:PASS_W] <= seq_pass;
                        tag_stage_reg[b*LEN_W+:LEN_W]  <= seq_stage;
                    end
                end
            end
        end
    end

    // Producer of a stage's source and of the product stage's coefficients
    wire [ LEN_W-1:0] stage_one = {{(LEN_W - 1) {1'b0}}, 1'b1};
    wire              first_stage = (seq_stage == stage_one);
    wire [PASS_W-1:0] want_src_pass = !first_stage ? seq_pass :
                                      (seq_pass == `TNX_DTF_PASS_INPUT) ? TAG_LOAD :
                                      `TNX_DTF_PASS_INPUT;
    wire [ LEN_W-1:0] want_src_stage = !first_stage ? seq_stage - 1'b1 :
                                       (seq_pass == `TNX_DTF_PASS_INPUT) ? {LEN_W{1'b0}} : job_len;
    wire [WORDS_W-1:0] want_src_words = (want_src_pass == TAG_LOAD) ? {1'b0, job_n} : length;

    localparam TAG_W = PASS_W + LEN_W + WORDS_W;

    wire [TAG_W-1:0] tag_a = {tag_pass_reg[0+:PASS_W], tag_stage_reg[0+:LEN_W],
                              tag_words_reg[0+:WORDS_W]};
    wire [TAG_W-1:0] tag_b = {tag_pass_reg[PASS_W+:PASS_W], tag_stage_reg[LEN_W+:LEN_W],
                              tag_words_reg[WORDS_W+:WORDS_W]};
    wire [TAG_W-1:0] tag_c = {tag_pass_reg[2*PASS_W+:PASS_W],
                              tag_stage_reg[2*LEN_W+:LEN_W], tag_words_reg[2*WORDS_W+:WORDS_W]};

    function automatic tag_is;
        input [1:0] id;
        input [PASS_W-1:0] want_pass;
        input [LEN_W-1:0] want_stage;
        input [WORDS_W-1:0] want_words;
        reg [TAG_W-1:0] tag;
        begin
            case (id)
                2'd0: tag = tag_a;
                2'd1: tag = tag_b;
                default: tag = tag_c;
            endcase
            tag_is = (id != 2'd3) && (tag == {want_pass, want_stage, want_words});
        end
    endfunction

    function automatic tag_from;
        input [1:0] id;
        input [PASS_W-1:0] want_pass;
        input [LEN_W-1:0] want_stage;
        reg [TAG_W-1:0] tag;
        begin
            case (id)
                2'd0: tag = tag_a;
                2'd1: tag = tag_b;
                default: tag = tag_c;
            endcase
            tag_from = (id != 2'd3) && (tag[TAG_W-1:WORDS_W] == {want_pass, want_stage});
        end
    endfunction

    wire src_ok = tag_is(src_id, want_src_pass, want_src_stage, want_src_words);
    wire coef_ok = tag_is(2'd0, `TNX_DTF_PASS_KERNEL, job_len, length);
    wire out_ok = tag_is(out_id, `TNX_DTF_PASS_INVERSE, job_len, length);
    wire product = (seq_pass == `TNX_DTF_PASS_INVERSE) && first_stage;
    wire kernel_stream = (seq_pass == `TNX_DTF_PASS_KERNEL) && first_stage;

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            // One access per bank per cycle, one role per buffer
            f_bank_once_a: assert ((read_bank[0] & write_bank[0]) == 2'b00);
            f_bank_once_b: assert ((read_bank[1] & write_bank[1]) == 2'b00);
            f_bank_once_c: assert ((read_bank[2] & write_bank[2]) == 2'b00);
            f_read_roles: assert (!(bfly_read && out_read && ((src_id == out_id) || (coef_id == out_id))));
            f_write_roles: assert (!(bfly_write && load_write && (dst_id == 2'd2)));
            f_src_not_dst: assert (!bfly_read || ((src_id != dst_id) && (coef_id != dst_id)));

            // Every read finds its producer's complete result. A stopped
            // job's last reads are dropped, so they are left out.
            f_source_ready: assert (!bfly_read || job_stop || kernel_stream || src_ok);
            f_kernel_kept: assert (!bfly_read || job_stop || !product || ((coef_id == 2'd0) && coef_ok));
            f_no_coef: assert (!bfly_read || job_stop || product || (coef_id == 2'd3));
            f_output_ready: assert (!out_read || job_stop || out_ok);

            // Writes come from this job's issues and sample takes only
            f_write_issued: assert (!bfly_write || (flight_reg != {FLIGHT_W{1'b0}}));
            f_load_taken: assert (!load_write || take_reg);

            // Pass order: kernel, input, inverse, output, ending
            f_pass_known: assert (seq_pass <= `TNX_DTF_PASS_ENDING);
            f_stage_range: assert ((seq_pass == `TNX_DTF_PASS_IDLE) || (seq_pass >= `TNX_DTF_PASS_OUTPUT)
                                   || ((seq_stage >= stage_one) && (seq_stage <= job_len)));
            f_end_once: assert (!job_end || job_reg);
        end
    end

    // Pass steps, one cycle apart
    reg [PASS_W-1:0] pass_prev_reg;
    reg              start_prev_reg;
    reg              past_reg;

    always @(posedge clk) begin
        pass_prev_reg  <= pass;
        start_prev_reg <= job_start;
        past_reg       <= rst_n;
    end

`ifdef HELPERS
    // ------------------------------------------------------------------------
    // Inductive strengthening
    // ------------------------------------------------------------------------
    // These hold in every reachable state and make the properties above
    // provable by induction.
    localparam [3:0] ST_IDLE = 4'd0;
    localparam [3:0] ST_SETUP = 4'd1;
    localparam [3:0] ST_ISSUE = 4'd2;
    localparam [3:0] ST_DRAIN = 4'd3;
    localparam [3:0] ST_LOAD = 4'd4;
    localparam [3:0] ST_OUTPUT = 4'd5;
    localparam [3:0] ST_FINISH = 4'd6;
    localparam [3:0] ST_STOP = 4'd7;

    wire [       1:0] stage_src = u_fft.u_seq.stage_src;
    wire [       1:0] stage_dst = u_fft.u_seq.stage_dst;
    wire [       1:0] final_id = u_fft.u_seq.final_buffer;
    wire [      10:0] index = u_fft.u_seq.index_reg;
    wire [      10:0] index_last = u_fft.u_seq.index_last_reg;
    wire [       9:0] bfly_valid = u_fft.u_bfly.valid_reg;
    wire              issue_valid = u_fft.u_seq.issue_valid_reg;
    wire              data_valid = u_fft.u_seq.data_valid_reg;
    wire [COUNT_W-1:0] load_count = u_fft.u_seq.load_count_reg;
    wire              load_valid = u_fft.u_seq.load_valid_reg;
    wire              transform = (seq_pass == `TNX_DTF_PASS_KERNEL) || (seq_pass == `TNX_DTF_PASS_INPUT)
                                  || (seq_pass == `TNX_DTF_PASS_INVERSE);
    wire              roles_set = (seq_state == ST_ISSUE) || (seq_state == ST_DRAIN)
                                  || ((seq_state == ST_SETUP) && (u_fft.u_seq.setup_step_reg != 2'd0));
    wire [FLIGHT_W-1:0] pipe_count = {4'd0, issue_valid} + {4'd0, data_valid}
                                     + bfly_valid[0] + bfly_valid[1] + bfly_valid[2] + bfly_valid[3]
                                     + bfly_valid[4] + bfly_valid[5] + bfly_valid[6] + bfly_valid[7]
                                     + bfly_valid[8] + bfly_valid[9];
    wire              pipe_empty = (pipe_count == {FLIGHT_W{1'b0}}) && !u_fft.u_bfly.pair_valid_reg
                                   && !u_fft.u_bfly.top_valid_reg;
    wire [WORDS_W-1:0] issued_words = (seq_state == ST_DRAIN) ? length :
                                      (seq_state == ST_ISSUE) ? {1'b0, index, 1'b0} : {WORDS_W{1'b0}};
    wire [WORDS_W-1:0] written_words = issued_words - {7'd0, flight_reg, 1'b0};
    wire [WORDS_W-1:0] loaded = {1'b0, load_count} - {12'd0, load_valid};
    wire [1:0] h_buffer = 2'd0;
    wire [PASS_W+LEN_W-1:0] rank_now = {seq_pass, seq_stage};

    // No buffer holds a result of a stage that has not run yet
    function automatic tag_past;
        input [1:0] id;
        input [TAG_W-1:0] tag;
        begin
            tag_past = (tag[TAG_W-1:TAG_W-PASS_W] == TAG_NONE) || (tag[TAG_W-1:TAG_W-PASS_W] == TAG_LOAD)
                       || (tag[TAG_W-1:WORDS_W] < rank_now)
                       || ((tag[TAG_W-1:WORDS_W] == rank_now)
                           && ((seq_state == ST_LOAD)
                               || (roles_set && (id == stage_dst) && (written_words != {WORDS_W{1'b0}}))));
        end
    endfunction
    wire h_held = tag_is(h_buffer, `TNX_DTF_PASS_KERNEL, job_len, length);

    always @(posedge clk) begin
        if (rst_n) begin
            h_state_code: assert (seq_state <= ST_STOP);
            h_idle: assert ((seq_state == ST_IDLE) == (seq_pass == `TNX_DTF_PASS_IDLE));
            h_job: assert (job_reg == ((seq_state != ST_IDLE) || job_end));
            h_transform_states: assert (!((seq_state == ST_SETUP) || (seq_state == ST_ISSUE)
                                          || (seq_state == ST_DRAIN)) || transform);
            h_load_state: assert ((seq_state != ST_LOAD) || (seq_pass == `TNX_DTF_PASS_KERNEL));
            h_output_state: assert ((seq_state == ST_OUTPUT) == (seq_pass == `TNX_DTF_PASS_OUTPUT));
            h_ending_state: assert (((seq_state == ST_FINISH) || (seq_state == ST_STOP))
                                    == (seq_pass == `TNX_DTF_PASS_ENDING));
            h_stop: assert ((seq_state != ST_STOP) || job_stop);
            h_stop_idle: assert (!job_stop || (seq_state == ST_STOP) || (seq_state == ST_IDLE));
            h_setup_step: assert ((seq_state == ST_SETUP) ? (u_fft.u_seq.setup_step_reg <= 2'd2)
                                                        : (((seq_state != ST_ISSUE) && (seq_state != ST_DRAIN)
                                                            && (seq_state != ST_LOAD))
                                                           || (u_fft.u_seq.setup_step_reg == 2'd0)));
            h_len: assert (!job_reg || ((job_len >= 4'd6) && (job_len <= LEN_TOP)));
            h_counts: assert (!job_reg || ((job_n_reg >= 12'd2) && ({1'b0, job_n_reg} <= length)
                                           && (job_m_reg >= 12'd1) && ({1'b0, job_m_reg} <= length)));
            h_flight: assert (flight_reg == pipe_count);
            h_pipe_quiet: assert (!((seq_state == ST_SETUP) || (seq_state == ST_LOAD) || (seq_state == ST_OUTPUT)
                                    || (seq_state == ST_FINISH)) || pipe_empty);
            h_roles: assert (!roles_set || ((u_fft.u_seq.src_id_reg == stage_src)
                                            && (u_fft.u_seq.dst_id_reg == stage_dst)
                                            && (u_fft.u_seq.stream_reg == kernel_stream)
                                            && (u_fft.u_seq.product_reg == product)
                                            && (u_fft.u_seq.coef_id_reg == (product ? 2'd0 : 2'd3))
                                            && (index_last == ({10'd0, 1'b1} << (job_len - 1'b1)) - 1'b1)));
            h_index: assert (((seq_state != ST_ISSUE) || (index <= index_last))
                             && ((seq_state != ST_DRAIN) || (index == index_last + 1'b1)));
            h_drain_quiet: assert ((seq_state != ST_DRAIN) || !issue);
            h_written: assert (!roles_set || job_stop
                               || ((written_words == {WORDS_W{1'b0}}) ? !tag_from(stage_dst, seq_pass, seq_stage)
                                                                       : tag_is(stage_dst, seq_pass, seq_stage,
                                                                                written_words)));
            h_issued: assert (!roles_set || ({1'b0, flight_reg} <= {1'b0, issued_words[WORDS_W-1:1]}));
            h_source: assert (!((seq_state == ST_SETUP) || roles_set) || job_stop || kernel_stream
                              || tag_is(stage_src, want_src_pass, want_src_stage, want_src_words));
            h_kernel_held: assert (job_stop || !(((seq_pass == `TNX_DTF_PASS_INPUT) || (seq_state == ST_LOAD)
                                                   || product)) || h_held);
            h_load: assert (!job_reg || job_stop || (seq_pass != `TNX_DTF_PASS_KERNEL)
                            || ((loaded == {WORDS_W{1'b0}}) ? (tag_c == {TAG_NONE, {LEN_W{1'b0}}, {WORDS_W{1'b0}}})
                                                             : tag_is(2'd2, TAG_LOAD, {LEN_W{1'b0}}, loaded)));
            h_load_count: assert (!job_reg || (load_count <= job_n_reg));
            h_load_done: assert (!job_reg || job_stop || (seq_pass == `TNX_DTF_PASS_KERNEL)
                                 || ((load_count == job_n_reg) && !load_valid));
            h_load_flag: assert (!u_fft.u_seq.load_done_reg || ((load_count == job_n_reg) && !load_valid));
            h_load_take: assert (load_valid == take_reg);
            h_output: assert ((seq_state != ST_OUTPUT) || job_stop
                              || tag_is(final_id, `TNX_DTF_PASS_INVERSE, job_len, length));
            h_out_count: assert (!job_reg || (u_fft.u_seq.out_count_reg <= job_m_reg));
            h_past_a: assert ((seq_state == ST_IDLE) || job_stop || tag_past(2'd0, tag_a));
            h_past_b: assert ((seq_state == ST_IDLE) || job_stop || tag_past(2'd1, tag_b));
            h_past_c: assert ((seq_state == ST_IDLE) || job_stop || tag_past(2'd2, tag_c));
            h_end_pulse: assert (!job_end || (seq_state == ST_IDLE));
        end
    end

`endif
`ifdef PROGRESS
    // ------------------------------------------------------------------------
    // Progress
    // ------------------------------------------------------------------------
    // Own cycles of a pass leave out the cycles in which the sequencer waits
    // for a kernel pair, the last sample to be written, room for a bin, the
    // write side's done or the idle read and write sides. A transform stage takes at most L/2 + 32
    // own cycles, the output pass M + 16 and the ending pass 4.
    localparam OWN_W = 16;

    wire             out_more = u_fft.u_seq.out_more;
    wire             out_issue = u_fft.u_seq.out_issue;
    wire             bin_valid = u_fft.m_bin_valid;
    wire             env_wait = ((seq_state == 4'd2) && u_fft.u_seq.stream_reg && !kernel_valid_in)
                             || ((seq_state == 4'd4) && !u_fft.u_seq.load_done_reg)
                             || ((seq_state == 4'd5) && ((out_more && !out_issue)
                                                         || (!out_more && bin_valid && !bin_ready_in)))
                             || ((seq_state == 4'd6) && !wr_done_in)
                             || ((seq_state == 4'd7) && !(fetch_idle_in && wr_idle_in));
    wire             own = !env_wait;
    wire             pass_change = (seq_pass != pass_prev_reg);
    wire             stage_begin = (seq_state == 4'd1) && (u_fft.u_seq.setup_step_reg == 2'd0);
    wire [OWN_W-1:0] stage_limit = ({3'd0, length} >> 1) + 16'd32;
    wire [OWN_W-1:0] pass_limit = (seq_pass == `TNX_DTF_PASS_OUTPUT) ? {4'd0, job_m_reg} + 16'd16 :
                                  (seq_pass == `TNX_DTF_PASS_ENDING) ? 16'd4 :
                                  {12'd0, job_len} * stage_limit;

    reg  [OWN_W-1:0] pass_own_reg;
    reg  [OWN_W-1:0] stage_own_reg;

    always @(posedge clk) begin
        if (!rst_n || job_start) begin
            pass_own_reg  <= {OWN_W{1'b0}};
            stage_own_reg <= {OWN_W{1'b0}};
        end else begin
            pass_own_reg  <= pass_change ? {{(OWN_W - 1) {1'b0}}, own} : pass_own_reg + own;
            stage_own_reg <= stage_begin ? {{(OWN_W - 1) {1'b0}}, own} : stage_own_reg + own;
        end
    end

    always @(posedge clk) begin
        if (rst_n && past_reg) begin
            f_pass_bound: assert (!job_reg || pass_change || (seq_pass == `TNX_DTF_PASS_IDLE)
                                  || (pass_own_reg <= pass_limit));
        end
    end

`ifdef HELPERS
    wire [OWN_W-1:0] stage_done = {12'd0, seq_stage - 1'b1} * stage_limit;

    always @(posedge clk) begin
        if (rst_n && past_reg) begin
            h_stage_own: assert (!job_reg || job_stop || !transform || pass_change
                                 || (stage_own_reg <= stage_limit - 16'd1));
            h_pass_sum: assert (!job_reg || job_stop || !transform || pass_change
                                || (pass_own_reg <= stage_done + stage_own_reg));
            h_issue_own: assert (!job_reg || job_stop || (seq_state != 4'd2) || pass_change
                                 || (stage_own_reg == {5'd0, index} + 16'd3));
            h_setup_own: assert (!job_reg || job_stop || (seq_state != 4'd1) || pass_change
                                 || (u_fft.u_seq.setup_step_reg == 2'd0)
                                 || (stage_own_reg == {14'd0, u_fft.u_seq.setup_step_reg}));
            h_drain_own: assert (!job_reg || job_stop || (seq_state != 4'd3) || pass_change
                                 || (stage_own_reg <= ({3'd0, length} >> 1) + 16'd19));
            h_load_own: assert (!job_reg || job_stop || (seq_state != 4'd4) || pass_change
                                || (stage_own_reg <= ({3'd0, length} >> 1) + 16'd21));
            h_finish_own: assert (!job_reg || (seq_state != 4'd6) || pass_change || (pass_own_reg <= 16'd1));
            h_fill: assert (!job_reg || ({1'b0, u_fft.out_fill} + u_fft.u_seq.out_read_valid_reg
                                         + u_fft.u_seq.out_data_valid_reg <= 4'd4));
            h_output_tail: assert (!job_reg || job_stop || (seq_state != 4'd5) || pass_change
                                   || (pass_own_reg + u_fft.out_fill + {u_fft.u_seq.out_data_valid_reg, 1'b0}
                                       + {u_fft.u_seq.out_read_valid_reg, 1'b0} + u_fft.u_seq.out_read_valid_reg
                                       <= {4'd0, u_fft.u_seq.out_count_reg} + 16'd8));
            h_output_own: assert (!job_reg || job_stop || (seq_state != 4'd5) || pass_change || !out_more
                                  || (pass_own_reg <= {4'd0, u_fft.u_seq.out_count_reg} + 16'd1));
        end
    end
`endif

`endif
    wire pass_step_ok = (pass == pass_prev_reg)
                     || (pass == `TNX_DTF_PASS_ENDING)
                     || (start_prev_reg && (pass == `TNX_DTF_PASS_KERNEL))
                     || ((pass_prev_reg == `TNX_DTF_PASS_KERNEL) && (pass == `TNX_DTF_PASS_INPUT))
                     || ((pass_prev_reg == `TNX_DTF_PASS_INPUT) && (pass == `TNX_DTF_PASS_INVERSE))
                     || ((pass_prev_reg == `TNX_DTF_PASS_INVERSE) && (pass == `TNX_DTF_PASS_OUTPUT))
                     || ((pass_prev_reg == `TNX_DTF_PASS_ENDING) && (pass == `TNX_DTF_PASS_IDLE) && job_end);

    always @(posedge clk) begin
        if (rst_n && past_reg) begin
            f_pass_order: assert (pass_step_ok);
        end
    end

    // ------------------------------------------------------------------------
    // Reachability
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            c_second_stage: cover (bfly_read && !job_stop && (seq_pass == `TNX_DTF_PASS_KERNEL)
                                   && (seq_stage == 4'd2));
            c_load: cover (load_write && !job_stop && (seq_pass == `TNX_DTF_PASS_KERNEL));
            c_stopped: cover (job_end && (end_code == `TNX_DTF_END_ABORTED));
        end
    end

endmodule
