// ============================================================================
// tnx_dtf_wr.v
// Profile bursts on the AXI4 write channels
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_wr #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                        i_job_start,
    input wire                        i_job_stop,
    input wire                        i_job_halt,
    // The output address is 256-byte aligned
    // verilator lint_off UNUSEDSIGNAL
    input wire [      AXI_ADDR_W-1:0] i_job_out_addr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`TNX_DTF_COUNT_W-1:0] i_job_m,

    // Entries from the post unit
    input  wire                        s_entry_valid,
    output wire                        s_entry_ready,
    input  wire [`TNX_DTF_ENTRY_W-1:0] s_entry_data,

    // AXI4 write address
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [           3:0] m_axi_awid,
    output wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,

    // AXI4 write data
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,

    // AXI4 write response
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,
    // Every write uses one ID, so the response ID carries nothing
    // verilator lint_off UNUSEDSIGNAL
    input  wire [3:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    // Bit 1 alone tells SLVERR and DECERR from OKAY
    // verilator lint_off UNUSEDSIGNAL
    input  wire [1:0] m_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL

    // Status
    output wire                        o_wr_error,
    output wire                        o_wr_idle,
    output wire                        o_wr_done,
    output wire [`TNX_DTF_COUNT_W-1:0] o_written_count
);

    // ------------------------------------------------------------------------
    // Sizes and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam ENTRY_W      = `TNX_DTF_ENTRY_W;
    localparam BEAT_W       = `TNX_DTF_AXI_DATA_W;
    localparam COUNT_W      = `TNX_DTF_COUNT_W;
    localparam BEATS_W      = COUNT_W - 1;
    localparam BUF_DEPTH    = 20;
    localparam BUF_W        = 5;
    localparam LEN_W        = 4;
    localparam BURSTS_W     = 3;
    localparam INDEX_W      = 7;
    localparam ENTRIES_W    = 6;
    localparam BURST_SHIFT  = 8;
    localparam PAGE_W       = AXI_ADDR_W - BURST_SHIFT;

    localparam [BUF_W-1:0]    BURST_BEATS   = 5'd16;
    localparam [BURSTS_W-1:0] BURSTS_MAX    = `TNX_DTF_BURSTS_MAX;
    localparam [ENTRIES_W-1:0] BURST_ENTRIES = `TNX_DTF_BURST_ENTRIES;

    localparam [3:0]  WRITE_ID    = 4'd0;
    localparam [2:0]  SIZE_BEAT   = 3'd4;
    localparam [1:0]  BURST_INCR  = 2'b01;
    localparam [15:0] STRB_FULL   = 16'hFFFF;
    localparam [15:0] STRB_LOW    = 16'h00FF;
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
    // Job sizes
    // ------------------------------------------------------------------------
    reg                  error_reg;
    reg                  halt_reg;

    wire                 stop;
    wire                 b_fire;
    wire                 b_okay;
    wire                 error_response;
    wire                 halt_now;
    wire [  COUNT_W-1:0] m_less_one;
    wire [  BEATS_W-1:0] job_beats;
    wire [  INDEX_W-1:0] last_index;
    wire [ENTRIES_W-1:0] last_entries;

    // An error response stops new bursts in its own cycle, a cycle ahead of
    // the error register
    assign stop           = i_job_stop || halt_reg || error_reg;
    assign error_response = b_fire && !b_okay;
    assign halt_now       = stop || i_job_halt || error_response;
    assign m_less_one     = i_job_m - 1'b1;
    assign job_beats      = m_less_one[COUNT_W-1:1] + 1'b1;
    assign last_index     = m_less_one[COUNT_W-1:5];
    assign last_entries   = {1'b0, m_less_one[4:0]} + 1'b1;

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

    // ------------------------------------------------------------------------
    // Entry pairing
    // ------------------------------------------------------------------------
    reg  [COUNT_W-1:0] in_left_reg;
    reg                half_reg;
    reg  [ENTRY_W-1:0] half_data_reg;

    wire               entry_fire;
    wire               entry_take;
    wire               completes;
    wire               buf_push;
    wire               buf_ready;

    // An entry that completes a beat needs room in the buffer. After a stop
    // every entry is accepted and dropped.
    assign completes     = half_reg || (in_left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
    assign s_entry_ready = stop || ((in_left_reg != {COUNT_W{1'b0}}) && (!completes || buf_ready));
    assign entry_fire    = s_entry_valid && s_entry_ready;
    assign entry_take    = entry_fire && !stop;
    assign buf_push      = entry_take && completes;

    always @(posedge clk) begin
        if (!rst_n) begin
            in_left_reg <= {COUNT_W{1'b0}};
            half_reg    <= 1'b0;
        end else if (i_job_start) begin
            in_left_reg <= i_job_m;
            half_reg    <= 1'b0;
        end else if (entry_take) begin
            in_left_reg <= in_left_reg - 1'b1;
            half_reg    <= !completes;
        end
    end

    always @(posedge clk) begin
        if (entry_take && !completes) begin
            half_data_reg <= s_entry_data;
        end
    end

    // ------------------------------------------------------------------------
    // Beat buffer
    // ------------------------------------------------------------------------
    // Each beat carries a flag for the half beat that ends an odd M
    wire             buf_valid;
    wire             buf_pop;
    wire [ BEAT_W:0] buf_in;
    wire [ BEAT_W:0] buf_out;
    // The count is read only by the bound checker
    // verilator lint_off UNUSEDSIGNAL
    wire [BUF_W-1:0] buf_count;
    // verilator lint_on UNUSEDSIGNAL

    assign buf_in = half_reg ? {1'b0, s_entry_data, half_data_reg}
                             : {1'b1, {ENTRY_W{1'b0}}, s_entry_data};

    tnx_fifo #(
        .WIDTH(BEAT_W + 1),
        .DEPTH(BUF_DEPTH)
    ) u_buffer (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(buf_push),
        .s_ready(buf_ready),
        .s_data (buf_in),
        .m_valid(buf_valid),
        .m_ready(buf_pop),
        .m_data (buf_out),
        .o_count(buf_count)
    );

    // ------------------------------------------------------------------------
    // Write address channel
    // ------------------------------------------------------------------------
    reg  [ BEATS_W-1:0] aw_left_reg;
    reg  [   BUF_W-1:0] avail_reg;
    reg  [BURSTS_W-1:0] outstanding_reg;
    reg  [  PAGE_W-1:0] next_page_reg;
    reg                 awvalid_reg;
    reg  [  PAGE_W-1:0] awpage_reg;
    reg  [   LEN_W-1:0] awlen_reg;

    wire [   BUF_W-1:0] burst_beats;
    wire [   LEN_W-1:0] burst_last;
    wire                aw_load;
    wire                aw_fire;
    wire                drain;

    assign burst_beats = (aw_left_reg >= {{(BEATS_W - BUF_W) {1'b0}}, BURST_BEATS})
                       ? BURST_BEATS : aw_left_reg[BUF_W-1:0];
    assign burst_last = burst_beats[LEN_W-1:0] - 1'b1;
    assign aw_fire = awvalid_reg && m_axi_awready;

    // A burst is committed only once all of its beats are buffered, so the W
    // beats of an accepted AW never wait for the post unit
    assign aw_load = !halt_now && (aw_left_reg != {BEATS_W{1'b0}}) && (avail_reg >= burst_beats)
                   && (outstanding_reg != BURSTS_MAX) && (!awvalid_reg || m_axi_awready);

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_left_reg <= {BEATS_W{1'b0}};
        end else if (i_job_start) begin
            aw_left_reg <= job_beats;
        end else if (aw_load) begin
            aw_left_reg <= aw_left_reg - {{(BEATS_W - BUF_W) {1'b0}}, burst_beats};
        end
    end

    // Buffered beats not yet committed to a burst
    always @(posedge clk) begin
        if (!rst_n) begin
            avail_reg <= {BUF_W{1'b0}};
        end else begin
            avail_reg <= avail_reg
                       + {{(BUF_W - 1) {1'b0}}, buf_push}
                       - (aw_load ? burst_beats : {BUF_W{1'b0}})
                       - {{(BUF_W - 1) {1'b0}}, drain};
        end
    end

    // Bursts loaded and not yet answered
    always @(posedge clk) begin
        if (!rst_n) begin
            outstanding_reg <= {BURSTS_W{1'b0}};
        end else if (aw_load && !b_fire) begin
            outstanding_reg <= outstanding_reg + 1'b1;
        end else if (b_fire && !aw_load) begin
            outstanding_reg <= outstanding_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            awvalid_reg <= 1'b0;
        end else if (aw_load) begin
            awvalid_reg <= 1'b1;
        end else if (m_axi_awready) begin
            awvalid_reg <= 1'b0;
        end
    end

    // Bursts step by 256 bytes, so only the bits above 8 move
    always @(posedge clk) begin
        if (i_job_start) begin
            next_page_reg <= i_job_out_addr[AXI_ADDR_W-1:BURST_SHIFT];
        end else if (aw_load) begin
            next_page_reg <= next_page_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (aw_load) begin
            awpage_reg <= next_page_reg;
            awlen_reg  <= burst_last;
        end
    end

    assign m_axi_awvalid = awvalid_reg;
    assign m_axi_awid    = WRITE_ID;
    assign m_axi_awaddr  = {awpage_reg, {BURST_SHIFT{1'b0}}};
    assign m_axi_awlen   = {{(8 - LEN_W) {1'b0}}, awlen_reg};
    assign m_axi_awsize  = SIZE_BEAT;
    assign m_axi_awburst = BURST_INCR;
    assign m_axi_awcache = `TNX_DTF_AXI_CACHE;
    assign m_axi_awprot  = `TNX_DTF_AXI_PROT;

    // ------------------------------------------------------------------------
    // Write data channel
    // ------------------------------------------------------------------------
    reg  [  BUF_W-1:0] w_credit_reg;
    reg  [  LEN_W-1:0] w_beat_reg;
    reg  [BEATS_W-1:0] w_left_reg;

    wire               w_fire;
    wire               w_last;

    assign m_axi_wvalid = buf_valid && (w_credit_reg != {BUF_W{1'b0}});
    assign w_fire = m_axi_wvalid && m_axi_wready;
    assign w_last = (w_beat_reg == {LEN_W{1'b1}}) || (w_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});

    // After a stop the beats of accepted bursts leave first, then the
    // uncommitted rest of the buffer is dropped
    assign drain = stop && buf_valid && !awvalid_reg && (w_credit_reg == {BUF_W{1'b0}});
    assign buf_pop = w_fire || drain;

    // Beats of accepted bursts not yet sent
    always @(posedge clk) begin
        if (!rst_n) begin
            w_credit_reg <= {BUF_W{1'b0}};
        end else begin
            w_credit_reg <= w_credit_reg
                          + (aw_fire ? ({1'b0, awlen_reg} + 1'b1) : {BUF_W{1'b0}})
                          - {{(BUF_W - 1) {1'b0}}, w_fire};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            w_beat_reg <= {LEN_W{1'b0}};
            w_left_reg <= {BEATS_W{1'b0}};
        end else if (i_job_start) begin
            w_beat_reg <= {LEN_W{1'b0}};
            w_left_reg <= job_beats;
        end else if (w_fire) begin
            w_beat_reg <= w_last ? {LEN_W{1'b0}} : w_beat_reg + 1'b1;
            w_left_reg <= w_left_reg - 1'b1;
        end
    end

    assign m_axi_wdata = buf_out[BEAT_W-1:0];
    assign m_axi_wstrb = buf_out[BEAT_W] ? STRB_LOW : STRB_FULL;
    assign m_axi_wlast = w_last;

    // ------------------------------------------------------------------------
    // Write response channel
    // ------------------------------------------------------------------------
    reg  [  INDEX_W-1:0] b_index_reg;
    reg  [  COUNT_W-1:0] written_reg;
    reg                  done_reg;

    wire                 b_final;
    wire [ENTRIES_W-1:0] b_entries;

    assign m_axi_bready = active_reg;
    assign b_fire       = m_axi_bvalid && m_axi_bready;
    assign b_okay       = !m_axi_bresp[1];
    assign b_final      = (b_index_reg == last_index);
    assign b_entries    = b_final ? last_entries : BURST_ENTRIES;

    always @(posedge clk) begin
        if (!rst_n) begin
            b_index_reg <= {INDEX_W{1'b0}};
            written_reg <= {COUNT_W{1'b0}};
            error_reg   <= 1'b0;
            done_reg    <= 1'b0;
        end else if (i_job_start) begin
            b_index_reg <= {INDEX_W{1'b0}};
            written_reg <= {COUNT_W{1'b0}};
            error_reg   <= 1'b0;
            done_reg    <= 1'b0;
        end else if (b_fire) begin
            b_index_reg <= b_index_reg + 1'b1;
            if (b_okay) begin
                written_reg <= written_reg + {{(COUNT_W - ENTRIES_W) {1'b0}}, b_entries};
                done_reg    <= b_final && !error_reg;
            end else begin
                error_reg <= 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    assign o_wr_error      = error_reg;
    assign o_wr_idle       = (outstanding_reg == {BURSTS_W{1'b0}}) && !buf_valid;
    assign o_wr_done       = done_reg;
    assign o_written_count = written_reg;

endmodule
