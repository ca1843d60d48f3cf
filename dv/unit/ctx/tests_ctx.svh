// ============================================================================
// tests_ctx.svh
// Directed and random tests of the context unit
// ============================================================================

// ----------------------------------------------------------------------------
// Registers, reset values and refusals
// ----------------------------------------------------------------------------
task automatic test_regs();
    desc_t       d;
    logic [1:0]  resp;
    logic [31:0] value;
    logic [15:0] setting[4];
    logic [31:0] field[4];
    logic [31:0] want[4];
    logic [31:0] data;
    logic [31:0] staging_mask[8];

    // Reset values
    rd_expect(`TNX_REG_ID, `TNX_ID_VALUE, `TNX_RESP_OKAY, "id");
    rd_expect(`TNX_REG_CTRL, 32'd0, `TNX_RESP_OKAY, "ctrl reset");
    rd_expect(`TNX_REG_STATUS, 32'(INSTANCE) << 4, `TNX_RESP_OKAY, "status reset");
    rd_expect(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp reset");
    rd_expect(`TNX_REG_LATENCY, 32'd0, `TNX_RESP_OKAY, "latency reset");
    rd_expect(`TNX_REG_GUARD_MIN, 32'd0, `TNX_RESP_OKAY, "guard min reset");
    rd_expect(`TNX_REG_GUARD_BINS, 32'd8, `TNX_RESP_OKAY, "guard bins reset");
    rd_expect(`TNX_REG_IRQ_STATUS, 32'd0, `TNX_RESP_OKAY, "irq status reset");
    rd_expect(`TNX_REG_IRQ_ENABLE, 32'd0, `TNX_RESP_OKAY, "irq enable reset");
    rd_expect(`TNX_REG_CAL_STATUS, 32'd0, `TNX_RESP_OKAY, "cal status reset");
    rd_expect(`TNX_REG_LIM_STATUS, 32'd0, `TNX_RESP_OKAY, "lim status reset");
    rd_expect(`TNX_REG_LIM_INUSE, 32'd0, `TNX_RESP_OKAY, "lim inuse reset");
    for (int c = 0; c < CN; c++) begin
        rd_expect(creg(c, `TNX_CR_RING_SIZE), 32'd4, `TNX_RESP_OKAY, "ring size reset");
        rd_expect(creg(c, `TNX_CR_STATUS), 32'd0, `TNX_RESP_OKAY, "ctx status reset");
        rd_expect(creg(c, `TNX_CR_WORST_MARGIN), 32'h0007_FFFF, `TNX_RESP_OKAY, "worst margin reset");
        rd_expect(creg(c, `TNX_CR_POINTS_DONE), 32'd0, `TNX_RESP_OKAY, "points done reset");
    end
    check(!enable && ramp_log2 == 4'd4 && lat == 10'd0 && guard_bins == 8'd8 && !irq, "setting outputs at reset");

    // Unmapped and read-only addresses
    rd_expect(16'h0030, 32'd0, `TNX_RESP_SLVERR, "unmapped global");
    rd_expect(16'h1800, 32'd0, `TNX_RESP_SLVERR, "context 8");
    rd_expect(16'h2000, 32'd0, `TNX_RESP_SLVERR, "above contexts");
    rd_expect(creg(3, 8'h50), 32'd0, `TNX_RESP_SLVERR, "unmapped context offset");
    wr(`TNX_REG_ID, 32'h1234, `TNX_RESP_SLVERR, "id is read-only");
    rd_expect(`TNX_REG_ID, `TNX_ID_VALUE, `TNX_RESP_OKAY, "id unchanged");
    wr(`TNX_REG_STATUS, 32'hFFFF, `TNX_RESP_SLVERR, "status is read-only");
    wr(`TNX_REG_CAL_STATUS, 32'hFFFF, `TNX_RESP_SLVERR, "cal status is read-only");
    wr(`TNX_REG_LIM_STATUS, 32'hFFFF, `TNX_RESP_SLVERR, "lim status is read-only");
    wr(`TNX_REG_LIM_INUSE, 32'hFFFF, `TNX_RESP_SLVERR, "lim inuse is read-only");
    wr(16'h0100, 32'h1, `TNX_RESP_SLVERR, "unmapped write");
    wr(creg(2, `TNX_CR_RING_HEAD), 32'h1, `TNX_RESP_SLVERR, "ring head is read-only");
    rd_expect(creg(2, `TNX_CR_CTRL), 32'd0, `TNX_RESP_OKAY, "ctx ctrl reads 0");
    rd_expect(`TNX_REG_CAL_CTRL, 32'd0, `TNX_RESP_OKAY, "cal ctrl reads 0");

    // Global settings
    wr(`TNX_REG_RAMP, 32'd3, `TNX_RESP_SLVERR, "ramp below range");
    wr(`TNX_REG_RAMP, 32'd11, `TNX_RESP_SLVERR, "ramp above range");
    rd_expect(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp unchanged");
    wr(`TNX_REG_RAMP, 32'd10, `TNX_RESP_OKAY, "ramp 10");
    check(ramp_log2 == 4'd10, "ramp output");
    busy = 1'b1;
    wr(`TNX_REG_LATENCY, 32'd77, `TNX_RESP_SLVERR, "latency while busy");
    wr(`TNX_REG_RAMP, 32'd5, `TNX_RESP_SLVERR, "ramp while busy");
    wr(`TNX_REG_GUARD_MIN, 32'd5, `TNX_RESP_SLVERR, "guard min while busy");
    wr(`TNX_REG_GUARD_BINS, 32'd5, `TNX_RESP_SLVERR, "guard bins while busy");
    wr(`TNX_REG_CTRL, 32'd1, `TNX_RESP_OKAY, "enable while busy");
    rd_expect(`TNX_REG_STATUS, (32'(INSTANCE) << 4) | 32'd1, `TNX_RESP_OKAY, "status busy");
    check(enable && lat == 10'd0 && ramp_log2 == 4'd10, "busy refusals leave settings");
    busy = 1'b0;
    wr(`TNX_REG_LATENCY, 32'd1023, `TNX_RESP_OKAY, "latency");
    wr(`TNX_REG_GUARD_MIN, 32'hCAFE_F00D, `TNX_RESP_OKAY, "guard min");
    wr(`TNX_REG_GUARD_BINS, 32'd17, `TNX_RESP_OKAY, "guard bins");
    check(lat == 10'd1023 && guard_min == 32'hCAFE_F00D && guard_bins == 8'd17, "setting outputs");
    rd_expect(`TNX_REG_LATENCY, 32'd1023, `TNX_RESP_OKAY, "latency readback");
    wr(`TNX_REG_CTRL, 32'd0, `TNX_RESP_OKAY, "disable");
    check(!enable, "enable cleared");

    // Interrupt enable and status
    wr(`TNX_REG_IRQ_ENABLE, 32'hFFFF_FFFF, `TNX_RESP_OKAY, "irq enable");
    rd_expect(`TNX_REG_IRQ_ENABLE, 32'h000F_FFFF, `TNX_RESP_OKAY, "irq enable readback");
    wr(`TNX_REG_IRQ_STATUS, 32'hFFFF_FFFF, `TNX_RESP_OKAY, "irq clear idle");
    check(!irq, "irq idle");

    // Ring registers
    wr(creg(5, `TNX_CR_RING_BASE_LO), 32'h1234_5678, `TNX_RESP_OKAY, "ring base lo");
    rd_expect(creg(5, `TNX_CR_RING_BASE_LO), 32'h1234_5640, `TNX_RESP_OKAY, "ring base lo readback");
    wr(creg(5, `TNX_CR_RING_BASE_HI), 32'hFFFF_FFAB, `TNX_RESP_OKAY, "ring base hi");
    rd_expect(creg(5, `TNX_CR_RING_BASE_HI), 32'h0000_00AB, `TNX_RESP_OKAY, "ring base hi readback");
    check(ring_base[5*AW+:AW] == 40'hAB_1234_5640, "ring base output");
    wr(creg(5, `TNX_CR_RING_SIZE), 32'd3, `TNX_RESP_SLVERR, "ring size 3");
    wr(creg(5, `TNX_CR_RING_SIZE), 32'd17, `TNX_RESP_SLVERR, "ring size 17");
    wr(creg(5, `TNX_CR_RING_SIZE), 32'd10, `TNX_RESP_OKAY, "ring size 10");
    check(ring_size_log2[5*5+:5] == 5'd10, "ring size output");
    wr(creg(5, `TNX_CR_RING_TAIL), 32'd1024, `TNX_RESP_SLVERR, "tail at size");
    wr(creg(5, `TNX_CR_RING_TAIL), 32'h0001_0400, `TNX_RESP_SLVERR, "tail field at size, reserved bit set");
    wr(creg(5, `TNX_CR_RING_TAIL), 32'hFFFF_0005, `TNX_RESP_OKAY, "tail with reserved bits set");
    check(ring_tail[5*16+:16] == 16'd5, "tail output ignores reserved bits");
    wr(creg(5, `TNX_CR_RING_TAIL), 32'd1023, `TNX_RESP_OKAY, "tail below size");
    check(ring_tail[5*16+:16] == 16'd1023, "tail output");
    check(ring_resets[5] == 3, $sformatf("ring reset pulses %0d, expected 3", ring_resets[5]));
    wr(creg(5, `TNX_CR_RING_SIZE), 32'd16, `TNX_RESP_OKAY, "ring size 16");
    rd_expect(creg(5, `TNX_CR_RING_TAIL), 32'd0, `TNX_RESP_OKAY, "tail reset by size write");
    wr(creg(5, `TNX_CR_RING_TAIL), 32'd65535, `TNX_RESP_OKAY, "tail 65535 at size 16");
    ctx_inflight[5] = 1'b1;
    wr(creg(5, `TNX_CR_RING_BASE_LO), 32'h40, `TNX_RESP_SLVERR, "base while in flight");
    wr(creg(5, `TNX_CR_RING_SIZE), 32'd5, `TNX_RESP_SLVERR, "size while in flight");
    wr(creg(5, `TNX_CR_RING_TAIL), 32'd7, `TNX_RESP_OKAY, "tail while in flight");
    ctx_inflight[5] = 1'b0;
    rd_expect(creg(5, `TNX_CR_RING_SIZE), 32'd16, `TNX_RESP_OKAY, "size unchanged");
    ring_head[5*16+:16] = 16'hBEEF;
    ring_halted[5] = 1'b1;
    rd_expect(creg(5, `TNX_CR_RING_HEAD), 32'h0000_BEEF, `TNX_RESP_OKAY, "ring head");
    rd_expect(creg(5, `TNX_CR_RING_TAIL), 32'd7, `TNX_RESP_OKAY, "ring tail beside a different head");
    rd_expect(creg(5, `TNX_CR_STATUS), 32'h10, `TNX_RESP_OKAY, "halted status");
    ring_halted[5] = 1'b0;

    // Staging words read back
    staging_mask = '{32'h0F0F_7F1F, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF,
                     32'hFFFF_FFFF, 32'h0000_FFFF, 32'h001F_FFFF, 32'h001F_FFFF};
    for (int w = 0; w < 7; w++) wr(creg(6, 8'(4 * w)), 32'hA000_0000 + 32'(w), `TNX_RESP_OKAY, "staging");
    // Reserved bits of the staging words read 0
    for (int w = 0; w < 7; w++)
        rd_expect(creg(6, 8'(4 * w)), (32'hA000_0000 + 32'(w)) & staging_mask[w], `TNX_RESP_OKAY, "staging readback");

    // Abort of an idle context
    wr(creg(6, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "idle abort");
    check(aborts[6] == 1, "idle abort pulse");
    wr(creg(6, `TNX_CR_CTRL), 32'd0, `TNX_RESP_OKAY, "ctrl without abort");
    check(aborts[6] == 1, "no pulse without abort bit");

    // Global settings written around a take, busy from the next cycle
    setting   = '{`TNX_REG_LATENCY, `TNX_REG_GUARD_MIN, `TNX_REG_GUARD_BINS, `TNX_REG_RAMP};
    field     = '{32'h0000_03FF, 32'hFFFF_FFFF, 32'h0000_00FF, 32'h0000_000F};
    want      = '{32'd1023, 32'hCAFE_F00D, 32'd17, {28'd0, ramp_log2}};
    take_enable = 1'b0;
    busy_follow = 1'b1;
    busy_cycles = 8;
    d = linear_desc(0, 0, 48'd5000, 48'd9000, 200, 256, 2048);
    submit_linear(0, d);
    settings_race = 1'b1;
    for (int k = 0; k < 168; k++) begin
        int n;
        n = k % 4;
        while (!head_valid[0] || busy_left > 0 || busy) @(negedge clk);
        // R from 16 to 1,024, all below the queued settle of 2,048
        value = (n == 3) ? 32'(4 + $urandom_range(6)) : $urandom & field[n];
        fork
            axi_write(setting[n], value, resp);
            begin
                repeat ((k / 4) % 14) @(negedge clk);
                take_once = 0;
            end
        join
        check(resp == `TNX_RESP_OKAY || resp == `TNX_RESP_SLVERR, "setting write response");
        if (resp == `TNX_RESP_OKAY) want[n] = value;
        check(lat == want[0][9:0] && guard_min == want[1] && guard_bins == want[2][7:0]
              && ramp_log2 == want[3][3:0],
              $sformatf("settings %h %h %h %h after write %0d", lat, guard_min, guard_bins, ramp_log2, k));
    end
    settings_race = 1'b0;
    check(settings_hits > 0, "no take met a setting write in its cycle");
    take_enable = 1'b1;
    drain(100000);
    busy_follow = 1'b0;
    busy = 1'b0;
endtask

// ----------------------------------------------------------------------------
// Descriptor checks in their order
// ----------------------------------------------------------------------------
task automatic test_checks();
    desc_t       base;
    desc_t       d;
    logic [1:0]  resp;
    int          c;
    int          q;
    bit          r;

    c = 1;
    take_enable = 1'b0;
    base = linear_desc(c, 0, 48'h1000, 48'h2000, 10, 256, 64);

    d = base; d[0][1:0] = 2'd2;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "kind 2"); expect_code(c, 2, "kind 2");
    d = base; d[0][1:0] = 2'd3; d[0][27:24] = 0;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "kind 3"); expect_code(c, 2, "kind before weight");
    d = base; d[0][4:2] = 3'd5;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "std 5"); expect_code(c, 3, "std 5");
    d = base; d[1][31:16] = 0;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "points 0"); expect_code(c, 4, "points 0");
    d = base; d[6] = 255;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "dwell 255"); expect_code(c, 5, "dwell 255");
    d = base; d[6] = 1048577;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "dwell max+1"); expect_code(c, 5, "dwell max+1");
    d = base; d[7] = 63;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "settle 63"); expect_code(c, 6, "settle 63");
    d = base; d[7] = 1048577;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "settle max+1"); expect_code(c, 6, "settle max+1");
    wr(`TNX_REG_RAMP, 32'd8, `TNX_RESP_OKAY, "ramp 256");
    d = base; d[7] = 255;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "settle below ramp"); expect_code(c, 6, "settle below ramp");
    wr(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp 16");
    d = base; d[0][27:24] = 0;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "weight 0"); expect_code(c, 7, "weight 0");
    d = base; d[2] = FCW_MAX[31:0] + 1; d[3][15:0] = FCW_MAX[47:32];
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "f_start high"); expect_code(c, 8, "f_start high");
    d = base; d[4] = 32'hFFFF_FFFF; d[5][15:0] = 16'hFFFF;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "f_stop high"); expect_code(c, 8, "f_stop high");
    d = base; d[0][12] = 1'b1; d[2] = 32'h0000_1008;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "list unaligned"); expect_code(c, 9, "list unaligned");
    d = base; d[0][11:8] = 4'b0001;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "RL mask"); expect_code(c, 10, "RL mask");
    d = base; d[0][11:8] = 4'b0110;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "RL two pairs"); expect_code(c, 10, "RL two pairs");
    d = base; d[0][1:0] = 2'd1; d[0][11:8] = 4'b0000;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "NEXT empty"); expect_code(c, 10, "NEXT empty");
    d = base; d[0][1:0] = 2'd1; d[0][11:8] = 4'b0101;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "NEXT own"); expect_code(c, 10, "NEXT own");
    d = base; d[0][14] = 1'b1; d[0][19:16] = 4'd9;
    submit(c, d, resp); check(resp == `TNX_RESP_SLVERR, "line invalid"); expect_code(c, 11, "line invalid");

    queue_status(c, q, r);
    check(q == 0 && !r, "rejected submits queued nothing");

    // Accepted submits keep the last code
    for (int i = 0; i < 5; i++) begin
        d = linear_desc(c, $urandom_range(0, 1), random_fcw(), random_fcw(), random_points(), 256, 64);
        submit_linear(c, d);
    end
    expect_code(c, 11, "accepted submit keeps code");
    queue_status(c, q, r);
    check(q == 4 && r, $sformatf("four queued and one running, got %0d/%0d", q, r));
    d = linear_desc(c, 0, 48'd5, 48'd6, 2, 300, 100);
    submit(c, d, resp);
    check(resp == `TNX_RESP_SLVERR, "queue full");
    expect_code(c, 1, "queue full");
    d[0][1:0] = 2'd3;
    submit(c, d, resp);
    expect_code(c, 1, "queue full before kind");
    wr(creg(c, `TNX_CR_STATUS), 32'd0, `TNX_RESP_OKAY, "status write clears code");
    expect_code(c, 0, "cleared code");

    // Staging survives a submit
    rd_expect(creg(c, `TNX_CR_DESC0 + 8'd4), d[1], `TNX_RESP_OKAY, "staging after submit");

    take_enable = 1'b1;
    drain(200000);
endtask

// ----------------------------------------------------------------------------
// Linear sweeps on every context with random selection
// ----------------------------------------------------------------------------
// Queue room for one more descriptor
task automatic wait_room(input int c);
    int q;
    bit r;
    queue_status(c, q, r);
    while (q == 4) begin
        repeat (50) @(negedge clk);
        queue_status(c, q, r);
    end
endtask

task automatic test_linear();
    desc_t d;
    int    total;
    total = 0;
    take_pct = 40;
    for (int n = 0; n < 160; n++) begin
        int c;
        int q;
        bit r;
        c = $urandom_range(0, CN - 1);
        queue_status(c, q, r);
        if (q == 4) begin
            repeat (50) @(negedge clk);
            continue;
        end
        d = linear_desc(c, $urandom_range(0, 1), random_fcw(), random_fcw(), random_points(),
                        $urandom_range(256, 1048576), $urandom_range(64, 1048576));
        submit_linear(c, d);
        total++;
        if ($urandom_range(0, 9) == 0) take_pct = $urandom_range(5, 100);
    end

    // Long sweeps with a remainder that wraps often
    for (int c = 0; c < 3; c++) begin
        d = linear_desc(c, 0, 48'h7000_0000_0001 - 48'(c), 48'h0000_0000_0003, 4099, 256, 64);
        wait_room(c);
        submit_linear(c, d);
    end
    d = linear_desc(3, 1, 48'd0, FCW_MAX, 65535, 256, 64);
    d[1][31:16] = 16'd700;
    wait_room(3);
    submit_linear(3, d);
    take_pct = 100;
    drain(400000);
    $display("linear sweeps %0d, points taken %0d", total + 4, taken.sum());
endtask

// ----------------------------------------------------------------------------
// List sweeps, bad entries and read errors
// ----------------------------------------------------------------------------
task automatic submit_list(input int c, input int points, input int bad_index, input int read_error_index);
    desc_t         d;
    logic [AW-1:0] base;
    logic [1:0]    resp;
    int            code;
    base = {8'($urandom_range(0, 255)), 28'($urandom), 4'h0};
    for (int i = 0; i < points + 1; i++) begin
        logic [47:0] f;
        f = random_fcw();
        list_mem[base + AW'(8 * i)] = {16'($urandom), f};
    end
    if (bad_index >= 0) list_mem[base + AW'(8 * bad_index)] = {16'h0, FCW_MAX + 48'd1 + 48'($urandom_range(0, 5000))};
    if (read_error_index >= 0) begin
        logic [AW-1:0] a;
        a = base + AW'(8 * read_error_index);
        list_bad_beat[{a[AW-1:4], 4'h0}] = 1'b1;
    end
    d = linear_desc(c, $urandom_range(0, 1), 48'd0, 48'd0, points, 256, 64);
    d[0][12] = 1'b1;
    d[2] = base[31:0];
    d[3] = {24'($urandom), base[AW-1:32]};
    d[4] = $urandom;
    d[5] = $urandom;
    submit(c, d, resp);
    check(resp == `TNX_RESP_OKAY, $sformatf("ctx %0d: list submit refused", c));
    model_list(c, d, code);
endtask

task automatic test_list();
    logic [31:0] irq_status;
    int          q;
    bit          r;

    // Clean sweeps on four contexts with odd and even lengths
    take_pct = 30;
    for (int n = 0; n < 24; n++) begin
        int c;
        c = n % 4;
        queue_status(c, q, r);
        while (q == 4) begin
            repeat (100) @(negedge clk);
            queue_status(c, q, r);
        end
        submit_list(c, $urandom_range(1, 40), -1, -1);
    end
    drain(400000);
    rd(`TNX_REG_IRQ_STATUS, irq_status);
    check(irq_status[15:8] == 8'd0, "no list errors on clean lists");

    // A bad entry ends the sweep where it would become the head point
    take_enable = 1'b0;
    submit_list(4, 10, 6, -1);
    submit_list(4, 5, -1, -1);
    submit_list(5, 9, 0, -1);
    submit_list(5, 3, -1, -1);
    submit_list(6, 12, -1, 7);
    submit_list(6, 4, -1, -1);
    submit_list(7, 7, -1, 0);
    submit_list(7, 30, 29, -1);
    repeat (2000) @(negedge clk);
    rd(`TNX_REG_IRQ_STATUS, irq_status);
    check(irq_status[15:8] == 8'hA0, $sformatf("only the first-entry errors are raised before points are taken, irq %h", irq_status));
    take_enable = 1'b1;
    drain(400000);
    rd(`TNX_REG_IRQ_STATUS, irq_status);
    check(irq_status[15:8] == 8'hF0, $sformatf("list errors raised, irq %h", irq_status));
    expect_code(4, `TNX_ERR_LIST_ENTRY, "bad entry");
    expect_code(5, `TNX_ERR_LIST_ENTRY, "bad first entry");
    expect_code(6, `TNX_ERR_LIST_READ, "read error");
    expect_code(7, `TNX_ERR_LIST_ENTRY, "bad last entry");

    // Beats still on their way at a bad entry belong to the ended sweep, and
    // the list sweep queued behind it starts a few cycles later
    list_latency_max = 90;
    take_pct = 100;
    for (int n = 0; n < 8; n++) begin
        int c;
        c = n % 4;
        queue_status(c, q, r);
        while (q > 2) begin
            repeat (100) @(negedge clk);
            queue_status(c, q, r);
        end
        submit_list(c, 16, $urandom_range(3, 9), -1);
        submit_list(c, $urandom_range(2, 9), -1, -1);
    end
    drain(400000);
    list_latency_max = 20;
    for (int c = 0; c < 4; c++) expect_code(c, `TNX_ERR_LIST_ENTRY, "bad entry with late beats");
    $display("list requests %0d, points taken %0d", list_requests, taken.sum());
endtask

// ----------------------------------------------------------------------------
// Abort discards only its own context
// ----------------------------------------------------------------------------
task automatic test_abort();
    desc_t d;
    int    q;
    bit    r;

    take_pct = 20;
    for (int c = 0; c < CN; c++) begin
        d = linear_desc(c, 0, random_fcw(), random_fcw(), 300, 256, 64);
        submit_linear(c, d);
    end
    for (int i = 0; i < 3; i++) begin
        d = linear_desc(3, 1, random_fcw(), random_fcw(), random_points(), 256, 64);
        submit_linear(3, d);
    end
    repeat (300) @(negedge clk);
    check(taken[3] > 0, "context 3 ran before the abort");
    wr(creg(3, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort 3");
    check(aborts[3] == 1, "abort pulse for 3");
    queue_status(3, q, r);
    check(q == 0 && !r, "abort emptied the queue");
    d = linear_desc(3, 0, random_fcw(), random_fcw(), 20, 256, 64);
    submit_linear(3, d);

    // Abort right after a submit, while the sweep is being prepared
    d = linear_desc(2, 0, 48'd100, 48'd900, 50, 256, 64);
    wr(creg(2, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort 2");
    submit_linear(2, d);
    wr(creg(2, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort 2 in preparation");
    d = linear_desc(2, 0, 48'd7, 48'd3, 5, 256, 64);
    submit_linear(2, d);

    // Abort a list sweep with beats still on their way
    list_latency_max = 200;
    submit_list(6, 40, -1, -1);
    repeat (150) @(negedge clk);
    wr(creg(6, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort list 6");
    submit_list(6, 17, -1, -1);
    submit_list(6, 3, -1, -1);

    // Random aborts
    for (int n = 0; n < 40; n++) begin
        int c;
        c = $urandom_range(0, CN - 1);
        if ($urandom_range(0, 2) == 0) begin
            wr(creg(c, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "random abort");
        end else begin
            queue_status(c, q, r);
            if (q < 4) begin
                if ($urandom_range(0, 1) == 0) begin
                    d = linear_desc(c, 0, random_fcw(), random_fcw(), random_points(), 256, 64);
                    submit_linear(c, d);
                end else begin
                    submit_list(c, $urandom_range(1, 20), -1, -1);
                end
            end
        end
        repeat ($urandom_range(0, 200)) @(negedge clk);
    end
    take_pct = 100;
    drain(400000);
    list_latency_max = 20;
endtask

// ----------------------------------------------------------------------------
// Calibration load, reciprocal and bank binding
// ----------------------------------------------------------------------------
task automatic cal_program(input logic [47:0] f0, input logic [47:0] step, input int points,
                           input logic [AW-1:0] addr);
    wr(`TNX_REG_CAL_ADDR_LO, addr[31:0], `TNX_RESP_OKAY, "cal addr lo");
    wr(`TNX_REG_CAL_ADDR_HI, 32'(addr[AW-1:32]), `TNX_RESP_OKAY, "cal addr hi");
    wr(`TNX_REG_CAL_F0_LO, f0[31:0], `TNX_RESP_OKAY, "cal f0 lo");
    wr(`TNX_REG_CAL_F0_HI, 32'(f0[47:32]), `TNX_RESP_OKAY, "cal f0 hi");
    wr(`TNX_REG_CAL_STEP_LO, step[31:0], `TNX_RESP_OKAY, "cal step lo");
    wr(`TNX_REG_CAL_STEP_HI, 32'(step[47:32]), `TNX_RESP_OKAY, "cal step hi");
    wr(`TNX_REG_CAL_POINTS, 32'(points), `TNX_RESP_OKAY, "cal points");
endtask

// Starts a load and checks what reaches the vector unit
task automatic cal_load(input logic [47:0] f0, input logic [47:0] step, input int points,
                        input bit fail);
    logic [AW-1:0]  addr;
    logic [127:0]   numerator;
    logic [31:0]    want_mant;
    int             bits;
    int             n;
    bit             bank;
    logic [31:0]    status;

    addr = {8'($urandom), 28'($urandom), 4'h0};
    cal_program(f0, step, points, addr);
    bank = !model_active_bank;
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_OKAY, "cal load");
    model_bank_valid[bank] = 1'b0;
    rd(`TNX_REG_CAL_STATUS, status);
    check(status[3] == 1'b1 || cal_load_start, "load running");
    wr(`TNX_REG_CAL_CTRL, 32'd2, `TNX_RESP_SLVERR, "swap during load");
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_SLVERR, "load during load");
    n = 0;
    while (!cal_load_start && n < 1000) begin
        @(posedge clk);
        n++;
    end
    check(cal_load_start, "load start pulse");
    bits = 0;
    for (int b = 0; b < 48; b++) if (step[b]) bits = b + 1;
    numerator = (128'd1 << (bits + 31)) - 128'd1;
    want_mant = 32'(numerator / 128'(step));
    @(negedge clk);
    check(cal_load_bank == bank, "load bank is the inactive one");
    check(cal_load_addr == addr, $sformatf("load address %h, want %h", cal_load_addr, addr));
    check(cal_load_points == 11'(points), "load points");
    check(cal_recip_mant[bank*32+:32] == want_mant && cal_recip_shift[bank*6+:6] == 6'(bits),
          $sformatf("step %h: mantissa %h shift %0d, want %h %0d", step, cal_recip_mant[bank*32+:32],
                    cal_recip_shift[bank*6+:6], want_mant, bits));
    check(want_mant[31], "model mantissa is normalized");
    check(cal_f0[bank*48+:48] == f0 && cal_points[bank*11+:11] == 11'(points), "bank f0 and points");
    repeat ($urandom_range(1, 30)) @(negedge clk);
    if (fail) cal_load_err = 1'b1;
    else cal_load_done = 1'b1;
    @(negedge clk);
    cal_load_done = 1'b0;
    cal_load_err  = 1'b0;
    if (!fail) model_bank_valid[bank] = 1'b1;
    rd(`TNX_REG_CAL_STATUS, status);
    check(status[3:0] == {1'b0, model_bank_valid, model_active_bank},
          $sformatf("cal status %h after load", status));
endtask

task automatic test_cal();
    desc_t       d;
    logic [31:0] data;
    logic [47:0] step;

    wr(`TNX_REG_IRQ_ENABLE, 32'h3_0000, `TNX_RESP_OKAY, "irq enable cal");

    // Refused loads
    cal_program(48'd0, 48'd0, 100, 40'h10);
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_SLVERR, "zero step");
    cal_program(48'd0, 48'd5, 1, 40'h10);
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_SLVERR, "one point");
    cal_program(48'd0, 48'd5, 1025, 40'h10);
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_SLVERR, "1025 points");
    wr(`TNX_REG_CAL_CTRL, 32'd3, `TNX_RESP_SLVERR, "load and swap");
    rd_expect(`TNX_REG_CAL_STATUS, 32'd0, `TNX_RESP_OKAY, "refusals changed nothing");

    // Reciprocal over many step lengths
    for (int i = 0; i < 48; i++) begin
        step = ({16'($urandom), 32'($urandom)} >> (47 - i)) | (48'd1 << i);
        cal_load(48'($urandom), step, $urandom_range(2, 1024), 1'b0);
    end
    cal_load(48'h1234, 48'd1, 2, 1'b0);
    cal_load(48'h1234, 48'hFFFF_FFFF_FFFF, 1024, 1'b0);
    cal_load(48'h1234, 48'h8000_0000_0000, 1024, 1'b0);

    // The 1024-point grid from 1 to 800 MHz
    step = 48'((((64'd1 << 48) / 64'd1800) * 64'd799) / 64'd1023);
    cal_load(48'((64'd1 << 48) / 64'd1800), step, 1024, 1'b0);
    rd(`TNX_REG_IRQ_STATUS, data);
    check(data[16] && irq, "cal done interrupt");
    wr(`TNX_REG_IRQ_STATUS, 32'h1_0000, `TNX_RESP_OKAY, "clear cal done");
    check(!irq, "irq cleared");

    // Swap, then a failed load into the other bank
    wr(`TNX_REG_CAL_CTRL, 32'd2, `TNX_RESP_OKAY, "swap");
    model_active_bank = !model_active_bank;
    cal_load(48'd0, 48'd999, 16, 1'b1);
    rd(`TNX_REG_IRQ_STATUS, data);
    check(data[17], "cal error interrupt");

    // A sweep binds to the active bank when it starts. The claim copies the
    // head bundle, then a swap and a load of the other bank come before the take.
    cal_program(48'd0, 48'd77, 8, 40'h100);
    take_enable = 1'b0;
    d = linear_desc(0, 0, 48'd1000, 48'd2000, 50, 256, 64);
    submit_linear(0, d);
    repeat (200) @(negedge clk);
    check(head_valid[0], "head point waits for its claim");
    take_pct     = 100;
    take_hold    = 8'hFE;
    claim_cycles = 400;
    take_enable  = 1'b1;
    repeat (3) @(negedge clk);
    check(claim_ctx == 0, "claim copied the head point");
    wr(`TNX_REG_CAL_CTRL, 32'd2, `TNX_RESP_OKAY, "swap after the sweep start");
    model_active_bank = !model_active_bank;
    rd(`TNX_REG_CAL_STATUS, data);
    check(data[4+int'(!model_active_bank)], $sformatf("started sweep holds its bank, cal status %h", data));
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_SLVERR, "load into the bank of a started sweep");
    check(claim_ctx == 0, "swap and load came before the take");
    for (int n = 0; n < 1000 && claim_ctx >= 0; n++) @(negedge clk);
    claim_cycles = 0;
    repeat (60) @(negedge clk);
    take_enable = 1'b0;
    repeat (5) @(negedge clk);
    check(taken[0] > 1, "points after the claimed one");
    rd(`TNX_REG_CAL_STATUS, data);
    check(data[4+int'(!model_active_bank)], $sformatf("bank in use while bound, cal status %h", data));
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_SLVERR, "load into a bound bank");
    wr(creg(0, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort releases the bank");
    repeat (5) @(negedge clk);
    bank_busy[!model_active_bank] = 1'b1;
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_SLVERR, "load into a busy bank");
    bank_busy = 2'b00;
    take_hold = 8'h00;
    take_enable = 1'b1;
    cal_load(48'd0, 48'd77, 8, 1'b0);

    // A swap between sweeps while another context runs
    d = linear_desc(1, 0, 48'd10, 48'd20, 200, 256, 64);
    submit_linear(1, d);
    d = linear_desc(2, 0, 48'd30, 48'd40, 3, 256, 64);
    submit_linear(2, d);
    drain(100000);
    wr(`TNX_REG_CAL_CTRL, 32'd2, `TNX_RESP_OKAY, "swap between sweeps");
    model_active_bank = !model_active_bank;
    d = linear_desc(2, 0, 48'd30, 48'd40, 3, 256, 64);
    submit_linear(2, d);
    drain(100000);

    start_delay();
endtask

// ----------------------------------------------------------------------------
// Start of a sweep submitted to an idle context
// ----------------------------------------------------------------------------
// Contexts 1 to 7 wait for their starts ahead of context 0 in round-robin
// order, and a calibration load is accepted whenever the last one has
// finished, so the shared divider computes a reciprocal between the starts.
// Context 0 must still start within 930 cycles of its submit's response.
localparam int START_BOUND = 930;

task automatic start_delay();
    desc_t      d[CN];
    logic [1:0] resp;
    longint     response_cycle;
    longint     load_cycle;
    int         cal_starts;
    int         loads;
    int         ahead;
    bit         timing;
    bit         watching;

    take_enable = 1'b0;
    axi_gap     = 0;
    cal_program(48'd0, 48'd1000, 2, 40'h200);

    // A start of context 0 leaves the round robin just past it
    d[0] = linear_desc(0, 0, 48'd100, 48'd900, 5, 256, 64);
    submit(0, d[0], resp);
    check(resp == `TNX_RESP_OKAY, "first submit to context 0");
    wait_started(0, 0);
    wr(creg(0, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort context 0");

    // Staging words first, so that every submit below is a single write
    for (int c = 0; c < CN; c++) begin
        d[c] = linear_desc(c, 0, 48'd1000 * (c + 1), 48'd1000 * (c + 1) + 48'd700, 9, 256, 64);
        for (int w = 0; w < 7; w++) wr(creg(c, 8'(4 * w)), d[c][w], `TNX_RESP_OKAY, "staging");
    end

    // Load starts, the submit response and the start of context 0
    response_cycle = -1;
    load_cycle     = -1;
    cal_starts     = 0;
    ahead          = 0;
    timing         = 1'b0;
    watching       = 1'b1;
    fork
        begin
            bit bvalid_last;
            bvalid_last = 1'b1;
            while (watching) begin
                @(posedge clk);
                if (cal_load_start) cal_starts++;
                if (timing && (response_cycle < 0) && bvalid && !bvalid_last) response_cycle = cycle;
                if ((response_cycle >= 0) && (load_cycle < 0) && dut.pop != '0) begin
                    if (dut.pop[0]) load_cycle = cycle;
                    ahead += $countones(dut.pop[CN-1:1]);
                end
                bvalid_last = bvalid;
            end
        end
    join_none

    // A reciprocal holds the divider while contexts 1 to 7 submit
    wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_OKAY, "calibration load");
    loads = 1;
    for (int c = 1; c < CN; c++) begin
        axi_write(creg(c, `TNX_CR_DESC7), d[c][7], resp);
        check(resp == `TNX_RESP_OKAY, $sformatf("submit to context %0d", c));
    end
    timing = 1'b1;
    axi_write(creg(0, `TNX_CR_DESC7), d[0][7], resp);
    check(resp == `TNX_RESP_OKAY, "submit to the idle context 0");

    // One load after another until context 0 has started
    for (int n = 0; (n < 20000) && (load_cycle < 0); n++) begin
        @(negedge clk);
        if (cal_starts == loads) begin
            cal_load_done = 1'b1;
            @(negedge clk);
            cal_load_done = 1'b0;
            model_bank_valid[!model_active_bank] = 1'b1;
            if (load_cycle < 0) begin
                wr(`TNX_REG_CAL_CTRL, 32'd1, `TNX_RESP_OKAY, "calibration load between starts");
                loads++;
            end
        end
    end
    check(load_cycle >= 0, "context 0 never started");
    check((load_cycle > response_cycle) && (load_cycle - response_cycle <= START_BOUND),
          $sformatf("context 0 started %0d cycles after its submit response, bound %0d",
                    load_cycle - response_cycle, START_BOUND));
    $display("start %0d cycles after the submit response (bound %0d), %0d starts ahead, %0d calibration loads",
             load_cycle - response_cycle, START_BOUND, ahead, loads);

    // Finish the last load and idle every context
    for (int n = 0; (n < 2000) && (cal_starts < loads); n++) @(negedge clk);
    check(cal_starts == loads, "last calibration load never started");
    cal_load_done = 1'b1;
    @(negedge clk);
    cal_load_done = 1'b0;
    watching = 1'b0;
    for (int c = 0; c < CN; c++) wr(creg(c, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort");
    axi_gap     = 3;
    take_enable = 1'b1;
    repeat (20) @(negedge clk);
    for (int c = 0; c < CN; c++) begin
        int q;
        bit r;
        queue_status(c, q, r);
        check(q == 0 && !r, $sformatf("ctx %0d: busy after the aborts (queued %0d running %0d)", c, q, r));
    end
endtask

// ----------------------------------------------------------------------------
// Limit line loads and lines in use
// ----------------------------------------------------------------------------
task automatic test_limit();
    desc_t       d;
    logic [1:0]  resp;
    logic [31:0] data;

    wr(`TNX_REG_LIM_ADDR_LO, 32'h0000_1230, `TNX_RESP_OKAY, "lim addr lo");
    wr(`TNX_REG_LIM_ADDR_HI, 32'h0000_0042, `TNX_RESP_OKAY, "lim addr hi");
    wr(`TNX_REG_LIM_CTRL, 32'h103, `TNX_RESP_OKAY, "load line 3");
    @(negedge clk);
    check(lim_starts == 1 && lim_start_line == 4'd3 && lim_start_addr == 40'h42_0000_1230, "limit load start");
    rd_expect(`TNX_REG_LIM_STATUS, 32'h1_0000, `TNX_RESP_OKAY, "limit load running");
    rd_expect(`TNX_REG_STATUS, (32'(INSTANCE) << 4) | 32'd4, `TNX_RESP_OKAY, "status limit running");
    wr(`TNX_REG_LIM_CTRL, 32'h104, `TNX_RESP_SLVERR, "second load");
    d = linear_desc(4, 0, 48'd1, 48'd2, 5, 256, 64);
    d[0][14] = 1'b1; d[0][19:16] = 4'd3;
    submit(4, d, resp);
    check(resp == `TNX_RESP_SLVERR, "submit on a loading line");
    expect_code(4, 11, "submit on a loading line");
    @(negedge clk);
    lim_load_done = 1'b1;
    @(negedge clk);
    lim_load_done = 1'b0;
    rd_expect(`TNX_REG_LIM_STATUS, 32'h0_0008, `TNX_RESP_OKAY, "line 3 valid");
    rd(`TNX_REG_IRQ_STATUS, data);
    check(data[18], "limit done interrupt");

    // A queued descriptor holds its line
    take_enable = 1'b0;
    submit_linear(4, d);
    submit_linear(4, d);
    repeat (5) @(negedge clk);
    rd_expect(`TNX_REG_LIM_INUSE, 32'h0008, `TNX_RESP_OKAY, "line 3 in use");
    wr(`TNX_REG_LIM_CTRL, 32'h103, `TNX_RESP_SLVERR, "load of a line in use");
    wr(`TNX_REG_LIM_CTRL, 32'h003, `TNX_RESP_OKAY, "ctrl without load");
    wr(`TNX_REG_LIM_CTRL, 32'h104, `TNX_RESP_OKAY, "load line 4");
    @(negedge clk);
    lim_load_err = 1'b1;
    @(negedge clk);
    lim_load_err = 1'b0;
    rd_expect(`TNX_REG_LIM_STATUS, 32'h2_0008, `TNX_RESP_OKAY, "line 4 failed");
    rd(`TNX_REG_IRQ_STATUS, data);
    check(data[19], "limit error interrupt");
    take_enable = 1'b1;
    drain(100000);
    rd_expect(`TNX_REG_LIM_INUSE, 32'h0000, `TNX_RESP_OKAY, "line released");
    line_busy[5] = 1'b1;
    repeat (3) @(negedge clk);
    rd_expect(`TNX_REG_LIM_INUSE, 32'h0020, `TNX_RESP_OKAY, "line busy in pipeline");
    wr(`TNX_REG_LIM_CTRL, 32'h105, `TNX_RESP_SLVERR, "load of a busy line");
    line_busy = '0;
    repeat (3) @(negedge clk);
    wr(`TNX_REG_LIM_CTRL, 32'h103, `TNX_RESP_OKAY, "reload line 3");
    @(negedge clk);
    lim_load_done = 1'b1;
    @(negedge clk);
    lim_load_done = 1'b0;
    rd_expect(`TNX_REG_LIM_STATUS, 32'h0_0008, `TNX_RESP_OKAY, "line 3 valid again");
endtask

// ----------------------------------------------------------------------------
// Counters, interrupts and record write errors
// ----------------------------------------------------------------------------
task automatic test_counters();
    int          defer_model[CN];
    int          ovf_model[CN];
    int          done_model[CN];
    int          margin_model[CN];
    logic [31:0] data;
    desc_t       d;
    int          q;
    bit          r;

    for (int c = 0; c < CN; c++) begin
        defer_model[c]  = 0;
        ovf_model[c]    = 0;
        done_model[c]   = 0;
        margin_model[c] = 32'h7FFFF;
    end
    wr(`TNX_REG_IRQ_ENABLE, 32'h000F_FFFF, `TNX_RESP_OKAY, "irq enable");

    // Random event traffic
    for (int i = 0; i < 3000; i++) begin
        @(negedge clk);
        defer_inc    = '0;
        ovf_inc      = '0;
        rec_valid    = 1'b0;
        margin_valid = 1'b0;
        if ($urandom_range(0, 3) == 0) defer_inc = CN'($urandom) & CN'($urandom);
        if ($urandom_range(0, 5) == 0) ovf_inc = CN'($urandom) & CN'($urandom) & CN'($urandom);
        if ($urandom_range(0, 2) == 0) begin
            rec_valid = 1'b1;
            rec_ctx   = 3'($urandom);
            rec_err   = 1'b0;
            rec_last  = 1'b0;
            rec_irq   = 1'b0;
            done_model[rec_ctx]++;
        end
        if ($urandom_range(0, 2) == 0) begin
            int v;
            margin_valid = 1'b1;
            margin_ctx   = 3'($urandom);
            v            = $urandom_range(0, 1 << 20) - (1 << 19);
            margin_value = 20'(v);
            if (v < margin_model[margin_ctx]) margin_model[margin_ctx] = v;
        end
        for (int c = 0; c < CN; c++) begin
            defer_model[c] += defer_inc[c];
            ovf_model[c]   += ovf_inc[c];
        end
        // Pulses are spaced so that each counter gets one event per cycle at most
        if (i % 4 == 3) begin
            @(negedge clk);
            defer_inc = '0;
            ovf_inc   = '0;
            rec_valid = 1'b0;
            margin_valid = 1'b0;
        end
    end
    @(negedge clk);
    defer_inc    = '0;
    ovf_inc      = '0;
    rec_valid    = 1'b0;
    margin_valid = 1'b0;
    repeat (40) @(negedge clk);
    for (int c = 0; c < CN; c++) begin
        rd_expect(creg(c, `TNX_CR_DEFERRALS), 32'(defer_model[c]), `TNX_RESP_OKAY, "deferrals");
        rd_expect(creg(c, `TNX_CR_OVERFLOWS), 32'(ovf_model[c]), `TNX_RESP_OKAY, "overflows");
        rd_expect(creg(c, `TNX_CR_POINTS_DONE), 32'(done_model[c]), `TNX_RESP_OKAY, "points done");
        rd_expect(creg(c, `TNX_CR_WORST_MARGIN), 32'(margin_model[c]), `TNX_RESP_OKAY, "worst margin");
    end

    // Clear on write
    for (int c = 0; c < CN; c++) begin
        wr(creg(c, `TNX_CR_DEFERRALS), 32'd5, `TNX_RESP_OKAY, "clear deferrals");
        wr(creg(c, `TNX_CR_OVERFLOWS), 32'd5, `TNX_RESP_OKAY, "clear overflows");
        wr(creg(c, `TNX_CR_POINTS_DONE), 32'd5, `TNX_RESP_OKAY, "clear points");
        wr(creg(c, `TNX_CR_WORST_MARGIN), 32'd5, `TNX_RESP_OKAY, "clear margin");
        rd_expect(creg(c, `TNX_CR_DEFERRALS), 32'd0, `TNX_RESP_OKAY, "deferrals cleared");
        rd_expect(creg(c, `TNX_CR_OVERFLOWS), 32'd0, `TNX_RESP_OKAY, "overflows cleared");
        rd_expect(creg(c, `TNX_CR_POINTS_DONE), 32'd0, `TNX_RESP_OKAY, "points cleared");
        rd_expect(creg(c, `TNX_CR_WORST_MARGIN), 32'h7FFFF, `TNX_RESP_OKAY, "margin cleared");
    end

    // Done interrupt only for a clean last record with the flag
    @(negedge clk);
    rec_valid = 1'b1; rec_ctx = 3'd2; rec_last = 1'b1; rec_irq = 1'b0; rec_err = 1'b0;
    @(negedge clk);
    rec_irq = 1'b1; rec_last = 1'b0;
    @(negedge clk);
    rec_last = 1'b1;
    @(negedge clk);
    rec_valid = 1'b0;
    repeat (3) @(negedge clk);
    rd(`TNX_REG_IRQ_STATUS, data);
    check(data == 32'h0000_0004 && irq, $sformatf("done interrupt, status %h", data));
    wr(`TNX_REG_IRQ_STATUS, 32'h0000_0004, `TNX_RESP_OKAY, "clear done");
    check(!irq, "irq low after clear");
    rd_expect(creg(2, `TNX_CR_POINTS_DONE), 32'd3, `TNX_RESP_OKAY, "three records done");

    // A record write error halts and discards the context
    take_enable = 1'b0;
    for (int i = 0; i < 4; i++) begin
        d = linear_desc(6, 0, random_fcw(), random_fcw(), 50, 256, 64);
        submit_linear(6, d);
    end
    d = linear_desc(1, 0, 48'd5, 48'd9, 5, 256, 64);
    submit_linear(1, d);
    repeat (100) @(negedge clk);
    rec_valid = 1'b1; rec_ctx = 3'd6; rec_err = 1'b1; rec_last = 1'b0; rec_irq = 1'b1;
    ring_halted[6] = 1'b1;
    @(negedge clk);
    rec_valid = 1'b0; rec_err = 1'b0;
    repeat (5) @(negedge clk);
    check(aborts[6] == 1, "record error aborts its context");
    queue_status(6, q, r);
    check(q == 0 && !r, "record error discards queue and sweep");
    rd(creg(6, `TNX_CR_STATUS), data);
    check(data[15:8] == `TNX_ERR_REC_WRITE && data[4], $sformatf("status after record error %h", data));
    rd(`TNX_REG_IRQ_STATUS, data);
    check(data[8+6] && irq, "record error interrupt");
    rd_expect(creg(6, `TNX_CR_POINTS_DONE), 32'd0, `TNX_RESP_OKAY, "error record not counted");
    take_enable = 1'b1;
    drain(100000);
endtask

// ----------------------------------------------------------------------------
// Reset in the middle of traffic
// ----------------------------------------------------------------------------
task automatic test_reset();
    desc_t      d;
    logic [1:0] resp;

    for (int round = 0; round < 3; round++) begin
        take_pct = 30;
        for (int c = 0; c < CN; c++) begin
            if (c % 2 == 0) begin
                d = linear_desc(c, 0, random_fcw(), random_fcw(), 200, 256, 64);
                submit_linear(c, d);
            end else begin
                submit_list(c, 30, -1, -1);
            end
        end
        // Every queued settle is 64, so 64 is the longest ramp accepted. Takes
        // pause, because a RAMP write in a take cycle is refused.
        take_enable = 1'b0;
        wr(`TNX_REG_RAMP, 32'd7, `TNX_RESP_SLVERR, "ramp above the settles before reset");
        wr(`TNX_REG_RAMP, 32'd6, `TNX_RESP_OKAY, "ramp before reset");
        take_enable = 1'b1;
        wr(`TNX_REG_IRQ_ENABLE, 32'hF_FFFF, `TNX_RESP_OKAY, "irq enable before reset");
        repeat ($urandom_range(50, 400)) @(negedge clk);
        do_reset($urandom_range(1, 10));

        // First cycle after reset: a write arrives at once
        awvalid = 1'b1;
        awaddr  = `TNX_REG_LATENCY;
        wvalid  = 1'b1;
        wdata   = 32'd321;
        bready  = 1'b1;
        #0.1;
        check(awready && wready, "ready in the first cycle after reset");
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        while (!bvalid) @(negedge clk);
        check(bresp == `TNX_RESP_OKAY, "first write after reset");
        @(negedge clk);
        bready = 1'b0;
        rd_expect(`TNX_REG_LATENCY, 32'd321, `TNX_RESP_OKAY, "latency after reset");
        rd_expect(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp reset");
        rd_expect(`TNX_REG_IRQ_ENABLE, 32'd0, `TNX_RESP_OKAY, "irq enable reset");
        for (int c = 0; c < CN; c++) begin
            rd_expect(creg(c, `TNX_CR_STATUS), 32'd0, `TNX_RESP_OKAY, "context status after reset");
        end
        check(head_valid == '0, "no head points after reset");

        // Work resumes normally
        for (int c = 0; c < CN; c++) begin
            if (c % 2 == 1) begin
                d = linear_desc(c, 0, random_fcw(), random_fcw(), 20, 256, 64);
                submit_linear(c, d);
            end else begin
                submit_list(c, 9, -1, -1);
            end
        end
        take_pct = 100;
        drain(100000);
    end

    // Reset in each cycle of a register read. No read response may follow
    // the reset until a new read is made.
    for (int stage = 0; stage < 5; stage++) begin
        @(negedge clk);
        arvalid = 1'b1;
        araddr  = `TNX_REG_ID;
        #0.1;
        while (!arready) begin
            @(negedge clk);
            #0.1;
        end
        @(negedge clk);
        arvalid = 1'b0;
        repeat (stage) @(negedge clk);
        do_reset(1);
        rready = 1'b1;
        repeat (8) begin
            @(negedge clk);
            #0.1;
            check(!rvalid, $sformatf("read response after a reset %0d cycles into a read", stage));
        end
        rready = 1'b0;
        rd_expect(`TNX_REG_ID, `TNX_ID_VALUE, `TNX_RESP_OKAY, "read after a reset in a read");
    end

    // Reset in each cycle of a register write, with the response held back.
    // No write response may follow the reset, the register reads its reset
    // value and the next write takes effect.
    for (int stage = 0; stage < 6; stage++) begin
        @(negedge clk);
        awvalid = 1'b1;
        awaddr  = `TNX_REG_LATENCY;
        wvalid  = 1'b1;
        wdata   = 32'd99 + 32'(stage);
        #0.1;
        while (!(awready && wready)) begin
            @(negedge clk);
            #0.1;
        end
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        repeat (stage) @(negedge clk);
        do_reset(1);
        bready = 1'b1;
        repeat (8) begin
            @(negedge clk);
            #0.1;
            check(!bvalid, $sformatf("write response after a reset %0d cycles into a write", stage));
        end
        bready = 1'b0;
        rd_expect(`TNX_REG_LATENCY, 32'd0, `TNX_RESP_OKAY, "latency after a reset in a write");
        wr(`TNX_REG_LATENCY, 32'd7, `TNX_RESP_OKAY, "write after a reset in a write");
        rd_expect(`TNX_REG_LATENCY, 32'd7, `TNX_RESP_OKAY, "latency written after a reset in a write");
    end
endtask

// ----------------------------------------------------------------------------
// Ramp length against the settle of queued and running sweeps
// ----------------------------------------------------------------------------
task automatic wait_started(input int c, input int queued_want);
    int q;
    bit r;
    int n;
    n = 0;
    do begin
        queue_status(c, q, r);
        n++;
    end while (!(r && q == queued_want) && n < 200);
    check(r && q == queued_want, $sformatf("ctx %0d: running %0d queued %0d, want 1 and %0d", c, r,
                                           q, queued_want));
endtask

task automatic test_ramp();
    desc_t d;
    int    refused;

    // Context 0 runs settle 64 with settle 512 queued, context 1 runs 256 with 128 queued
    take_enable = 1'b0;
    submit_linear(0, linear_desc(0, 0, 48'd1000, 48'd9000, 4, 256, 64));
    submit_linear(0, linear_desc(0, 0, 48'd2000, 48'd3000, 3, 256, 512));
    submit_linear(1, linear_desc(1, 0, 48'd5000, 48'd1000, 3, 256, 256));
    submit_linear(1, linear_desc(1, 0, 48'd7000, 48'd7100, 150, 256, 128));
    wait_started(0, 1);
    wait_started(1, 1);

    // A running settle of 64 allows R up to 64
    wr(`TNX_REG_RAMP, 32'd7, `TNX_RESP_SLVERR, "ramp 128 above a running settle");
    wr(`TNX_REG_RAMP, 32'd10, `TNX_RESP_SLVERR, "ramp 1024 above a running settle");
    rd_expect(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "refused ramp has no effect");
    check(ramp_log2 == 4'd4, "ramp output after refusals");
    wr(`TNX_REG_RAMP, 32'd6, `TNX_RESP_OKAY, "ramp 64 equal to the smallest settle");
    wr(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp back to 16");

    // With context 0 aborted only the queued settle of 128 limits R
    wr(creg(0, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort context 0");
    wr(`TNX_REG_RAMP, 32'd8, `TNX_RESP_SLVERR, "ramp 256 above a queued settle");
    wr(`TNX_REG_RAMP, 32'd7, `TNX_RESP_OKAY, "ramp 128 equal to the queued settle");
    check(ramp_log2 == 4'd7, "ramp output 128");
    wr(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp back to 16");

    // A RAMP write right behind each submit sees the new descriptor
    axi_gap = 0;
    for (int i = 0; i < 5; i++) begin
        submit_linear(2, linear_desc(2, 0, 48'd100, 48'd200, 2, 256, 64 + i));
        wr(`TNX_REG_RAMP, 32'd7, `TNX_RESP_SLVERR, "ramp right behind a submit");
    end
    wr(creg(2, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort context 2");
    wr(`TNX_REG_RAMP, 32'd7, `TNX_RESP_OKAY, "ramp 128 after the abort");
    wr(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp back to 16");
    axi_gap = 3;

    // The queued settle keeps refusing R = 256 while it becomes the running sweep
    take_pct    = 100;
    take_hold   = ~8'h02;
    take_enable = 1'b1;
    refused     = 0;
    for (int i = 0; i < 60; i++) begin
        logic [1:0] resp;
        axi_write(`TNX_REG_RAMP, 32'd8, resp);
        if (resp == `TNX_RESP_SLVERR) refused++;
    end
    check(refused == 60, $sformatf("ramp 256 refused %0d of 60 times across the sweep start", refused));
    check(expected_q[1].size() > 0, "context 1 still has points after the writes");
    wait_started(1, 0);
    take_hold = 8'h00;
    drain(100000);

    // Nothing queued or running, every ramp length is accepted
    wr(`TNX_REG_RAMP, 32'd10, `TNX_RESP_OKAY, "ramp 1024 when idle");
    submit_linear(3, linear_desc(3, 0, 48'd10, 48'd20, 2, 256, 1024));
    wr(`TNX_REG_RAMP, 32'd10, `TNX_RESP_OKAY, "ramp 1024 equal to a settle of 1024");
    wr(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp back to 16");
    drain(100000);

    // Settles of 2^16 and 2^20 allow every ramp length, queued and running
    take_enable = 1'b0;
    submit_linear(4, linear_desc(4, 0, 48'd10, 48'd20, 2, 256, 65536));
    submit_linear(4, linear_desc(4, 0, 48'd30, 48'd40, 2, 256, 1048576));
    wait_started(4, 1);
    wr(`TNX_REG_RAMP, 32'd10, `TNX_RESP_OKAY, "ramp 1024, settle 2^16 running and 2^20 queued");
    wr(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp back to 16");
    wait_heads(8'h10, 200);
    take_each(8'h10);
    wait_heads(8'h10, 200);
    take_each(8'h10);
    wait_started(4, 0);
    wr(`TNX_REG_RAMP, 32'd10, `TNX_RESP_OKAY, "ramp 1024, settle 2^20 running");
    wr(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp back to 16");
    take_enable = 1'b1;
    drain(100000);
endtask

// ----------------------------------------------------------------------------
// Guard settings write flag
// ----------------------------------------------------------------------------
task automatic test_guard();
    desc_t       d;
    logic [1:0]  resp;
    logic [31:0] value;
    logic [31:0] min_now;
    logic [7:0]  bins_now;
    int          race_okay;
    int          race_refused;

    min_now  = 32'd0;
    bins_now = 8'd8;

    // New values, one setting at a time
    for (int k = 0; k < 40; k++) begin
        value = $urandom;
        if (k % 2 == 0) begin
            wr(`TNX_REG_GUARD_MIN, value, `TNX_RESP_OKAY, "guard min");
            min_now = value;
        end else begin
            wr(`TNX_REG_GUARD_BINS, value, `TNX_RESP_OKAY, "guard bins");
            bins_now = value[7:0];
        end
        check(guard_min == min_now && guard_bins == bins_now,
              $sformatf("guard outputs %h/%h, written %h/%h", guard_min, guard_bins, min_now, bins_now));
    end

    // Unchanged values and reserved bits still count as writes
    wr(`TNX_REG_GUARD_MIN, min_now, `TNX_RESP_OKAY, "guard min rewritten");
    wr(`TNX_REG_GUARD_BINS, {24'hABCDEF, bins_now}, `TNX_RESP_OKAY, "guard bins reserved bits only");

    // Address bits [1:0] are ignored
    wr(`TNX_REG_GUARD_MIN | 16'h3, 32'h1357_9BDF, `TNX_RESP_OKAY, "guard min at byte 3");
    min_now = 32'h1357_9BDF;
    wr(`TNX_REG_GUARD_BINS | 16'h1, 32'h0000_0042, `TNX_RESP_OKAY, "guard bins at byte 1");
    bins_now = 8'h42;
    rd_expect(`TNX_REG_GUARD_MIN, min_now, `TNX_RESP_OKAY, "guard min readback");
    rd_expect(`TNX_REG_GUARD_BINS, 32'(bins_now), `TNX_RESP_OKAY, "guard bins readback");

    // Refused while a point is in flight
    busy = 1'b1;
    wr(`TNX_REG_GUARD_MIN, ~min_now, `TNX_RESP_SLVERR, "guard min while busy");
    wr(`TNX_REG_GUARD_BINS, 32'(~bins_now), `TNX_RESP_SLVERR, "guard bins while busy");
    wr(`TNX_REG_LATENCY, 32'd99, `TNX_RESP_SLVERR, "latency while busy");
    busy = 1'b0;
    check(guard_min == min_now && guard_bins == bins_now, "refused guard writes left the settings");

    // Other registers, including context offsets with the same low address bits
    wr(`TNX_REG_LATENCY, 32'd33, `TNX_RESP_OKAY, "latency");
    wr(`TNX_REG_RAMP, 32'd6, `TNX_RESP_OKAY, "ramp");
    wr(`TNX_REG_RAMP, 32'd2, `TNX_RESP_SLVERR, "ramp below range");
    wr(`TNX_REG_RAMP, 32'd4, `TNX_RESP_OKAY, "ramp back to 16");
    wr(`TNX_REG_CTRL, 32'd1, `TNX_RESP_OKAY, "enable");
    wr(`TNX_REG_CTRL, 32'd0, `TNX_RESP_OKAY, "disable");
    wr(`TNX_REG_IRQ_ENABLE, 32'h000F_FFFF, `TNX_RESP_OKAY, "irq enable");
    wr(`TNX_REG_IRQ_STATUS, 32'hFFFF_FFFF, `TNX_RESP_OKAY, "irq clear");
    wr(`TNX_REG_IRQ_ENABLE, 32'd0, `TNX_RESP_OKAY, "irq disable");
    wr(`TNX_REG_CAL_ADDR_LO, 32'h0000_1000, `TNX_RESP_OKAY, "cal address");
    wr(`TNX_REG_LIM_ADDR_LO, 32'h0000_2000, `TNX_RESP_OKAY, "limit address");
    wr(`TNX_REG_ID, 32'hFFFF_FFFF, `TNX_RESP_SLVERR, "id is read-only");
    wr(`TNX_REG_STATUS, 32'hFFFF_FFFF, `TNX_RESP_SLVERR, "status is read-only");
    wr(16'h001C, 32'hFFFF_FFFF, `TNX_RESP_SLVERR, "unmapped beside guard bins");
    wr(16'h0114, 32'hFFFF_FFFF, `TNX_RESP_SLVERR, "unmapped with the guard min offset");
    for (int c = 0; c < CN; c++) begin
        wr(creg(c, 8'h14), $urandom, `TNX_RESP_OKAY, "staging word with the guard min offset");
        wr(creg(c, 8'h18), $urandom, `TNX_RESP_OKAY, "staging word with the guard bins offset");
    end
    wr(creg(4, `TNX_CR_RING_SIZE), 32'd8, `TNX_RESP_OKAY, "ring size");
    wr(creg(4, `TNX_CR_RING_TAIL), 32'd5, `TNX_RESP_OKAY, "ring tail");
    wr(creg(4, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "idle abort");
    rd_expect(`TNX_REG_GUARD_MIN, min_now, `TNX_RESP_OKAY, "guard min after other writes");
    rd_expect(`TNX_REG_GUARD_BINS, 32'(bins_now), `TNX_RESP_OKAY, "guard bins after other writes");
    check(guard_min == min_now && guard_bins == bins_now, "other writes left the guard settings");

    // Writes against takes, with points in flight from the cycle after each take
    take_enable  = 1'b0;
    busy_follow  = 1'b1;
    busy_cycles  = 8;
    race_okay    = 0;
    race_refused = 0;
    d = linear_desc(1, 0, 48'd7000, 48'd9000, 120, 256, 256);
    submit_linear(1, d);
    for (int k = 0; k < 112; k++) begin
        bit to_min;
        while (!head_valid[1] || busy_left > 0 || busy) @(negedge clk);
        to_min = (k % 2 == 0);
        value  = (k % 7 == 3) ? (to_min ? min_now : 32'(bins_now)) : $urandom;
        fork
            axi_write(to_min ? `TNX_REG_GUARD_MIN : `TNX_REG_GUARD_BINS, value, resp);
            begin
                repeat ((k / 2) % 14) @(negedge clk);
                take_once = 1;
            end
        join
        if (resp == `TNX_RESP_OKAY) begin
            race_okay++;
            if (to_min) min_now = value;
            else bins_now = value[7:0];
        end else begin
            race_refused++;
        end
        check(guard_min == min_now && guard_bins == bins_now,
              $sformatf("guard outputs %h/%h after race write %0d, expected %h/%h", guard_min, guard_bins,
                        k, min_now, bins_now));
    end
    take_enable = 1'b1;
    drain(100000);
    busy_follow = 1'b0;
    busy        = 1'b0;

    // Every accepted write gave exactly one flag
    check(race_okay > 0 && race_refused > 0,
          $sformatf("race writes: %0d accepted, %0d refused, both outcomes needed", race_okay, race_refused));
    check(guard_flags == guard_accepted,
          $sformatf("%0d guard write flags for %0d accepted guard writes", guard_flags, guard_accepted));
    $display("guard writes %0d accepted %0d refused, flags %0d, value changes %0d, race %0d accepted %0d refused",
             guard_accepted, guard_refused, guard_flags, guard_changes, race_okay, race_refused);

    guard_response();
endtask

// The new settings and the write flag come in the cycle before the write
// response rises, with and without a delay of BREADY
task automatic guard_response();
    logic [1:0] resp;
    int         measured;

    measured = 0;
    for (int k = 0; k < 24; k++) begin
        longint flag_cycle;
        longint response_cycle;
        bit     bvalid_last;
        flag_cycle     = -1;
        response_cycle = -1;
        axi_gap        = (k % 3 == 0) ? 0 : 3;
        fork
            axi_write((k % 2 == 0) ? `TNX_REG_GUARD_MIN : `TNX_REG_GUARD_BINS, $urandom, resp);
            begin
                bvalid_last = 1'b1;
                while (response_cycle < 0) begin
                    @(posedge clk);
                    if (guard_write && (flag_cycle < 0)) flag_cycle = cycle;
                    if (bvalid && !bvalid_last) response_cycle = cycle;
                    bvalid_last = bvalid;
                end
            end
        join
        check(resp == `TNX_RESP_OKAY, "guard write for the response timing");
        check((flag_cycle >= 0) && (response_cycle - flag_cycle == 1),
              $sformatf("guard write flag in cycle %0d, write response rose in cycle %0d", flag_cycle,
                        response_cycle));
        if (response_cycle - flag_cycle == 1) measured++;
    end
    axi_gap = 3;
    $display("guard writes with the new settings one cycle before the response %0d of 24", measured);
endtask

// ----------------------------------------------------------------------------
// Counter and interrupt clears and reads against events
// ----------------------------------------------------------------------------
int  irq_read_last [IRQ_BITS];
longint irq_read_cut [IRQ_BITS];

// A read with the cycles of its address handshake and of its response
task automatic race_axi_read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
                             output longint taken, output longint answered);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    #0.1;
    while (!arready) begin
        @(negedge clk);
        #0.1;
    end
    taken = cycle;
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom_range(0, axi_gap)) @(negedge clk);
    rready = 1'b1;
    #0.1;
    while (!rvalid) begin
        @(negedge clk);
        #0.1;
    end
    answered = cycle;
    data     = rdata;
    resp     = rresp;
    @(negedge clk);
    rready = 1'b0;
endtask

// The value read can hold no event after the response, and it moves only
// one way until the next clear. A clear that meets the read is skipped.
task automatic race_read_counter(input int k);
    logic [31:0] data;
    logic [1:0]  resp;
    longint      taken;
    longint      answered;
    int          bound;
    race_axi_read(creg(k / 4, 8'h40 + 8'(4 * (k % 4))), data, resp, taken, answered);
    check(resp == `TNX_RESP_OKAY, $sformatf("counter %0d read answered %0d", k, resp));
    if (race_cut[k] >= taken) begin
        race_reads_skipped++;
        return;
    end
    race_reads++;
    bound = race_value_upto(k, answered);
    if (k % 4 == 3) begin
        check(int'(data) >= bound, $sformatf("counter %0d read %0d below the smallest margin %0d so far", k,
                                             int'(data), bound));
        if (race_read_cut[k] == race_cut[k])
            check(int'(data) <= race_read_last[k], $sformatf("counter %0d rose from %0d to %0d without a clear",
                                                            k, race_read_last[k], int'(data)));
    end else begin
        check(int'(data) <= bound, $sformatf("counter %0d read %0d above the %0d events so far", k, data, bound));
        if (race_read_cut[k] == race_cut[k])
            check(int'(data) >= race_read_last[k], $sformatf("counter %0d fell from %0d to %0d without a clear",
                                                            k, race_read_last[k], data));
    end
    race_read_last[k] = int'(data);
    race_read_cut[k]  = race_cut[k];
endtask

task automatic race_read_irq();
    logic [31:0] data;
    logic [1:0]  resp;
    longint      taken;
    longint      answered;
    race_axi_read(`TNX_REG_IRQ_STATUS, data, resp, taken, answered);
    check(resp == `TNX_RESP_OKAY, "interrupt status read");
    for (int b = 0; b < IRQ_BITS; b++) begin
        bit any;
        if (irq_cut[b] >= taken) continue;
        any = irq_base[b];
        foreach (irq_log[b][i]) if (irq_log[b][i] <= answered) any = 1'b1;
        check(any || !data[b], $sformatf("interrupt bit %0d set with no event since its clear", b));
        if (irq_read_cut[b] == irq_cut[b] && irq_read_last[b] == 1)
            check(data[b], $sformatf("interrupt bit %0d fell without a clear", b));
        irq_read_last[b] = int'(data[b]);
        irq_read_cut[b]  = irq_cut[b];
    end
endtask

task automatic race_clear(input int k);
    race_focus         = k / 4;
    race_write_counter = k;
    race_write_seen    = 0;
    race_write_open    = 1'b1;
    wr(creg(k / 4, 8'h40 + 8'(4 * (k % 4))), $urandom, `TNX_RESP_OKAY, "counter clear against events");
    race_write_open    = 1'b0;
    race_write_counter = -1;
    check(race_write_seen == 1, $sformatf("counter %0d write gave %0d clears", k, race_write_seen));
endtask

task automatic race_irq_clear();
    logic [31:0] mask;
    mask = $urandom;
    if ($urandom_range(0, 1) == 0) mask = mask & (32'h0101_0101 << $urandom_range(0, 7));
    race_write_irq  = mask[19:0];
    race_write_seen = 0;
    race_write_open = 1'b1;
    wr(`TNX_REG_IRQ_STATUS, mask, `TNX_RESP_OKAY, "interrupt clear against events");
    race_write_open = 1'b0;
    check(race_write_seen == ((mask[19:0] != 0) ? 1 : 0),
          $sformatf("interrupt clear %h gave %0d clears", mask, race_write_seen));
endtask

task automatic test_race();
    logic [31:0] data;

    for (int k = 0; k < RACE_N; k++) begin
        race_base[k]      = (k % 4 == 3) ? MARGIN_TOP : 0;
        race_cut[k]       = -1;
        race_read_cut[k]  = -2;
        race_read_last[k] = 0;
    end
    for (int b = 0; b < IRQ_BITS; b++) begin
        irq_base[b]      = 1'b0;
        irq_cut[b]       = -1;
        irq_read_cut[b]  = -2;
        irq_read_last[b] = 0;
    end
    wr(`TNX_REG_IRQ_ENABLE, 32'h0000_FFFF, `TNX_RESP_OKAY, "irq enable");
    race_watch = 1'b1;

    for (int round = 0; round < 16; round++) begin
        axi_gap = (round % 2 == 0) ? 0 : 3;
        race_on = 1'b1;
        for (int op = 0; op < 60; op++) begin
            int k;
            k = $urandom_range(0, RACE_N - 1);
            case ($urandom_range(0, 6))
                0, 1: race_clear(k);
                2:    race_irq_clear();
                3:    race_read_counter(k);
                4:    race_read_irq();
                5: begin
                    fork
                        race_clear(k);
                        race_read_counter(k);
                    join
                end
                default: begin
                    fork
                        race_irq_clear();
                        race_read_irq();
                    join
                end
            endcase
        end

        // Quiet, then every value exactly
        @(negedge clk);
        race_on = 1'b0;
        repeat (100) @(negedge clk);
        race_fold();
        for (int k = 0; k < RACE_N; k++) begin
            rd(creg(k / 4, 8'h40 + 8'(4 * (k % 4))), data);
            check(data == 32'(race_base[k]), $sformatf("round %0d: counter %0d of context %0d reads %0d, expected %0d",
                                                       round, k % 4, k / 4, int'(data), race_base[k]));
            race_read_last[k] = int'(data);
            race_read_cut[k]  = race_cut[k];
        end
        rd(`TNX_REG_IRQ_STATUS, data);
        for (int b = 0; b < IRQ_BITS; b++) begin
            check(data[b] == irq_base[b], $sformatf("round %0d: interrupt bit %0d reads %0d, expected %0d", round,
                                                    b, data[b], irq_base[b]));
            irq_read_last[b] = int'(data[b]);
            irq_read_cut[b]  = irq_cut[b];
        end
        check(data[19:16] == 4'd0, "no load interrupt without a load");
        check(irq == (data[15:0] != 16'd0), $sformatf("interrupt output %0d with status %h", irq, data));
    end
    race_watch = 1'b0;
    axi_gap    = 3;

    check(race_same > 0 && race_before > 0, $sformatf("counter clears met events in %0d cycles and followed them in %0d",
                                                      race_same, race_before));
    check(race_kept > 0, "no deferral or overflow outlasted a clear that followed it");
    check(irq_same > 0 && irq_before > 0, $sformatf("interrupt clears met events in %0d cycles and followed them in %0d",
                                                    irq_same, irq_before));
    $display("race counter clears %0d with an event in the clear cycle %0d and in the cycle before %0d, deferrals and overflows kept past a later clear %0d, interrupt bit clears %0d with %0d and %0d, reads checked %0d skipped %0d",
             race_cuts, race_same, race_before, race_kept, irq_cuts, irq_same, irq_before, race_reads,
             race_reads_skipped);

    race_shared_meet();
    race_swap_start();
endtask

// ----------------------------------------------------------------------------
// Deferral and overflow pulses against a clear, one at a time
// ----------------------------------------------------------------------------
// With nothing else waiting, a pulse shows in its counter three cycles after
// the cycle in which the unit samples it. A clear that acts up to two cycles
// after the pulse must keep it, and one that acts later removes it. The clear
// is placed from MEET_FIRST to MEET_LAST cycles after the pulse, and every
// offset must be reached for both counters.
localparam int MEET_FIRST = -2;
localparam int MEET_LAST  = 5;
localparam int MEET_SHOW  = 3;

longint meet_pulse_cycle;
longint meet_clear_cycle;
int     meet_shown;
bit     meet_watch = 1'b0;
int     meet_counter;

always @(posedge clk) begin
    if (meet_watch && dut.u_counters.i_clear_valid && meet_clear_cycle < 0) begin
        meet_clear_cycle = cycle;
        meet_shown       = race_shown(meet_counter);
    end
end

function automatic bit meet_all(input int hits[2][MEET_LAST-MEET_FIRST+1]);
    foreach (hits[s, i]) if (hits[s][i] == 0) return 1'b0;
    return 1'b1;
endfunction

task automatic meet_pulse(input int s, input int c);
    if (s == 0) defer_inc[c] = 1'b1;
    else ovf_inc[c] = 1'b1;
endtask

task automatic race_shared_meet();
    int          hits [2][MEET_LAST-MEET_FIRST+1];
    int          trials;
    logic [31:0] data;

    foreach (hits[s, i]) hits[s][i] = 0;
    trials  = 0;
    axi_gap = 0;

    // The write path may take one more cycle, so the leads are swept until
    // every offset has been met
    for (int pass = 0; pass < 12 && !meet_all(hits); pass++) begin
        for (int lead = 0; lead < 12; lead++) begin
            for (int s = 0; s < 2; s++) begin
                int          c;
                int          offset;
                int          expect_count;
                logic [15:0] addr;
                c    = (pass == 0) ? 2 : $urandom_range(0, CN - 1);
                addr = creg(c, 8'h40 + 8'(4 * (1 + s)));

                // One pulse that has shown, for the clear to remove
                @(negedge clk);
                meet_pulse(s, c);
                @(negedge clk);
                defer_inc = '0;
                ovf_inc   = '0;
                repeat (8) @(negedge clk);
                rd(addr, data);

                meet_counter     = 4 * c + 1 + s;
                meet_pulse_cycle = -1;
                meet_clear_cycle = -1;
                meet_watch       = 1'b1;
                fork
                    wr(addr, $urandom, `TNX_RESP_OKAY, "counter clear against a pulse");
                    begin
                        repeat (lead) @(negedge clk);
                        meet_pulse(s, c);
                        meet_pulse_cycle = cycle;
                        @(negedge clk);
                        defer_inc = '0;
                        ovf_inc   = '0;
                    end
                join
                repeat (12) @(negedge clk);
                meet_watch = 1'b0;

                trials++;
                offset       = int'(meet_clear_cycle - meet_pulse_cycle);
                expect_count = (offset < MEET_SHOW) ? 1 : 0;
                check(meet_shown == int'(data) + 1 - expect_count,
                      $sformatf("counter %0d of context %0d showed %0d at a clear %0d cycles after a pulse, %0d before",
                                1 + s, c, meet_shown, offset, int'(data)));
                rd(addr, data);
                check(data == 32'(expect_count),
                      $sformatf("counter %0d of context %0d cleared %0d cycles after a pulse reads %0d, expected %0d",
                                1 + s, c, offset, int'(data), expect_count));
                if (offset >= MEET_FIRST && offset <= MEET_LAST) hits[s][offset-MEET_FIRST]++;
            end
        end
    end

    for (int s = 0; s < 2; s++) begin
        string counts;
        counts = "";
        for (int i = 0; i <= MEET_LAST - MEET_FIRST; i++) begin
            check(hits[s][i] > 0, $sformatf("no clear of counter %0d %0d cycles after a pulse", 1 + s,
                                             i + MEET_FIRST));
            counts = {counts, $sformatf(" %0d", hits[s][i])};
        end
        $display("race clears of counter %0d against one pulse at offsets %0d to %0d:%s", 1 + s, MEET_FIRST,
                 MEET_LAST, counts);
    end
    $display("race deferral and overflow clears against one pulse %0d", trials);
    axi_gap = 3;
endtask

// ----------------------------------------------------------------------------
// Calibration swap against a sweep start
// ----------------------------------------------------------------------------
// A swap applies from the cycle after it, so a sweep that starts in the swap
// cycle binds the bank active before it. Sweeps of the seven other contexts
// are submitted first and start ahead of context 5, which delays its start
// past its submit response, and the swap write is placed around that start.
// The other sweeps are then aborted, and the load behind the swap is refused
// exactly when context 5 holds the bank that has become inactive.
bit     swap_watch = 1'b0;
longint swap_start_cycle;
longint swap_exec_cycle;

always @(posedge clk) begin
    if (swap_watch) begin
        if (dut.pop[5] && swap_start_cycle < 0) swap_start_cycle = cycle;
        if (dut.u_regs.accept_cal_swap && swap_exec_cycle < 0) swap_exec_cycle = cycle;
    end
end

task automatic race_swap_start();
    desc_t      d[CN];
    logic [1:0] resp;
    bit         old_bank;
    bit         want;
    bit         held;
    int         same;
    int         start_first;
    int         swap_first;
    int         loads;
    int         n_wait;
    int         lead;
    int         delay;
    longint     response_cycle;
    longint     write_cycle;

    same        = 0;
    start_first = 0;
    swap_first  = 0;
    loads       = 0;
    lead        = 0;
    take_enable = 1'b0;
    axi_gap     = 0;

    // Bank 1 valid, bank 0 not, so the valid flag tells the banks apart too
    cal_load(48'd0, 48'd1000, 2, 1'b0);
    for (int c = 0; c < CN; c++) begin
        d[c] = linear_desc(c, 0, 48'd100 * (c + 1), 48'd100 * (c + 1) + 48'd700, 3, 256, 64);
        for (int w = 0; w < 7; w++) wr(creg(c, 8'(4 * w)), d[c][w], `TNX_RESP_OKAY, "staging");
    end

    for (int n = 0; n < 100; n++) begin
        old_bank         = model_active_bank;
        swap_start_cycle = -1;
        swap_exec_cycle  = -1;
        swap_watch       = 1'b1;
        for (int c = 0; c < CN; c++) begin
            if (c == 5) continue;
            axi_write(creg(c, `TNX_CR_DESC7), d[c][7], resp);
            check(resp == `TNX_RESP_OKAY, $sformatf("submit to context %0d ahead of the swap", c));
        end
        axi_write(creg(5, `TNX_CR_DESC7), d[5][7], resp);
        check(resp == `TNX_RESP_OKAY, "submit against a swap");
        response_cycle = cycle;

        // The first round measures the start, the others place the swap around
        // the start of the round before
        delay = (n == 0) ? 1200 : lead + (n % 7) - 3;
        repeat ((delay > 0) ? delay : 0) @(negedge clk);
        write_cycle = cycle;
        wr(`TNX_REG_CAL_CTRL, 32'd2, `TNX_RESP_OKAY, "swap against a sweep start");
        n_wait = 0;
        while (!(head_valid == '1 && swap_start_cycle >= 0 && swap_exec_cycle >= 0) && n_wait < 3000) begin
            @(negedge clk);
            n_wait++;
        end
        swap_watch        = 1'b0;
        model_active_bank = !model_active_bank;
        check(head_valid == '1 && swap_start_cycle >= 0 && swap_exec_cycle >= 0,
              $sformatf("heads %b, sweep start %0d or swap %0d not seen", head_valid, swap_start_cycle,
                        swap_exec_cycle));
        if (!(head_valid == '1 && swap_start_cycle >= 0 && swap_exec_cycle >= 0)) break;
        lead = int'((swap_start_cycle - response_cycle) - (swap_exec_cycle - write_cycle));
        if (swap_start_cycle == swap_exec_cycle) same++;
        else if (swap_start_cycle < swap_exec_cycle) start_first++;
        else swap_first++;
        want = (swap_start_cycle > swap_exec_cycle) ? !old_bank : old_bank;
        check(head_point[5*PTW+`TNX_PT_BANK] == want
              && head_point[5*PTW+`TNX_PT_BANK_VALID] == model_bank_valid[want],
              $sformatf("start in cycle %0d, swap in cycle %0d from bank %0d: bound bank %0d valid %0d, want %0d valid %0d",
                        swap_start_cycle, swap_exec_cycle, old_bank, head_point[5*PTW+`TNX_PT_BANK],
                        head_point[5*PTW+`TNX_PT_BANK_VALID], want, model_bank_valid[want]));

        // With the other sweeps aborted, a load into the bank that context 5
        // holds is refused, and one into the other bank runs
        for (int c = 0; c < CN; c++) begin
            if (c != 5) wr(creg(c, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort beside the swap race");
        end
        repeat (5) @(negedge clk);
        held = (head_point[5*PTW+`TNX_PT_BANK] != model_active_bank);
        axi_write(`TNX_REG_CAL_CTRL, 32'd1, resp);
        check(resp == (held ? `TNX_RESP_SLVERR : `TNX_RESP_OKAY),
              $sformatf("load with the inactive bank %0s answered %0d", held ? "held" : "free", resp));
        if (resp == `TNX_RESP_OKAY) begin
            loads++;
            n_wait = 0;
            while (!cal_load_start && n_wait < 1000) begin
                @(posedge clk);
                n_wait++;
            end
            @(negedge clk);
            cal_load_done = 1'b1;
            @(negedge clk);
            cal_load_done = 1'b0;
            model_bank_valid[!model_active_bank] = 1'b1;
        end

        wr(creg(5, `TNX_CR_CTRL), 32'd1, `TNX_RESP_OKAY, "abort after the swap race");
        repeat (5) @(negedge clk);
    end
    take_enable = 1'b1;
    axi_gap     = 3;
    check(same > 0 && start_first > 0 && swap_first > 0,
          $sformatf("swap and start in one cycle %0d times, start first %0d, swap first %0d", same, start_first,
                    swap_first));
    check(loads > 0, "no load ran behind a swap");
    $display("race swaps against a sweep start: same cycle %0d, start first %0d, swap first %0d, loads behind the swap %0d, start lead %0d",
             same, start_first, swap_first, loads, lead);
endtask

// ----------------------------------------------------------------------------
// Start of queued sweeps at the end of the previous sweep
// ----------------------------------------------------------------------------
// Every context runs a two-point sweep with a second one queued and
// prepared. The last points are taken in consecutive cycles, context 7's
// sweep ends on a bad list entry instead, and a calibration swap follows.
// Each queued sweep must leave the queue in the cycle of the end, bind the
// bank active then, and have its first point ready no later than a point
// within a sweep after its take. A sweep submitted just before the end
// starts at the end as well and has its first point once prepared.
localparam int FIRST_POINT_MAX = 7;
localparam int PREPARED_POINT_MAX = 64;

bit     start_watch = 1'b0;
longint end_cycle [CN];
longint pop_cycle [CN];
longint head_cycle [CN];
bit     end_bank [CN];
int     count_before [CN];
int     count_after [CN];
int     regen_worst;
longint regen_take [CN];

always @(posedge clk) begin
    if (start_watch) begin
        for (int c = 0; c < CN; c++) begin
            logic [PTW-1:0] p;
            p = head_point[c*PTW+:PTW];
            // Head regenerated within a sweep
            if (regen_take[c] >= 0 && head_valid[c]) begin
                if (int'(cycle - regen_take[c]) > regen_worst) regen_worst = int'(cycle - regen_take[c]);
                regen_take[c] = -1;
            end
            if (take[c] && head_valid[c] && !p[`TNX_PT_LAST]) regen_take[c] = cycle;

            // End by the last take, or by a list error written in place of a point
            if (end_cycle[c] < 0 && ((take[c] && head_valid[c] && p[`TNX_PT_LAST])
                                     || dut.u_sweep.o_err_flush[c])) begin
                end_cycle[c]    = cycle;
                regen_take[c]   = -1;
                end_bank[c]     = model_active_bank;
                count_before[c] = int'(dut.queue_count[c*3+:3]);
                count_after[c]  = -1;
            end else if (end_cycle[c] >= 0 && count_after[c] < 0) begin
                count_after[c] = int'(dut.queue_count[c*3+:3]);
            end
            if (dut.pop[c] && pop_cycle[c] < 0) pop_cycle[c] = cycle;
            if (end_cycle[c] >= 0 && head_cycle[c] < 0 && cycle > end_cycle[c] && head_valid[c]) begin
                head_cycle[c] = cycle;
                check(p[`TNX_PT_INDEX] == 16'd0 && p[`TNX_PT_BANK] == end_bank[c]
                      && p[`TNX_PT_BANK_VALID],
                      $sformatf("ctx %0d: first point index %0d bank %0d/%0d, bank active at the end %0d",
                                c, p[`TNX_PT_INDEX], p[`TNX_PT_BANK], p[`TNX_PT_BANK_VALID], end_bank[c]));
            end
        end
    end
end

task automatic start_watch_clear();
    for (int c = 0; c < CN; c++) begin
        end_cycle[c]  = -1;
        pop_cycle[c]  = -1;
        head_cycle[c] = -1;
        regen_take[c] = -1;
    end
endtask

// Waits for every head in a set of contexts
task automatic wait_heads(input bit [CN-1:0] set, input int max_cycles);
    int n;
    n = 0;
    while (((head_valid & set) != set) && n < max_cycles) begin
        @(negedge clk);
        n++;
    end
    check((head_valid & set) == set, $sformatf("heads %h of %h valid", head_valid & set, set));
endtask

// Takes the heads of a set of contexts, one per cycle in index order
task automatic take_each(input bit [CN-1:0] set);
    for (int c = 0; c < CN; c++) begin
        if (set[c]) begin
            @(posedge clk);
            take_once = c;
            @(negedge clk);
        end
    end
    @(posedge clk);
    @(negedge clk);
endtask

task automatic check_starts(input bit [CN-1:0] set, input int first_max, input string what);
    for (int c = 0; c < CN; c++) begin
        if (set[c]) begin
            int q;
            bit r;
            check(end_cycle[c] >= 0, $sformatf("%s: ctx %0d never ended", what, c));
            check(pop_cycle[c] == end_cycle[c],
                  $sformatf("%s: ctx %0d ended in cycle %0d, next sweep left the queue in cycle %0d",
                            what, c, end_cycle[c], pop_cycle[c]));
            check(count_after[c] == count_before[c] - 1,
                  $sformatf("%s: ctx %0d queued %0d at the end and %0d in the next cycle", what, c,
                            count_before[c], count_after[c]));
            check(head_cycle[c] > end_cycle[c] && head_cycle[c] - end_cycle[c] <= longint'(first_max),
                  $sformatf("%s: ctx %0d first point ready %0d cycles after the end, at most %0d",
                            what, c, head_cycle[c] - end_cycle[c], first_max));
            queue_status(c, q, r);
            check(r && q == count_before[c] - 1,
                  $sformatf("%s: ctx %0d status running %0d queued %0d after the end, want 1 and %0d",
                            what, c, r, q, count_before[c] - 1));
            $display("%s: ctx %0d ended in cycle %0d, next sweep left the queue in cycle %0d, first point in cycle %0d",
                     what, c, end_cycle[c], pop_cycle[c], head_cycle[c]);
        end
    end
endtask

task automatic test_sweepstart();
    desc_t       d;
    logic [1:0]  resp;
    bit [CN-1:0] linear_set;

    // Two valid banks with different tables, bank 1 active
    cal_load(48'd0, 48'd1000, 16, 1'b0);
    wr(`TNX_REG_CAL_CTRL, 32'd2, `TNX_RESP_OKAY, "swap");
    model_active_bank = !model_active_bank;
    cal_load(48'd5000, 48'd3000, 32, 1'b0);

    // A running sweep and a queued one on every context, context 7 a list
    // sweep whose second entry is bad
    take_enable = 1'b0;
    regen_worst = 0;
    start_watch_clear();
    start_watch = 1'b1;
    for (int c = 0; c < CN - 1; c++) begin
        d = linear_desc(c, 0, 48'd1000 * (c + 1), 48'd1000 * (c + 1) + 48'd333, 2, 256, 64);
        submit_linear(c, d);
        d = linear_desc(c, 0, 48'd7000 * (c + 1), 48'd7000 * (c + 1) - 48'd71, $urandom_range(2, 3), 256, 64);
        submit_linear(c, d);
    end
    submit_list(CN - 1, 3, 1, -1);
    d = linear_desc(CN - 1, 0, 48'd90_000, 48'd90_500, 2, 256, 64);
    submit_linear(CN - 1, d);
    repeat (2000) @(negedge clk);

    // First points, then the ends in consecutive cycles
    wait_heads({CN{1'b1}}, 5000);
    start_watch_clear();
    take_each({CN{1'b1}});
    linear_set = {1'b0, {CN - 1{1'b1}}};
    wait_heads(linear_set, 100);
    repeat (20) @(negedge clk);
    take_each(linear_set);
    axi_gap = 0;
    wr(`TNX_REG_CAL_CTRL, 32'd2, `TNX_RESP_OKAY, "swap after the ends");
    model_active_bank = !model_active_bank;
    axi_gap = 3;
    repeat (20) @(negedge clk);
    check(regen_worst > 0 && regen_worst <= FIRST_POINT_MAX,
          $sformatf("head regenerated within a sweep after up to %0d cycles", regen_worst));
    check_starts({CN{1'b1}}, regen_worst, "prepared");

    // A sweep submitted just before the end of the one before it
    wait_heads(8'h01, 100);
    take_each(8'h01);
    wait_heads(8'h01, 100);
    start_watch_clear();
    d = linear_desc(0, 0, 48'd123_000, 48'd124_000, 3, 256, 64);
    submit_linear(0, d);
    take_each(8'h01);
    axi_gap = 0;
    wr(`TNX_REG_CAL_CTRL, 32'd2, `TNX_RESP_OKAY, "swap after the end");
    model_active_bank = !model_active_bank;
    axi_gap = 3;
    repeat (PREPARED_POINT_MAX + 10) @(negedge clk);
    check_starts(8'h01, PREPARED_POINT_MAX, "unprepared");

    start_watch = 1'b0;
    take_enable = 1'b1;
    take_pct    = 100;
    drain(100000);
    $display("sweepstart head regenerated within a sweep after up to %0d cycles", regen_worst);

    start_full();
    start_idle();
    start_behind_short();
endtask

// A sweep queued behind a one-point sweep while the seven other contexts,
// all idle, submit in turn. Its preparation goes ahead of theirs, so it is
// prepared when the one-point sweep ends 84 cycles after it started.
task automatic start_behind_short();
    desc_t      other[CN];
    bit         submits_done;

    take_enable = 1'b0;
    submit_linear(0, linear_desc(0, 0, 48'd20_000, 48'd20_400, 2, 256, 64));
    submit_linear(0, linear_desc(0, 0, 48'd21_000, 48'd21_000, 1, 256, 64));
    submit_linear(0, linear_desc(0, 0, 48'd22_000, 48'd23_000, 3, 256, 64));
    wait_heads(8'h01, 200);
    take_each(8'h01);
    wait_heads(8'h01, 100);
    repeat (100) @(negedge clk);
    for (int c = 1; c < CN; c++) begin
        other[c] = linear_desc(c, 0, 48'd30_000 * c, 48'd30_000 * c + 48'd500, 3, 256, 64);
        for (int w = 0; w < 7; w++) wr(creg(c, 8'(4 * w)), other[c][w], `TNX_RESP_OKAY, "staging");
    end

    // Submits 16 cycles apart, the end 106 cycles after the first
    axi_gap      = 0;
    submits_done = 1'b0;
    fork
        begin
            for (int c = 1; c < CN; c++) begin
                logic [1:0] submit_resp;
                longint     begun;
                begun = cycle;
                axi_write(creg(c, `TNX_CR_DESC7), other[c][7], submit_resp);
                check(submit_resp == `TNX_RESP_OKAY, $sformatf("submit to the idle context %0d", c));
                model_linear(c, other[c]);
                while (cycle < begun + 16) @(negedge clk);
            end
            submits_done = 1'b1;
        end
    join_none
    repeat (106) @(negedge clk);
    take_each(8'h01);
    wait_heads(8'h01, 20);
    repeat (76) @(negedge clk);
    wait (submits_done);
    start_watch_clear();
    start_watch = 1'b1;
    take_each(8'h01);
    repeat (FIRST_POINT_MAX + 10) @(negedge clk);
    check_starts(8'h01, FIRST_POINT_MAX, "behind a one-point sweep");
    axi_gap     = 3;
    start_watch = 1'b0;
    take_enable = 1'b1;
    drain(200000);
endtask

// A sweep submitted to an idle context with the divider free starts two
// cycles after its job is picked, and has its first point once prepared
localparam int IDLE_START_MAX = 3;
localparam int IDLE_POINT_MAX = 60;

task automatic start_idle();
    desc_t      d;
    logic [1:0] resp;
    longint     response_cycle;
    longint     start_cycle;
    longint     point_cycle;
    bit         watching;

    take_enable = 1'b0;
    repeat (200) @(negedge clk);
    d = linear_desc(3, 0, 48'd40_000, 48'd30_000, 5, 256, 64);
    for (int w = 0; w < 7; w++) wr(creg(3, 8'(4 * w)), d[w], `TNX_RESP_OKAY, "staging");
    response_cycle = -1;
    start_cycle    = -1;
    point_cycle    = -1;
    watching       = 1'b1;
    fork
        begin
            bit bvalid_last;
            bvalid_last = 1'b1;
            while (watching) begin
                @(posedge clk);
                if (response_cycle < 0 && bvalid && !bvalid_last) response_cycle = cycle;
                if (start_cycle < 0 && dut.pop[3]) start_cycle = cycle;
                if (start_cycle >= 0 && point_cycle < 0 && head_valid[3]) point_cycle = cycle;
                bvalid_last = bvalid;
            end
        end
    join_none
    axi_write(creg(3, `TNX_CR_DESC7), d[7], resp);
    check(resp == `TNX_RESP_OKAY, "submit to the idle context 3");
    if (resp == `TNX_RESP_OKAY) model_linear(3, d);
    repeat (IDLE_POINT_MAX + 20) @(negedge clk);
    watching = 1'b0;
    check(start_cycle > response_cycle && start_cycle - response_cycle <= longint'(IDLE_START_MAX),
          $sformatf("idle context started %0d cycles after its submit response, at most %0d",
                    start_cycle - response_cycle, IDLE_START_MAX));
    check(point_cycle > start_cycle && point_cycle - start_cycle <= longint'(IDLE_POINT_MAX),
          $sformatf("idle context had its first point %0d cycles after its start, at most %0d",
                    point_cycle - start_cycle, IDLE_POINT_MAX));
    $display("sweepstart idle context started %0d cycles after the submit response, first point %0d cycles after the start",
             start_cycle - response_cycle, point_cycle - start_cycle);
    take_enable = 1'b1;
    drain(100000);
endtask

// A full queue behind a sweep that started before its preparation. The
// next submit takes the started descriptor's slot and is answered at once,
// and the preparation runs on the fields held from the descriptor read.
// Context 1 holds the divider from just before the end.
localparam int FULL_SUBMIT_MAX = 20;

task automatic start_full();
    desc_t       d;
    desc_t       refill;
    desc_t       other;
    logic [1:0]  resp;
    int          q;
    bit          r;
    longint      write_cycle;
    longint      done_cycle;
    bit          held_job;

    take_enable = 1'b0;
    d = linear_desc(0, 0, 48'd50_000, 48'd50_100, 2, 256, 64);
    submit_linear(0, d);
    wait_heads(8'h01, 200);
    take_each(8'h01);
    wait_heads(8'h01, 100);

    d = linear_desc(0, 0, 48'd55_000, 48'd55_000, 1, 256, 64);
    submit_linear(0, d);
    for (int n = 0; n < 3; n++) begin
        d = linear_desc(0, 0, 48'd70_000 + 48'(1000 * n), 48'd70_000 + 48'(1000 * n) + 48'd777,
                        $urandom_range(2, 9), 256, 64);
        submit_linear(0, d);
    end
    queue_status(0, q, r);
    check(r && q == 4, $sformatf("ctx 0 running %0d queued %0d before its end, want 1 and 4", r, q));
    repeat (200) @(negedge clk);

    refill = linear_desc(0, 0, 48'd90_000, 48'd80_000, 17, 256, 64);
    for (int w = 0; w < 7; w++) wr(creg(0, 8'(4 * w)), refill[w], `TNX_RESP_OKAY, "staging");
    other = linear_desc(1, 0, 48'd60_000, 48'd60_900, 3, 256, 64);
    for (int w = 0; w < 7; w++) wr(creg(1, 8'(4 * w)), other[w], `TNX_RESP_OKAY, "staging");
    axi_gap = 0;
    axi_write(creg(1, `TNX_CR_DESC7), other[7], resp);
    check(resp == `TNX_RESP_OKAY, "submit to context 1");
    model_linear(1, other);

    // The end swaps in the one-point sweep, the queue is filled again, and
    // the take of that point starts the next head before its preparation
    take_each(8'h01);
    axi_write(creg(0, `TNX_CR_DESC7), refill[7], resp);
    check(resp == `TNX_RESP_OKAY, "refill behind the one-point sweep");
    if (resp == `TNX_RESP_OKAY) model_linear(0, refill);
    wait_heads(8'h01, 20);
    start_watch_clear();
    start_watch = 1'b1;
    take_each(8'h01);
    queue_status(0, q, r);
    check(pop_cycle[0] == end_cycle[0] && dut.prep_wait[0] && q == 3,
          $sformatf("ctx 0 ended in cycle %0d, head left the queue in cycle %0d, waiting %0d, queued %0d",
                    end_cycle[0], pop_cycle[0], dut.prep_wait[0], q));

    // The submit into the started descriptor's slot, and the job then runs
    // on the held fields
    held_job = 1'b0;
    fork
        while (!held_job && dut.prep_wait[0]) begin
            @(posedge clk);
            if (dut.u_engine.state_reg == 4'd2 && dut.u_engine.ctx_reg == 3'd0 && dut.u_engine.held_reg)
                held_job = 1'b1;
        end
    join_none
    write_cycle = cycle;
    axi_write(creg(0, `TNX_CR_DESC7), refill[7], resp);
    done_cycle = cycle;
    check(resp == `TNX_RESP_OKAY, "submit behind a started and unprepared head");
    if (resp == `TNX_RESP_OKAY) model_linear(0, refill);
    check(dut.prep_wait[0], "ctx 0 still waits for its preparation after the submit");
    check(done_cycle - write_cycle <= FULL_SUBMIT_MAX,
          $sformatf("submit into the started head's slot answered after %0d cycles, at most %0d",
                    done_cycle - write_cycle, FULL_SUBMIT_MAX));
    $display("sweepstart submit into the started head's slot answered %0d cycles after its write began",
             done_cycle - write_cycle);
    wait_heads(8'h01, 200);
    check(held_job, "the started head was prepared from its held fields");
    axi_gap     = 3;
    start_watch = 1'b0;
    take_enable = 1'b1;
    drain(200000);
endtask

// ----------------------------------------------------------------------------
// Sweep start and first point bounds under random load
// ----------------------------------------------------------------------------
localparam int IDLE_START_BOUND  = 1147;
localparam int IDLE_START_CLAIM  = 1120;
localparam int PREP_J            = 1051;
localparam int FIRST_POINT_BOUND = PREP_J + 7;
localparam int PREPARED_MIN      = 7;
localparam int PREPARED_MAX      = 10;
localparam int IDLE_FIRST_BOUND  = 60;
localparam int BOUNDS_CYCLES     = 600_000;

bit     bounds_on = 1'b0;
int     bounds_submit_ctx = -1;
bit     bounds_submit_idle = 1'b0;
longint bounds_response [CN];
bit     bounds_idle [CN];
longint bounds_next [CN];
longint bounds_ahead_ready [CN];
longint bounds_pop [CN];
bit     bounds_queued [CN];
longint bounds_age [CN];
bit     bounds_list_q [CN][$];
bit     bounds_list [CN];
int     bounds_cal_wait = -1;
int     max_idle_start = 0;
int     max_idle_first = 0;
int     max_list_first = 0;
int     max_queued_first = 0;
int     max_prepared_first = 0;
int     max_age = 0;
int     n_idle = 0;
int     n_queued = 0;
int     n_prepared = 0;
int     n_list = 0;
int     bounds_failures = 0;

task automatic bounds_fail(input int c, input string what, input int expected, input int seen);
    bounds_failures++;
    check(1'b0, $sformatf("bounds ctx %0d cycle %0d: %s, expected at most %0d, seen %0d",
                          c, cycle, what, expected, seen));
endtask

// Submit responses, starts and first points
always @(posedge clk) begin
    bit bvalid_prev;
    if (bounds_on && rst_n) begin
        if (bounds_submit_ctx >= 0 && bvalid && !bvalid_prev && bresp == `TNX_RESP_OKAY) begin
            bounds_response[bounds_submit_ctx] = cycle;
            bounds_idle[bounds_submit_ctx]     = bounds_submit_idle;
        end
        for (int c = 0; c < CN; c++) begin
            int count;
            count = int'(dut.queue_count[c*3+:3]);

            // First point of the sweep that started last
            if (bounds_pop[c] >= 0 && cycle > bounds_pop[c] && head_valid[c]) begin
                int wait_cycles;
                wait_cycles = int'(cycle - bounds_pop[c]);
                if (bounds_list[c]) begin
                    n_list++;
                    if (wait_cycles > max_list_first) max_list_first = wait_cycles;
                end else if (!bounds_queued[c]) begin
                    if (wait_cycles > max_idle_first) max_idle_first = wait_cycles;
                    if (wait_cycles > IDLE_FIRST_BOUND)
                        bounds_fail(c, "idle first point", IDLE_FIRST_BOUND, wait_cycles);
                end else if (bounds_age[c] >= PREP_J) begin
                    n_prepared++;
                    if (wait_cycles > max_prepared_first) max_prepared_first = wait_cycles;
                    if (wait_cycles < PREPARED_MIN || wait_cycles > PREPARED_MAX)
                        bounds_fail(c, "prepared first point", PREPARED_MAX, wait_cycles);
                end else begin
                    if (wait_cycles > max_queued_first) max_queued_first = wait_cycles;
                    if (wait_cycles > FIRST_POINT_BOUND)
                        bounds_fail(c, "queued first point", FIRST_POINT_BOUND, wait_cycles);
                end
                if (bounds_queued[c]) n_queued++;
                bounds_pop[c] = -1;
                if (bounds_ahead_ready[c] < 0) bounds_ahead_ready[c] = cycle;
            end

            // Start
            if (dut.pop[c]) begin
                bounds_queued[c] = dut.running[c];
                bounds_list[c]   = (bounds_list_q[c].size() > 0) ? bounds_list_q[c].pop_front() : 1'b0;
                if (!dut.running[c]) begin
                    int delay;
                    delay = int'(cycle - bounds_response[c]);
                    if (bounds_idle[c] && bounds_response[c] >= 0) begin
                        n_idle++;
                        if (delay > max_idle_start) max_idle_start = delay;
                        if (delay < 1 || delay > IDLE_START_BOUND)
                            bounds_fail(c, "idle submit to start", IDLE_START_BOUND, delay);
                    end
                    bounds_age[c] = 0;
                end else begin
                    longint from;
                    from = (bounds_next[c] > bounds_ahead_ready[c]) ? bounds_next[c] : bounds_ahead_ready[c];
                    bounds_age[c] = (bounds_ahead_ready[c] < 0 || bounds_next[c] < 0) ? 0 : int'(cycle - from);
                    if (bounds_age[c] > max_age) max_age = bounds_age[c];
                end
                bounds_idle[c]        = 1'b0;
                bounds_response[c]    = -1;
                bounds_pop[c]         = cycle;
                bounds_ahead_ready[c] = -1;
                bounds_next[c]        = (count > 1) ? cycle + 1 : -1;
            end else if (bounds_next[c] < 0 && count > 0 && dut.running[c]) begin
                bounds_next[c] = cycle;
            end
        end
    end
    bvalid_prev = bvalid;
end

// Calibration loads end 1 to 60 cycles after their start
always @(negedge clk) begin
    if (bounds_on && rst_n) begin
        cal_load_done = 1'b0;
        if (cal_load_start) begin
            model_bank_valid[cal_load_bank] = 1'b0;
            bounds_cal_wait = $urandom_range(1, 60);
        end else if (bounds_cal_wait > 0) begin
            bounds_cal_wait--;
        end else if (bounds_cal_wait == 0) begin
            cal_load_done = 1'b1;
            model_bank_valid[cal_load_bank] = 1'b1;
            bounds_cal_wait = -1;
        end
    end
end

always @(posedge clk) begin
    if (bounds_on && rst_n && dut.u_regs.accept_cal_swap) model_active_bank <= !model_active_bank;
end

task automatic bounds_submit(input int c, input bit list);
    desc_t         d;
    logic [1:0]    resp;
    logic [AW-1:0] base;
    int            code;
    if (list) begin
        base = {8'($urandom_range(0, 255)), 28'($urandom), 4'h0};
        d = linear_desc(c, $urandom_range(0, 1), 48'd0, 48'd0, $urandom_range(1, 24), 256, 64);
        for (int i = 0; i < int'(d[1][31:16]) + 1; i++) list_mem[base + AW'(8 * i)] = {16'($urandom), random_fcw()};
        d[0][12] = 1'b1;
        d[2] = base[31:0];
        d[3] = {24'($urandom), base[AW-1:32]};
    end else begin
        d = linear_desc(c, $urandom_range(0, 1), random_fcw(), random_fcw(), random_points(), 256, 64);
    end
    d[0][14] = 1'b0;
    for (int w = 0; w < 7; w++) wr(creg(c, 8'(4 * w)), d[w], `TNX_RESP_OKAY, "staging");
    if (int'(dut.queue_count[c*3+:3]) >= 4) return;
    bounds_submit_idle = (dut.queue_count[c*3+:3] == 0) && !dut.running[c] && !dut.pop[c];
    bounds_submit_ctx  = c;
    // The sweep ahead may end and pop this descriptor while the write
    // response is still up, so its kind is queued before the write.
    bounds_list_q[c].push_back(list);
    axi_write(creg(c, `TNX_CR_DESC7), d[7], resp);
    bounds_submit_ctx  = -1;
    check(resp == `TNX_RESP_OKAY, $sformatf("bounds: submit to ctx %0d answered %0d", c, resp));
    if (resp == `TNX_RESP_OKAY) begin
        if (list) model_list(c, d, code);
        else model_linear(c, d);
    end else begin
        void'(bounds_list_q[c].pop_back());
    end
endtask

// A calibration load or swap, refused when a bank is busy
task automatic bounds_cal();
    logic [1:0] resp;
    axi_write(`TNX_REG_CAL_CTRL, ($urandom_range(0, 2) == 0) ? 32'd2 : 32'd1, resp);
endtask

// Worst case for an idle start: seven other contexts want a preparation,
// context 1 also runs one-point sweeps that are prepared after their start,
// and a reciprocal is pending ahead of every job
task automatic bounds_worst();
    desc_t      d[CN];
    logic [1:0] resp;
    take_enable = 1'b0;
    axi_gap     = 0;
    for (int c = 0; c < CN; c++) begin
        d[c] = linear_desc(c, 0, 48'd1000 * (c + 1), 48'd1000 * (c + 1) + 48'd700, 9, 256, 64);
        for (int w = 0; w < 7; w++) wr(creg(c, 8'(4 * w)), d[c][w], `TNX_RESP_OKAY, "staging");
    end
    bounds_list_q[1].push_back(1'b0);
    submit_linear(1, linear_desc(1, 0, 48'd500, 48'd500, 1, 256, 64));
    wait_heads(8'h02, 2000);
    for (int n = 0; n < 3; n++) begin
        bounds_list_q[1].push_back(1'b0);
        submit_linear(1, linear_desc(1, 0, 48'd600 + 48'(n), 48'd600 + 48'(n), 1, 256, 64));
    end
    for (int w = 0; w < 7; w++) wr(creg(1, 8'(4 * w)), d[1][w], `TNX_RESP_OKAY, "staging");
    bounds_cal();
    for (int c = 2; c < CN; c++) begin
        bounds_list_q[c].push_back(1'b0);
        axi_write(creg(c, `TNX_CR_DESC7), d[c][7], resp);
        if (resp == `TNX_RESP_OKAY) model_linear(c, d[c]);
        else void'(bounds_list_q[c].pop_back());
    end
    take_once = 1;
    bounds_submit_idle = 1'b1;
    bounds_submit_ctx  = 0;
    bounds_list_q[0].push_back(1'b0);
    axi_write(creg(0, `TNX_CR_DESC7), d[0][7], resp);
    bounds_submit_ctx  = -1;
    check(resp == `TNX_RESP_OKAY, "bounds: worst-case submit to ctx 0");
    model_linear(0, d[0]);
    for (int n = 0; n < 1300 && bounds_pop[0] < 0 && !dut.running[0]; n++) begin
        if (bounds_cal_wait < 0 && !cal_load_start) bounds_cal();
        if (head_valid[1] && $urandom_range(0, 3) == 0) take_once = 1;
        @(negedge clk);
    end
    axi_gap     = 3;
    take_enable = 1'b1;
    take_pct    = 100;
    drain(200000);
endtask

task automatic test_bounds();
    for (int c = 0; c < CN; c++) begin
        bounds_response[c]    = -1;
        bounds_idle[c]        = 1'b0;
        bounds_next[c]        = -1;
        bounds_ahead_ready[c] = -1;
        bounds_pop[c]         = -1;
        bounds_queued[c]      = 1'b0;
        bounds_age[c]         = 0;
    end
    cal_program(48'd1000, 48'd777, 64, 40'h400);
    bounds_on = 1'b1;

    // Directed worst case first, on an idle unit
    bounds_worst();
    $display("bounds worst case: idle start %0d cycles after the response", max_idle_start);

    // Random rounds
    list_latency_max = 60;
    for (int round = 0; round < 40 && cycle < BOUNDS_CYCLES; round++) begin
        int burst;
        axi_gap  = $urandom_range(0, 1) ? 0 : 3;
        take_pct = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(2, 60);
        take_enable = $urandom_range(0, 4) != 0;
        burst = $urandom_range(1, 12);
        for (int n = 0; n < burst; n++) begin
            bounds_submit($urandom_range(0, CN - 1), $urandom_range(0, 3) == 0);
            if ($urandom_range(0, 2) == 0) bounds_cal();
        end
        take_enable = 1'b1;
        repeat ($urandom_range(0, 800)) @(negedge clk);
        if ($urandom_range(0, 3) == 0) begin
            take_pct = 100;
            repeat ($urandom_range(100, 3000)) @(negedge clk);
        end
    end
    take_pct = 100;
    drain(400000);
    bounds_on = 1'b0;
    list_latency_max = 20;

    $display("bounds idle starts %0d, worst %0d cycles after the response, bound %0d, design figure %0d",
             n_idle, max_idle_start, IDLE_START_BOUND, IDLE_START_CLAIM);
    $display("bounds queued starts %0d, longest time next %0d, prepared %0d with first point up to %0d cycles, others up to %0d cycles, bound %0d",
             n_queued, max_age, n_prepared, max_prepared_first, max_queued_first, FIRST_POINT_BOUND);
    $display("bounds idle first point up to %0d cycles, bound %0d, list sweeps %0d up to %0d cycles",
             max_idle_first, IDLE_FIRST_BOUND, n_list, max_list_first);
    $display("bounds failures %0d", bounds_failures);
endtask

// ----------------------------------------------------------------------------
// Point generator grant classes
// ----------------------------------------------------------------------------
localparam int GRANT_OFFSETS  = 9;
localparam int GRANT_LATE_ASK = 54;

bit     grant_watch = 1'b0;
longint grant_pop [CN];
longint grant_first [CN];
bit     grant_idle [CN];
int     grant_late_contest = 0;
int     grant_first_contest = 0;
int     grant_idle_worst = 0;
int     grant_prepared_worst = 0;

// First context a plain round robin would serve from a request set
function automatic int grant_rr_pick(input logic [CN-1:0] want);
    for (int k = 0; k < CN; k++) begin
        int c;
        c = (int'(dut.u_sweep.gen_rr_reg) + k) % CN;
        if (want[c]) return c;
    end
    return -1;
endfunction

// Starts, first points and the contested grant cycles
always @(posedge clk) begin
    if (grant_watch && rst_n) begin
        logic [CN-1:0] late;
        logic [CN-1:0] first;
        logic [CN-1:0] want;
        late  = dut.u_sweep.late_want;
        first = dut.u_sweep.first_want;
        want  = dut.u_sweep.gen_want;
        if (late != '0 && !late[grant_rr_pick(first)]) grant_late_contest++;
        if (late == '0 && first != '0 && !first[grant_rr_pick(want)]) grant_first_contest++;

        for (int c = 0; c < CN; c++) begin
            if (grant_pop[c] >= 0 && grant_first[c] < 0 && cycle > grant_pop[c] && head_valid[c]) begin
                grant_first[c] = cycle;
            end
            if (dut.pop[c]) begin
                grant_pop[c]   = cycle;
                grant_first[c] = -1;
                grant_idle[c]  = !dut.running[c];
            end
        end
    end
end

task automatic grant_watch_clear();
    for (int c = 0; c < CN; c++) begin
        grant_pop[c]   = -1;
        grant_first[c] = -1;
        grant_idle[c]  = 1'b0;
    end
endtask

task automatic grant_check_first(input int c, input bit idle, input int low, input int high, input string what);
    int wait_cycles;
    wait_cycles = int'(grant_first[c] - grant_pop[c]);
    check(grant_pop[c] >= 0 && grant_first[c] >= 0 && grant_idle[c] == idle,
          $sformatf("%s: ctx %0d start in cycle %0d (idle %0d), first point in cycle %0d", what, c,
                    grant_pop[c], grant_idle[c], grant_first[c]));
    check(wait_cycles >= low && wait_cycles <= high,
          $sformatf("%s: ctx %0d first point %0d cycles after its start, expected %0d to %0d", what, c,
                    wait_cycles, low, high));
    if (idle && wait_cycles > grant_idle_worst) grant_idle_worst = wait_cycles;
    if (!idle && wait_cycles > grant_prepared_worst) grant_prepared_worst = wait_cycles;
    $display("grant %s: ctx %0d first point %0d cycles after its start", what, c, wait_cycles);
endtask

// Takes a head at the cycle now under way, after the take process has run
task automatic grant_take_now(input int c);
    #0.2;
    check(head_valid[c], $sformatf("grant: ctx %0d head valid for its take", c));
    if (head_valid[c]) take_point(c, head_point[c*PTW+:PTW]);
endtask

// An idle start on context 0 whose late first point asks in the same cycle
// as the prepared first point of context 2, right after a grant to context
// 1 has moved the rotating pointer to 2
task automatic grant_late_first();
    desc_t      d;
    logic [1:0] resp;
    int         contest_before;

    take_enable = 1'b0;
    submit_linear(2, linear_desc(2, 0, 48'd40_000, 48'd40_000, 1, 256, 64));
    submit_linear(2, linear_desc(2, 0, 48'd41_000, 48'd42_000, 2, 256, 64));
    submit_linear(1, linear_desc(1, 0, 48'd50_000, 48'd60_000, 40, 256, 64));
    wait_heads(8'h06, 2000);
    repeat (PREP_J + 50) @(negedge clk);

    d = linear_desc(0, 0, 48'd70_000, 48'd71_000, 5, 256, 64);
    for (int w = 0; w < 7; w++) wr(creg(0, 8'(4 * w)), d[w], `TNX_RESP_OKAY, "staging");
    grant_watch_clear();
    contest_before = grant_late_contest;
    axi_write(creg(0, `TNX_CR_DESC7), d[7], resp);
    check(resp == `TNX_RESP_OKAY, "grant: submit to the idle context 0");
    model_linear(0, d);

    // Take 1 in the cycle the preparation of 0 ends, and the last point of 2
    // in the next
    for (int n = 0; n < 200 && !(dut.prep_valid && dut.prep_ctx == 3'd0); n++) begin
        @(negedge clk);
        #0.1;
    end
    check(dut.prep_valid && dut.prep_ctx == 3'd0, "grant: preparation of ctx 0 seen");
    grant_take_now(1);
    @(negedge clk);
    grant_take_now(2);
    repeat (80) @(negedge clk);

    grant_check_first(0, 1'b1, 1, IDLE_FIRST_BOUND, "late first point");
    grant_check_first(2, 1'b0, PREPARED_MIN, PREPARED_MAX, "prepared first point");
    check(grant_pop[2] == grant_pop[0] + longint'(GRANT_LATE_ASK) - 1,
          $sformatf("grant: ctx 2 started in cycle %0d, ctx 0 in cycle %0d", grant_pop[2], grant_pop[0]));
    check(grant_late_contest > contest_before, "grant: late first point met a first point the pointer favoured");

    take_enable = 1'b1;
    take_pct    = 100;
    drain(100000);
endtask

// The prepared first point of context 7 asks while the next points of
// contexts 4 to 6 and the first entries of list sweeps on contexts 0 to 3
// pile up ahead of it. The list answers are released OFFSET cycles after the
// first of the four takes, or that many cycles before it when negative.
task automatic grant_first_ahead(input int offset);
    int contest_before;

    take_enable = 1'b0;
    list_hold   = 1'b1;
    submit_linear(7, linear_desc(7, 0, 48'd80_000, 48'd80_000, 1, 256, 64));
    submit_linear(7, linear_desc(7, 0, 48'd81_000, 48'd81_500, 2, 256, 64));
    for (int c = 4; c < 7; c++) begin
        submit_linear(c, linear_desc(c, 0, 48'd90_000 * c, 48'd90_000 * c + 48'd700, 8, 256, 64));
    end
    for (int c = 0; c < 4; c++) submit_list(c, 3, -1, -1);
    wait_heads(8'hF0, 5000);
    repeat (PREP_J + 50) @(negedge clk);

    grant_watch_clear();
    contest_before = grant_first_contest;
    fork
        begin
            repeat (offset > 0 ? offset : 0) @(negedge clk);
            list_hold = 1'b0;
        end
        begin
            repeat (offset < 0 ? -offset : 0) @(negedge clk);
            for (int c = 4; c < CN; c++) begin
                @(negedge clk);
                grant_take_now(c);
            end
        end
    join
    repeat (40) @(negedge clk);

    grant_check_first(7, 1'b0, PREPARED_MIN, PREPARED_MAX, $sformatf("prepared first point, offset %0d", offset));
    check(grant_first_contest > contest_before || offset != 0,
          "grant: prepared first point met other points the pointer favoured");

    take_enable = 1'b1;
    take_pct    = 100;
    drain(100000);
endtask

task automatic test_grant();
    grant_watch = 1'b1;
    grant_late_first();
    for (int k = 0; k < GRANT_OFFSETS; k++) grant_first_ahead(k - GRANT_OFFSETS / 2);
    grant_watch = 1'b0;
    $display("grant late first points contested %0d cycles, prepared first points %0d cycles",
             grant_late_contest, grant_first_contest);
    $display("grant idle first point up to %0d cycles, prepared first point up to %0d cycles",
             grant_idle_worst, grant_prepared_worst);
endtask
