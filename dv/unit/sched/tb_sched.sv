// ============================================================================
// tb_sched.sv
// Four-instance scheduler testbench with sideband
// ============================================================================

`timescale 1ns / 1ps

`include "tnx_defs.vh"

module tb_sched;

    // ------------------------------------------------------------------------
    // Sizes and limits
    // ------------------------------------------------------------------------
    parameter int SB_LAT = 2;

    localparam int NI          = `TNX_INST_N;
    localparam int CN          = `TNX_CTX_N;
    localparam int PTW         = `TNX_PT_W;
    localparam int TW          = `TNX_TONE_W;
    localparam int RAMP        = 16;
    localparam int RAMP_CYCLES = RAMP / 4;
    localparam int MIN_GAP     = `TNX_MIN_START_GAP;
    localparam int MAX_FREQ    = 16;
    localparam int WINDOW      = 256;
    localparam int RECENT      = 24;
    localparam int JOIN_AGE    = 13;

    // Requirement figures
    localparam real FAIR_LIMIT  = 2.0;
    localparam int  DEFER_LIMIT = 3;
    localparam int  START_LIMIT = 4;

    // ------------------------------------------------------------------------
    // Clock, reset and cycle count
    // ------------------------------------------------------------------------
    logic    clk = 1'b0;
    logic    rst_n = 1'b0;
    longint  cycle = 0;
    longint  max_cycles = 2000000;

    always #1.111 clk = ~clk;

    always @(posedge clk) cycle <= cycle + 1;

    // ------------------------------------------------------------------------
    // Instance wiring
    // ------------------------------------------------------------------------
    logic [NI-1:0]       enable;
    logic [31:0]         guard_min      [NI];
    logic [7:0]          guard_bins     [NI];
    logic                guard_write    [NI];
    logic [CN-1:0]       head_valid     [NI];
    logic [CN*PTW-1:0]   head_point     [NI];
    logic [CN*4-1:0]     head_weight    [NI];
    wire  [CN-1:0]       take           [NI];
    wire  [CN-1:0]       defer_inc      [NI];
    wire  [CN-1:0]       ovf_inc        [NI];
    wire                 busy           [NI];
    wire  [1:0]          bank_busy      [NI];
    wire  [15:0]         line_busy      [NI];
    logic                abort_valid    [NI];
    logic [2:0]          abort_ctx      [NI];
    logic [CN-1:0]       ring_credit    [NI];
    wire                 ring_take_valid[NI];
    wire  [2:0]          ring_take_ctx  [NI];
    wire                 ring_ret_valid [NI];
    wire  [2:0]          ring_ret_ctx   [NI];
    logic                credit_return  [NI];
    wire                 point_valid    [NI];
    wire                 point_ready    [NI];
    wire  [PTW-1:0]      point_data     [NI];
    logic                point_start    [NI];
    logic                withdraw_valid [NI];
    logic [2:0]          withdraw_slot  [NI];
    logic [2:0]          withdraw_ctx   [NI];

    wire  [NI-1:0]       claim_valid;
    wire  [NI*TW-1:0]    claim_word;
    wire  [NI*TW-1:0]    claim_guard;
    logic [NI-1:0]       active_valid;
    logic [NI*TW-1:0]    active_word;
    logic [NI*TW-1:0]    active_guard;

    // ------------------------------------------------------------------------
    // Test configuration, per instance and context
    // ------------------------------------------------------------------------
    int      cfg_weight    [NI][CN];
    int      cfg_dwell     [NI][CN];
    int      cfg_settle    [NI][CN];
    int      cfg_remaining [NI][CN];
    int      cfg_points    [NI][CN];
    int      cfg_nfreq     [NI][CN];
    bit      cfg_random_freq[NI][CN];
    int      cfg_rand_base [NI][CN];
    int      cfg_rand_step [NI][CN];
    int      cfg_rand_span [NI][CN];
    logic [31:0] cfg_freq  [NI][CN][MAX_FREQ];
    bit      cfg_lim_en    [NI][CN];
    int      cfg_line      [NI][CN];
    bit      cfg_bank      [NI][CN];
    bit      cfg_bank_valid[NI][CN];
    bit      ring_block    [NI][CN];
    int      head_gap_max  = 3;
    int      ret_lat_min   = 20;
    int      ret_lat_max   = 60;
    bit      fair_exact    = 0;
    bit      deficit_exact = 0;
    bit      weight_follows_sweep = 0;
    int      clamp_hits    = 0;

    // ------------------------------------------------------------------------
    // Results
    // ------------------------------------------------------------------------
    int      errors = 0;
    bit      debug = 0;
    string   test_name;
    string   result_path;
    string   figures [$];

    int      issue_count   [NI];
    int      start_count   [NI];
    int      worst_pass    = 0;
    int      worst_defer_pulses = 0;
    int      max_start_gap = 0;
    int      defer_total   = 0;
    longint  worst_wait    = 0;
    int      seq_ctx       [NI][$];
    longint  start_cycle_log[NI][$];
    longint  end_cycle_log [NI][$];
    int      start_ctx_log [NI][$];
    int      settings_changes   = 0;
    int      changes_with_claim = 0;
    int      claims_after_change = 0;

    function automatic string int_list(input int values[$]);
        string text = "";
        foreach (values[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", values[k])};
        return text;
    endfunction

    function automatic string cycle_list(input longint values[$]);
        string text = "";
        foreach (values[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", values[k])};
        return text;
    endfunction

    function automatic string issue_list();
        int values[$];
        for (int i = 0; i < NI; i++) values.push_back(issue_count[i]);
        return int_list(values);
    endfunction

    task automatic fail(input string msg);
        errors++;
        if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
    endtask

    // ------------------------------------------------------------------------
    // Reference helpers
    // ------------------------------------------------------------------------
    function automatic logic [31:0] guard_of(input logic [24:0] inc, input logic [31:0] minimum,
                                             input logic [7:0] bin_count);
        longint unsigned product;
        longint unsigned bins_guard;
        product    = longint'(inc) * longint'(bin_count);
        bins_guard = (product > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : product;
        return (bins_guard > minimum) ? bins_guard[31:0] : minimum;
    endfunction

    function automatic logic [31:0] ref_guard(input int inst, input logic [24:0] inc);
        return guard_of(inc, guard_min[inst], guard_bins[inst]);
    endfunction

    function automatic bit tones_conflict(input logic [31:0] wa, input logic [31:0] ga,
                                          input logic [31:0] wb, input logic [31:0] gb);
        logic [31:0] distance;
        logic [31:0] gmax;
        distance = (wa > wb) ? wa - wb : wb - wa;
        gmax = (ga > gb) ? ga : gb;
        return distance < gmax;
    endfunction

    function automatic logic [24:0] window_inc(input int dwell);
        longint unsigned full;
        full = 64'h1_0000_0000;
        return 25'(full / longint'(dwell));
    endfunction

    // ------------------------------------------------------------------------
    // Instances, models and scoreboards
    // ------------------------------------------------------------------------
    genvar gi;
    generate
        for (gi = 0; gi < NI; gi = gi + 1) begin : g_inst
            localparam int I = gi;

            // Unit under test
            tnx_sched #(
                .SB_LAT (SB_LAT)
            ) u_dut (
                .clk                 (clk),
                .rst_n               (rst_n),
                .i_instance_id       (2'(I)),
                .i_enable            (enable[I]),
                .i_guard_min         (guard_min[I]),
                .i_guard_bins        (guard_bins[I]),
                .i_guard_write       (guard_write[I]),
                .i_head_valid        (head_valid[I]),
                .i_head_point        (head_point[I]),
                .i_head_weight       (head_weight[I]),
                .o_take              (take[I]),
                .o_defer_inc         (defer_inc[I]),
                .o_ovf_inc           (ovf_inc[I]),
                .o_busy              (busy[I]),
                .o_bank_busy         (bank_busy[I]),
                .o_line_busy         (line_busy[I]),
                .i_abort_valid       (abort_valid[I]),
                .i_abort_ctx         (abort_ctx[I]),
                .i_ring_credit       (ring_credit[I]),
                .o_ring_take_valid   (ring_take_valid[I]),
                .o_ring_take_ctx     (ring_take_ctx[I]),
                .o_ring_return_valid (ring_ret_valid[I]),
                .o_ring_return_ctx   (ring_ret_ctx[I]),
                .i_credit_return     (credit_return[I]),
                .m_point_valid       (point_valid[I]),
                .m_point_ready       (point_ready[I]),
                .m_point_data        (point_data[I]),
                .i_point_start       (point_start[I]),
                .i_withdraw_valid    (withdraw_valid[I]),
                .i_withdraw_slot     (withdraw_slot[I]),
                .i_withdraw_ctx      (withdraw_ctx[I]),
                .m_tone_claim_valid  (claim_valid[I]),
                .m_tone_claim_word   (claim_word[I*TW+:TW]),
                .m_tone_claim_guard  (claim_guard[I*TW+:TW]),
                .s_tone_active_valid (active_valid),
                .s_tone_active_word  (active_word),
                .s_tone_active_guard (active_guard),
                .s_tone_claim_valid  (claim_valid),
                .s_tone_claim_word   (claim_word),
                .s_tone_claim_guard  (claim_guard)
            );

            // ----------------------------------------------------------------
            // Synthesizer model
            // ----------------------------------------------------------------
            logic           pend_valid;
            logic [PTW-1:0] pend_data;
            logic           play_valid;
            logic [PTW-1:0] play_data;
            longint         play_rd;
            longint         play_dwell_end;
            longint         play_end;
            longint         last_start;
            longint         last_end;
            longint         ret_due [$];
            longint         last_ret;

            assign point_ready[I] = !pend_valid && (!play_valid || cycle >= play_rd);

            always @(posedge clk) begin
                point_start[I]    <= 1'b0;
                withdraw_valid[I] <= 1'b0;
                credit_return[I]  <= 1'b0;
                if (!rst_n) begin
                    pend_valid      <= 1'b0;
                    play_valid      <= 1'b0;
                    active_valid[I] <= 1'b0;
                    last_start      <= -1000;
                    last_end        <= -1000;
                    last_ret        <= 0;
                    ret_due.delete();
                end else begin
                    automatic bit     pend_now = pend_valid;
                    automatic longint lat;

                    // Abort of the pending or playing point
                    if (abort_valid[I]) begin
                        if (pend_valid && pend_data[`TNX_PT_CTX] == abort_ctx[I]) begin
                            pend_now          = 1'b0;
                            pend_valid        <= 1'b0;
                            withdraw_valid[I] <= 1'b1;
                            withdraw_slot[I]  <= pend_data[`TNX_PT_SLOT];
                            withdraw_ctx[I]   <= pend_data[`TNX_PT_CTX];
                        end
                        if (play_valid && play_data[`TNX_PT_CTX] == abort_ctx[I] && cycle <= play_dwell_end) begin
                            play_end       <= cycle + RAMP_CYCLES;
                            play_rd        <= cycle + 1;
                            play_dwell_end <= cycle;
                        end
                    end

                    // Accept
                    if (point_valid[I] && point_ready[I]) begin
                        pend_valid <= 1'b1;
                        pend_data  <= point_data[I];
                    end

                    // Start in the next cycle, or end the playing point
                    if (pend_now && (!play_valid || play_end <= cycle) && (cycle + 1 >= last_start + MIN_GAP)) begin
                        automatic int s  = int'(pend_data[`TNX_PT_SETTLE]);
                        automatic int d  = int'(pend_data[`TNX_PT_DWELL]);
                        automatic int len = (s + d + RAMP + 3) / 4;
                        if (play_valid) begin
                            last_end <= play_end;
                            lat = ret_lat_min + $urandom_range(ret_lat_max - ret_lat_min);
                            ret_due.push_back(play_end + lat);
                        end
                        pend_valid      <= 1'b0;
                        play_valid      <= 1'b1;
                        play_data       <= pend_data;
                        play_rd         <= cycle + 1 + (s + d) / 4;
                        play_dwell_end  <= cycle + (s + d + 3) / 4;
                        play_end        <= cycle + len;
                        last_start      <= cycle + 1;
                        point_start[I]  <= 1'b1;
                        active_valid[I] <= 1'b1;
                        active_word[I*TW+:TW]  <= pend_data[`TNX_PT_FCW] >> 16;
                        active_guard[I*TW+:TW] <= pend_data[`TNX_PT_GUARD];
                    end else if (play_valid && play_end <= cycle) begin
                        last_end        <= play_end;
                        play_valid      <= 1'b0;
                        active_valid[I] <= 1'b0;
                        lat = ret_lat_min + $urandom_range(ret_lat_max - ret_lat_min);
                        ret_due.push_back(play_end + lat);
                    end

                    // Record completion returns the pipeline credit, in order
                    if (ret_due.size() > 0 && ret_due[0] <= cycle && cycle > last_ret) begin
                        void'(ret_due.pop_front());
                        credit_return[I] <= 1'b1;
                        last_ret         <= cycle + 1;
                    end
                end
            end

            // Start log
            always @(posedge clk) begin
                if (rst_n && point_start[I]) begin
                    start_count[I]++;
                    start_cycle_log[I].push_back(cycle);
                    start_ctx_log[I].push_back(int'(play_data[`TNX_PT_CTX]));
                    if (last_end > cycle - 64) begin
                        automatic int gap = int'(cycle - last_end);
                        if (gap > max_start_gap) max_start_gap = gap;
                    end
                end
                if (rst_n && play_valid && play_end == cycle) begin
                    end_cycle_log[I].push_back(cycle);
                end
            end

            // ----------------------------------------------------------------
            // Context model
            // ----------------------------------------------------------------
            int head_index [CN];
            int head_pos   [CN];
            int head_wait  [CN];
            longint head_since [CN];

            function automatic logic [47:0] head_fcw(input int c);
                logic [PTW-1:0] h;
                h = head_point[I][c*PTW+:PTW];
                return h[`TNX_PT_FCW];
            endfunction

            function automatic logic [PTW-1:0] build_point(input int c);
                logic [PTW-1:0] p;
                logic [31:0]    word;
                p = '0;
                if (cfg_random_freq[I][c]) begin
                    word = 32'(cfg_rand_base[I][c] + cfg_rand_step[I][c] * $urandom_range(cfg_rand_span[I][c] - 1));
                end else begin
                    word = cfg_freq[I][c][head_pos[c]];
                end
                p[`TNX_PT_CTX]        = 3'(c);
                p[`TNX_PT_FCW]        = {word, 16'(c * 257 + head_index[c])};
                p[`TNX_PT_PHASE]      = 16'(head_index[c] * 97);
                p[`TNX_PT_DWELL]      = 21'(cfg_dwell[I][c]);
                p[`TNX_PT_SETTLE]     = 21'(cfg_settle[I][c]);
                p[`TNX_PT_INC]        = window_inc(cfg_dwell[I][c]);
                p[`TNX_PT_KIND]       = 2'(c % 2);
                p[`TNX_PT_MASK]       = 4'(1 << I);
                p[`TNX_PT_LIM_EN]     = cfg_lim_en[I][c];
                p[`TNX_PT_LINE]       = 4'(cfg_line[I][c]);
                p[`TNX_PT_INDEX]      = 16'(head_index[c]);
                p[`TNX_PT_BANK]       = cfg_bank[I][c];
                p[`TNX_PT_BANK_VALID] = cfg_bank_valid[I][c];
                return p;
            endfunction

            always @(posedge clk) begin
                for (int c = 0; c < CN; c++) begin
                    ring_credit[I][c] <= !ring_block[I][c];
                end
                if (!rst_n) begin
                    head_valid[I] <= '0;
                    for (int c = 0; c < CN; c++) begin
                        head_index[c] = 0;
                        head_pos[c]   = 0;
                        head_wait[c]  = 1;
                    end
                end else begin
                    for (int c = 0; c < CN; c++) begin
                        if (abort_valid[I] && abort_ctx[I] == c) begin
                            head_valid[I][c] <= 1'b0;
                            head_wait[c]      = 1 + $urandom_range(head_gap_max);
                        end else if (take[I][c]) begin
                            head_valid[I][c] <= 1'b0;
                            head_index[c]++;
                            if (cfg_nfreq[I][c] > 0) head_pos[c] = (head_pos[c] + 1) % cfg_nfreq[I][c];
                            if (cfg_remaining[I][c] > 0) cfg_remaining[I][c]--;
                            head_wait[c] = $urandom_range(head_gap_max);
                        end else if (!head_valid[I][c]) begin
                            if (head_wait[c] > 0) begin
                                head_wait[c]--;
                            end else if (cfg_remaining[I][c] != 0) begin
                                head_valid[I][c] <= 1'b1;
                                head_point[I][c*PTW+:PTW] <= build_point(c);
                                head_since[c] = cycle + 1;
                            end
                        end
                    end
                end

                // Weight of the running sweep, zero once its last point is taken
                for (int c = 0; c < CN; c++) begin
                    head_weight[I][c*4+:4] <= (weight_follows_sweep && cfg_remaining[I][c] == 0) ?
                        4'd0 : 4'(cfg_weight[I][c]);
                end
            end

            // ----------------------------------------------------------------
            // Scoreboard
            // ----------------------------------------------------------------
            int          model_deficit [CN];
            int          defer_seen    [CN];
            int          head_passes   [CN];
            longint      last_conflict [CN];
            bit          ovf_seen      [CN];
            bit          ovf_expect    [CN];
            int          slot_next;
            int          slot_ctx   [$];
            int          slot_id    [$];
            int          slot_bank  [$];
            int          slot_line  [$];
            bit          return_expect;
            logic [CN-1:0] passed_now;
            logic [CN-1:0] round_conflict;
            logic          claim_prev;
            int          return_ctx;
            logic [31:0] min_before;
            logic [7:0]  bins_before;
            logic [31:0] claim_guard_expect;
            bit          changed_since_claim;
            int          backlog_age   [CN];
            logic [CN-1:0] part_now;
            logic [CN-1:0] part_d1;
            logic [CN-1:0] part_d2;
            logic [CN-1:0] part_d3;
            logic [CN-1:0] part_round;
            logic [CN-1:0] backlog_prev;

            always @(posedge clk) begin
                if (!rst_n) begin
                    slot_next     = 0;
                    return_expect = 0;
                    passed_now     = '0;
                    round_conflict = '0;
                    claim_prev     = 1'b0;
                    min_before     = guard_min[I];
                    bins_before    = guard_bins[I];
                    changed_since_claim = 0;
                    part_now       = '0;
                    part_d1        = '0;
                    part_d2        = '0;
                    part_d3        = '0;
                    part_round     = '0;
                    backlog_prev   = '0;
                    slot_ctx.delete();
                    slot_id.delete();
                    slot_bank.delete();
                    slot_line.delete();
                    for (int c = 0; c < CN; c++) begin
                        model_deficit[c] = 0;
                        defer_seen[c]    = 0;
                        head_passes[c]   = 0;
                        last_conflict[c] = -1000;
                        ovf_seen[c]      = 0;
                        ovf_expect[c]    = 0;
                        backlog_age[c]   = 0;
                    end
                end else begin
                    automatic logic [CN-1:0] backlog;
                    automatic logic [1:0]    exp_bank = '0;
                    automatic logic [15:0]   exp_line = '0;

                    backlog = head_valid[I] & ring_credit[I];
                    if (abort_valid[I]) backlog[abort_ctx[I]] = 1'b0;

                    // Contexts that take part in the choices, from the fourteenth
                    // cycle in the backlog without a guard write, and their history
                    part_d3 = part_d2;
                    part_d2 = part_d1;
                    part_d1 = part_now;
                    for (int c = 0; c < CN; c++) begin
                        automatic bit live = backlog[c] && !guard_write[I];
                        part_now[c]    = live && backlog_age[c] >= JOIN_AGE;
                        backlog_age[c] = live ? ((backlog_age[c] < JOIN_AGE) ? backlog_age[c] + 1 : JOIN_AGE) : 0;
                    end

                    // Conflicts of each head as seen on the sideband
                    for (int c = 0; c < CN; c++) begin
                        if (head_valid[I][c]) begin
                            automatic logic [PTW-1:0] p = head_point[I][c*PTW+:PTW];
                            automatic logic [31:0] w = p[`TNX_PT_FCW] >> 16;
                            automatic logic [31:0] g = ref_guard(I, p[`TNX_PT_INC]);
                            for (int j = 0; j < NI; j++) begin
                                if (j != I) begin
                                    if ((active_valid[j] && tones_conflict(w, g, active_word[j*TW+:TW], active_guard[j*TW+:TW])) ||
                                        (claim_valid[j] && tones_conflict(w, g, claim_word[j*TW+:TW], claim_guard[j*TW+:TW]))) begin
                                        last_conflict[c] = cycle;
                                    end
                                end
                            end
                        end
                    end

                    // Heads in conflict when a claim of this round rises, and the
                    // contexts that its choice saw
                    if (claim_valid[I] && !claim_prev) begin
                        for (int c = 0; c < CN; c++) if (cycle - last_conflict[c] <= RECENT) round_conflict[c] = 1'b1;
                        part_round = part_round | (part_d3 & backlog_prev);
                    end

                    // Model choice without conflicts, among the contexts that
                    // took part three cycles before the claim rose
                    if (claim_valid[I] && !claim_prev) begin
                        automatic int expected = -1;
                        automatic int claimed = -1;
                        for (int c = 0; c < CN; c++) begin
                            if (part_d3[c] && (expected < 0 || model_deficit[c] > model_deficit[expected])) expected = c;
                            if (u_dut.claim_ctx_reg[c]) claimed = c;
                        end
                        if (fair_exact && expected != claimed)
                            fail($sformatf("inst %0d claimed ctx %0d, model chooses %0d from %b", I, claimed, expected, part_d3));
                    end

                    // Claim tone at its rise, under the settings of the cycle before
                    if (claim_valid[I] && !claim_prev) begin
                        automatic int r = -1;
                        for (int c = 0; c < CN; c++) if (u_dut.claim_ctx_reg[c]) r = c;
                        if (r < 0) begin
                            fail($sformatf("inst %0d claim rose with no context", I));
                        end else begin
                            automatic logic [PTW-1:0] p = head_point[I][r*PTW+:PTW];
                            automatic logic [47:0] fcw = p[`TNX_PT_FCW];
                            claim_guard_expect = guard_of(p[`TNX_PT_INC], min_before, bins_before);
                            if (claim_word[I*TW+:TW] != fcw[47:16])
                                fail($sformatf("inst %0d ctx %0d claim word %h expected %h", I, r, claim_word[I*TW+:TW], fcw[47:16]));
                            if (claim_guard[I*TW+:TW] != claim_guard_expect)
                                fail($sformatf("inst %0d ctx %0d claim guard %h expected %h%s", I, r, claim_guard[I*TW+:TW],
                                               claim_guard_expect, changed_since_claim ? ", first claim after a settings change" : ""));
                        end
                        if (changed_since_claim) claims_after_change++;
                        changed_since_claim = 0;
                    end
                    claim_prev = claim_valid[I];

                    // Settings changes
                    if (guard_min[I] != min_before || guard_bins[I] != bins_before) begin
                        settings_changes++;
                        if (claim_valid[I]) changes_with_claim++;
                        changed_since_claim = 1;
                    end
                    min_before  = guard_min[I];
                    bins_before = guard_bins[I];

                    // Deferral pulses
                    if (debug && passed_now != defer_inc[I])
                        $display("[%0d] inst %0d bench passes %b design deferrals %b", cycle, I, passed_now, defer_inc[I]);
                    passed_now = '0;
                    for (int c = 0; c < CN; c++) begin
                        if (defer_inc[I][c]) begin
                            defer_seen[c]++;
                            defer_total++;
                            if (defer_seen[c] > worst_defer_pulses) worst_defer_pulses = defer_seen[c];
                        end
                    end

                    // Ring overflow pulses, once per head seen without a ring credit
                    for (int c = 0; c < CN; c++) begin
                        if (ovf_inc[I][c] != ovf_expect[c]) fail($sformatf("inst %0d ctx %0d ovf pulse %0d expected %0d", I, c, ovf_inc[I][c], ovf_expect[c]));
                        ovf_expect[c] = 0;
                        if (!head_valid[I][c]) begin
                            ovf_seen[c] = 0;
                        end else if (enable[I] && !ring_credit[I][c] && !(abort_valid[I] && abort_ctx[I] == c) && !ovf_seen[c]) begin
                            ovf_seen[c]   = 1;
                            ovf_expect[c] = 1;
                        end
                    end

                    // Occupancy against the slot model
                    for (int s = 0; s < slot_ctx.size(); s++) begin
                        if (slot_bank[s] >= 0) exp_bank[slot_bank[s]] = 1'b1;
                        if (slot_line[s] >= 0) exp_line[slot_line[s]] = 1'b1;
                    end
                    if (busy[I] != (slot_ctx.size() > 0)) fail($sformatf("inst %0d busy %0d with %0d slots", I, busy[I], slot_ctx.size()));
                    if (bank_busy[I] != exp_bank) fail($sformatf("inst %0d bank busy %b expected %b", I, bank_busy[I], exp_bank));
                    if (line_busy[I] != exp_line) fail($sformatf("inst %0d line busy %h expected %h", I, line_busy[I], exp_line));

                    // Ring credit return after a withdrawal
                    if (ring_ret_valid[I] != return_expect) fail($sformatf("inst %0d ring return %0d expected %0d", I, ring_ret_valid[I], return_expect));
                    if (return_expect && ring_ret_ctx[I] != return_ctx) fail($sformatf("inst %0d ring return ctx %0d expected %0d", I, ring_ret_ctx[I], return_ctx));
                    return_expect = 0;

                    // Issue
                    if (point_valid[I] && point_ready[I]) begin
                        automatic logic [PTW-1:0] p = point_data[I];
                        automatic int r = int'(p[`TNX_PT_CTX]);
                        automatic int wsum = 0;
                        automatic int limit = 0;

                        issue_count[I]++;
                        seq_ctx[I].push_back(r);
                        if (take[I] != (8'd1 << r)) fail($sformatf("inst %0d take %b for ctx %0d", I, take[I], r));
                        if (!ring_take_valid[I] || ring_take_ctx[I] != r) fail($sformatf("inst %0d ring take missing", I));
                        if (!backlog[r]) fail($sformatf("inst %0d issued ctx %0d that is not backlogged", I, r));
                        if (p[`TNX_PT_FCW] != head_fcw(r)) fail($sformatf("inst %0d ctx %0d issued a stale head", I, r));
                        if (p[`TNX_PT_GUARD] != claim_guard_expect) fail($sformatf("inst %0d guard %h expected %h", I, p[`TNX_PT_GUARD], claim_guard_expect));
                        if (int'(p[`TNX_PT_SLOT]) != slot_next) fail($sformatf("inst %0d slot %0d expected %0d", I, p[`TNX_PT_SLOT], slot_next));
                        if (p[`TNX_PT_DEFERRED] != (defer_seen[r] > 0)) fail($sformatf("inst %0d ctx %0d deferred flag %0d after %0d pulses", I, r, p[`TNX_PT_DEFERRED], defer_seen[r]));
                        if (slot_ctx.size() >= 8) fail($sformatf("inst %0d issued with every slot held", I));
                        if (cycle - head_since[r] > worst_wait) worst_wait = cycle - head_since[r];

                        slot_ctx.push_back(r);
                        slot_id.push_back(slot_next);
                        slot_bank.push_back(p[`TNX_PT_BANK_VALID] ? int'(p[`TNX_PT_BANK]) : -1);
                        slot_line.push_back(p[`TNX_PT_LIM_EN] ? int'(p[`TNX_PT_LINE]) : -1);
                        slot_next = (slot_next + 1) % 8;

                        for (int c = 0; c < CN; c++) begin
                            if (deficit_exact && model_deficit[c] != int'(u_dut.u_select.deficit_reg[c]))
                                fail($sformatf("inst %0d ctx %0d deficit %0d, model %0d", I, c,
                                               u_dut.u_select.deficit_reg[c], model_deficit[c]));
                        end

                        if (debug) begin
                            for (int c = 0; c < CN; c++) begin
                                if (model_deficit[c] != int'(u_dut.u_select.deficit_reg[c]))
                                    $display("[%0d] inst %0d ctx %0d model deficit %0d design %0d", cycle, I, c, model_deficit[c], u_dut.u_select.deficit_reg[c]);
                            end
                            $display("[%0d] inst %0d issue ctx %0d eligible %b skip %b conflict %b urgent %b", cycle, I, r,
                                u_dut.u_select.eligible_reg, u_dut.u_select.skip_reg, u_dut.u_select.conflict_reg, u_dut.u_select.urgent_reg);
                        end

                        // Points passed over while ranked ahead and conflicting. Only a
                        // context that took part in a choice of the round and stayed
                        // in the backlog counts, whether it still takes part or not.
                        for (int c = 0; c < CN; c++) begin
                            if (c != r && part_round[c] && round_conflict[c] &&
                                (model_deficit[c] > model_deficit[r] || (model_deficit[c] == model_deficit[r] && c < r))) begin
                                head_passes[c]++;
                                passed_now[c] = 1'b1;
                                if (head_passes[c] > worst_pass) worst_pass = head_passes[c];
                                if (debug && head_passes[c] > DEFER_LIMIT)
                                    $display("[%0d] inst %0d ctx %0d passed %0d times, by ctx %0d, urgent %b deficits c %0d r %0d",
                                             cycle, I, c, head_passes[c], r, u_dut.u_select.urgent_reg,
                                             model_deficit[c], model_deficit[r]);
                            end
                        end

                        round_conflict = '0;
                        part_round     = '0;

                        // Model deficit update. The design sums the weights for the clamp a cycle
                        // after the issue, so a sweep that ends with this point is left out.
                        for (int c = 0; c < CN; c++) if (backlog[c]) wsum += int'(head_weight[I][c*4+:4]);
                        for (int k = 0; k < CN; k++) limit += int'(head_weight[I][k*4+:4]);
                        if (weight_follows_sweep && int'(p[`TNX_PT_INDEX]) == cfg_points[I][r] - 1)
                            limit -= int'(head_weight[I][r*4+:4]);
                        limit = 2 * limit;
                        for (int c = 0; c < CN; c++) begin
                            if (!backlog[c]) begin
                                model_deficit[c] = 0;
                            end else begin
                                model_deficit[c] += int'(head_weight[I][c*4+:4]);
                                if (c == r) model_deficit[c] -= wsum;
                                if (model_deficit[c] > limit || model_deficit[c] < -limit) clamp_hits++;
                                if (model_deficit[c] > limit) model_deficit[c] = limit;
                                if (model_deficit[c] < -limit) model_deficit[c] = -limit;
                            end
                        end
                    end else if (take[I] != 0 || ring_take_valid[I]) begin
                        fail($sformatf("inst %0d take without issue", I));
                    end

                    // Pipeline credit release
                    if (withdraw_valid[I]) begin
                        if (slot_ctx.size() == 0) begin
                            fail($sformatf("inst %0d withdraw with no slot held", I));
                        end else begin
                            if (slot_id[$] != int'(withdraw_slot[I])) fail($sformatf("inst %0d withdraw slot %0d, youngest %0d", I, withdraw_slot[I], slot_id[$]));
                            return_expect = 1;
                            return_ctx    = slot_ctx[$];
                            slot_next     = slot_id[$];
                            void'(slot_ctx.pop_back());
                            void'(slot_id.pop_back());
                            void'(slot_bank.pop_back());
                            void'(slot_line.pop_back());
                        end
                    end
                    if (credit_return[I]) begin
                        if (slot_ctx.size() == 0) begin
                            fail($sformatf("inst %0d credit return with no slot held", I));
                        end else begin
                            void'(slot_ctx.pop_front());
                            void'(slot_id.pop_front());
                            void'(slot_bank.pop_front());
                            void'(slot_line.pop_front());
                        end
                    end

                    // A new head starts its own counts, and a context out of the
                    // backlog is no longer passed over
                    part_round = part_round & backlog;
                    backlog_prev = backlog;
                    for (int c = 0; c < CN; c++) begin
                        if (!head_valid[I][c]) begin
                            round_conflict[c] = 1'b0;
                            defer_seen[c]  = 0;
                            head_passes[c] = 0;
                        end
                    end
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Sideband checker
    // ------------------------------------------------------------------------
    tnx_sched_sideband_checker #(
        .WAIT_LIMIT (128)
    ) u_sideband_checker (
        .clk          (clk),
        .rst_n        (rst_n),
        .active_valid (active_valid),
        .active_word  (active_word),
        .active_guard (active_guard),
        .claim_valid  (claim_valid),
        .claim_word   (claim_word),
        .claim_guard  (claim_guard)
    );

    // Conflicting active tones, counted here as well so that a test reports it
    always @(posedge clk) begin
        if (rst_n) begin
            for (int i = 0; i < NI; i++) begin
                for (int k = i + 1; k < NI; k++) begin
                    if (active_valid[i] && active_valid[k] &&
                        tones_conflict(active_word[i*TW+:TW], active_guard[i*TW+:TW], active_word[k*TW+:TW], active_guard[k*TW+:TW])) begin
                        fail($sformatf("instances %0d and %0d play conflicting tones", i, k));
                    end
                end
            end
        end
    end

    // Sideband trace with +debug
    initial debug = $test$plusargs("debug");

    logic [NI-1:0] debug_claim_prev;
    logic [NI-1:0] debug_active_prev;

    always @(posedge clk) begin
        debug_claim_prev  <= claim_valid;
        debug_active_prev <= active_valid;
        if (debug && rst_n) begin
            for (int i = 0; i < NI; i++) begin
                if (claim_valid[i] != debug_claim_prev[i])
                    $display("[%0d] inst %0d claim %b word %h guard %h", cycle, i, claim_valid[i], claim_word[i*TW+:TW], claim_guard[i*TW+:TW]);
                if (active_valid[i] != debug_active_prev[i])
                    $display("[%0d] inst %0d active %b word %h guard %h", cycle, i, active_valid[i], active_word[i*TW+:TW], active_guard[i*TW+:TW]);
                if (abort_valid[i])
                    $display("[%0d] inst %0d abort ctx %0d", cycle, i, abort_ctx[i]);
                if (point_valid[i] && point_ready[i])
                    $display("[%0d] inst %0d issue ctx %0d", cycle, i, point_data[i][`TNX_PT_CTX]);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Test tasks
    // ------------------------------------------------------------------------
    task automatic wait_cycles(input int n);
        repeat (n) @(posedge clk);
    endtask

    task automatic clear_config();
        weight_follows_sweep = 0;
        for (int i = 0; i < NI; i++) begin
            enable[i]      = 1'b0;
            guard_min[i]   = 32'h0001_0000;
            guard_bins[i]  = 8'd1;
            guard_write[i] = 1'b0;
            abort_valid[i] = 1'b0;
            abort_ctx[i]   = 3'd0;
            for (int c = 0; c < CN; c++) begin
                cfg_weight[i][c]      = 1;
                cfg_dwell[i][c]       = 256;
                cfg_settle[i][c]      = 64;
                cfg_remaining[i][c]   = 0;
                cfg_points[i][c]      = 0;
                cfg_nfreq[i][c]       = 1;
                cfg_random_freq[i][c] = 0;
                cfg_rand_base[i][c]   = 0;
                cfg_rand_step[i][c]   = 0;
                cfg_rand_span[i][c]   = 1;
                cfg_lim_en[i][c]      = 0;
                cfg_line[i][c]        = 0;
                cfg_bank[i][c]        = 0;
                cfg_bank_valid[i][c]  = 0;
                ring_block[i][c]      = 0;
                for (int f = 0; f < MAX_FREQ; f++) cfg_freq[i][c][f] = 32'h0800_0000 * (i + 1) + 32'h0001_0000 * c;
            end
        end
    endtask

    task automatic reset_all(input int cycles);
        @(negedge clk);
        rst_n = 1'b0;
        wait_cycles(cycles);
        @(negedge clk);
        rst_n = 1'b1;
    endtask

    task automatic abort(input int inst, input int ctx);
        @(negedge clk);
        abort_valid[inst] = 1'b1;
        abort_ctx[inst]   = 3'(ctx);
        @(negedge clk);
        abort_valid[inst] = 1'b0;
    endtask

    // Worst deviation over every window of WINDOW issues from index first on
    function automatic real window_error(input int inst, input int first, input int weights[CN]);
        int   counts[CN];
        int   total_weight = 0;
        real  worst = 0.0;
        int   n = seq_ctx[inst].size();
        for (int c = 0; c < CN; c++) total_weight += weights[c];
        if (n - first < WINDOW) return 99.0;
        for (int c = 0; c < CN; c++) counts[c] = 0;
        for (int k = first; k < first + WINDOW; k++) counts[seq_ctx[inst][k]]++;
        for (int s = first; s + WINDOW <= n; s++) begin
            if (s > first) begin
                counts[seq_ctx[inst][s-1]]--;
                counts[seq_ctx[inst][s+WINDOW-1]]++;
            end
            for (int c = 0; c < CN; c++) begin
                real share = real'(WINDOW) * real'(weights[c]) / real'(total_weight);
                real err = real'(counts[c]) - share;
                if (err < 0.0) err = -err;
                if (err > worst) worst = err;
            end
        end
        return worst;
    endfunction

    // ------------------------------------------------------------------------
    // Fairness: all contexts backlogged, no conflicts, random weights
    // ------------------------------------------------------------------------
    task automatic test_fairness();
        real worst = 0.0;
        int  rounds = 5;
        int  points = 1100;
        fair_exact = 1;
        for (int round = 0; round < rounds; round++) begin
            int weights [NI][CN];
            int first [NI];
            clear_config();
            for (int i = 0; i < NI; i++) begin
                for (int c = 0; c < CN; c++) begin
                    case (round)
                        0:       weights[i][c] = (i == 0) ? 1 : (c == 0 ? 15 : 1 + (c * i) % 15);
                        1:       weights[i][c] = (c == i) ? 1 : 15;
                        default: weights[i][c] = 1 + $urandom_range(14);
                    endcase
                    cfg_weight[i][c]    = weights[i][c];
                    cfg_remaining[i][c] = -1;
                    cfg_freq[i][c][0]   = 32'h1000_0000 * (i + 1) + 32'h0010_0000 * c;
                end
                enable[i] = 1'b1;
                first[i]  = seq_ctx[i].size();
            end
            reset_all(5 + round);
            while (seq_ctx[0].size() - first[0] < points) wait_cycles(100);
            for (int i = 0; i < NI; i++) begin
                int  w[CN];
                int  wq[$];
                real e;
                for (int c = 0; c < CN; c++) begin
                    w[c] = weights[i][c];
                    wq.push_back(w[c]);
                end
                e = window_error(i, first[i], w);
                figures.push_back($sformatf("round %0d instance %0d weights %s: %0d points, worst window error %0.3f",
                                            round, i, int_list(wq), seq_ctx[i].size() - first[i], e));
                if (e > worst) worst = e;
            end
        end
        figures.push_back($sformatf("worst_fairness_error %0.3f (limit %0.1f)", worst, FAIR_LIMIT));
        figures.push_back($sformatf("max_start_gap_cycles %0d (limit %0d)", max_start_gap, START_LIMIT));
        figures.push_back($sformatf("deferral_pulses %0d (expected 0)", defer_total));
        if (worst > FAIR_LIMIT) fail("fairness error above limit");
        if (max_start_gap > START_LIMIT) fail("start gap above limit");
        if (defer_total != 0) fail("deferrals counted without conflicts");
    endtask

    // ------------------------------------------------------------------------
    // Sweeps of different lengths that end one after another
    // ------------------------------------------------------------------------
    task automatic test_sweep_end();
        int weight_set [2][CN] = '{'{10, 13, 7, 2, 4, 15, 9, 15}, '{5, 10, 8, 8, 2, 12, 7, 4}};
        int length_set [2][CN] = '{'{26, 12, 55, 58, 26, 49, 33, 56}, '{43, 22, 25, 49, 17, 52, 25, 11}};
        int rounds = 3;
        fair_exact    = 1;
        deficit_exact = 1;
        for (int round = 0; round < rounds; round++) begin
            int first [NI];
            int total [NI];
            bit done;
            clear_config();
            weight_follows_sweep = 1;
            for (int i = 0; i < NI; i++) begin
                total[i] = 0;
                for (int c = 0; c < CN; c++) begin
                    if (round == 0 && i < 2) begin
                        cfg_weight[i][c] = weight_set[i][c];
                        cfg_points[i][c] = length_set[i][c];
                    end else begin
                        cfg_weight[i][c] = 1 + $urandom_range(14);
                        cfg_points[i][c] = 10 + $urandom_range(50);
                    end
                    cfg_remaining[i][c] = cfg_points[i][c];
                    cfg_freq[i][c][0]   = 32'h1000_0000 * (i + 1) + 32'h0010_0000 * c;
                    total[i] += cfg_points[i][c];
                end
                enable[i] = 1'b1;
                first[i]  = seq_ctx[i].size();
            end
            reset_all(5 + round);
            do begin
                wait_cycles(100);
                done = 1;
                for (int i = 0; i < NI; i++) if (seq_ctx[i].size() - first[i] < total[i]) done = 0;
            end while (!done);
            wait_cycles(100);
            for (int i = 0; i < NI; i++) begin
                int wq[$];
                int lq[$];
                for (int c = 0; c < CN; c++) begin
                    wq.push_back(cfg_weight[i][c]);
                    lq.push_back(cfg_points[i][c]);
                end
                figures.push_back($sformatf("round %0d instance %0d weights %s, points %s", round, i,
                                            int_list(wq), int_list(lq)));
                if (seq_ctx[i].size() - first[i] != total[i])
                    fail($sformatf("instance %0d issued %0d of %0d points", i, seq_ctx[i].size() - first[i], total[i]));
            end
        end
        figures.push_back($sformatf("clamped deficit updates %0d", clamp_hits));
        figures.push_back($sformatf("deferral_pulses %0d (expected 0)", defer_total));
        if (clamp_hits == 0) fail("no deficit reached the clamp");
        if (defer_total != 0) fail("deferrals counted without conflicts");
    endtask

    // ------------------------------------------------------------------------
    // Deferral bound with dense conflicts, different dwells and guards
    // ------------------------------------------------------------------------
    task automatic test_deferral(input int cycles, input bit vary_guards, input int span);
        int dwell_of [NI] = '{256, 1024, 512, 2048};
        logic [31:0] gmin_of [NI] = '{32'h0040_0000, 32'h0100_0000, 32'h0010_0000, 32'h0200_0000};
        logic [7:0]  bins_of [NI] = '{8'd8, 8'd1, 8'd4, 8'd2};
        clear_config();
        for (int i = 0; i < NI; i++) begin
            if (vary_guards) begin
                guard_min[i]  = gmin_of[i];
                guard_bins[i] = bins_of[i];
            end else begin
                guard_min[i]  = 32'h0100_0000;
                guard_bins[i] = 8'd2;
            end
            for (int c = 0; c < CN; c++) begin
                cfg_weight[i][c]      = 1 + $urandom_range(14);
                cfg_remaining[i][c]   = -1;
                cfg_dwell[i][c]       = vary_guards ? dwell_of[i] : 256;
                cfg_random_freq[i][c] = 1;
                cfg_rand_base[i][c]   = 32'h2000_0000;
                cfg_rand_step[i][c]   = 32'h0200_0000;
                cfg_rand_span[i][c]   = span;
            end
            enable[i] = 1'b1;
        end
        reset_all(4);
        wait_cycles(cycles);
        figures.push_back($sformatf("issues per instance %s", issue_list()));
        figures.push_back($sformatf("worst_deferral %0d points passed over (limit %0d)", worst_pass, DEFER_LIMIT));
        figures.push_back($sformatf("worst deferral pulses for one point %0d", worst_defer_pulses));
        figures.push_back($sformatf("deferral pulses %0d", defer_total));
        figures.push_back($sformatf("longest head wait %0d cycles", worst_wait));
        if (worst_pass > DEFER_LIMIT) fail("a point was passed over by more than the limit");
        for (int i = 0; i < NI; i++) if (issue_count[i] < 100) fail($sformatf("instance %0d made little progress", i));
    endtask

    // ------------------------------------------------------------------------
    // Two instances claim the same tone in the same cycle
    // ------------------------------------------------------------------------
    task automatic test_same_freq();
        int pairs [3][2] = '{'{1, 2}, '{0, 3}, '{2, 3}};
        for (int n = 0; n < 3; n++) begin
            int lo = pairs[n][0];
            int hi = pairs[n][1];
            int s_lo;
            int s_hi;
            longint rise_lo = -1;
            longint rise_hi = -1;
            clear_config();
            for (int i = 0; i < NI; i++) begin
                start_cycle_log[i].delete();
                start_ctx_log[i].delete();
                end_cycle_log[i].delete();
            end
            cfg_remaining[lo][5] = 1;
            cfg_remaining[hi][5] = 1;
            cfg_freq[lo][5][0]   = 32'h3000_0000;
            cfg_freq[hi][5][0]   = 32'h3000_0000;
            enable[lo] = 1'b1;
            enable[hi] = 1'b1;
            reset_all(3);
            fork
                begin
                    @(posedge claim_valid[lo]);
                    rise_lo = cycle;
                end
                begin
                    @(posedge claim_valid[hi]);
                    rise_hi = cycle;
                end
            join
            wait_cycles(600);
            s_lo = start_cycle_log[lo].size();
            s_hi = start_cycle_log[hi].size();
            figures.push_back($sformatf("instances %0d and %0d: claims rose in cycles %0d and %0d, starts %s and %s, first point ends %s",
                                        lo, hi, rise_lo, rise_hi, cycle_list(start_cycle_log[lo]), cycle_list(start_cycle_log[hi]),
                                        cycle_list(end_cycle_log[lo])));
            if (rise_lo != rise_hi) fail("claims did not rise in the same cycle");
            if (s_lo != 1 || s_hi != 1) fail("both points must play once");
            else if (!(start_cycle_log[lo][0] < start_cycle_log[hi][0])) fail("the lower index did not play first");
            else if (end_cycle_log[lo].size() == 0 || start_cycle_log[hi][0] <= end_cycle_log[lo][0]) fail("second point overlapped the first");
        end
    endtask

    // ------------------------------------------------------------------------
    // Lost claim: the loser's other context goes next
    // ------------------------------------------------------------------------
    // Instance 1 loses its claim on F to the older one of instance 0, which is
    // then withdrawn by an abort, so that F is free again before instance 1
    // selects. The lost context must still wait for the next selection.
    task automatic test_lost_claim();
        for (int offset = 0; offset <= 12; offset++) begin
            longint rise_lo = -1;
            longint rise_hi = -1;
            logic [TW-1:0] word_hi;
            clear_config();
            for (int i = 0; i < NI; i++) begin
                start_count[i] = 0;
                start_cycle_log[i].delete();
                start_ctx_log[i].delete();
                end_cycle_log[i].delete();
            end
            cfg_remaining[0][5] = 1;
            cfg_freq[0][5][0]   = 32'h3000_0000;
            cfg_remaining[1][5] = 1;
            cfg_freq[1][5][0]   = 32'h3000_0000;
            cfg_remaining[1][6] = 1;
            cfg_freq[1][6][0]   = 32'h5000_0000;
            enable[0] = 1'b1;
            enable[1] = 1'b1;
            reset_all(3);
            fork
                begin
                    @(posedge claim_valid[0]);
                    rise_lo = cycle;
                end
                begin
                    @(posedge claim_valid[1]);
                    rise_hi = cycle;
                    word_hi = claim_word[1*TW+:TW];
                end
            join
            wait_cycles(offset);
            cfg_remaining[0][5] = 0;
            abort(0, 5);
            wait_cycles(800);
            figures.push_back($sformatf("offset %0d: claims rose in cycles %0d and %0d, instance 1 started contexts %s",
                                        offset, rise_lo, rise_hi, int_list(start_ctx_log[1])));
            if (rise_hi < rise_lo || word_hi != cfg_freq[1][5][0]) fail($sformatf("offset %0d: instance 1 did not claim F after instance 0", offset));
            else if (start_ctx_log[1].size() != 2) fail($sformatf("offset %0d: instance 1 must play both points", offset));
            else if (start_ctx_log[1][0] != 6) fail($sformatf("offset %0d: context 5 was claimed again before a selection", offset));
        end
    endtask

    // ------------------------------------------------------------------------
    // DR-8 case A: a conflicting context with a low deficit
    // ------------------------------------------------------------------------
    task automatic test_dr8a();
        longint neighbour_start;
        longint neighbour_end;
        longint ctx0_start = -1;
        int     during = 0;
        clear_config();
        // Context 0 of instance 0 plays a free tone first, then one on the
        // tone of the long point of instance 1
        for (int c = 0; c < CN; c++) begin
            cfg_weight[0][c]    = 1;
            cfg_remaining[0][c] = -1;
            cfg_freq[0][c][0]   = 32'h5000_0000 + 32'h0100_0000 * c;
        end
        cfg_nfreq[0][0]     = 2;
        cfg_freq[0][0][1]   = 32'h3000_0000;
        cfg_remaining[0][0] = 2;
        cfg_remaining[1][0] = 1;
        cfg_dwell[1][0]     = 65536;
        cfg_freq[1][0][0]   = 32'h3000_0000;
        enable[0]           = 1'b1;
        reset_all(3);
        wait (start_count[0] == 1);
        @(negedge clk);
        enable[1] = 1'b1;
        wait (start_count[1] == 1);
        neighbour_start = start_cycle_log[1][0];
        wait (end_cycle_log[1].size() == 1);
        neighbour_end = end_cycle_log[1][0];
        wait_cycles(400);
        for (int k = 0; k < start_ctx_log[0].size(); k++) begin
            if (start_ctx_log[0][k] == 0 && k > 0 && ctx0_start < 0) ctx0_start = start_cycle_log[0][k];
            if (start_cycle_log[0][k] > neighbour_start && start_cycle_log[0][k] < neighbour_end) during++;
        end
        figures.push_back($sformatf("instance 0 started %0d points during the neighbour point", during));
        figures.push_back($sformatf("neighbour point ended in cycle %0d, context 0 started in cycle %0d", neighbour_end, ctx0_start));
        figures.push_back($sformatf("worst_deferral %0d points passed over (limit %0d)", worst_pass, DEFER_LIMIT));
        figures.push_back($sformatf("deferral pulses %0d", defer_total));
        if (ctx0_start < 0 || ctx0_start < neighbour_end || ctx0_start - neighbour_end > 16) fail("context 0 was not served right after the neighbour point");
        if (worst_pass > DEFER_LIMIT) fail("context 0 was passed over by more than the limit");
        if (defer_total < DEFER_LIMIT) fail("context 0 deferrals were not counted");
    endtask

    // ------------------------------------------------------------------------
    // DR-8 case B: one client against a neighbour that plays continuously
    // ------------------------------------------------------------------------
    task automatic test_dr8b();
        int max_run = 0;
        int run = 0;
        clear_config();
        cfg_remaining[0][2] = -1;
        cfg_freq[0][2][0]   = 32'h3000_0000;
        cfg_remaining[1][6] = -1;
        cfg_freq[1][6][0]   = 32'h3000_0000;
        cfg_dwell[1][6]     = 1024;
        enable[0] = 1'b1;
        enable[1] = 1'b1;
        reset_all(3);
        wait_cycles(60000);
        // Longest run of neighbour points between two points of instance 0
        begin
            int a = 0;
            int b = 0;
            while (a < start_cycle_log[0].size() || b < start_cycle_log[1].size()) begin
                if (b < start_cycle_log[1].size() && (a >= start_cycle_log[0].size() || start_cycle_log[1][b] < start_cycle_log[0][a])) begin
                    run++;
                    if (run > max_run) max_run = run;
                    b++;
                end else begin
                    run = 0;
                    a++;
                end
            end
        end
        figures.push_back($sformatf("points: instance 0 %0d, instance 1 %0d, longest neighbour run %0d",
                                    start_count[0], start_count[1], max_run));
        figures.push_back($sformatf("deferral pulses %0d", defer_total));
        if (start_count[0] < 20) fail("the single client made no progress");
        if (max_run > 2) fail("the neighbour ran more than two points in a row");
    endtask

    // ------------------------------------------------------------------------
    // DR-9: abort of an urgent claim while a neighbour raises its own
    // ------------------------------------------------------------------------
    task automatic test_dr9();
        for (int offset = -6; offset <= 6; offset++) begin
            int b_start;
            int c_start;
            longint long_end;
            clear_config();
            for (int i = 0; i < NI; i++) begin
                start_count[i] = 0;
                start_cycle_log[i].delete();
                start_ctx_log[i].delete();
                end_cycle_log[i].delete();
            end
            // Instance 2 holds a long wide tone over all three
            guard_min[2]        = 32'h1000_0000;
            cfg_remaining[2][0] = 1;
            cfg_dwell[2][0]     = 4096;
            cfg_freq[2][0][0]   = 32'h3000_0000;
            // Instance 1: urgent context 3 at Fa, then context 4 at Fb
            cfg_remaining[1][3] = -1;
            cfg_freq[1][3][0]   = 32'h2C00_0000;
            cfg_remaining[1][4] = 1;
            cfg_freq[1][4][0]   = 32'h3400_0000;
            // Instance 0: context 1 at Fc, close to Fb
            cfg_remaining[0][1] = 1;
            cfg_freq[0][1][0]   = 32'h3480_0000;
            guard_min[0]        = 32'h0200_0000;
            guard_min[1]        = 32'h0200_0000;
            enable[2] = 1'b1;
            reset_all(3);
            wait (start_count[2] == 1);
            @(negedge clk);
            enable[1] = 1'b1;
            wait_cycles(200);
            if (offset < 0) begin
                @(negedge clk);
                enable[0] = 1'b1;
                wait_cycles(-offset);
                cfg_remaining[1][3] = 0;
                abort(1, 3);
            end else begin
                cfg_remaining[1][3] = 0;
                abort(1, 3);
                wait_cycles(offset);
                @(negedge clk);
                enable[0] = 1'b1;
            end
            wait (end_cycle_log[2].size() == 1);
            long_end = end_cycle_log[2][0];
            wait_cycles(1000);
            b_start = -1;
            c_start = -1;
            for (int k = 0; k < start_ctx_log[1].size(); k++) if (start_ctx_log[1][k] == 4) b_start = int'(start_cycle_log[1][k] - long_end);
            for (int k = 0; k < start_ctx_log[0].size(); k++) if (start_ctx_log[0][k] == 1) c_start = int'(start_cycle_log[0][k] - long_end);
            figures.push_back($sformatf("offset %0d: Fb started %0d, Fc started %0d cycles after the long tone", offset, b_start, c_start));
            if (b_start < 0 || c_start < 0) fail($sformatf("offset %0d: a claim never won", offset));
        end
    endtask

    // ------------------------------------------------------------------------
    // Random traffic with aborts, full rings, enable and credit backpressure
    // ------------------------------------------------------------------------
    task automatic test_random(input int cycles);
        clear_config();
        ret_lat_min = 10;
        ret_lat_max = 1500;
        for (int i = 0; i < NI; i++) begin
            guard_min[i]  = 32'h0080_0000 << i;
            guard_bins[i] = 8'(1 + i);
            for (int c = 0; c < CN; c++) begin
                cfg_weight[i][c]      = 1 + $urandom_range(14);
                cfg_remaining[i][c]   = -1;
                cfg_dwell[i][c]       = 256 << $urandom_range(2);
                cfg_settle[i][c]      = 64 + 4 * $urandom_range(40);
                cfg_random_freq[i][c] = 1;
                cfg_rand_base[i][c]   = 32'h1000_0000;
                cfg_rand_step[i][c]   = 32'h0100_0000;
                cfg_rand_span[i][c]   = 64;
                cfg_lim_en[i][c]      = $urandom_range(1);
                cfg_line[i][c]        = $urandom_range(15);
                cfg_bank[i][c]        = $urandom_range(1);
                cfg_bank_valid[i][c]  = $urandom_range(1);
            end
            enable[i] = 1'b1;
        end
        reset_all(4);
        for (int t = 0; t < cycles; t += 50) begin
            wait_cycles(50);
            @(negedge clk);
            for (int i = 0; i < NI; i++) begin
                int pick = $urandom_range(99);
                if (pick < 3) begin
                    abort_valid[i] = 1'b1;
                    abort_ctx[i]   = 3'($urandom_range(7));
                end else if (pick < 6) begin
                    ring_block[i][$urandom_range(7)] ^= 1'b1;
                end else if (pick < 7) begin
                    enable[i] = !enable[i];
                end else if (pick < 9) begin
                    enable[i] = 1'b1;
                end
            end
            @(negedge clk);
            for (int i = 0; i < NI; i++) abort_valid[i] = 1'b0;
            if (t % 20000 == 10000) begin
                // Reset in the middle of traffic
                reset_all(2);
            end
        end
        for (int i = 0; i < NI; i++) begin
            enable[i] = 1'b1;
            for (int c = 0; c < CN; c++) ring_block[i][c] = 0;
        end
        wait_cycles(20000);
        figures.push_back($sformatf("issues per instance %s", issue_list()));
        figures.push_back($sformatf("worst_deferral %0d points passed over (limit %0d)", worst_pass, DEFER_LIMIT));
        figures.push_back($sformatf("deferral pulses %0d", defer_total));
        if (worst_pass > DEFER_LIMIT) fail("a point was passed over by more than the limit");
        for (int i = 0; i < NI; i++) if (issue_count[i] < 100) fail($sformatf("instance %0d made little progress", i));
    endtask

    // ------------------------------------------------------------------------
    // Guard settings changed while heads wait and claims are up
    // ------------------------------------------------------------------------
    // The register block takes a settings write only while no point is in
    // flight, so the settings of an instance change only while it holds no
    // credit and takes no point. Like the register block, every write raises
    // the write flag for the first cycle of the new value. The neighbours
    // share eight tones, so claims wait on each other and the instances
    // often hold no credit.
    task automatic test_settings(input int cycles);
        logic [31:0] gmin_set [4] = '{32'h0010_0000, 32'h0080_0000, 32'h0200_0000, 32'h0800_0000};
        logic [7:0]  bins_set [4] = '{8'd1, 8'd3, 8'd8, 8'd40};
        clear_config();
        ret_lat_min = 4;
        ret_lat_max = 40;
        for (int i = 0; i < NI; i++) begin
            guard_min[i]  = gmin_set[i];
            guard_bins[i] = bins_set[3 - i];
            for (int c = 0; c < CN; c++) begin
                cfg_weight[i][c]      = 1 + $urandom_range(14);
                cfg_remaining[i][c]   = -1;
                cfg_dwell[i][c]       = 256 << $urandom_range(3);
                cfg_random_freq[i][c] = 1;
                cfg_rand_base[i][c]   = 32'h2000_0000;
                cfg_rand_step[i][c]   = 32'h0200_0000;
                cfg_rand_span[i][c]   = 8;
            end
            enable[i] = 1'b1;
        end
        reset_all(4);
        for (int t = 0; t < cycles; t++) begin
            @(negedge clk);
            for (int i = 0; i < NI; i++) begin
                guard_write[i] = 1'b0;
                if (!busy[i] && take[i] == 0 && head_valid[i] != 0 && $urandom_range(15) == 0) begin
                    guard_min[i]   = gmin_set[$urandom_range(3)];
                    guard_bins[i]  = bins_set[$urandom_range(3)];
                    guard_write[i] = 1'b1;
                end
            end
        end
        @(negedge clk);
        for (int i = 0; i < NI; i++) guard_write[i] = 1'b0;
        wait_cycles(1000);
        figures.push_back($sformatf("issues per instance %s", issue_list()));
        figures.push_back($sformatf("settings changes %0d, %0d of them while a claim was up", settings_changes, changes_with_claim));
        figures.push_back($sformatf("claims that rose after a settings change %0d", claims_after_change));
        if (changes_with_claim == 0) fail("no settings change met a claim that was up");
        if (claims_after_change == 0) fail("no claim rose after a settings change");
        for (int i = 0; i < NI; i++) if (issue_count[i] < 100) fail($sformatf("instance %0d made little progress", i));
    endtask

    // ------------------------------------------------------------------------
    // Guard write accepted in the cycle a claim is raised
    // ------------------------------------------------------------------------
    // The register block accepts a guard write in cycle t and presents the
    // new value with the write flag in cycle t + 1. Here that write is placed
    // in the cycle in which the claim of a lone head is raised, so the claim
    // shows on the sideband in the first cycle of the new settings. It must
    // carry the guard of the old settings, and the claim of the next round
    // that of the new ones. Writes are accepted only with no credit held and
    // no take, as in the register block.
    task automatic test_guard_edge(input int rounds);
        logic [31:0] gmin_set [4] = '{32'h0004_0000, 32'h0180_0000, 32'h0300_0000, 32'h0600_0000};
        logic [7:0]  bins_set [4] = '{8'd1, 8'd2, 8'd5, 8'd9};
        int          hits = 0;
        int          skipped = 0;
        int          min_writes = 0;
        clear_config();
        enable[0] = 1'b1;
        guard_min[0]  = gmin_set[0];
        guard_bins[0] = bins_set[0];
        reset_all(4);
        for (int r = 0; r < rounds; r++) begin
            bit          busy_before;
            bit          take_before;
            bit          claim_before;
            int          c;
            longint      limit;
            logic [24:0] inc;
            logic [31:0] guard_old;
            logic [31:0] guard_new;
            logic [31:0] min_old;
            logic [7:0]  bins_old;
            bit          to_min;

            // One head on a quiet instance
            limit = cycle + 5000;
            while ((busy[0] || head_valid[0] != '0 || claim_valid[0]) && cycle < limit) @(negedge clk);
            c = $urandom_range(CN - 1);
            cfg_dwell[0][c]     = 256 << $urandom_range(3);
            cfg_remaining[0][c] = 1;

            // Cycle t is the last one before the claim shows
            busy_before  = 1'b1;
            take_before  = 1'b1;
            claim_before = claim_valid[0];
            while (cycle < limit) begin
                @(negedge clk);
                if (claim_valid[0] && !claim_before) break;
                busy_before  = busy[0];
                take_before  = (take[0] != '0);
                claim_before = claim_valid[0];
            end
            if (cycle >= limit) begin
                fail($sformatf("round %0d: no claim rose", r));
                break;
            end
            if (busy_before || take_before) begin
                skipped++;
                continue;
            end

            // The claim carries the guard of the settings in force in cycle t
            inc       = window_inc(cfg_dwell[0][c]);
            guard_old = guard_of(inc, guard_min[0], guard_bins[0]);
            if (claim_guard[0+:TW] != guard_old)
                fail($sformatf("round %0d ctx %0d: claim guard %h, settings before the write give %h", r, c,
                               claim_guard[0+:TW], guard_old));

            // New settings from cycle t + 1, as for a write accepted in cycle t.
            // One register per write, whichever moves the guard of this head.
            min_old  = guard_min[0];
            bins_old = guard_bins[0];
            to_min   = $urandom_range(1);
            for (int k = 0; k < 8; k++) begin
                guard_min[0]  = to_min ? gmin_set[(k + r) % 4] : min_old;
                guard_bins[0] = to_min ? bins_old : bins_set[(k + r) % 4];
                guard_new     = guard_of(inc, guard_min[0], guard_bins[0]);
                if (guard_new != guard_old) break;
                if (k == 3) to_min = !to_min;
            end
            if (guard_new == guard_old) fail($sformatf("round %0d: no write moves the guard %h", r, guard_old));
            if (to_min) min_writes++;
            guard_write[0] = 1'b1;
            #0.1;
            if (claim_guard[0+:TW] != guard_old)
                fail($sformatf("round %0d ctx %0d: claim guard %h moved to %h with the write", r, c,
                               guard_old, claim_guard[0+:TW]));
            hits++;
            @(negedge clk);
            guard_write[0] = 1'b0;
        end
        wait_cycles(1000);
        figures.push_back($sformatf("claims raised in the cycle of an accepted guard write %0d (%0d GUARD_MIN, %0d GUARD_BINS), rounds skipped with a credit held %0d",
                                    hits, min_writes, hits - min_writes, skipped));
        figures.push_back($sformatf("claims that rose after a settings change %0d", claims_after_change));
        if (hits < rounds / 2) fail($sformatf("only %0d of %0d rounds placed the write in the claim cycle", hits, rounds));
        if (claims_after_change < hits - 1) fail("the claims after the writes were not all checked");
    endtask

    // ------------------------------------------------------------------------
    // Conflicts of one instance that end at different times
    // ------------------------------------------------------------------------
    // Six contexts of instance 0 sit on six tones. The neighbours play those
    // tones with dwells of 512 to 8192, so the six conflicts start and end at
    // unrelated times while two free contexts keep the DAC busy.
    task automatic test_staggered(input int cycles);
        int          near_inst [8] = '{1, 2, 1, 2, 1, 2, 3, 3};
        int          near_tone [8] = '{0, 1, 2, 3, 4, 5, 0, 3};
        int          near_dwell[8] = '{1024, 3072, 4096, 1024, 2048, 8192, 512, 6144};
        int          near_ctx  [NI];
        clear_config();
        for (int i = 0; i < NI; i++) begin
            guard_min[i]  = 32'h0100_0000;
            guard_bins[i] = 8'd1;
            near_ctx[i]   = 0;
        end
        for (int c = 0; c < CN; c++) begin
            cfg_weight[0][c]    = 1 + $urandom_range(14);
            cfg_remaining[0][c] = -1;
            cfg_freq[0][c][0]   = (c < 6) ? 32'h2000_0000 + 32'h0400_0000 * c : 32'h6000_0000 + 32'h0400_0000 * c;
        end
        for (int n = 0; n < 8; n++) begin
            int i = near_inst[n];
            int c = near_ctx[i];
            cfg_weight[i][c]    = 1;
            cfg_remaining[i][c] = -1;
            cfg_dwell[i][c]     = near_dwell[n];
            cfg_freq[i][c][0]   = 32'h2000_0000 + 32'h0400_0000 * near_tone[n];
            near_ctx[i]++;
        end
        for (int i = 0; i < NI; i++) enable[i] = 1'b1;
        reset_all(4);
        wait_cycles(cycles);
        figures.push_back($sformatf("issues per instance %s", issue_list()));
        figures.push_back($sformatf("worst_deferral %0d points passed over (limit %0d)", worst_pass, DEFER_LIMIT));
        figures.push_back($sformatf("worst deferral pulses for one point %0d", worst_defer_pulses));
        figures.push_back($sformatf("deferral pulses %0d", defer_total));
        figures.push_back($sformatf("longest head wait %0d cycles", worst_wait));
        if (worst_pass > DEFER_LIMIT) fail("a point was passed over by more than the limit");
        for (int i = 0; i < NI; i++) if (issue_count[i] < 20) fail($sformatf("instance %0d made little progress", i));
    endtask

    // ------------------------------------------------------------------------
    // Ring room of an urgent context taken away and given back
    // ------------------------------------------------------------------------
    // Instance 0 sits on the tone of a long neighbour point. Context 1 is made
    // urgent and parked by its ring, context 2 passes context 0 twice, and
    // context 1 then passes it a third time, which sets its skip mark. After
    // the promotion of context 0 both rings are blocked and released again so
    // that context 0 returns to the backlog while the claim of context 1
    // waits. Context 0 was out of the backlog when that claim rose, so its
    // point must end with three deferral pulses.
    task automatic test_ring_drop();
        int     pulses = 0;
        bit     mark_at_urgent;
        bit     counting = 1;
        int     order [$];
        clear_config();

        // Neighbour and the three contexts of instance 0
        cfg_remaining[1][0] = 1;
        cfg_dwell[1][0]     = 131072;
        cfg_freq[1][0][0]   = 32'h3000_0000;
        cfg_weight[0][0]    = 15;
        cfg_freq[0][0][0]   = 32'h3000_0000;
        cfg_freq[0][1][0]   = 32'h3000_0000;
        cfg_nfreq[0][2]     = 2;
        cfg_dwell[0][2]     = 16384;
        cfg_freq[0][2][0]   = 32'h6000_0000;
        cfg_freq[0][2][1]   = 32'h6800_0000;
        enable[1] = 1'b1;
        reset_all(3);

        fork
            while (counting) begin
                @(posedge clk);
                if (defer_inc[0][0]) pulses++;
            end
        join_none

        wait (start_count[1] == 1);

        // Context 1 alone is promoted, then parked without ring room
        @(negedge clk);
        cfg_remaining[0][1] = 1;
        enable[0]           = 1'b1;
        wait_cycles(200);
        if (!(claim_valid[0] && g_inst[0].u_dut.u_select.urgent_reg[1])) fail("context 1 is not waiting on an urgent claim");
        @(negedge clk);
        ring_block[0][1] = 1'b1;
        wait_cycles(200);
        if (claim_valid[0]) fail("the claim of context 1 did not drop with its ring room");

        // Contexts 0 and 2 backlogged before the enable
        @(negedge clk);
        enable[0]           = 1'b0;
        cfg_remaining[0][0] = 1;
        cfg_remaining[0][2] = 2;
        wait_cycles(100);
        @(negedge clk);
        enable[0] = 1'b1;

        // Context 1 returns while the second point of context 2 plays
        wait (start_count[0] == 2);
        @(negedge clk);
        ring_block[0][1] = 1'b0;
        wait (claim_valid[0]);
        wait_cycles(20);
        if (g_inst[0].u_dut.claim_ctx_reg != 8'b0000_0010) fail("context 1 did not claim after its return");

        // Context 0 promoted with its mark set, then parked
        @(negedge clk);
        ring_block[0][1] = 1'b1;
        wait (g_inst[0].u_dut.u_select.urgent_reg[0] && claim_valid[0]);
        mark_at_urgent = g_inst[0].u_dut.u_select.skip_reg[0];
        wait_cycles(50);
        @(negedge clk);
        ring_block[0][0] = 1'b1;
        wait_cycles(100);
        if (claim_valid[0]) fail("the urgent claim of context 0 did not drop with its ring room");

        // Context 1 claims again and context 0 returns before it wins
        @(negedge clk);
        ring_block[0][1] = 1'b0;
        wait (claim_valid[0]);
        wait_cycles(50);
        @(negedge clk);
        ring_block[0][0] = 1'b0;
        wait_cycles(50);
        if (!(g_inst[0].u_dut.u_select.eligible_reg[0] && claim_valid[0] && start_count[0] == 2))
            fail("context 0 is not back in the backlog while the claim of context 1 waits");

        // Both points play after the neighbour
        wait (start_count[0] == 4);
        wait_cycles(100);
        counting = 0;
        for (int k = 0; k < start_ctx_log[0].size(); k++) order.push_back(start_ctx_log[0][k]);
        figures.push_back($sformatf("instance 0 start order %s", int_list(order)));
        figures.push_back($sformatf("context 0 skip mark when it turned urgent %0d", mark_at_urgent));
        figures.push_back($sformatf("context 0 deferral pulses %0d (expected %0d)", pulses, DEFER_LIMIT));
        figures.push_back($sformatf("worst deferral pulses for one point %0d", worst_defer_pulses));
        if (pulses != DEFER_LIMIT) fail("context 0 was not counted exactly three deferrals");
        if (worst_defer_pulses > DEFER_LIMIT) fail("a point was counted more deferrals than the limit");
        if (order.size() != 4 || order[2] != 1 || order[3] != 0) fail("contexts 1 and 0 did not play in claim order");
    endtask

    // ------------------------------------------------------------------------
    // Heads that enter the backlog just before the synthesizer is ready
    // ------------------------------------------------------------------------
    // Contexts 0 and 1 of instance 0 are always backlogged. Before each ready
    // of the synthesizer one of contexts 2 to 7 enters with a single point,
    // 0 to 27 cycles ahead of it. The choice must not wait for the newcomer,
    // and it must follow the model among the contexts that take part. In the
    // second part the only context that takes part conflicts with a long
    // neighbour point when a free newcomer enters, and the newcomer must be
    // claimed once it takes part instead of an urgent claim that waits for the
    // neighbour.
    task automatic test_newcomer();
        int     rounds = 56;
        int     late = 0;
        fair_exact = 1;
        clear_config();
        cfg_weight[0][0]    = 3;
        cfg_weight[0][1]    = 5;
        cfg_remaining[0][0] = -1;
        cfg_remaining[0][1] = -1;
        for (int c = 2; c < CN; c++) cfg_weight[0][c] = c;
        for (int c = 0; c < CN; c++) cfg_freq[0][c][0] = 32'h1000_0000 + 32'h0100_0000 * c;
        enable[0] = 1'b1;
        reset_all(4);
        for (int r = 0; r < rounds; r++) begin
            int     offset = r % 28;
            int     c = 2 + r % 6;
            int     count = start_count[0];
            longint ready_at;
            wait (start_count[0] > count);
            ready_at = g_inst[0].play_rd;
            while (cycle + offset + 1 < ready_at) @(negedge clk);
            cfg_remaining[0][c] = 1;
        end
        wait_cycles(2000);
        figures.push_back($sformatf("newcomers %0d, issues %0d", rounds, issue_count[0]));
        figures.push_back($sformatf("max_start_gap_cycles %0d (limit %0d)", max_start_gap, START_LIMIT));
        figures.push_back($sformatf("deferral_pulses %0d (expected 0)", defer_total));
        if (max_start_gap > START_LIMIT) fail("start gap above limit");
        if (defer_total != 0) fail("deferrals counted without conflicts");

        // Promotion held while a newcomer counts in
        fair_exact = 0;
        for (int offset = 0; offset <= 16; offset++) begin
            longint neighbour_end;
            longint ready_at;
            longint free_start = -1;
            clear_config();
            for (int i = 0; i < NI; i++) begin
                start_count[i] = 0;
                start_cycle_log[i].delete();
                start_ctx_log[i].delete();
                end_cycle_log[i].delete();
            end
            cfg_remaining[1][0] = 1;
            cfg_dwell[1][0]     = 16384;
            cfg_freq[1][0][0]   = 32'h3000_0000;
            cfg_freq[0][0][0]   = 32'h3000_0000;
            cfg_freq[0][1][0]   = 32'h6000_0000;
            cfg_freq[0][2][0]   = 32'h6800_0000;
            enable[1] = 1'b1;
            reset_all(3);
            wait (start_count[1] == 1);
            @(negedge clk);
            cfg_remaining[0][0] = 1;
            cfg_remaining[0][1] = 1;
            enable[0]           = 1'b1;
            wait (start_count[0] == 1);
            ready_at = g_inst[0].play_rd;
            while (cycle + offset + 1 < ready_at) @(negedge clk);
            cfg_remaining[0][2] = 1;
            wait (end_cycle_log[1].size() == 1);
            neighbour_end = end_cycle_log[1][0];
            wait_cycles(400);
            for (int k = 0; k < start_ctx_log[0].size(); k++) if (start_ctx_log[0][k] == 2) free_start = start_cycle_log[0][k];
            figures.push_back($sformatf("offset %0d: free newcomer started in cycle %0d, neighbour point ended in cycle %0d, instance 0 order %s",
                                        offset, free_start, neighbour_end, int_list(start_ctx_log[0])));
            if (free_start < 0 || free_start > neighbour_end) begin
                fail($sformatf("offset %0d: the free newcomer waited for the neighbour", offset));
                late++;
            end
        end
        figures.push_back($sformatf("free newcomers held behind the neighbour %0d (expected 0)", late));
    endtask

    // ------------------------------------------------------------------------
    // Guard writes that end a passed-over context's run before the issue
    // ------------------------------------------------------------------------
    // Context 0 of instance 0 conflicts with a long neighbour point and has
    // the larger deficit, so each claim of the free context 1 passes it over.
    // Each head of context 1 enters just before the synthesizer is ready, so
    // the promotion of context 0 waits for it, and its claim rises with no
    // credit held. A guard write of the same value is accepted in that cycle,
    // so context 0 counts in again before the issue. It must still count the
    // deferral, turn urgent and play after at most three points of context 1.
    task automatic test_guard_pass(input int rounds);
        int writes = 0;
        int run = 0;
        int max_run = 0;
        int served = 0;
        clear_config();
        head_gap_max = 0;
        ret_lat_min  = 1;
        ret_lat_max  = 2;
        cfg_remaining[1][0] = -1;
        cfg_dwell[1][0]     = 4096;
        cfg_freq[1][0][0]   = 32'h3000_0000;
        cfg_remaining[0][0] = -1;
        cfg_freq[0][0][0]   = 32'h3000_0000;
        cfg_freq[0][1][0]   = 32'h6000_0000;
        enable[1] = 1'b1;
        reset_all(3);
        wait (start_count[1] == 1);
        @(negedge clk);
        enable[0] = 1'b1;

        fork
            // Write accepted in the cycle the claim of context 1 rises
            forever begin
                @(negedge clk);
                guard_write[0] = 1'b0;
                if (claim_valid[0] && !g_inst[0].claim_prev && g_inst[0].u_dut.claim_ctx_reg == 8'b0000_0010 &&
                    !busy[0] && take[0] == 0) begin
                    @(negedge clk);
                    guard_write[0] = 1'b1;
                    writes++;
                end
            end

            // Head of context 1 two cycles before each ready
            for (int r = 0; r < rounds; r++) begin
                int     count = start_count[0];
                longint ready_at;
                wait (start_count[0] > count);
                ready_at = g_inst[0].play_rd;
                while (cycle + 3 < ready_at) @(negedge clk);
                cfg_remaining[0][1] = 1;
            end
        join_any
        disable fork;
        @(negedge clk);
        guard_write[0] = 1'b0;
        wait_cycles(200);

        foreach (start_ctx_log[0][k]) begin
            if (start_ctx_log[0][k] == 0) begin
                served++;
                run = 0;
            end else begin
                run++;
                if (run > max_run) max_run = run;
            end
        end
        figures.push_back($sformatf("instance 0 order %s", int_list(start_ctx_log[0])));
        figures.push_back($sformatf("guard writes at a claim of context 1 %0d, deferral pulses %0d", writes, defer_total));
        figures.push_back($sformatf("points of context 0 %0d, longest run of context 1 %0d (limit %0d), worst passes %0d",
                                    served, max_run, DEFER_LIMIT, worst_pass));
        if (writes < rounds / 2) fail("too few guard writes met a claim of context 1");
        if (served < 3) fail("context 0 made no progress");
        if (max_run > DEFER_LIMIT) fail("context 0 was passed over by more than three points");
        if (worst_pass > DEFER_LIMIT) fail("a point was passed over more than three times");
    endtask

    // ------------------------------------------------------------------------
    // Main
    // ------------------------------------------------------------------------
    initial begin
        int fd;
        if (!$value$plusargs("test=%s", test_name)) test_name = "none";
        if (!$value$plusargs("result=%s", result_path)) result_path = "";
        void'($value$plusargs("max_cycles=%d", max_cycles));
        for (int i = 0; i < NI; i++) begin
            issue_count[i] = 0;
            start_count[i] = 0;
        end
        clear_config();

        fork
            begin
                case (test_name)
                    "fairness":   test_fairness();
                    "sweep_end":  test_sweep_end();
                    "deferral":   test_deferral(300000, 1'b0, 6);
                    "dr6":        test_deferral(300000, 1'b1, 24);
                    "same_freq":  test_same_freq();
                    "lost_claim": test_lost_claim();
                    "dr8a":       test_dr8a();
                    "dr8b":       test_dr8b();
                    "dr9":        test_dr9();
                    "random":     test_random(200000);
                    "staggered":  test_staggered(300000);
                    "ring_drop":  test_ring_drop();
                    "settings":   test_settings(200000);
                    "guard_edge": test_guard_edge(300);
                    "newcomer":   test_newcomer();
                    "guard_pass": test_guard_pass(24);
                    default:      fail({"unknown test ", test_name});
                endcase
            end
            begin
                wait (cycle >= max_cycles);
                fail($sformatf("watchdog after %0d cycles", cycle));
            end
        join_any
        disable fork;

        $display("%s %s", (errors == 0) ? "PASS" : "FAIL", test_name);
        foreach (figures[k]) $display("  %s", figures[k]);
        if (result_path != "") begin
            fd = $fopen(result_path, "w");
            $fdisplay(fd, "%s", (errors == 0) ? "PASS" : "FAIL");
            $fdisplay(fd, "test %s, SB_LAT %0d, %0d cycles, %0d errors", test_name, SB_LAT, cycle, errors);
            foreach (figures[k]) $fdisplay(fd, "%s", figures[k]);
            $fclose(fd);
        end
        if (errors != 0) $fatal(1, "test %s failed", test_name);
        $finish;
    end

endmodule
