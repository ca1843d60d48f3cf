// ============================================================================
// tb_dtf_prep.sv
// Testbench of tnx_dtf_prep against the NumPy reference
// ============================================================================

`timescale 1ns / 1ps
`include "tnx_dtf_defs.vh"

module tb_dtf_prep;

    localparam WATCHDOG  = 4000000;
    localparam MAX_N     = 2048;
    localparam SAMPLE_W  = `TNX_DTF_SAMPLE_COMP_W;
    localparam KERNEL_W  = `TNX_DTF_COMP_W;

    // ------------------------------------------------------------------------
    // Clock, reset and design
    // ------------------------------------------------------------------------
    reg clk = 1'b0;
    reg rst_n = 1'b0;

    always #1.111 clk = ~clk;

    reg                              job_start;
    reg  [`TNX_DTF_COUNT_W-1:0]      job_n;
    reg  [`TNX_DTF_COUNT_W-1:0]      job_m;
    reg  [`TNX_DTF_MASK_W-1:0]       job_mask;
    reg  [`TNX_DTF_WINDOW_W-1:0]     job_window;
    reg  [`TNX_DTF_CHIRP_W-1:0]      job_a;
    reg  [`TNX_DTF_CHIRP_W-1:0]      job_b;
    reg  [`TNX_DTF_LOG2_LEN_W-1:0]   job_log2_len;
    reg  [`TNX_DTF_WSTEP_W-1:0]      job_window_step;

    reg                              s_entry_valid;
    wire                             s_entry_ready;
    reg  [`TNX_DTF_ENTRY_W-1:0]      s_entry_data;
    wire                             m_sample_valid;
    reg                              m_sample_ready;
    wire [`TNX_DTF_SAMPLE_W-1:0]     m_sample_data;
    wire                             m_kernel_valid;
    reg                              m_kernel_ready;
    wire [2*`TNX_DTF_COMPLEX_W-1:0]  m_kernel_data;
    wire [`TNX_DTF_WSUM_W-1:0]       o_window_sum;
    wire                             o_window_sum_valid;
    wire [`TNX_DTF_COUNT_W-1:0]      o_subst_count;
    wire [`TNX_DTF_COUNT_W-1:0]      o_clip_count;
    wire [`TNX_DTF_LEVEL_W-1:0]      o_level_shift;

    tnx_dtf_prep dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_job_start       (job_start),
        .i_job_n           (job_n),
        .i_job_m           (job_m),
        .i_job_mask        (job_mask),
        .i_job_window      (job_window),
        .i_job_a           (job_a),
        .i_job_b           (job_b),
        .i_job_log2_len    (job_log2_len),
        .i_job_window_step (job_window_step),
        .s_entry_valid     (s_entry_valid),
        .s_entry_ready     (s_entry_ready),
        .s_entry_data      (s_entry_data),
        .m_sample_valid    (m_sample_valid),
        .m_sample_ready    (m_sample_ready),
        .m_sample_data     (m_sample_data),
        .m_kernel_valid    (m_kernel_valid),
        .m_kernel_ready    (m_kernel_ready),
        .m_kernel_data     (m_kernel_data),
        .o_window_sum      (o_window_sum),
        .o_window_sum_valid(o_window_sum_valid),
        .o_subst_count     (o_subst_count),
        .o_clip_count      (o_clip_count),
        .o_level_shift     (o_level_shift)
    );

    // ------------------------------------------------------------------------
    // Files and knobs
    // ------------------------------------------------------------------------
    integer stim_fd;
    integer out_fd;
    integer gap_percent;
    integer stall_percent;
    integer cycle;

    reg [`TNX_DTF_ENTRY_W-1:0] entries [0:MAX_N-1];

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $display("tb_dtf_prep: watchdog after %0d cycles", cycle);
            $fdisplay(out_fd, "WATCHDOG %0d", cycle);
            $fflush(out_fd);
            $fatal(1, "watchdog");
        end
    end

    // ------------------------------------------------------------------------
    // Entry driver
    // ------------------------------------------------------------------------
    integer drive_count;
    integer drive_index;
    integer next_index;

    always @(posedge clk) begin
        if (!rst_n || job_start) begin
            s_entry_valid <= 1'b0;
            drive_index   <= 0;
        end else begin
            next_index = drive_index + ((s_entry_valid && s_entry_ready) ? 1 : 0);
            if (!s_entry_valid || s_entry_ready) begin
                if (next_index < drive_count && ($urandom % 100) >= gap_percent) begin
                    s_entry_valid <= 1'b1;
                    s_entry_data  <= entries[next_index];
                end else begin
                    s_entry_valid <= 1'b0;
                end
            end
            drive_index <= next_index;
        end
    end

    // ------------------------------------------------------------------------
    // Output monitors
    // ------------------------------------------------------------------------
    integer sample_count;
    integer kernel_count;
    integer sample_first;
    integer sample_last;
    integer kernel_first;
    integer kernel_last;

    always @(posedge clk) begin
        m_sample_ready <= rst_n && (($urandom % 100) >= stall_percent);
        m_kernel_ready <= rst_n && (($urandom % 100) >= stall_percent);
    end

    // Components as integers, one line per transfer
    function longint sample_component(input [SAMPLE_W-1:0] value);
        begin
            sample_component = {{(64 - SAMPLE_W) {value[SAMPLE_W-1]}}, value};
        end
    endfunction

    function integer kernel_component(input [KERNEL_W-1:0] value);
        begin
            kernel_component = {{(32 - KERNEL_W) {value[KERNEL_W-1]}}, value};
        end
    endfunction

    longint sample_re;
    longint sample_im;
    integer low_re;
    integer low_im;
    integer high_re;
    integer high_im;

    always @(*) begin
        sample_re = sample_component(m_sample_data[0+:SAMPLE_W]);
        sample_im = sample_component(m_sample_data[SAMPLE_W+:SAMPLE_W]);
        low_re    = kernel_component(m_kernel_data[0+:KERNEL_W]);
        low_im    = kernel_component(m_kernel_data[KERNEL_W+:KERNEL_W]);
        high_re   = kernel_component(m_kernel_data[2*KERNEL_W+:KERNEL_W]);
        high_im   = kernel_component(m_kernel_data[3*KERNEL_W+:KERNEL_W]);
    end

    integer job_index;

    always @(posedge clk) begin
        if (job_start) begin
            $fdisplay(out_fd, "J %0d %0d", job_index, cycle);
            sample_count <= 0;
            kernel_count <= 0;
        end else begin
            if (rst_n && m_sample_valid && m_sample_ready) begin
                $fdisplay(out_fd, "S %0d %0d %0d %0d", sample_count, sample_re, sample_im, cycle);
                if (sample_count == 0) begin
                    sample_first <= cycle;
                end
                sample_last  <= cycle;
                sample_count <= sample_count + 1;
            end
            if (rst_n && m_kernel_valid && m_kernel_ready) begin
                $fdisplay(out_fd, "K %0d %0d %0d %0d %0d", kernel_count, low_re, low_im, high_re, high_im);
                if (kernel_count == 0) begin
                    kernel_first <= cycle;
                end
                kernel_last  <= cycle;
                kernel_count <= kernel_count + 1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Jobs
    // ------------------------------------------------------------------------
    task start_job(input integer index, input integer count);
        begin
            @(posedge clk);
            job_start   <= 1'b1;
            drive_count <= count;
            job_index   <= index;
            @(posedge clk);
            job_start <= 1'b0;
            @(posedge clk);
        end
    endtask

    string  stim_path;
    string  out_path;
    integer jobs;
    integer job;
    integer k;
    integer restart;
    integer pairs;
    integer fields [0:8];
    integer wait_cycles;

    initial begin
        cycle         = 0;
        job_start     = 1'b0;
        drive_count   = 0;
        sample_count  = 0;
        kernel_count  = 0;
        s_entry_data  = 64'd0;
        if (!$value$plusargs("stim=%s", stim_path)) begin
            $fatal(1, "no +stim");
        end
        if (!$value$plusargs("out=%s", out_path)) begin
            $fatal(1, "no +out");
        end
        if (!$value$plusargs("gap=%d", gap_percent)) begin
            gap_percent = 0;
        end
        if (!$value$plusargs("stall=%d", stall_percent)) begin
            stall_percent = 0;
        end
        stim_fd = $fopen(stim_path, "r");
        out_fd  = $fopen(out_path, "w");
        if (stim_fd == 0 || out_fd == 0) begin
            $fatal(1, "cannot open files");
        end

        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        repeat (3) @(posedge clk);

        if ($fscanf(stim_fd, "%d", jobs) != 1) begin
            $fatal(1, "bad stimulus header");
        end
        for (job = 0; job < jobs; job = job + 1) begin
            for (k = 0; k < 9; k = k + 1) begin
                if ($fscanf(stim_fd, "%h", fields[k]) != 1) begin
                    $fatal(1, "bad job line");
                end
            end
            for (k = 0; k < fields[0]; k = k + 1) begin
                if ($fscanf(stim_fd, "%h", entries[k]) != 1) begin
                    $fatal(1, "bad entry");
                end
            end
            job_n           <= fields[0][11:0];
            job_m           <= fields[1][11:0];
            job_mask        <= fields[2][7:0];
            job_window      <= fields[3][1:0];
            job_a           <= fields[4];
            job_b           <= fields[5];
            job_log2_len    <= fields[6][3:0];
            job_window_step <= fields[7];
            restart          = fields[8];
            pairs            = 1 << (fields[6] - 1);

            // A restart drops the job part-way and starts it again
            if (restart > 0) begin
                start_job(job, restart);
                wait_cycles = $urandom % 40;
                while (drive_index < restart && wait_cycles < 100000) begin
                    @(posedge clk);
                    wait_cycles = wait_cycles + 1;
                end
                repeat ($urandom % 30) @(posedge clk);
            end
            start_job(job, fields[0]);
            while (!(sample_count == fields[0] && kernel_count == pairs && o_window_sum_valid)) begin
                @(posedge clk);
            end
            $fdisplay(out_fd, "W %0d %0d %0d %0d", o_window_sum, o_subst_count, o_clip_count,
                      o_level_shift);
            $fdisplay(out_fd, "T %0d %0d", sample_last - sample_first, kernel_last - kernel_first);
            repeat ($urandom % 20) @(posedge clk);
        end
        $fdisplay(out_fd, "END");
        $fclose(out_fd);
        $display("tb_dtf_prep: %0d jobs in %0d cycles", jobs, cycle);
        $finish;
    end

endmodule
