// ============================================================================
// tb_dtf_post.sv
// Testbench of tnx_dtf_post against the NumPy reference
// ============================================================================

`timescale 1ns / 1ps
`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tb_dtf_post;

    localparam WATCHDOG = 4000000;
    localparam MAX_M    = 2048;

    // ------------------------------------------------------------------------
    // Clock, reset and design
    // ------------------------------------------------------------------------
    reg clk = 1'b0;
    reg rst_n = 1'b0;

    always #1.111 clk = ~clk;

    reg                          job_start;
    reg  [`TNX_DTF_COUNT_W-1:0]  job_m;
    reg  [`TNX_DTF_CHIRP_W-1:0]  job_b;
    reg  [`TNX_DTF_CHIRP_W-1:0]  job_g0;
    reg  [`TNX_DTF_CHIRP_W-1:0]  job_g1;
    reg  [`TNX_DTF_LOSS_W-1:0]   job_loss_start;
    reg  [`TNX_DTF_STEP_W-1:0]   job_loss_step;
    reg  [`TNX_DTF_LOSS_W-1:0]   job_threshold;
    reg  [`TNX_DTF_WSUM_W-1:0]   window_sum;
    reg                          window_sum_valid;
    reg  [`TNX_DTF_LEVEL_W-1:0]  level_shift;

    reg                          s_bin_valid;
    wire                         s_bin_ready;
    reg  [`TNX_BFP_W-1:0]        s_bin_data;
    wire                         m_entry_valid;
    reg                          m_entry_ready;
    wire [`TNX_DTF_ENTRY_W-1:0]  m_entry_data;
    wire [`TNX_DTF_BIN_W-1:0]    o_peak_bin;
    wire [`TNX_DTF_MAG_W-1:0]    o_peak_mag;
    wire [`TNX_DTF_BIN_W-1:0]    o_first_bin;
    wire                         o_first_none;

    tnx_dtf_post dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_job_start       (job_start),
        .i_job_m           (job_m),
        .i_job_b           (job_b),
        .i_job_g0          (job_g0),
        .i_job_g1          (job_g1),
        .i_job_loss_start  (job_loss_start),
        .i_job_loss_step   (job_loss_step),
        .i_job_threshold   (job_threshold),
        .i_window_sum      (window_sum),
        .i_window_sum_valid(window_sum_valid),
        .i_level_shift     (level_shift),
        .s_bin_valid       (s_bin_valid),
        .s_bin_ready       (s_bin_ready),
        .s_bin_data        (s_bin_data),
        .m_entry_valid     (m_entry_valid),
        .m_entry_ready     (m_entry_ready),
        .m_entry_data      (m_entry_data),
        .o_peak_bin        (o_peak_bin),
        .o_peak_mag        (o_peak_mag),
        .o_first_bin       (o_first_bin),
        .o_first_none      (o_first_none)
    );

    // ------------------------------------------------------------------------
    // Files and knobs
    // ------------------------------------------------------------------------
    integer stim_fd;
    integer out_fd;
    integer gap_percent;
    integer stall_percent;
    integer cycle;

    reg [`TNX_BFP_W-1:0] bin_words [0:MAX_M-1];

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $display("tb_dtf_post: watchdog after %0d cycles", cycle);
            $fdisplay(out_fd, "WATCHDOG %0d", cycle);
            $fflush(out_fd);
            $fatal(1, "watchdog");
        end
    end

    // ------------------------------------------------------------------------
    // Bin driver
    // ------------------------------------------------------------------------
    integer drive_count;
    integer drive_index;
    integer next_index;

    always @(posedge clk) begin
        if (!rst_n || job_start) begin
            s_bin_valid <= 1'b0;
            drive_index <= 0;
        end else begin
            next_index = drive_index + ((s_bin_valid && s_bin_ready) ? 1 : 0);
            if (!s_bin_valid || s_bin_ready) begin
                if (next_index < drive_count && ($urandom % 100) >= gap_percent) begin
                    s_bin_valid <= 1'b1;
                    s_bin_data  <= bin_words[next_index];
                end else begin
                    s_bin_valid <= 1'b0;
                end
            end
            drive_index <= next_index;
        end
    end

    // ------------------------------------------------------------------------
    // Output monitor
    // ------------------------------------------------------------------------
    integer entry_count;
    integer entry_first;
    integer entry_last;
    integer job_index;

    always @(posedge clk) begin
        m_entry_ready <= rst_n && (($urandom % 100) >= stall_percent);
    end

    always @(posedge clk) begin
        if (job_start) begin
            $fdisplay(out_fd, "J %0d %0d", job_index, cycle);
            entry_count <= 0;
        end else if (rst_n && m_entry_valid && m_entry_ready) begin
            $fdisplay(out_fd, "E %0d %016h", entry_count, m_entry_data);
            if (entry_count == 0) begin
                entry_first <= cycle;
            end
            entry_last  <= cycle;
            entry_count <= entry_count + 1;
        end
    end

    // ------------------------------------------------------------------------
    // Jobs
    // ------------------------------------------------------------------------
    task start_job(input integer index, input integer count, input integer sum_delay);
        begin
            @(posedge clk);
            job_start        <= 1'b1;
            window_sum_valid <= 1'b0;
            drive_count      <= count;
            job_index        <= index;
            @(posedge clk);
            job_start <= 1'b0;
            @(posedge clk);
            repeat (sum_delay) @(posedge clk);
            window_sum_valid <= 1'b1;
        end
    endtask

    string  stim_path;
    string  out_path;
    integer jobs;
    integer job;
    integer k;
    integer restart;
    integer fields [0:10];
    integer wait_cycles;

    initial begin
        cycle            = 0;
        job_start        = 1'b0;
        window_sum_valid = 1'b0;
        drive_count      = 0;
        entry_count      = 0;
        job_index        = 0;
        s_bin_data       = {`TNX_BFP_W{1'b0}};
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
            // M, b, g0, g1, loss start, loss step, threshold, window sum,
            // window sum delay, restart, level shift
            for (k = 0; k < 11; k = k + 1) begin
                if ($fscanf(stim_fd, "%h", fields[k]) != 1) begin
                    $fatal(1, "bad job line");
                end
            end
            for (k = 0; k < fields[0]; k = k + 1) begin
                if ($fscanf(stim_fd, "%h", bin_words[k]) != 1) begin
                    $fatal(1, "bad bin");
                end
            end
            job_m          <= fields[0][11:0];
            job_b          <= fields[1];
            job_g0         <= fields[2];
            job_g1         <= fields[3];
            job_loss_start <= fields[4][19:0];
            job_loss_step  <= fields[5][15:0];
            job_threshold  <= fields[6][19:0];
            window_sum     <= fields[7][28:0];
            level_shift    <= fields[10][20:0];
            restart         = fields[9];

            // A restart drops the job part-way and starts it again
            if (restart > 0) begin
                start_job(job, restart, fields[8]);
                wait_cycles = 0;
                while (drive_index < restart && wait_cycles < 100000) begin
                    @(posedge clk);
                    wait_cycles = wait_cycles + 1;
                end
                repeat ($urandom % 30) @(posedge clk);
            end
            start_job(job, fields[0], fields[8]);
            while (entry_count != fields[0]) begin
                @(posedge clk);
            end
            @(posedge clk);
            $fdisplay(out_fd, "R %0d %0d %0d %0d", o_peak_bin, o_peak_mag, o_first_bin, o_first_none);
            $fdisplay(out_fd, "T %0d", entry_last - entry_first);
            repeat ($urandom % 20) @(posedge clk);
        end
        $fdisplay(out_fd, "END");
        $fclose(out_fd);
        $display("tb_dtf_post: %0d jobs in %0d cycles", jobs, cycle);
        $finish;
    end

endmodule
