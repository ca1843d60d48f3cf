// ============================================================================
// tb_dtf_fft.sv
// Testbench of tnx_dtf_fft against a job file
// ============================================================================

`timescale 1ns / 1ps

`include "tnx_defs.vh"
`include "tnx_dtf_defs.vh"

module tb_dtf_fft;

    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam WORD_W       = `TNX_DTF_COMPLEX_W;
    localparam SAMPLE_W     = `TNX_DTF_SAMPLE_W;
    localparam BUF_WORD_W   = `TNX_DTF_BUF_WORD_W;
    localparam MAX_HALF     = 2048;
    localparam MAX_SAMPLES  = 2048;
    localparam JOB_CYCLES   = 400000;
    localparam WRITE_DELAY  = 40;
    localparam FETCH_DRAIN  = 10;
    localparam WRITE_DRAIN  = 20;

    localparam EVENT_NONE   = 0;
    localparam EVENT_ABORT  = 1;
    localparam EVENT_READ   = 2;
    localparam EVENT_WRITE  = 3;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Device under test
    // ------------------------------------------------------------------------
    logic clk = 1'b0;
    logic rst_n = 1'b0;

    always #1 clk = ~clk;

    logic                              job_start = 1'b0;
    logic                              job_abort;
    logic [     `TNX_DTF_COUNT_W-1:0] job_n = '0;
    logic [     `TNX_DTF_COUNT_W-1:0] job_m = '0;
    logic [  `TNX_DTF_LOG2_LEN_W-1:0] job_log2_len = '0;
    logic                              kernel_valid;
    logic                              kernel_ready;
    logic [             2*WORD_W-1:0] kernel_data;
    logic                              sample_valid;
    logic                              sample_ready;
    logic [             SAMPLE_W-1:0] sample_data;
    logic                              fetch_error;
    logic                              fetch_idle;
    logic                              wr_error;
    logic                              wr_idle;
    logic                              wr_done;
    logic                              job_stop;
    logic                              job_end;
    logic [       `TNX_DTF_END_W-1:0] end_code;
    logic [      `TNX_DTF_PASS_W-1:0] pass;
    logic                              bin_valid;
    logic                              bin_ready;
    logic [          `TNX_BFP_W-1:0] bin_data;

    tnx_dtf_fft dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .i_job_start   (job_start),
        .i_job_abort   (job_abort),
        .i_job_n       (job_n),
        .i_job_m       (job_m),
        .i_job_log2_len(job_log2_len),
        .s_kernel_valid(kernel_valid),
        .s_kernel_ready(kernel_ready),
        .s_kernel_data (kernel_data),
        .s_sample_valid(sample_valid),
        .s_sample_ready(sample_ready),
        .s_sample_data (sample_data),
        .i_fetch_error (fetch_error),
        .i_fetch_idle  (fetch_idle),
        .i_wr_error    (wr_error),
        .i_wr_idle     (wr_idle),
        .i_wr_done     (wr_done),
        .o_job_stop    (job_stop),
        .o_job_end     (job_end),
        .o_end_code    (end_code),
        .o_pass        (pass),
        .m_bin_valid   (bin_valid),
        .m_bin_ready   (bin_ready),
        .m_bin_data    (bin_data)
    );

    // ------------------------------------------------------------------------
    // Job under test
    // ------------------------------------------------------------------------
    logic [2*WORD_W-1:0] kernel_mem [0:MAX_HALF-1];
    logic [SAMPLE_W-1:0] sample_mem [0:MAX_SAMPLES-1];

    int     kernel_count;
    int     kernel_gap;
    int     sample_gap;
    int     ready_percent;
    int     event_kind;
    int     event_pass;
    int     event_delay;
    int     sample_delay;
    int     job_index = -1;
    int     out_file;
    bit     running = 1'b0;
    longint cycle = 0;
    longint start_cycle;
    longint pass_cycle [0:5];

    always @(posedge clk) cycle <= cycle + 1;

    // ------------------------------------------------------------------------
    // Kernel stream
    // ------------------------------------------------------------------------
    int kernel_index;

    always @(posedge clk) begin
        int next;
        if (!rst_n || job_start) begin
            kernel_valid <= 1'b0;
            kernel_index <= 0;
        end else begin
            next = kernel_index;
            if (kernel_valid && kernel_ready) next = kernel_index + 1;
            kernel_index <= next;
            if (!kernel_valid || kernel_ready) begin
                if (running && next < kernel_count && $urandom_range(99) >= kernel_gap) begin
                    kernel_valid <= 1'b1;
                    kernel_data  <= kernel_mem[next];
                end else begin
                    kernel_valid <= 1'b0;
                    kernel_data  <= {2 * WORD_W{1'bx}};
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Sample stream, after the memory latency
    // ------------------------------------------------------------------------
    int sample_index;
    int sample_wait;

    always @(posedge clk) begin
        int next;
        if (!rst_n || job_start) begin
            sample_valid <= 1'b0;
            sample_index <= 0;
            sample_wait  <= 0;
        end else begin
            sample_wait <= sample_wait + 1;
            next = sample_index;
            if (sample_valid && sample_ready) next = sample_index + 1;
            sample_index <= next;
            if (!sample_valid || sample_ready) begin
                if (running && !job_stop && sample_wait >= sample_delay && next < int'(job_n) &&
                    $urandom_range(99) >= sample_gap) begin
                    sample_valid <= 1'b1;
                    sample_data  <= sample_mem[next];
                end else begin
                    sample_valid <= 1'b0;
                    sample_data  <= {SAMPLE_W{1'bx}};
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Bin sink and write side
    // ------------------------------------------------------------------------
    int bins_seen;
    int bin_age;
    int stop_age;

    always @(posedge clk) begin
        if (!rst_n || job_start) begin
            bin_ready <= 1'b0;
            bins_seen <= 0;
            bin_age   <= 0;
            stop_age  <= 0;
            wr_done   <= 1'b0;
            wr_idle   <= 1'b1;
        end else begin
            bin_ready <= $urandom_range(99) < ready_percent;
            bin_age   <= bin_age + 1;
            if (job_stop) stop_age <= stop_age + 1;
            if (bin_valid && bin_ready) begin
                if (running) $fdisplay(out_file, "bin %0d %0d %014x", job_index, bins_seen, bin_data);
                bins_seen <= bins_seen + 1;
                bin_age   <= 0;
            end
            if (running && !job_stop && bins_seen == int'(job_m) && bin_age >= WRITE_DELAY) wr_done <= 1'b1;
            wr_idle <= (bins_seen == 0) || wr_done || (job_stop && stop_age >= WRITE_DRAIN);
        end
    end

    always @(posedge clk) begin
        if (!rst_n || job_start) begin
            fetch_idle <= 1'b1;
        end else begin
            fetch_idle <= (sample_index >= int'(job_n)) || (job_stop && stop_age >= FETCH_DRAIN);
        end
    end

    // ------------------------------------------------------------------------
    // Abort and error injection
    // ------------------------------------------------------------------------
    int                     pass_age;
    bit                     event_fired;
    logic [`TNX_DTF_PASS_W-1:0] pass_seen;

    always @(posedge clk) begin
        if (!rst_n || job_start) begin
            job_abort   <= 1'b0;
            fetch_error <= 1'b0;
            wr_error    <= 1'b0;
            pass_age    <= 0;
            event_fired <= 1'b0;
            pass_seen   <= '0;
        end else begin
            job_abort <= 1'b0;
            pass_seen <= pass;
            pass_age  <= (pass != pass_seen) ? 0 : pass_age + 1;
            if (running && !event_fired && event_kind != EVENT_NONE && int'(pass) == event_pass &&
                pass_age == event_delay) begin
                event_fired <= 1'b1;
                case (event_kind)
                    EVENT_ABORT: job_abort <= 1'b1;
                    EVENT_READ:  fetch_error <= 1'b1;
                    default:     wr_error <= 1'b1;
                endcase
            end
        end
    end

    // ------------------------------------------------------------------------
    // Transforms held in the buffers
    // ------------------------------------------------------------------------
    function automatic logic [BUF_WORD_W-1:0] buffer_word(int buffer, int address);
        logic [11:0] bits;
        int          bank_address;
        bits         = address[11:0];
        bank_address = address & 2047;
        case ({buffer[1:0], ^bits})
            3'b000:  return {dut.g_buffer[0].u_buffer.u_bank0_im.mem_reg[bank_address],
                             dut.g_buffer[0].u_buffer.u_bank0_re.mem_reg[bank_address]};
            3'b001:  return {dut.g_buffer[0].u_buffer.u_bank1_im.mem_reg[bank_address],
                             dut.g_buffer[0].u_buffer.u_bank1_re.mem_reg[bank_address]};
            3'b010:  return {dut.g_buffer[1].u_buffer.u_bank0_im.mem_reg[bank_address],
                             dut.g_buffer[1].u_buffer.u_bank0_re.mem_reg[bank_address]};
            3'b011:  return {dut.g_buffer[1].u_buffer.u_bank1_im.mem_reg[bank_address],
                             dut.g_buffer[1].u_buffer.u_bank1_re.mem_reg[bank_address]};
            3'b100:  return {dut.g_buffer[2].u_buffer.u_bank0_im.mem_reg[bank_address],
                             dut.g_buffer[2].u_buffer.u_bank0_re.mem_reg[bank_address]};
            default: return {dut.g_buffer[2].u_buffer.u_bank1_im.mem_reg[bank_address],
                             dut.g_buffer[2].u_buffer.u_bank1_re.mem_reg[bank_address]};
        endcase
    endfunction

    task automatic dump_buffer(string kind, int buffer, int exponent);
        int length;
        length = 1 << job_log2_len;
        for (int address = 0; address < length; address++) begin
            $fdisplay(out_file, "%s %0d %0d %018x", kind, job_index, address, buffer_word(buffer, address));
        end
        $fdisplay(out_file, "%sexp %0d %0d", kind, job_index, exponent);
    endtask

    logic [`TNX_DTF_PASS_W-1:0] pass_last = '0;

    always @(posedge clk) begin
        pass_last <= pass;
        if (running && pass != pass_last) begin
            if (int'(pass) <= 5) pass_cycle[pass] = cycle;
            if (event_kind == EVENT_NONE && pass_last == `TNX_DTF_PASS_KERNEL && pass == `TNX_DTF_PASS_INPUT) begin
                dump_buffer("h", 0, int'(dut.u_seq.kernel_exp_reg));
            end
            if (event_kind == EVENT_NONE && pass_last == `TNX_DTF_PASS_INPUT && pass == `TNX_DTF_PASS_INVERSE) begin
                dump_buffer("y", job_log2_len[0] ? 1 : 2, int'(dut.u_seq.input_exp_reg));
            end
        end
    end

    // ------------------------------------------------------------------------
    // Largest butterfly output of the job
    // ------------------------------------------------------------------------
    int stage_peak;

    always @(posedge clk) begin
        if (job_start) stage_peak <= 0;
        else if (int'(dut.u_bfly.max_reg) > stage_peak) stage_peak <= int'(dut.u_bfly.max_reg);
    end

    // ------------------------------------------------------------------------
    // Job end checks
    // ------------------------------------------------------------------------
    int errors = 0;

    always @(posedge clk) begin
        if (rst_n && job_end) begin
            if (end_code == `TNX_DTF_END_DONE && !wr_done) begin
                $display("ERROR job %0d: done without the last write response", job_index);
                errors++;
            end
            if (end_code != `TNX_DTF_END_DONE && !(fetch_idle && wr_idle)) begin
                $display("ERROR job %0d: stopped job ended with reads or writes outstanding", job_index);
                errors++;
            end
        end
        if (rst_n && dut.saturated) begin
            $display("ERROR job %0d: butterfly output saturated", job_index);
            $fdisplay(out_file, "error job %0d butterfly output saturated", job_index);
            errors++;
        end
    end

    // ------------------------------------------------------------------------
    // Job sequence
    // ------------------------------------------------------------------------
    initial begin
        string  stim_path;
        string  out_path;
        int     stim_file;
        int     fields;
        int     log2_len;
        int     n;
        int     m;
        int     back_to_back;
        longint end_cycle;

        if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
            $display("ERROR missing +stim or +out");
            $finish;
        end
        stim_file = $fopen(stim_path, "r");
        out_file  = $fopen(out_path, "w");
        if (stim_file == 0 || out_file == 0) begin
            $display("ERROR cannot open %s or %s", stim_path, out_path);
            $finish;
        end

        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);

        while (1) begin
            fields = $fscanf(stim_file, "job %d %d %d %d %d %d %d %d %d %d %d\n", log2_len, n, m, kernel_gap,
                             sample_gap, ready_percent, event_kind, event_pass, event_delay, sample_delay,
                             back_to_back);
            if (fields != 11) break;
            kernel_count = 1 << (log2_len - 1);
            for (int i = 0; i < kernel_count; i++) void'($fscanf(stim_file, "%h\n", kernel_mem[i]));
            for (int k = 0; k < n; k++) void'($fscanf(stim_file, "%h\n", sample_mem[k]));

            if (back_to_back == 0) repeat (5) @(negedge clk);
            job_index++;
            job_n        = n[`TNX_DTF_COUNT_W-1:0];
            job_m        = m[`TNX_DTF_COUNT_W-1:0];
            job_log2_len = log2_len[`TNX_DTF_LOG2_LEN_W-1:0];
            job_start    = 1'b1;
            running      = 1'b1;
            start_cycle  = cycle;
            for (int p = 0; p <= 5; p++) pass_cycle[p] = 0;
            @(negedge clk);
            job_start = 1'b0;

            fork
                begin
                    while (!job_end) @(negedge clk);
                end
                begin
                    repeat (JOB_CYCLES) @(negedge clk);
                end
            join_any
            disable fork;
            if (!job_end) begin
                $display("ERROR job %0d: watchdog after %0d cycles in pass %0d", job_index, JOB_CYCLES, pass);
                $fdisplay(out_file, "error job %0d watchdog in pass %0d", job_index, pass);
                errors++;
                break;
            end
            end_cycle = cycle;
            $fdisplay(out_file, "end %0d %0d %0d %0d %0d %0d %0d", job_index, end_code, end_cycle - start_cycle,
                      pass_cycle[2] - start_cycle, pass_cycle[3] - pass_cycle[2],
                      pass_cycle[4] - pass_cycle[3], pass_cycle[5] - pass_cycle[4]);
            $fdisplay(out_file, "peak %0d %0d", job_index, stage_peak);
            $display("job %0d: end code %0d after %0d cycles", job_index, end_code, end_cycle - start_cycle);
            running = 1'b0;
        end

        $fclose(out_file);
        if (errors == 0) $display("TEST DONE");
        else $display("TEST FAIL with %0d errors", errors);
        $finish;
    end

endmodule
