// ============================================================================
// tnx_dtf_queue_formal.sv
// Job queue of the register block against shadow counts
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_queue_formal #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n_in,

    // Register port, every input free
    input wire [`TNX_DTF_ADDR_W-1:0] awaddr_in,
    input wire                       awvalid_in,
    input wire                       wvalid_in,
    input wire [               31:0] wdata_in,
    input wire                       bready_in,
    input wire [`TNX_DTF_ADDR_W-1:0] araddr_in,
    input wire                       arvalid_in,
    input wire                       rready_in,

    // Job end from the sequencer
    input wire                        job_end_in,
    input wire [  `TNX_DTF_END_W-1:0] end_code_in,
    input wire [ `TNX_DTF_PASS_W-1:0] pass_in,
    input wire [  `TNX_DTF_BIN_W-1:0] peak_bin_in,
    input wire [  `TNX_DTF_MAG_W-1:0] peak_mag_in,
    input wire [  `TNX_DTF_BIN_W-1:0] first_bin_in,
    input wire                        first_none_in,
    input wire [`TNX_DTF_COUNT_W-1:0] subst_in,
    input wire [`TNX_DTF_COUNT_W-1:0] clip_in,
    input wire [`TNX_DTF_COUNT_W-1:0] written_in,

    // Job number whose fields are followed
    input wire [15:0] watch_in
);

    localparam COUNT_W = `TNX_DTF_COUNT_W;
    localparam LEN_W = `TNX_DTF_LOG2_LEN_W;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Unit
    // ------------------------------------------------------------------------
    wire                           job_start;
    wire                           job_abort;
    wire [   `TNX_DTF_COUNT_W-1:0] job_n;
    wire [   `TNX_DTF_COUNT_W-1:0] job_m;
    wire [  `TNX_DTF_WINDOW_W-1:0] job_window;
    wire [`TNX_DTF_LOG2_LEN_W-1:0] job_log2_len;

    tnx_dtf_regs #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_regs (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axil_awaddr    (awaddr_in),
        .s_axil_araddr    (araddr_in),
        .s_axil_awvalid   (awvalid_in),
        .s_axil_awready   (),
        .s_axil_wvalid    (wvalid_in),
        .s_axil_wready    (),
        .s_axil_wdata     (wdata_in),
        .s_axil_bvalid    (),
        .s_axil_bready    (bready_in),
        .s_axil_bresp     (),
        .s_axil_arvalid   (arvalid_in),
        .s_axil_arready   (),
        .s_axil_rvalid    (),
        .s_axil_rready    (rready_in),
        .s_axil_rdata     (),
        .s_axil_rresp     (),
        .o_job_start      (job_start),
        .o_job_abort      (job_abort),
        .o_job_in_addr    (),
        .o_job_stride     (),
        .o_job_ring       (),
        .o_job_first      (),
        .o_job_n          (job_n),
        .o_job_mask       (),
        .o_job_window     (job_window),
        .o_job_a          (),
        .o_job_b          (),
        .o_job_g0         (),
        .o_job_g1         (),
        .o_job_m          (job_m),
        .o_job_out_addr   (),
        .o_job_loss_start (),
        .o_job_loss_step  (),
        .o_job_threshold  (),
        .o_job_log2_len   (job_log2_len),
        .o_job_window_step(),
        .i_job_end        (job_end_in),
        .i_end_code       (end_code_in),
        .i_pass           (pass_in),
        .i_peak_bin       (peak_bin_in),
        .i_peak_mag       (peak_mag_in),
        .i_first_bin      (first_bin_in),
        .i_first_none     (first_none_in),
        .i_subst_count    (subst_in),
        .i_clip_count     (clip_in),
        .i_written_count  (written_in),
        .irq              ()
    );

    // ------------------------------------------------------------------------
    // Unit state under test
    // ------------------------------------------------------------------------
    wire        accept = u_regs.submit_accept;
    wire        abort = u_regs.abort;
    wire [15:0] issued = u_regs.job_count_reg;
    wire        running = u_regs.running;
    wire        waiting = u_regs.waiting;
    wire [15:0] run_number = u_regs.run_number;
    wire        starting = u_regs.u_queue.start_reg;
    wire        div_done = u_regs.u_queue.div_done;
    wire        end_now = u_regs.end_now;

    // ------------------------------------------------------------------------
    // Shadow queue
    // ------------------------------------------------------------------------
    // head is the number of the oldest accepted job that has neither started
    // nor been discarded, and every number from head to JOB_COUNT is owed a
    // start or a discard.
    reg         started_reg;
    reg  [15:0] head_reg;
    reg  [15:0] run_number_reg;
    reg         pend_reg;
    reg  [15:0] watch_reg;
    reg         abort_seen_reg;

    wire [15:0] owed = issued - head_reg;
    wire [ 1:0] held = {1'b0, pend_reg} + {1'b0, waiting} + {1'b0, starting};
    wire [ 1:0] live = {1'b0, started_reg} + owed[1:0];

    always @(posedge clk) begin
        if (!rst_n) begin
            started_reg <= 1'b0;
            abort_seen_reg <= 1'b0;
            head_reg    <= 16'd0;
            pend_reg    <= 1'b0;
        end else begin
            if (job_start) begin
                abort_seen_reg <= abort;
            end else if (abort) begin
                abort_seen_reg <= 1'b1;
            end

            if (job_start) begin
                started_reg    <= 1'b1;
                run_number_reg <= run_number;
                head_reg       <= run_number + 1'b1;
            end else if (end_now) begin
                started_reg <= 1'b0;
            end

            // An abort discards every job that has not started
            if (abort) begin
                head_reg <= issued;
            end

            if (accept) begin
                pend_reg <= 1'b1;
            end else if (div_done) begin
                pend_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Fields of the followed job
    // ------------------------------------------------------------------------
    reg [COUNT_W-1:0] watch_n_reg;
    reg [COUNT_W-1:0] watch_m_reg;
    reg [        1:0] watch_window_reg;
    reg               watch_seen_reg;

    always @(posedge clk) begin
        watch_reg <= watch_in;
        if (!rst_n) begin
            watch_seen_reg <= 1'b0;
        end else if (accept && (issued == watch_reg)) begin
            watch_seen_reg   <= 1'b1;
            watch_n_reg      <= u_regs.in_count_reg;
            watch_m_reg      <= u_regs.out_count_reg;
            watch_window_reg <= u_regs.window_reg[1:0];
        end
    end

    // L from N + M - 1, at least 64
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

    wire [LEN_W-1:0] watch_len = length_of(watch_n_reg, watch_m_reg);

    // ------------------------------------------------------------------------
    // Sequencer rules
    // ------------------------------------------------------------------------
    // The transform unit ends only a job it was started with (make
    // formal-dtf-fft-roles proves it of tnx_dtf_fft), so never in the cycle
    // of a start, which comes only from idle
    always @(*) begin
        assume (!job_end_in || (started_reg && !job_start));
        assume (watch_in == watch_reg || !init_done);
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            // Every accepted job is divided, waiting or starting until it
            // starts or an abort discards it
            f_job_accounted: assert (owed == {14'd0, held});
            f_queue_bound: assert (owed <= 16'd2 && live <= 2'd2);
            f_wait_behind_run: assert (!waiting || running);
            f_run_state: assert (running == (started_reg || starting));
            f_submit_room: assert (!accept || (!pend_reg && !(running && waiting)));
            f_abort_not_divided: assert (!abort || !pend_reg);

            // Starts in job number order, from idle or after an end
            f_start_from_idle: assert (!job_start || !started_reg);
            f_start_owed: assert (!job_start || (owed != 16'd0));
            f_start_number: assert (!job_start || (run_number == head_reg));
            f_start_fields: assert (!job_start || !watch_seen_reg || (run_number != watch_reg)
                                    || ((job_n == watch_n_reg) && (job_m == watch_m_reg)
                                        && (job_window == watch_window_reg)
                                        && (job_log2_len == watch_len)));
            f_start_ranges: assert (!job_start || ((job_n >= 12'd2) && (job_n <= 12'd2048)
                                                   && (job_m >= 12'd1) && (job_m <= 12'd2048)));

            // Results and abort pulses belong to the started job
            f_end_number: assert (!end_now || (run_number == run_number_reg));
            f_abort_started: assert (!job_abort || (started_reg && !job_start));
        end
    end

    // ------------------------------------------------------------------------
    // Inductive strengthening
    // ------------------------------------------------------------------------
    // These hold in every reachable state and make the properties above
    // provable by induction.
    wire [COUNT_W-1:0] wait_n = u_regs.u_queue.pend_n;
    wire [COUNT_W-1:0] wait_m = u_regs.u_queue.pend_m;
    wire [        1:0] wait_window = u_regs.u_queue.wait_job_reg[u_regs.u_queue.WINDOW_LSB+:2];
    wire [       15:0] wait_number = u_regs.u_queue.wait_job_reg[u_regs.u_queue.NUMBER_LSB+:16];
    wire               write_open = u_regs.write_busy_reg && !u_regs.bvalid_reg;

    wire               watch_wait = watch_seen_reg && (wait_number == watch_reg);

    always @(posedge clk) begin
        if (rst_n) begin
            h_pend_div: assert (pend_reg == (u_regs.u_queue.u_div.busy_reg || div_done));
            h_div_narrow: assert (!u_regs.u_queue.u_div.busy_reg || !u_regs.u_queue.u_div.wide_reg);
            h_div_count: assert (!u_regs.u_queue.u_div.busy_reg
                                 || ((u_regs.u_queue.u_div.count_reg != 6'd0)
                                     && (u_regs.u_queue.u_div.count_reg <= 6'd33)));
            h_write_state: assert ((!u_regs.write_busy_reg || (u_regs.aw_held_reg && u_regs.w_held_reg))
                                   && (!u_regs.bvalid_reg || u_regs.write_busy_reg));
            h_pend_write: assert (!pend_reg || write_open);
            h_done_alone: assert (!u_regs.u_queue.done_reg || (!pend_reg && !u_regs.u_queue.u_div.busy_reg));
            h_done_write: assert (!u_regs.u_queue.done_reg || write_open);
            h_start_alone: assert (!starting || (!waiting && !started_reg));
            h_start_number: assert (!starting || (run_number == head_reg));
            h_wait_number: assert (!waiting || ((wait_number == head_reg) && (wait_number == issued - 1'b1)));
            h_pend_number: assert (!pend_reg || (wait_number == issued - 1'b1));
            h_run_number: assert (!started_reg || (run_number == run_number_reg));
            h_head_order: assert (!started_reg || abort_seen_reg || (head_reg - run_number_reg == 16'd1));
            h_wait_len: assert (!waiting || (u_regs.u_queue.wait_len_reg == length_of(wait_n, wait_m)));
            h_run_len: assert (!running || (job_log2_len == length_of(job_n, job_m)));
            h_wait_ranges: assert (!(waiting || pend_reg) || ((wait_n >= 12'd2) && (wait_n <= 12'd2048)
                                                              && (wait_m >= 12'd1) && (wait_m <= 12'd2048)));
            h_watch_wait: assert (!(waiting || pend_reg) || !watch_wait
                                  || ((wait_n == watch_n_reg) && (wait_m == watch_m_reg)
                                      && (wait_window == watch_window_reg)));
        end
    end

    // ------------------------------------------------------------------------
    // Reachability
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            c_two_held: cover (started_reg && waiting);
            c_discard: cover (abort && waiting);
            c_promote: cover (end_now && waiting && !abort);
            c_watch_start: cover (job_start && watch_seen_reg && (run_number == watch_reg));
        end
    end

endmodule
