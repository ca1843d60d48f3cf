// ============================================================================
// tb_dds.sv
// Synthesizer unit testbench
// ============================================================================

`include "tnx_defs.vh"

module tb_dds;

    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam PTW        = `TNX_PT_W;
    localparam LANES      = `TNX_LANES;
    localparam DAC_W      = `TNX_DAC_W;
    localparam WATCHDOG   = 2000000;

    // Tuning words for fs/8, fs/6 and 800 MHz at fs = 1.8 GS/s
    localparam [47:0] FCW_FS8 = 48'h2000_0000_0000;
    localparam [47:0] FCW_FS6 = 48'h2AAA_AAAA_AAAB;
    localparam [47:0] FCW_MAX = `TNX_FCW_MAX;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Device under test
    // ------------------------------------------------------------------------
    reg                       clk = 1'b0;
    reg                       rst_n = 1'b0;
    reg  [   `TNX_RAMP_W-1:0] ramp_log2 = 4'd4;
    reg                       point_valid = 1'b0;
    wire                      point_ready;
    reg  [           PTW-1:0] point_data = '0;
    wire                      point_start;
    reg                       abort_valid = 1'b0;
    reg  [    `TNX_CTX_W-1:0] abort_ctx = '0;
    wire                      withdraw_valid;
    wire [   `TNX_SLOT_W-1:0] withdraw_slot;
    wire [    `TNX_CTX_W-1:0] withdraw_ctx;
    wire                      cap_start_valid;
    wire [           PTW-1:0] cap_start_point;
    wire                      cap_cut_valid;
    wire [   `TNX_SLOT_W-1:0] cap_cut_slot;
    wire [`TNX_DAC_BUS_W-1:0] dac_data;
    wire                      tone_valid;
    wire [   `TNX_TONE_W-1:0] tone_word;
    wire [  `TNX_GUARD_W-1:0] tone_guard;

    tnx_dds dut (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_ramp_log2        (ramp_log2),
        .s_point_valid      (point_valid),
        .s_point_ready      (point_ready),
        .s_point_data       (point_data),
        .o_point_start      (point_start),
        .i_abort_valid      (abort_valid),
        .i_abort_ctx        (abort_ctx),
        .o_withdraw_valid   (withdraw_valid),
        .o_withdraw_slot    (withdraw_slot),
        .o_withdraw_ctx     (withdraw_ctx),
        .o_cap_start_valid  (cap_start_valid),
        .o_cap_start_point  (cap_start_point),
        .o_cap_cut_valid    (cap_cut_valid),
        .o_cap_cut_slot     (cap_cut_slot),
        .m_dac_data         (dac_data),
        .m_tone_active_valid(tone_valid),
        .m_tone_active_word (tone_word),
        .m_tone_active_guard(tone_guard)
    );

    always #1 clk = ~clk;

    // ------------------------------------------------------------------------
    // Log
    // ------------------------------------------------------------------------
    // One D line per cycle and one line per event. The monitor samples at
    // the rising edge before the design updates, so every line shows the
    // values of one cycle.
    integer log_fd;
    integer cycle = 0;
    string  log_path;
    string  test_name;

    task automatic log_point(input string tag, input integer at, input [PTW-1:0] point);
        $fwrite(log_fd, "%s %0d %0d %0d %h %h %0d %0d %h\n", tag, at, point[`TNX_PT_CTX],
                point[`TNX_PT_SLOT], point[`TNX_PT_FCW], point[`TNX_PT_PHASE],
                point[`TNX_PT_SETTLE], point[`TNX_PT_DWELL], point[`TNX_PT_GUARD]);
    endtask

    always @(posedge clk) begin
        if (rst_n) begin
            $fwrite(log_fd, "D %0d %h %h %h %h %0d %h %h\n", cycle, dac_data[0*DAC_W+:DAC_W],
                    dac_data[1*DAC_W+:DAC_W], dac_data[2*DAC_W+:DAC_W], dac_data[3*DAC_W+:DAC_W],
                    tone_valid, tone_word, tone_guard);
            if (point_valid && point_ready) log_point("H", cycle, point_data);
            if (point_start) $fwrite(log_fd, "S %0d\n", cycle);
            if (cap_start_valid) log_point("C", cycle, cap_start_point);
            if (cap_cut_valid) $fwrite(log_fd, "X %0d %0d\n", cycle, cap_cut_slot);
            if (withdraw_valid)
                $fwrite(log_fd, "W %0d %0d %0d\n", cycle, withdraw_slot, withdraw_ctx);
            if (abort_valid) $fwrite(log_fd, "A %0d %0d\n", cycle, abort_ctx);
            cycle <= cycle + 1;
        end
    end

    // ------------------------------------------------------------------------
    // Watchdog
    // ------------------------------------------------------------------------
    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("FAIL watchdog after %0d cycles", WATCHDOG);
        $fwrite(log_fd, "FAIL watchdog\n");
        $fclose(log_fd);
        $fatal(1, "watchdog");
    end

    // ------------------------------------------------------------------------
    // Driver tasks
    // ------------------------------------------------------------------------
    // Inputs change on the falling edge
    reg [`TNX_SLOT_W-1:0] next_slot = '0;

    function automatic [PTW-1:0] make_point(input [2:0] ctx, input [47:0] fcw, input [15:0] phase,
                                            input [20:0] settle, input [20:0] dwell);
        reg [PTW-1:0] point;
        point                 = '0;
        point[`TNX_PT_CTX]    = ctx;
        point[`TNX_PT_FCW]    = fcw;
        point[`TNX_PT_PHASE]  = phase;
        point[`TNX_PT_SETTLE] = settle;
        point[`TNX_PT_DWELL]  = dwell;
        point[`TNX_PT_GUARD]  = {fcw[15:0], fcw[47:32]} ^ 32'h5A5A_0F0F;
        point[`TNX_PT_INDEX]  = fcw[31:16];
        point[`TNX_PT_INC]    = 25'h1_0000;
        return point;
    endfunction

    task automatic issue(input [PTW-1:0] point);
        @(negedge clk);
        point_data               = point;
        point_data[`TNX_PT_SLOT] = next_slot;
        point_valid              = 1'b1;
        while (!point_ready) @(negedge clk);
        @(negedge clk);
        point_valid = 1'b0;
        next_slot   = next_slot + 1'b1;
    endtask

    // Returns at the falling edge inside the start cycle
    task automatic wait_start();
        @(negedge clk);
        while (!point_start) @(negedge clk);
    endtask

    task automatic abort(input [2:0] ctx);
        @(negedge clk);
        abort_valid = 1'b1;
        abort_ctx   = ctx;
        @(negedge clk);
        abort_valid = 1'b0;
    endtask

    // Abort ctx in the cycle that is offset cycles after the next start
    task automatic abort_after_start(input [2:0] ctx, input integer offset);
        wait_start();
        repeat (offset) @(negedge clk);
        abort_valid = 1'b1;
        abort_ctx   = ctx;
        @(negedge clk);
        abort_valid = 1'b0;
    endtask

    task automatic wait_idle();
        integer quiet;
        quiet = 0;
        while (quiet < 40) begin
            @(negedge clk);
            if (tone_valid || point_valid || !point_ready) quiet = 0;
            else quiet = quiet + 1;
        end
    endtask

    task automatic reset(input [3:0] log2);
        @(negedge clk);
        rst_n       = 1'b0;
        point_valid = 1'b0;
        abort_valid = 1'b0;
        ramp_log2   = log2;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        $fwrite(log_fd, "R %0d %0d\n", cycle, log2);
    endtask

    // ------------------------------------------------------------------------
    // SFDR points
    // ------------------------------------------------------------------------
    // Sixteen frequencies up to 800 MHz, fs/6 and fs/8 at four start phases
    localparam SFDR_N = 22;
    reg [47:0] sfdr_fcw  [0:SFDR_N-1];
    reg [15:0] sfdr_phase[0:SFDR_N-1];

    initial begin
        sfdr_fcw[0]    = 48'h0009_1A2B_3C4D;
        sfdr_phase[0]  = 16'h0000;
        sfdr_fcw[1]    = 48'h007C_E1F3_2A7B;
        sfdr_phase[1]  = 16'h1234;
        sfdr_fcw[2]    = 48'h01AE_9A3D_7E11;
        sfdr_phase[2]  = 16'h4000;
        sfdr_fcw[3]    = 48'h038D_E38E_38E4;
        sfdr_phase[3]  = 16'h0000;
        sfdr_fcw[4]    = 48'h0D5A_5C8A_3D9F;
        sfdr_phase[4]  = 16'h7FFF;
        sfdr_fcw[5]    = FCW_FS8;
        sfdr_phase[5]  = 16'h0000;
        sfdr_fcw[6]    = FCW_FS8;
        sfdr_phase[6]  = 16'h1555;
        sfdr_fcw[7]    = FCW_FS8;
        sfdr_phase[7]  = 16'h4000;
        sfdr_fcw[8]    = FCW_FS8;
        sfdr_phase[8]  = 16'hA3D7;
        sfdr_fcw[9]    = 48'h23BE_7A50_0C33;
        sfdr_phase[9]  = 16'h2222;
        sfdr_fcw[10]   = FCW_FS6;
        sfdr_phase[10] = 16'h0000;
        sfdr_fcw[11]   = FCW_FS6;
        sfdr_phase[11] = 16'h1555;
        sfdr_fcw[12]   = FCW_FS6;
        sfdr_phase[12] = 16'h4000;
        sfdr_fcw[13]   = FCW_FS6;
        sfdr_phase[13] = 16'hA3D7;
        sfdr_fcw[14]   = 48'h3333_3333_3333;
        sfdr_phase[14] = 16'h0800;
        sfdr_fcw[15]   = 48'h3AB0_55F1_28E3;
        sfdr_phase[15] = 16'hC001;
        sfdr_fcw[16]   = 48'h4000_0000_0000;
        sfdr_phase[16] = 16'h3000;
        sfdr_fcw[17]   = 48'h4A63_1F8C_91D7;
        sfdr_phase[17] = 16'h0101;
        sfdr_fcw[18]   = 48'h5555_5555_5555;
        sfdr_phase[18] = 16'h6000;
        sfdr_fcw[19]   = 48'h6067_A1B2_C3D5;
        sfdr_phase[19] = 16'hE000;
        sfdr_fcw[20]   = 48'h6842_8E17_5B9F;
        sfdr_phase[20] = 16'h9999;
        sfdr_fcw[21]   = FCW_MAX;
        sfdr_phase[21] = 16'h5A5A;
    end

    task automatic run_sfdr();
        integer i;
        reset(4'd6);
        for (i = 0; i < SFDR_N; i = i + 1)
            issue(make_point(i[2:0], sfdr_fcw[i], sfdr_phase[i], 21'd64, 21'd16384));
        wait_idle();
    endtask

    // ------------------------------------------------------------------------
    // Ramp points
    // ------------------------------------------------------------------------
    // Settle and dwell of every residue modulo four, for R = 16 and 1024
    // At R = 1024 the first point settles for less than one ramp
    task automatic run_ramp();
        integer log2;
        for (log2 = 4; log2 <= 10; log2 = log2 + 6) begin
            reset(log2[3:0]);
            issue(make_point(3'd0, 48'h0E38_E38E_38E4, 16'h0000, 21'd64, 21'd256));
            issue(make_point(3'd1, 48'h2AAA_AAAA_AAAB, 16'h4000, 21'd1025, 21'd257));
            issue(make_point(3'd2, 48'h1111_2222_3333, 16'hFFFF, 21'd1026, 21'd258));
            issue(make_point(3'd3, 48'h5F5F_0000_0001, 16'h8000, 21'd1027, 21'd259));
            issue(make_point(3'd4, 48'h0000_0100_0000, 16'h2468, 21'd1029, 21'd1031));
            issue(make_point(3'd5, FCW_MAX, 16'h0001, 21'd1024, 21'd300));
            // Same point again after a different predecessor
            issue(make_point(3'd1, 48'h2AAA_AAAA_AAAB, 16'h4000, 21'd1025, 21'd257));
            wait_idle();
            issue(make_point(3'd1, 48'h2AAA_AAAA_AAAB, 16'h4000, 21'd1025, 21'd257));
            wait_idle();
        end
    endtask

    // ------------------------------------------------------------------------
    // Abort points
    // ------------------------------------------------------------------------
    // R = 64: ramp up in cycles 0-15, settle 130 ends in cycle 32, dwell
    // 1001 ends in sample 1130 (cycle 282, lane 2), ramp down to cycle 298
    task automatic run_abort();
        reset(4'd6);

        // Ramp up, before T0
        fork
            issue(make_point(3'd0, 48'h1C71_C71C_71C7, 16'h0000, 21'd130, 21'd1001));
            abort_after_start(3'd0, 5);
        join
        wait_idle();

        // Ramp up, first cycle
        fork
            issue(make_point(3'd6, 48'h1C71_C71C_71C7, 16'h0400, 21'd130, 21'd1001));
            abort_after_start(3'd6, 0);
        join
        wait_idle();

        // Ramp up, first cycle, next point waits for the start gap
        fork
            begin
                issue(make_point(3'd6, 48'h1C71_C71C_71C7, 16'h0400, 21'd130, 21'd1001));
                issue(make_point(3'd7, 48'h2C71_C71C_71C7, 16'h0800, 21'd130, 21'd1001));
            end
            abort_after_start(3'd6, 0);
        join
        wait_idle();

        // Settle
        fork
            issue(make_point(3'd1, 48'h2000_0000_0000, 16'h1000, 21'd130, 21'd1001));
            abort_after_start(3'd1, 25);
        join
        wait_idle();

        // Dwell, with another context's point pending
        fork
            begin
                issue(make_point(3'd2, 48'h3000_0000_0001, 16'h2000, 21'd130, 21'd1001));
                issue(make_point(3'd3, 48'h0800_0000_0000, 16'h3000, 21'd130, 21'd1001));
            end
            abort_after_start(3'd2, 200);
        join
        wait_idle();

        // Ramp down completes normally
        fork
            issue(make_point(3'd3, 48'h1234_5678_9ABC, 16'h5000, 21'd130, 21'd1001));
            abort_after_start(3'd3, 290);
        join
        wait_idle();

        // Dwell boundary: last dwell samples in lanes 0-1 of cycle 282
        fork
            issue(make_point(3'd4, 48'h1555_5555_5555, 16'h0000, 21'd130, 21'd1001));
            abort_after_start(3'd4, 281);
        join
        wait_idle();
        fork
            issue(make_point(3'd4, 48'h1555_5555_5555, 16'h0000, 21'd130, 21'd1001));
            abort_after_start(3'd4, 282);
        join
        wait_idle();

        // Dwell boundary on a cycle edge: last dwell sample in lane 3
        fork
            issue(make_point(3'd5, 48'h1555_5555_5555, 16'h0000, 21'd130, 21'd1002));
            abort_after_start(3'd5, 281);
        join
        wait_idle();
        fork
            issue(make_point(3'd5, 48'h1555_5555_5555, 16'h0000, 21'd130, 21'd1002));
            abort_after_start(3'd5, 282);
        join
        wait_idle();

        // Pending point withdrawn, playing point of another context untouched
        fork
            begin
                issue(make_point(3'd6, 48'h0AAA_0000_0000, 16'h0000, 21'd130, 21'd1001));
                issue(make_point(3'd7, 48'h0BBB_0000_0000, 16'h0000, 21'd130, 21'd1001));
                repeat (3) @(negedge clk);
                abort(3'd7);
            end
        join
        wait_idle();

        // Ramp down of a point while its context's next point is pending
        issue(make_point(3'd2, 48'h0CCC_0000_0000, 16'h0000, 21'd130, 21'd1001));
        issue(make_point(3'd2, 48'h0DDD_0000_0000, 16'h0000, 21'd130, 21'd1001));
        abort_valid = 1'b1;
        abort_ctx   = 3'd2;
        @(negedge clk);
        abort_valid = 1'b0;
        wait_idle();

        // Abort of a context with nothing in flight
        fork
            issue(make_point(3'd1, 48'h0EEE_0000_0000, 16'h0000, 21'd130, 21'd1001));
            abort_after_start(3'd5, 100);
        join
        wait_idle();
    endtask

    // ------------------------------------------------------------------------
    // Random traffic
    // ------------------------------------------------------------------------
    // Random points, offers and aborts. An offer is withdrawn in the cycle in
    // which its context is aborted, as the scheduler does. The reset at the
    // start lands in traffic unless the previous run ended idle, and a point
    // is offered in the first cycle after it.
    task automatic run_random(input integer cycles, input bit end_idle);
        integer           n;
        reg     [    2:0] ctx;
        reg     [   47:0] fcw;
        reg     [PTW-1:0] point;
        reg     [    2:0] log2_pick;
        reg               taken;
        reg     [   20:0] settle_min;
        log2_pick = $urandom % 7;
        reset(4'd4 + {1'b0, log2_pick});
        settle_min = 21'd1 << (4 + log2_pick);
        if (settle_min < 21'd64) settle_min = 21'd64;
        point               = make_point(3'd0, 48'h0123_4567_89AB, 16'h0000, settle_min, 21'd256);
        point[`TNX_PT_SLOT] = next_slot;
        point_data          = point;
        point_valid         = 1'b1;
        taken               = point_valid && point_ready;
        for (n = 0; n < cycles; n = n + 1) begin
            @(negedge clk);
            if (taken) begin
                point_valid = 1'b0;
                next_slot   = next_slot + 1'b1;
            end
            abort_valid = 1'b0;
            if ($urandom % 1000 < 4) begin
                abort_valid = 1'b1;
                abort_ctx   = $urandom % 4;
                if (point_valid && point_data[`TNX_PT_CTX] == abort_ctx) point_valid = 1'b0;
            end
            if (!point_valid && $urandom % 100 < 20) begin
                ctx = $urandom % 4;
                if (!(abort_valid && abort_ctx == ctx)) begin
                    fcw = {$urandom, $urandom} % FCW_MAX;
                    point = make_point(
                        ctx,
                        fcw,
                        $urandom,
                        settle_min + ($urandom % 300),
                        21'd256 + ($urandom % 500)
                    );
                    point[`TNX_PT_SLOT] = next_slot;
                    point_data = point;
                    point_valid = 1'b1;
                end
            end
            taken = point_valid && point_ready;
        end
        @(negedge clk);
        if (taken) next_slot = next_slot + 1'b1;
        point_valid = 1'b0;
        abort_valid = 1'b0;
        if (end_idle) wait_idle();
    endtask

    // ------------------------------------------------------------------------
    // Main
    // ------------------------------------------------------------------------
    initial begin
        if (!$value$plusargs("test=%s", test_name)) test_name = "ramp";
        if (!$value$plusargs("log=%s", log_path)) log_path = "build/dds/dds.log";
        log_fd = $fopen(log_path, "w");
        if (log_fd == 0) $fatal(1, "cannot open %s", log_path);
        $fwrite(log_fd, "T %s\n", test_name);

        repeat (3) @(negedge clk);
        case (test_name)
            "sfdr":  run_sfdr();
            "ramp":  run_ramp();
            "abort": run_abort();
            "random": begin
                repeat (3) run_random(50000, 1'b0);
                run_random(50000, 1'b1);
            end
            default: $fatal(1, "unknown test %s", test_name);
        endcase

        $fwrite(log_fd, "END %0d\n", cycle);
        $fclose(log_fd);
        $display("DONE %s %0d cycles", test_name, cycle);
        $finish;
    end

endmodule
