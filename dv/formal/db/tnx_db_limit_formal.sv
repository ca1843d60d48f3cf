// ============================================================================
// tnx_db_limit_formal.sv
// Limit load request against the read splitter, formal harness
// ============================================================================

`include "tnx_defs.vh"

module tnx_db_limit_formal #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,

    // Free choices of the environment in every cycle after reset. Limit
    // loads and lookups start at any time, and list and calibration reads,
    // their readers and the read address channel run freely.
    input wire                  load_start_in,
    input wire [           3:0] load_line_in,
    input wire [AXI_ADDR_W-1:0] load_addr_in,
    input wire                  lookup_valid_in,
    input wire [`TNX_FCW_W-1:0] lookup_fcw_in,
    input wire [           3:0] lookup_line_in,
    input wire                  list_req_valid_in,
    input wire [`TNX_CTX_W-1:0] list_req_ctx_in,
    input wire [AXI_ADDR_W-1:0] list_req_addr_in,
    input wire                  cal_req_valid_in,
    input wire [AXI_ADDR_W-1:0] cal_req_addr_in,
    input wire [          15:0] cal_req_beats_in,
    input wire                  cal_rd_ready_in,
    input wire                  arready_in,
    input wire                  rvalid_in,
    input wire [           3:0] rid_in,
    input wire [         127:0] rdata_in,
    input wire [           1:0] rresp_in,
    input wire                  rlast_in
);

    localparam [3:0] LIM_ID = 4'd3;

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Limit store and the read master as wired in tnx_top
    // ------------------------------------------------------------------------
    wire                  req_valid;
    wire                  req_ready;
    wire [AXI_ADDR_W-1:0] req_addr;
    wire [          15:0] req_beats;
    wire                  rd_valid;
    wire                  rd_ready;
    wire [         127:0] rd_data;
    wire                  rd_err;

    tnx_db_limit #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_limit (
        .clk           (clk),
        .rst_n         (rst_n),
        .i_load_start  (load_start_in),
        .i_load_line   (load_line_in),
        .i_load_addr   (load_addr_in),
        .o_load_done   (),
        .o_load_err    (),
        .m_rd_req_valid(req_valid),
        .m_rd_req_ready(req_ready),
        .m_rd_req_addr (req_addr),
        .m_rd_req_beats(req_beats),
        .s_rd_valid    (rd_valid),
        .s_rd_ready    (rd_ready),
        .s_rd_data     (rd_data),
        .s_rd_err      (rd_err),
        .i_lookup_valid(lookup_valid_in),
        .i_lookup_fcw  (lookup_fcw_in),
        .i_lookup_line (lookup_line_in),
        .o_limit_valid (),
        .o_limit       ()
    );

    wire                  arvalid;
    wire [           3:0] arid;
    wire [           7:0] arlen;
    wire                  rready;

    tnx_dma_reader #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_reader (
        .clk             (clk),
        .rst_n           (rst_n),
        .m_axi_arvalid   (arvalid),
        .m_axi_arready   (arready_in),
        .m_axi_arid      (arid),
        .m_axi_araddr    (),
        .m_axi_arlen     (arlen),
        .m_axi_arsize    (),
        .m_axi_arburst   (),
        .m_axi_arcache   (),
        .m_axi_arprot    (),
        .m_axi_rvalid    (rvalid_in),
        .m_axi_rready    (rready),
        .m_axi_rid       (rid_in),
        .m_axi_rdata     (rdata_in),
        .m_axi_rresp     (rresp_in),
        .m_axi_rlast     (rlast_in),
        .s_list_req_valid(list_req_valid_in),
        .s_list_req_ready(),
        .s_list_req_ctx  (list_req_ctx_in),
        .s_list_req_addr (list_req_addr_in),
        .m_list_rsp_valid(),
        .m_list_rsp_ctx  (),
        .m_list_rsp_data (),
        .m_list_rsp_err  (),
        .s_cal_req_valid (cal_req_valid_in),
        .s_cal_req_ready (),
        .s_cal_req_addr  (cal_req_addr_in),
        .s_cal_req_beats (cal_req_beats_in),
        .m_cal_rd_valid  (),
        .m_cal_rd_ready  (cal_rd_ready_in),
        .m_cal_rd_data   (),
        .m_cal_rd_last   (),
        .m_cal_rd_err    (),
        .s_lim_req_valid (req_valid),
        .s_lim_req_ready (req_ready),
        .s_lim_req_addr  (req_addr),
        .s_lim_req_beats (req_beats),
        .m_lim_rd_valid  (rd_valid),
        .m_lim_rd_ready  (rd_ready),
        .m_lim_rd_data   (rd_data),
        .m_lim_rd_last   (),
        .m_lim_rd_err    (rd_err)
    );

    // ------------------------------------------------------------------------
    // Limit bursts on the read channels
    // ------------------------------------------------------------------------
    // The AXI4 read rules of the master port: beats of one ID come in request
    // order, ARLEN + 1 beats a burst with RLAST on the last. A limit beat with
    // no burst open is free and must be dropped. Beats of the list and
    // calibration IDs are left free.
    reg  [7:0] burst_len_q[0:3];
    reg  [1:0] burst_head_reg;
    reg  [2:0] burst_count_reg;
    reg  [7:0] beat_index_reg;

    wire       lim_ar   = arvalid && arready_in && (arid == LIM_ID);
    wire       lim_beat = rvalid_in && (rid_in == LIM_ID);
    wire       lim_open = (burst_count_reg != 3'd0);
    wire       lim_r    = lim_beat && rready && lim_open;
    wire       head_end = (beat_index_reg == burst_len_q[burst_head_reg]);
    wire       lim_pop  = lim_r && rlast_in;

    always @(posedge clk) begin
        if (!rst_n) begin
            burst_head_reg  <= 2'd0;
            burst_count_reg <= 3'd0;
            beat_index_reg  <= 8'd0;
        end else begin
            if (lim_ar) begin
                burst_len_q[burst_head_reg + burst_count_reg[1:0]] <= arlen;
            end
            burst_count_reg <= burst_count_reg + (lim_ar ? 3'd1 : 3'd0) - (lim_pop ? 3'd1 : 3'd0);
            if (lim_pop) begin
                burst_head_reg <= burst_head_reg + 1'b1;
                beat_index_reg <= 8'd0;
            end else if (lim_r) begin
                beat_index_reg <= beat_index_reg + 1'b1;
            end
        end
    end

    always @(*) begin
        if (rst_n) begin
            beat_last: assume (!lim_beat || !lim_open || (rlast_in == head_end));
        end
    end

    // ------------------------------------------------------------------------
    // Beats in flight
    // ------------------------------------------------------------------------
    // Every beat the splitter still expects is in exactly one place: not yet
    // cut into a burst, in its burst register, on the read address channel,
    // owed by the memory or in the read data FIFO.
    localparam [1:0] SPLIT_IDLE   = 2'd0;
    localparam [1:0] SPLIT_ISSUE  = 2'd2;
    localparam [1:0] LOAD_IDLE    = 2'd0;
    localparam [1:0] LOAD_REQUEST = 2'd1;
    localparam [1:0] LOAD_DATA    = 2'd2;
    localparam       ENTRY_W      = 1 + 4 + 2 + 1 + 128;

    wire [ 1:0] split_state   = u_reader.u_lim_split.state_reg;
    wire [15:0] split_remain  = u_reader.u_lim_split.remain_reg;
    wire [ 4:0] split_len     = u_reader.u_lim_split.len_reg;
    wire        split_burst   = u_reader.u_lim_split.burst_valid_reg;
    wire [ 7:0] split_blen    = u_reader.u_lim_split.burst_len_reg;
    wire [ 2:0] split_out     = u_reader.u_lim_split.outstanding_reg;
    wire [15:0] split_expect  = u_reader.u_lim_split.expect_reg;
    wire        split_active  = u_reader.u_lim_split.active_reg;
    wire [ 1:0] fifo_count    = u_reader.u_rfifo.count_reg;
    wire        fifo_rd       = u_reader.u_rfifo.rd_ptr_reg;
    wire        fifo_wr       = u_reader.u_rfifo.wr_ptr_reg;
    wire [ENTRY_W-1:0] fifo_head  = u_reader.u_rfifo.mem_reg[fifo_rd];
    wire [ENTRY_W-1:0] fifo_next  = u_reader.u_rfifo.mem_reg[!fifo_rd];
    wire [ 2:0] reader_open   = u_reader.lim_open_reg;
    wire [ 1:0] load_state    = u_limit.load_state_reg;
    wire [ 4:0] load_beat     = u_limit.load_beat_reg;
    wire        load_hold     = u_limit.hold_valid_reg;

    wire        ar_lim        = arvalid && (arid == LIM_ID);
    wire        head_lim      = (fifo_count != 2'd0) && fifo_head[ENTRY_W-1] && (fifo_head[ENTRY_W-2-:4] == LIM_ID);
    wire        next_lim      = (fifo_count == 2'd2) && fifo_next[ENTRY_W-1] && (fifo_next[ENTRY_W-2-:4] == LIM_ID);

    reg  [16:0] owed;
    reg         lens_short;
    integer     k;

    always @(*) begin
        owed       = 17'd0;
        lens_short = 1'b1;
        for (k = 0; k < 4; k = k + 1) begin
            if (k < burst_count_reg) begin
                owed = owed + {9'd0, burst_len_q[burst_head_reg + k[1:0]]} + 17'd1;
                if (burst_len_q[burst_head_reg + k[1:0]] > 8'd15) lens_short = 1'b0;
            end
        end
        owed = owed - {9'd0, beat_index_reg};
    end

    wire [16:0] in_flight = ((split_state != SPLIT_IDLE) ? {1'b0, split_remain} : 17'd0) +
                            (split_burst ? {9'd0, split_blen} + 17'd1 : 17'd0) +
                            (ar_lim ? {9'd0, arlen} + 17'd1 : 17'd0) +
                            owed + {16'd0, head_lim} + {16'd0, next_lim};

    wire [ 3:0] bursts_open = {3'd0, split_burst} + {3'd0, ar_lim} + {1'b0, burst_count_reg} +
                              {3'd0, head_lim && fifo_head[128]} + {3'd0, next_lim && fifo_next[128]};

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            load_state_known: assert (load_state != 2'd3);
            request_taken: assert (!req_valid || req_ready);

            // At most four limit bursts are outstanding, so the model holds them
            bursts_held: assert (!lim_ar || lim_pop || (burst_count_reg != 3'd4));

            // Helper invariants for the induction
            beats_counted: assert ({1'b0, split_expect} == in_flight);
            bursts_counted: assert ({1'b0, split_out} == bursts_open);
            bursts_open_counted: assert (reader_open == burst_count_reg);
            bursts_bounded: assert ((split_out <= 3'd4) && (burst_count_reg <= 3'd4));
            fifo_within: assert ((fifo_count <= 2'd2) && (fifo_wr == (fifo_rd ^ fifo_count[0])));
            split_known: assert (split_state != 2'd3);
            split_remain_set: assert ((split_state == SPLIT_IDLE) || (split_remain != 16'd0));
            split_len_fits: assert ((split_state != SPLIT_ISSUE) ||
                ((split_len != 5'd0) && (split_len <= 5'd16) && ({11'd0, split_len} <= split_remain)));
            burst_short: assert (!split_burst || (split_blen <= 8'd15));
            ar_short: assert (!ar_lim || (arlen <= 8'd15));
            owed_short: assert (lens_short);
            index_within: assert ((burst_count_reg == 3'd0) ? (beat_index_reg == 8'd0) :
                (beat_index_reg <= burst_len_q[burst_head_reg]));
            load_idle_empty: assert ((load_state == LOAD_DATA) || ((split_expect == 16'd0) && !load_hold));
            load_request_clear: assert ((load_state != LOAD_REQUEST) || (load_beat == 5'd0));
            load_data_count: assert ((load_state != LOAD_DATA) ||
                ({11'd0, load_beat} + {15'd0, load_hold} + split_expect == 16'd32));
            load_after_active: assert ((load_state == LOAD_IDLE) || split_active);

            // Beats reach the store and bursts end, so the rules above leave
            // the read data path open
            beat_taken: cover (rd_valid && rd_ready);
            burst_ended: cover (lim_pop);
            stray_dropped: cover (lim_beat && rready && !lim_open);
        end
    end

endmodule
