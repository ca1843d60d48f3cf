// ============================================================================
// tnx_tb_pkg.sv
// Shared testbench state, random source and record tracking
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

package tnx_tb_pkg;

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    localparam int MAX_INST      = 4;
    localparam int CTX_N         = 8;
    localparam int STREAM_N      = 8;
    localparam int HIST_LEN      = 4096;
    localparam int RECORD_BYTES  = 64;
    localparam int RECORD_BEATS  = 4;

    localparam bit [1:0] RESP_OKAY   = 2'b00;
    localparam bit [1:0] RESP_SLVERR = 2'b10;
    localparam bit [1:0] RESP_DECERR = 2'b11;

    localparam bit [2:0] SIZE_8_BYTES  = 3'd3;
    localparam bit [2:0] SIZE_16_BYTES = 3'd4;

    // ------------------------------------------------------------------------
    // Run state
    // ------------------------------------------------------------------------
    longint unsigned cycle         = 0;
    int              active_instances = 1;
    int              error_count   = 0;
    string           first_error   = "";
    int              records_fd    = 0;
    int              regs_fd       = 0;
    int              dac_fd        = 0;
    int              adc_fd        = 0;
    int              sideband_fd   = 0;
    int              timed_fd      = 0;
    bit              trace_dac     = 1'b0;
    bit              trace_adc     = 1'b0;
    bit              trace_sideband = 1'b0;
    bit              sideband_fresh = 1'b0;
    longint unsigned burst_count   = 0;
    longint unsigned read_count    = 0;

    // Benches of other blocks turn off the record checks of completed bursts
    bit              record_tracking = 1'b1;

    function automatic void tb_error(string message);
        error_count++;
        if (error_count == 1) first_error = message;
        $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    // ------------------------------------------------------------------------
    // Random source
    // ------------------------------------------------------------------------
    // xorshift64* keeps every stream reproducible from the case seed,
    // whatever the simulator does with its own generators.
    typedef bit [63:0] rng_t;

    function automatic rng_t rng_seed(longint unsigned seed, int stream);
        rng_t state;
        state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'(stream + 1) * 64'hBF58_476D_1CE4_E5B9;
        if (state == 0) state = 64'h2545_F491_4F6C_DD1D;
        return state;
    endfunction

    function automatic bit [31:0] rng_next(ref rng_t state);
        rng_t product;
        state   = state ^ (state >> 12);
        state   = state ^ (state << 25);
        state   = state ^ (state >> 27);
        product = state * 64'h2545_F491_4F6C_DD1D;
        return product[63:32];
    endfunction

    function automatic int rng_range(ref rng_t state, input int low, input int high);
        if (high <= low) return low;
        return low + int'(rng_next(state) % 32'(high - low + 1));
    endfunction

    function automatic bit rng_percent(ref rng_t state, input int percent);
        if (percent <= 0) return 1'b0;
        return (rng_next(state) % 100) < 32'(percent);
    endfunction

    // Uniform in (0, 1)
    function automatic real rng_unit(ref rng_t state);
        return (real'(rng_next(state)) + 0.5) / 4294967296.0;
    endfunction

    // ------------------------------------------------------------------------
    // Memory model
    // ------------------------------------------------------------------------
    bit [127:0]      memory_lines [longint unsigned];

    function automatic bit [127:0] memory_read(longint unsigned line);
        if (memory_lines.exists(line)) return memory_lines[line];
        return '0;
    endfunction

    function automatic void memory_write(longint unsigned line, bit [127:0] data, bit [15:0] strobe);
        bit [127:0] value;
        value = memory_read(line);
        for (int b = 0; b < 16; b++)
            if (strobe[b]) value[b*8+:8] = data[b*8+:8];
        memory_lines[line] = value;
    endfunction

    // ------------------------------------------------------------------------
    // Memory port settings
    // ------------------------------------------------------------------------
    typedef enum int {
        CHAN_AW = 0,
        CHAN_W  = 1,
        CHAN_B  = 2,
        CHAN_AR = 3,
        CHAN_R  = 4
    } chan_t;

    int              backpressure [5]  = '{0, 0, 0, 0, 0};
    int              latency_min       = 0;
    int              latency_max       = 0;
    bit              write_error_on    = 1'b0;
    longint unsigned write_error_low   = 0;
    longint unsigned write_error_high  = 0;
    bit [1:0]        error_resp        = RESP_SLVERR;
    bit              read_error_on     = 1'b0;
    longint unsigned read_error_low    = 0;
    longint unsigned read_error_high   = 0;
    longint unsigned awstall_from      = 0;
    longint unsigned awstall_until     = 0;
    bit              read_error_beats  = 1'b0;
    int              write_error_count [MAX_INST] = '{default: 0};
    int              read_error_count  [MAX_INST] = '{default: 0};
    rng_t            port_rng [MAX_INST];
    rng_t            host_rng [MAX_INST];
    rng_t            id_rng   [MAX_INST];

    // Reads and writes take latency_min to latency_max, or their own ranges
    // in benches that set latency_split
    bit              latency_split     = 1'b0;
    int              read_latency_min  = 0;
    int              read_latency_max  = 0;
    int              write_latency_min = 0;
    int              write_latency_max = 0;

    // BID and RID echo the request's ID, or hold a fixed value, or are drawn
    // from 1 to 15 at every response
    localparam int   ID_ECHO           = -1;
    localparam int   ID_RANDOM         = 16;

    int              bid_mode          = ID_ECHO;
    int              rid_mode          = ID_ECHO;

    // Read responses of different IDs may overtake whole bursts, or
    // interleave beat by beat
    localparam int   ORDER_KEEP        = 0;
    localparam int   ORDER_BURST       = 1;
    localparam int   ORDER_BEAT        = 2;

    int              read_order        = ORDER_KEEP;
    int              read_order_peak   = ORDER_KEEP;
    longint unsigned read_overtakes    = 0;
    longint unsigned read_interleaves  = 0;
    int              errors_fd         = 0;

    // A record response held back for the timed register commands. It is
    // armed for the next record of hold_ctx, marked when that burst pairs
    // with its address, waits once it is due, goes out in cycle
    // hold_release and is taken by the master in cycle hold_taken.
    localparam int   HOLD_OFF          = 0;
    localparam int   HOLD_ARMED        = 1;
    localparam int   HOLD_MARKED       = 2;
    localparam int   HOLD_WAITING      = 3;
    localparam int   HOLD_RELEASED     = 4;
    localparam int   HOLD_TAKEN        = 5;

    int              hold_state   [MAX_INST] = '{default: HOLD_OFF};
    int              hold_ctx     [MAX_INST] = '{default: 0};
    longint unsigned hold_release [MAX_INST] = '{default: 0};
    longint unsigned hold_taken   [MAX_INST] = '{default: 0};

    function automatic bit window_hit(longint unsigned address, int beats,
                                      longint unsigned low, longint unsigned high);
        longint unsigned last;
        last = address + 64'(beats) * 16;
        return (address < high) && (last > low);
    endfunction

    // ------------------------------------------------------------------------
    // Read windows
    // ------------------------------------------------------------------------
    // The lists, calibration tables and limit lines that the host pointed an
    // instance at since its last reset, each with the ARID of its reader.
    // A window is added when the write that starts its reads is presented,
    // before its response, so a refused write leaves a window that is
    // never read.
    localparam bit [3:0] LIST_ID  = 4'd1;
    localparam bit [3:0] CAL_ID   = 4'd2;
    localparam bit [3:0] LIMIT_ID = 4'd3;

    typedef struct {
        bit [3:0]        id;
        longint unsigned low;
        longint unsigned high;
    } read_window_t;

    read_window_t    read_windows [MAX_INST][$];

    function automatic void read_window_add(int inst, bit [3:0] id, longint unsigned low,
                                            longint unsigned high);
        read_window_t window;
        if (high <= low) return;
        window.id   = id;
        window.low  = low;
        window.high = high;
        read_windows[inst].push_back(window);
    endfunction

    function automatic void read_windows_clear();
        for (int i = 0; i < MAX_INST; i++) read_windows[i].delete();
    endfunction

    // ------------------------------------------------------------------------
    // Plant settings
    // ------------------------------------------------------------------------
    bit              path_on    [MAX_INST][STREAM_N];
    int              path_delay [MAX_INST][STREAM_N];
    real             path_taps  [MAX_INST][STREAM_N][$];
    real             noise_sigma = 0.0;
    longint unsigned ovr_from   [STREAM_N];
    longint unsigned ovr_until  [STREAM_N];
    rng_t            noise_rng;

    // ------------------------------------------------------------------------
    // Ring tracking
    // ------------------------------------------------------------------------
    // The bench knows each ring only from the RING_BASE and RING_SIZE writes
    // that it saw answered with OKAY.
    typedef struct {
        longint unsigned base;
        int              size_log2;
        longint unsigned okay_records;
        int              next_index;
        bit              halted;
        bit              seq_known;
        bit [31:0]       last_seq;
    } ring_t;

    ring_t           rings [MAX_INST][CTX_N];

    function automatic void ring_reset(int inst, int ctx);
        rings[inst][ctx].base         = 0;
        rings[inst][ctx].size_log2    = 4;
        rings[inst][ctx].okay_records = 0;
        rings[inst][ctx].next_index   = 0;
        rings[inst][ctx].halted       = 1'b0;
        rings[inst][ctx].seq_known    = 1'b0;
        rings[inst][ctx].last_seq     = '0;
    endfunction

    function automatic void rings_reset_all();
        for (int i = 0; i < MAX_INST; i++)
            for (int c = 0; c < CTX_N; c++) begin
                ring_reset(i, c);

                // Sequence numbers restart from zero only at reset
                rings[i][c].seq_known = 1'b1;
                rings[i][c].last_seq  = 32'hFFFF_FFFF;
            end
    endfunction

    // Ring registers answered OKAY: head and tail restart at zero. Records
    // assembled after a halt are dropped with their sequence numbers, so the
    // count is picked up again from the next record.
    function automatic void ring_reprogram(int inst, int ctx, longint unsigned base, int size_log2);
        if (rings[inst][ctx].halted) rings[inst][ctx].seq_known = 1'b0;
        rings[inst][ctx].base         = base;
        rings[inst][ctx].size_log2    = size_log2;
        rings[inst][ctx].okay_records = 0;
        rings[inst][ctx].next_index   = 0;
        rings[inst][ctx].halted       = 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // Completed write bursts
    // ------------------------------------------------------------------------
    function automatic void note_write_burst(int inst, bit [3:0] id, longint unsigned address,
                                             int beats, bit [1:0] resp, bit [127:0] data [$]);
        string           line;
        bit [127:0]      header;
        int              ctx;
        bit [31:0]       seq;
        longint unsigned ring_end;
        longint unsigned slot;

        burst_count++;
        line = $sformatf("W %0d %0d %0h %0d %0d", inst, cycle, address, beats, resp);
        foreach (data[b]) line = {line, $sformatf(" %032h", data[b])};
        if (records_fd != 0) $fdisplay(records_fd, "%s", line);
        if (!record_tracking) return;

        if (id != 0) tb_error($sformatf("inst %0d: record write with AWID %0d", inst, id));
        if (beats != RECORD_BEATS || address[5:0] != 0) begin
            tb_error($sformatf("inst %0d: write burst at %0h with %0d beats is not a record",
                               inst, address, beats));
            return;
        end

        header = data[0];
        ctx    = int'(header[98:96]);
        seq    = header[31:0];

        // Ring and slot
        ring_end = rings[inst][ctx].base + (64'd1 << rings[inst][ctx].size_log2) * RECORD_BYTES;
        if (address < rings[inst][ctx].base || address >= ring_end) begin
            tb_error($sformatf("inst %0d ctx %0d: record at %0h outside ring %0h..%0h",
                               inst, ctx, address, rings[inst][ctx].base, ring_end));
        end else if (!rings[inst][ctx].halted) begin
            slot = (address - rings[inst][ctx].base) / 64'(RECORD_BYTES);
            if (slot != longint'(rings[inst][ctx].next_index))
                tb_error($sformatf("inst %0d ctx %0d: record in slot %0d, expected slot %0d",
                                   inst, ctx, slot, rings[inst][ctx].next_index));
        end

        // Sequence
        if (rings[inst][ctx].seq_known && seq != rings[inst][ctx].last_seq + 1)
            tb_error($sformatf("inst %0d ctx %0d: sequence %0d follows %0d",
                               inst, ctx, seq, rings[inst][ctx].last_seq));
        rings[inst][ctx].seq_known = 1'b1;
        rings[inst][ctx].last_seq  = seq;

        // Head
        if (resp == RESP_OKAY) begin
            rings[inst][ctx].okay_records++;
            if (!rings[inst][ctx].halted)
                rings[inst][ctx].next_index =
                    (rings[inst][ctx].next_index + 1) % (1 << rings[inst][ctx].size_log2);
        end else begin
            rings[inst][ctx].halted = 1'b1;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Seeds and settings
    // ------------------------------------------------------------------------
    function automatic void reseed(longint unsigned seed);
        for (int i = 0; i < MAX_INST; i++) begin
            port_rng[i] = rng_seed(seed, i);
            host_rng[i] = rng_seed(seed, 16 + i);
            id_rng[i]   = rng_seed(seed, 48 + i);
        end
        noise_rng = rng_seed(seed, 32);
    endfunction

    function automatic void settings_reset();
        reseed(1);
        for (int i = 0; i < MAX_INST; i++)
            for (int s = 0; s < STREAM_N; s++) begin
                path_on[i][s]    = 1'b0;
                path_delay[i][s] = 8;
                path_taps[i][s]  = {};
            end
        for (int s = 0; s < STREAM_N; s++) begin
            ovr_from[s]  = 0;
            ovr_until[s] = 0;
        end
    endfunction

endpackage
