// ============================================================================
// tnx_dtf_fetch.v
// Strided input gather on the AXI4 read channels
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_fetch #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                         i_job_start,
    input wire                         i_job_stop,
    input wire                         i_job_halt,
    input wire [       AXI_ADDR_W-1:0] i_job_in_addr,
    input wire [`TNX_DTF_STRIDE_W-1:0] i_job_stride,
    input wire [  `TNX_DTF_RING_W-1:0] i_job_ring,
    input wire [ `TNX_DTF_START_W-1:0] i_job_first,
    input wire [ `TNX_DTF_COUNT_W-1:0] i_job_n,

    // AXI4 read address
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    output wire [           3:0] m_axi_arid,
    output wire [AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,

    // AXI4 read data
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    // Every read uses one ID, and bursts are counted by length
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  3:0] m_axi_rid,
    input  wire         m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [127:0] m_axi_rdata,
    // Bit 1 alone tells SLVERR and DECERR from OKAY
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  1:0] m_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL

    // Entries to the prep unit
    output wire                        m_entry_valid,
    input  wire                        m_entry_ready,
    output wire [`TNX_DTF_ENTRY_W-1:0] m_entry_data,

    // Status
    output wire o_fetch_error,
    output wire o_fetch_idle
);

    // ------------------------------------------------------------------------
    // Sizes and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam ENTRY_W      = `TNX_DTF_ENTRY_W;
    localparam BEAT_W       = `TNX_DTF_AXI_DATA_W;
    localparam COUNT_W      = `TNX_DTF_COUNT_W;
    localparam RING_LEFT_W  = `TNX_DTF_MAX_RING + 1;
    localparam OFFSET_W     = 30;
    localparam UNITS_W      = `TNX_DTF_STRIDE_W - 3;
    localparam PRODUCT_W    = `TNX_DTF_START_W + UNITS_W;
    localparam PAGE_W       = 12;
    localparam LOW_W        = 32;
    localparam HIGH_W       = AXI_ADDR_W - LOW_W;
    localparam CLAIM_W      = 5;
    localparam LEN_W        = 4;
    localparam BURST_W      = 6;
    localparam INFO_W       = LEN_W + 2;
    localparam INFO_DEPTH   = `TNX_DTF_READS_MAX;

    localparam [CLAIM_W-1:0] CLAIM_MAX   = `TNX_DTF_READS_MAX;
    localparam [CLAIM_W-1:0] CREDIT_MIN  = 5'd4;
    localparam [4:0]         BURST_WORDS = 5'd16;
    localparam [8:0]         PAGE_WORDS  = 9'd256;

    localparam [3:0] READ_ID    = 4'd0;
    localparam [2:0] SIZE_BEAT  = 3'd4;
    localparam [2:0] SIZE_ENTRY = 3'd3;
    localparam [1:0] BURST_INCR = 2'b01;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Out of reset
    // ------------------------------------------------------------------------
    reg active_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= 1'b0;
        end else begin
            active_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Job set-up
    // ------------------------------------------------------------------------
    reg                    setup_reg;
    reg                    error_reg;
    reg                    halt_reg;
    reg  [  PRODUCT_W-1:0] product_reg;

    wire                   stop;
    wire                   r_fire;
    wire                   r_error;
    wire                   error_beat;
    wire                   halt_now;
    wire                   burst_mode;
    wire                   no_wrap;
    wire [RING_LEFT_W-1:0] ring_entries;

    // An error beat stops requests in its own cycle, a cycle ahead of the
    // error register
    assign stop         = i_job_stop || halt_reg || error_reg;
    assign halt_now     = stop || i_job_halt || error_beat;
    assign burst_mode   = (i_job_stride == 13'd8);
    assign no_wrap      = (i_job_ring == {`TNX_DTF_RING_W{1'b0}});
    assign ring_entries = {{(RING_LEFT_W - 1) {1'b0}}, 1'b1} << i_job_ring;

    always @(posedge clk) begin
        if (!rst_n) begin
            setup_reg <= 1'b0;
        end else begin
            setup_reg <= i_job_start;
        end
    end

    // Abort seen ahead of the sequencer's stop, held to the next job
    always @(posedge clk) begin
        if (!rst_n) begin
            halt_reg <= 1'b0;
        end else if (i_job_start) begin
            halt_reg <= i_job_halt;
        end else if (i_job_halt) begin
            halt_reg <= 1'b1;
        end
    end

    // Stride is a multiple of 8, so the start offset is a 16 by 10 product
    always @(posedge clk) begin
        if (i_job_start) begin
            product_reg <= i_job_first * i_job_stride[`TNX_DTF_STRIDE_W-1:3];
        end
    end

    // ------------------------------------------------------------------------
    // Request generator state
    // ------------------------------------------------------------------------
    reg  [    COUNT_W-1:0] left_reg;
    reg  [RING_LEFT_W-1:0] ring_left_reg;
    reg  [   OFFSET_W-1:0] offset_reg;
    reg  [     PAGE_W-1:0] pos_reg;
    reg  [    CLAIM_W-1:0] claim_reg;

    wire                   issue;
    wire [    BURST_W-1:0] issue_entries;
    wire [            4:0] issue_words;
    wire                   issue_wrap;
    wire [   OFFSET_W-1:0] issue_step;
    wire                   state_change;

    assign issue_wrap   = !no_wrap && (ring_left_reg == {{(RING_LEFT_W - BURST_W) {1'b0}}, issue_entries});
    assign issue_step   = burst_mode ? {{(OFFSET_W - BURST_W - 3) {1'b0}}, issue_entries, 3'd0}
                                     : {{(OFFSET_W - `TNX_DTF_STRIDE_W) {1'b0}}, i_job_stride};
    assign state_change = issue || i_job_start || setup_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            left_reg <= {COUNT_W{1'b0}};
        end else if (i_job_start) begin
            left_reg <= {COUNT_W{1'b0}};
        end else if (setup_reg) begin
            left_reg <= i_job_n;
        end else if (issue) begin
            left_reg <= left_reg - {{(COUNT_W - BURST_W) {1'b0}}, issue_entries};
        end
    end

    // Offset and page position of the next entry. They are reset, although
    // no request is sized before a setup, so that the burst sizing below
    // reads known values from the first cycle after reset.
    always @(posedge clk) begin
        if (!rst_n) begin
            ring_left_reg <= {RING_LEFT_W{1'b0}};
            offset_reg    <= {OFFSET_W{1'b0}};
            pos_reg       <= {PAGE_W{1'b0}};
        end else if (setup_reg) begin
            ring_left_reg <= ring_entries - {1'b0, i_job_first};
            offset_reg    <= {{(OFFSET_W - PRODUCT_W - 3) {1'b0}}, product_reg, 3'd0};
            pos_reg       <= i_job_in_addr[PAGE_W-1:0] + {product_reg[PAGE_W-4:0], 3'd0};
        end else if (issue && issue_wrap) begin
            ring_left_reg <= ring_entries;
            offset_reg    <= {OFFSET_W{1'b0}};
            pos_reg       <= i_job_in_addr[PAGE_W-1:0];
        end else if (issue) begin
            ring_left_reg <= ring_left_reg - {{(RING_LEFT_W - BURST_W) {1'b0}}, issue_entries};
            offset_reg    <= offset_reg + issue_step;
            pos_reg       <= pos_reg + issue_step[PAGE_W-1:0];
        end
    end

    // ------------------------------------------------------------------------
    // Burst sizing, two stages
    // ------------------------------------------------------------------------
    // Each stage result is used only while the state it was taken from is
    // unchanged, so bursts leave at most every third cycle.
    reg  [        4:0] page_cap_reg;
    reg  [COUNT_W-1:0] limit_reg;
    reg                size_a3_reg;
    reg                size_fresh_reg;
    reg  [BURST_W-1:0] burst_entries_reg;
    reg  [        4:0] burst_words_reg;
    reg                burst_ok_reg;

    wire [        8:0] page_words;
    wire [COUNT_W-1:0] ring_limit;
    wire [CLAIM_W-1:0] credit;
    wire [        4:0] words_avail;
    wire [BURST_W-1:0] fit;
    wire [BURST_W-1:0] size_entries;
    // The halving drops the low bit of the sum
    // verilator lint_off UNUSEDSIGNAL
    wire [BURST_W-1:0] size_sum;
    // verilator lint_on UNUSEDSIGNAL
    wire [        4:0] size_words;
    wire               size_truncated;
    wire               size_ok;

    assign page_words = PAGE_WORDS - {1'b0, pos_reg[PAGE_W-1:4]};
    assign ring_limit = (!no_wrap && (ring_left_reg < {{(RING_LEFT_W - COUNT_W) {1'b0}}, left_reg}))
                      ? ring_left_reg[COUNT_W-1:0] : left_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            size_fresh_reg <= 1'b0;
        end else begin
            size_fresh_reg <= !state_change;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            page_cap_reg <= 5'd0;
            limit_reg    <= {COUNT_W{1'b0}};
            size_a3_reg  <= 1'b0;
        end else begin
            page_cap_reg <= (page_words > {4'd0, BURST_WORDS}) ? BURST_WORDS : page_words[4:0];
            limit_reg    <= ring_limit;
            size_a3_reg  <= pos_reg[3];
        end
    end

    assign credit = CLAIM_MAX - claim_reg;
    assign words_avail = (credit < page_cap_reg) ? credit : page_cap_reg;
    assign fit = {words_avail, 1'b0} - {{(BURST_W - 1) {1'b0}}, size_a3_reg};
    assign size_entries   = (limit_reg < {{(COUNT_W - BURST_W) {1'b0}}, fit}) ? limit_reg[BURST_W-1:0] : fit;
    assign size_sum = size_entries + {{(BURST_W - 1) {1'b0}}, size_a3_reg} + 1'b1;
    assign size_words = size_sum[BURST_W-1:1];
    assign size_truncated = (credit < page_cap_reg) && (limit_reg > {{(COUNT_W - BURST_W) {1'b0}}, fit});

    // Short bursts that only the credit limits wait for at least four free
    // beats, so a slow reader does not turn into one AR per beat
    assign size_ok = size_fresh_reg && (credit != {CLAIM_W{1'b0}})
                   && (limit_reg != {COUNT_W{1'b0}}) && (!size_truncated || (credit >= CREDIT_MIN));

    always @(posedge clk) begin
        if (!rst_n) begin
            burst_ok_reg <= 1'b0;
        end else begin
            burst_ok_reg <= size_ok && !state_change;
        end
    end

    always @(posedge clk) begin
        burst_entries_reg <= size_entries;
        burst_words_reg   <= size_words;
    end

    // ------------------------------------------------------------------------
    // Request issue
    // ------------------------------------------------------------------------
    reg              a1_valid_reg;
    reg  [  LOW_W:0] a1_low_reg;
    reg  [LEN_W-1:0] a1_len_reg;
    reg              a1_burst_reg;
    reg              a1_skip_low_reg;
    reg              a1_skip_high_reg;

    wire             a1_advance;
    wire             a1_free;
    wire             issue_single;
    wire             issue_burst;
    wire             flush;
    wire [LOW_W-1:0] low_offset;
    wire [LEN_W-1:0] issue_last;

    assign issue_single  = !burst_mode && (left_reg != {COUNT_W{1'b0}}) && (claim_reg != CLAIM_MAX);
    assign issue_burst   = burst_mode && burst_ok_reg;
    assign issue         = (issue_single || issue_burst) && a1_free && !halt_now;
    assign issue_entries = burst_mode ? burst_entries_reg : {{(BURST_W - 1) {1'b0}}, 1'b1};
    assign issue_words   = burst_mode ? burst_words_reg : 5'd1;
    assign flush         = a1_valid_reg && halt_now;
    assign low_offset    = {{(LOW_W - OFFSET_W) {1'b0}}, offset_reg};
    assign issue_last    = issue_words[LEN_W-1:0] - 1'b1;

    // Requested beats not yet received, counted from the issue
    always @(posedge clk) begin
        if (!rst_n) begin
            claim_reg <= {CLAIM_W{1'b0}};
        end else begin
            claim_reg <= claim_reg
                       + (issue ? issue_words : 5'd0)
                       - {{(CLAIM_W - 1) {1'b0}}, r_fire}
                       - (flush ? ({1'b0, a1_len_reg} + 1'b1) : 5'd0);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            a1_valid_reg <= 1'b0;
        end else if (issue) begin
            a1_valid_reg <= 1'b1;
        end else if (a1_advance || flush) begin
            a1_valid_reg <= 1'b0;
        end
    end

    // Low address sum here, carry into the high part at the AR register
    always @(posedge clk) begin
        if (issue) begin
            a1_low_reg       <= {1'b0, i_job_in_addr[LOW_W-1:0]} + {1'b0, low_offset};
            a1_len_reg       <= issue_last;
            a1_burst_reg     <= burst_mode;
            a1_skip_low_reg  <= pos_reg[3];
            a1_skip_high_reg <= burst_mode ? (pos_reg[3] ^ issue_entries[0]) : !pos_reg[3];
        end
    end

    // ------------------------------------------------------------------------
    // Read address register
    // ------------------------------------------------------------------------
    reg                   arvalid_reg;
    reg  [AXI_ADDR_W-1:0] araddr_reg;
    reg  [     LEN_W-1:0] arlen_reg;
    reg                   arburst_reg;
    reg                   ar_skip_low_reg;
    reg                   ar_skip_high_reg;

    wire                  ar_fire;
    wire                  ar_free;
    wire [    HIGH_W-1:0] a1_high;

    assign ar_fire = arvalid_reg && m_axi_arready;
    assign ar_free = !arvalid_reg || m_axi_arready;
    assign a1_advance = a1_valid_reg && ar_free && !halt_now;
    assign a1_free = !a1_valid_reg || a1_advance;
    assign a1_high = i_job_in_addr[AXI_ADDR_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, a1_low_reg[LOW_W]};

    always @(posedge clk) begin
        if (!rst_n) begin
            arvalid_reg <= 1'b0;
        end else if (a1_advance) begin
            arvalid_reg <= 1'b1;
        end else if (m_axi_arready) begin
            arvalid_reg <= 1'b0;
        end
    end

    // Bursts start on the 16-byte word of their first entry
    always @(posedge clk) begin
        if (a1_advance) begin
            araddr_reg <= {a1_high, a1_low_reg[LOW_W-1:4], a1_low_reg[3] && !a1_burst_reg, 3'd0};
            arlen_reg <= a1_len_reg;
            arburst_reg <= a1_burst_reg;
            ar_skip_low_reg <= a1_skip_low_reg;
            ar_skip_high_reg <= a1_skip_high_reg;
        end
    end

    assign m_axi_arvalid = arvalid_reg;
    assign m_axi_arid    = READ_ID;
    assign m_axi_araddr  = araddr_reg;
    assign m_axi_arlen   = {{(8 - LEN_W) {1'b0}}, arlen_reg};
    assign m_axi_arsize  = arburst_reg ? SIZE_BEAT : SIZE_ENTRY;
    assign m_axi_arburst = BURST_INCR;
    assign m_axi_arcache = `TNX_DTF_AXI_CACHE;
    assign m_axi_arprot  = `TNX_DTF_AXI_PROT;

    // ------------------------------------------------------------------------
    // Burst records, in AR order
    // ------------------------------------------------------------------------
    wire              info_valid;
    wire [INFO_W-1:0] info_data;
    // Room and count are read only by the bound checker
    // verilator lint_off UNUSEDSIGNAL
    wire              info_ready;
    wire [       4:0] info_count;
    // verilator lint_on UNUSEDSIGNAL
    wire [ LEN_W-1:0] info_len;
    wire              info_skip_low;
    wire              info_skip_high;

    reg  [ LEN_W-1:0] beat_reg;

    wire              beat_first;
    wire              beat_last;

    tnx_fifo #(
        .WIDTH(INFO_W),
        .DEPTH(INFO_DEPTH)
    ) u_info (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(ar_fire),
        .s_ready(info_ready),
        .s_data ({arlen_reg, ar_skip_low_reg, ar_skip_high_reg}),
        .m_valid(info_valid),
        .m_ready(r_fire && beat_last),
        .m_data (info_data),
        .o_count(info_count)
    );

    assign info_len       = info_data[INFO_W-1-:LEN_W];
    assign info_skip_low  = info_data[1];
    assign info_skip_high = info_data[0];
    assign beat_first     = (beat_reg == {LEN_W{1'b0}});
    assign beat_last      = (beat_reg == info_len);

    always @(posedge clk) begin
        if (!rst_n) begin
            beat_reg <= {LEN_W{1'b0}};
        end else if (r_fire) begin
            beat_reg <= beat_last ? {LEN_W{1'b0}} : beat_reg + 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Read data and errors
    // ------------------------------------------------------------------------
    reg  [1:0] buf_count_reg;

    wire       r_keep;
    wire       buf_room;

    assign buf_room     = (buf_count_reg != 2'd2);
    assign m_axi_rready = active_reg && (stop || buf_room);
    assign r_fire       = m_axi_rvalid && m_axi_rready;
    assign r_error      = m_axi_rresp[1];
    assign error_beat   = r_fire && r_error;
    assign r_keep       = r_fire && !stop && !r_error && info_valid;

    always @(posedge clk) begin
        if (!rst_n) begin
            error_reg <= 1'b0;
        end else if (i_job_start) begin
            error_reg <= 1'b0;
        end else if (error_beat) begin
            error_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Beat buffer, two beats, entries out low half first
    // ------------------------------------------------------------------------
    reg  [BEAT_W-1:0] buf_data_reg [0:1];
    reg  [       1:0] buf_low_reg;
    reg  [       1:0] buf_high_reg;
    reg               buf_head_reg;
    reg               buf_tail_reg;

    wire              entry_fire;
    wire              head_low;
    wire              head_high;
    wire              buf_pop;
    wire [BEAT_W-1:0] head_data;

    assign head_low   = buf_low_reg[buf_head_reg];
    assign head_high  = buf_high_reg[buf_head_reg];
    assign head_data  = buf_data_reg[buf_head_reg];
    assign entry_fire = m_entry_valid && m_entry_ready;
    assign buf_pop    = entry_fire && !(head_low && head_high);

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            buf_count_reg <= 2'd0;
            buf_head_reg  <= 1'b0;
            buf_tail_reg  <= 1'b0;
            buf_low_reg   <= 2'b00;
            buf_high_reg  <= 2'b00;
        end else begin
            if (r_keep) begin
                buf_tail_reg               <= !buf_tail_reg;
                buf_low_reg[buf_tail_reg]  <= !(beat_first && info_skip_low);
                buf_high_reg[buf_tail_reg] <= !(beat_last && info_skip_high);
            end

            if (entry_fire && head_low) begin
                buf_low_reg[buf_head_reg] <= 1'b0;
            end
            if (buf_pop) begin
                buf_head_reg               <= !buf_head_reg;
                buf_high_reg[buf_head_reg] <= 1'b0;
            end

            if (r_keep && !buf_pop) begin
                buf_count_reg <= buf_count_reg + 1'b1;
            end else if (buf_pop && !r_keep) begin
                buf_count_reg <= buf_count_reg - 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (r_keep) begin
            buf_data_reg[buf_tail_reg] <= m_axi_rdata;
        end
    end

    assign m_entry_valid = (buf_count_reg != 2'd0);
    assign m_entry_data  = head_low ? head_data[ENTRY_W-1:0] : head_data[BEAT_W-1:ENTRY_W];

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    assign o_fetch_error = error_reg;
    assign o_fetch_idle  = (claim_reg == {CLAIM_W{1'b0}});

endmodule
