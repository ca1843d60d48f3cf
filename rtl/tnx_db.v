// ============================================================================
// tnx_db.v
// Magnitude, phase, limit margin and worst-case report
// ============================================================================

`include "tnx_defs.vh"

module tnx_db #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // Numerators and denominators
    input  wire                              s_vec_valid,
    output wire                              s_vec_ready,
    input  wire [             `TNX_PT_W-1:0] s_vec_point,
    input  wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] s_vec_num,
    input  wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] s_vec_den,
    input  wire [         `TNX_CHAN_N*8-1:0] s_vec_chflags,
    input  wire [           `TNX_CHAN_N-1:0] s_vec_limit_ch,
    input  wire [             `TNX_PF_W-1:0] s_vec_pflags,

    // Channel entries
    output wire                             m_db_valid,
    input  wire                             m_db_ready,
    output wire [            `TNX_PT_W-1:0] m_db_point,
    output wire [`TNX_CHAN_N*`TNX_CH_W-1:0] m_db_ch,
    output wire [            `TNX_PF_W-1:0] m_db_pflags,

    // Worst margin of a limited point
    output wire                     o_margin_valid,
    output wire [   `TNX_CTX_W-1:0] o_margin_ctx,
    output wire [`TNX_MARGIN_W-1:0] o_margin_value,

    // Limit line load
    input  wire                  i_lim_load_start,
    input  wire [           3:0] i_lim_load_line,
    input  wire [AXI_ADDR_W-1:0] i_lim_load_addr,
    output wire                  o_lim_load_done,
    output wire                  o_lim_load_err,
    output wire                  m_rd_req_valid,
    input  wire                  m_rd_req_ready,
    output wire [AXI_ADDR_W-1:0] m_rd_req_addr,
    output wire [          15:0] m_rd_req_beats,
    input  wire                  s_rd_valid,
    output wire                  s_rd_ready,
    input  wire [         127:0] s_rd_data,
    // verilator lint_off UNUSEDSIGNAL
    // The load counts its 32 beats, so the end of each burst is not needed.
    input  wire                  s_rd_last,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                  s_rd_err
);

    // ------------------------------------------------------------------------
    // Widths and fields
    // ------------------------------------------------------------------------
    localparam PTW = `TNX_PT_W;
    localparam CHN = `TNX_CHAN_N;
    localparam BFP_W = `TNX_BFP_W;
    localparam PF_W = `TNX_PF_W;
    localparam CH_W = `TNX_CH_W;
    localparam MAG_W = `TNX_MAG_W;
    localparam PHS_W = `TNX_PHS_W;
    localparam MARGIN_W = `TNX_MARGIN_W;
    localparam FLAGS_W = 8;
    localparam ITEMS = 2 * CHN;
    localparam ITEM_W = 4;
    localparam CHAN_W = 3;
    localparam EXP_W = 9;
    localparam CMAG_W = 29;
    localparam ANGLE_W = 24;
    localparam LOG_W = 28;

    // Three points in flight keep one point every 32 cycles with room to
    // spare, and the output FIFO always has a place for every one of them.
    localparam INFLIGHT = 3;
    localparam INFLIGHT_W = 2;

    localparam META_W = PTW + CHN * FLAGS_W + CHN + PF_W + MAG_W;
    localparam OUT_W = PTW + CHN * CH_W + PF_W;

    localparam [INFLIGHT_W-1:0] INFLIGHT_MAX = INFLIGHT;
    localparam [ITEM_W-1:0] ITEM_LAST = ITEMS - 1;
    localparam [CHAN_W-1:0] CHAN_LAST = CHN - 1;
    localparam [MARGIN_W-1:0] MARGIN_MAX = `TNX_MARGIN_MAX;

    localparam [PF_W-1:0] PF_ABORT_KEEP = (1 << `TNX_PF_DEFERRED) | (1 << `TNX_PF_ABORTED) | (1 << `TNX_PF_LAST);

    // ------------------------------------------------------------------------
    // Input and issue
    // ------------------------------------------------------------------------
    reg                    in_busy_reg;
    reg  [     ITEM_W-1:0] item_count_reg;
    reg  [ITEMS*BFP_W-1:0] item_reg;
    reg  [        PTW-1:0] in_point_reg;
    reg  [CHN*FLAGS_W-1:0] in_chflags_reg;
    reg  [        CHN-1:0] in_limit_ch_reg;
    reg  [       PF_W-1:0] in_pflags_reg;
    reg                    lookup_start_reg;
    reg  [ INFLIGHT_W-1:0] inflight_reg;

    wire                   out_valid;
    wire                   accept = s_vec_valid && s_vec_ready;
    wire                   out_pop = out_valid && m_db_ready;
    wire                   issue_last = in_busy_reg && (item_count_reg == ITEM_LAST);

    wire [ITEMS*BFP_W-1:0] items_in;

    genvar c;
    generate
        for (c = 0; c < CHN; c = c + 1) begin : g_items
            assign items_in[(2*c)*BFP_W+:BFP_W]   = s_vec_num[c*BFP_W+:BFP_W];
            assign items_in[(2*c+1)*BFP_W+:BFP_W] = s_vec_den[c*BFP_W+:BFP_W];
        end
    endgenerate

    assign s_vec_ready = rst_n && !in_busy_reg && (inflight_reg != INFLIGHT_MAX);

    always @(posedge clk) begin
        if (!rst_n) begin
            in_busy_reg      <= 1'b0;
            item_count_reg   <= {ITEM_W{1'b0}};
            lookup_start_reg <= 1'b0;
            inflight_reg     <= {INFLIGHT_W{1'b0}};
        end else begin
            lookup_start_reg <= accept;

            if (accept) begin
                in_busy_reg    <= 1'b1;
                item_count_reg <= {ITEM_W{1'b0}};
            end else if (issue_last) begin
                in_busy_reg <= 1'b0;
            end else if (in_busy_reg) begin
                item_count_reg <= item_count_reg + 1'b1;
            end

            if (accept && !out_pop) begin
                inflight_reg <= inflight_reg + 1'b1;
            end else if (out_pop && !accept) begin
                inflight_reg <= inflight_reg - 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            item_reg        <= items_in;
            in_point_reg    <= s_vec_point;
            in_chflags_reg  <= s_vec_chflags;
            in_limit_ch_reg <= s_vec_limit_ch;
            in_pflags_reg   <= s_vec_pflags;
        end else if (in_busy_reg) begin
            item_reg <= {{BFP_W{1'b0}}, item_reg[ITEMS*BFP_W-1:BFP_W]};
        end
    end

    // ------------------------------------------------------------------------
    // Limit of the point
    // ------------------------------------------------------------------------
    wire [     MAG_W-1:0] limit_value;

    // verilator lint_off UNUSEDSIGNAL
    // Limit timing and FIFO status are read by the bound checker only.
    wire                  limit_valid;
    wire                  meta_valid;
    wire                  meta_ready;
    wire [INFLIGHT_W-1:0] meta_count;
    wire                  out_ready;
    wire [INFLIGHT_W-1:0] out_count;
    // verilator lint_on UNUSEDSIGNAL

    tnx_db_limit #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_limit (
        .clk           (clk),
        .rst_n         (rst_n),
        .i_load_start  (i_lim_load_start),
        .i_load_line   (i_lim_load_line),
        .i_load_addr   (i_lim_load_addr),
        .o_load_done   (o_lim_load_done),
        .o_load_err    (o_lim_load_err),
        .m_rd_req_valid(m_rd_req_valid),
        .m_rd_req_ready(m_rd_req_ready),
        .m_rd_req_addr (m_rd_req_addr),
        .m_rd_req_beats(m_rd_req_beats),
        .s_rd_valid    (s_rd_valid),
        .s_rd_ready    (s_rd_ready),
        .s_rd_data     (s_rd_data),
        .s_rd_err      (s_rd_err),
        .i_lookup_valid(lookup_start_reg),
        .i_lookup_fcw  (in_point_reg[`TNX_PT_FCW]),
        .i_lookup_line (in_point_reg[`TNX_PT_LINE]),
        .o_limit_valid (limit_valid),
        .o_limit       (limit_value)
    );

    // ------------------------------------------------------------------------
    // Points in flight
    // ------------------------------------------------------------------------
    wire [META_W-1:0] meta_data;
    wire              meta_pop;

    tnx_fifo #(
        .WIDTH(META_W),
        .DEPTH(INFLIGHT)
    ) u_meta (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(issue_last),
        .s_ready(meta_ready),
        .s_data ({in_point_reg, in_chflags_reg, in_limit_ch_reg, in_pflags_reg, limit_value}),
        .m_valid(meta_valid),
        .m_ready(meta_pop),
        .m_data (meta_data),
        .o_count(meta_count)
    );

    wire        [        PTW-1:0] head_point = meta_data[META_W-1-:PTW];
    wire        [CHN*FLAGS_W-1:0] head_chflags = meta_data[MAG_W+PF_W+CHN+:CHN*FLAGS_W];
    wire        [        CHN-1:0] head_limit_ch = meta_data[MAG_W+PF_W+:CHN];
    wire        [       PF_W-1:0] head_pflags = meta_data[MAG_W+:PF_W];
    wire        [      MAG_W-1:0] head_limit = meta_data[MAG_W-1:0];
    wire                          head_aborted = head_pflags[`TNX_PF_ABORTED];

    // ------------------------------------------------------------------------
    // Magnitude and angle of each value
    // ------------------------------------------------------------------------
    wire                          cordic_valid;
    wire                          cordic_den;
    wire                          cordic_zero;
    wire        [     CMAG_W-1:0] cordic_magnitude;
    wire        [    ANGLE_W-1:0] cordic_angle;
    wire signed [      EXP_W-1:0] cordic_exp;

    tnx_db_cordic #(
        .EXP_W  (EXP_W),
        .MAG_W  (CMAG_W),
        .ANGLE_W(ANGLE_W)
    ) u_cordic (
        .clk        (clk),
        .rst_n      (rst_n),
        .i_valid    (in_busy_reg),
        .i_den      (item_count_reg[0]),
        .i_value    (item_reg[BFP_W-1:0]),
        .o_valid    (cordic_valid),
        .o_den      (cordic_den),
        .o_zero     (cordic_zero),
        .o_magnitude(cordic_magnitude),
        .o_angle    (cordic_angle),
        .o_exp      (cordic_exp)
    );

    wire                      log_valid;
    wire                      log_den;
    wire                      log_zero;
    wire signed [  LOG_W-1:0] log_value;
    wire        [ANGLE_W-1:0] log_angle;

    tnx_db_log #(
        .EXP_W  (EXP_W),
        .MAG_W  (CMAG_W),
        .ANGLE_W(ANGLE_W),
        .LOG_W  (LOG_W)
    ) u_log (
        .clk        (clk),
        .rst_n      (rst_n),
        .i_valid    (cordic_valid),
        .i_den      (cordic_den),
        .i_zero     (cordic_zero),
        .i_magnitude(cordic_magnitude),
        .i_angle    (cordic_angle),
        .i_exp      (cordic_exp),
        .o_valid    (log_valid),
        .o_den      (log_den),
        .o_zero     (log_zero),
        .o_log      (log_value),
        .o_angle    (log_angle)
    );

    wire             ratio_valid;
    wire             ratio_zero;
    wire [MAG_W-1:0] ratio_magnitude;
    wire [PHS_W-1:0] ratio_phase;

    tnx_db_ratio #(
        .ANGLE_W(ANGLE_W),
        .LOG_W  (LOG_W)
    ) u_ratio (
        .clk        (clk),
        .rst_n      (rst_n),
        .i_valid    (log_valid),
        .i_den      (log_den),
        .i_zero     (log_zero),
        .i_log      (log_value),
        .i_angle    (log_angle),
        .o_valid    (ratio_valid),
        .o_zero     (ratio_zero),
        .o_magnitude(ratio_magnitude),
        .o_phase    (ratio_phase)
    );

    // ------------------------------------------------------------------------
    // Margin of each channel
    // ------------------------------------------------------------------------
    reg [CHAN_W-1:0] tail_ch_reg;
    reg mark_valid_reg;
    reg [CHAN_W-1:0] mark_ch_reg;
    reg mark_zero_reg;
    reg [MAG_W-1:0] mark_magnitude_reg;
    reg [PHS_W-1:0] mark_phase_reg;
    reg [MARGIN_W-1:0] mark_margin_reg;
    reg mark_limited_reg;

    wire signed [MARGIN_W:0] margin_diff = $signed(
        {head_limit[MAG_W-1], head_limit}
    ) - $signed(
        {ratio_magnitude[MAG_W-1], ratio_magnitude}
    );
    wire margin_high = !margin_diff[MARGIN_W] && margin_diff[MARGIN_W-1];
    wire margin_low = margin_diff[MARGIN_W] && !margin_diff[MARGIN_W-1];

    always @(posedge clk) begin
        if (!rst_n) begin
            tail_ch_reg    <= {CHAN_W{1'b0}};
            mark_valid_reg <= 1'b0;
        end else begin
            mark_valid_reg <= ratio_valid;
            if (ratio_valid) begin
                tail_ch_reg <= (tail_ch_reg == CHAN_LAST) ? {CHAN_W{1'b0}} : tail_ch_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        mark_ch_reg <= tail_ch_reg;
        mark_zero_reg <= ratio_zero;
        mark_magnitude_reg <= ratio_magnitude;
        mark_phase_reg <= ratio_phase;
        mark_limited_reg   <= head_limit_ch[tail_ch_reg] && head_point[`TNX_PT_LIM_EN] && !head_aborted;
        if (margin_high) begin
            mark_margin_reg <= MARGIN_MAX;
        end else if (margin_low) begin
            mark_margin_reg <= ~MARGIN_MAX;
        end else begin
            mark_margin_reg <= margin_diff[MARGIN_W-1:0];
        end
    end

    // ------------------------------------------------------------------------
    // Channel entries and worst margin
    // ------------------------------------------------------------------------
    reg  [(CHN-1)*CH_W-1:0] entry_reg;
    reg                     best_any_reg;
    reg  [    MARGIN_W-1:0] best_margin_reg;
    reg                     report_valid_reg;
    reg  [  `TNX_CTX_W-1:0] report_ctx_reg;
    reg  [    MARGIN_W-1:0] report_margin_reg;

    wire [     FLAGS_W-1:0] mark_chflags = head_chflags[mark_ch_reg*FLAGS_W+:FLAGS_W];
    wire                    mark_last = mark_valid_reg && (mark_ch_reg == CHAN_LAST);

    reg  [     FLAGS_W-1:0] entry_flags;
    reg  [        CH_W-1:0] entry_now;
    reg                     best_any_next;
    reg  [    MARGIN_W-1:0] best_margin_next;

    always @(*) begin
        if (head_aborted) begin
            entry_flags                    = {FLAGS_W{1'b0}};
            entry_flags[`TNX_CHF_ABORTED]  = 1'b1;
            entry_flags[`TNX_CHF_NOLIMIT]  = 1'b1;
            entry_flags[`TNX_CHF_DEFERRED] = mark_chflags[`TNX_CHF_DEFERRED];
            entry_now                      = {CH_W{1'b0}};
            entry_now[`TNX_CH_FLAGS]       = entry_flags;
        end else begin
            entry_flags                   = mark_chflags;
            entry_flags[`TNX_CHF_NOLIMIT] = !mark_limited_reg;
            entry_flags[`TNX_CHF_ZERO]    = mark_zero_reg;
            entry_now[`TNX_CH_MAG]        = mark_magnitude_reg;
            entry_now[`TNX_CH_PHASE]      = mark_phase_reg;
            entry_now[`TNX_CH_MARGIN]     = mark_limited_reg ? mark_margin_reg : {MARGIN_W{1'b0}};
            entry_now[`TNX_CH_FLAGS]      = entry_flags;
        end

        best_any_next    = best_any_reg;
        best_margin_next = best_margin_reg;
        if (mark_ch_reg == {CHAN_W{1'b0}}) begin
            best_any_next    = 1'b0;
            best_margin_next = MARGIN_MAX;
        end
        if (mark_limited_reg && ($signed(mark_margin_reg) < $signed(best_margin_next))) begin
            best_margin_next = mark_margin_reg;
        end
        best_any_next = best_any_next || mark_limited_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            report_valid_reg <= 1'b0;
        end else begin
            report_valid_reg <= mark_last && best_any_next;
        end
    end

    always @(posedge clk) begin
        if (mark_valid_reg) begin
            best_any_reg    <= best_any_next;
            best_margin_reg <= best_margin_next;
            if (!mark_last) begin
                entry_reg[mark_ch_reg*CH_W+:CH_W] <= entry_now;
            end
        end
        if (mark_last) begin
            report_ctx_reg    <= head_point[`TNX_PT_CTX];
            report_margin_reg <= best_margin_next;
        end
    end

    assign meta_pop       = mark_last;
    assign o_margin_valid = report_valid_reg;
    assign o_margin_ctx   = report_ctx_reg;
    assign o_margin_value = report_margin_reg;

    // ------------------------------------------------------------------------
    // Output
    // ------------------------------------------------------------------------
    wire [ PF_W-1:0] out_pflags = head_aborted ? (head_pflags & PF_ABORT_KEEP) : head_pflags;
    wire [OUT_W-1:0] out_data;

    tnx_fifo #(
        .WIDTH(OUT_W),
        .DEPTH(INFLIGHT)
    ) u_out (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(mark_last),
        .s_ready(out_ready),
        .s_data ({head_point, entry_now, entry_reg, out_pflags}),
        .m_valid(out_valid),
        .m_ready(m_db_ready),
        .m_data (out_data),
        .o_count(out_count)
    );

    assign m_db_valid  = out_valid;
    assign m_db_point  = out_data[OUT_W-1-:PTW];
    assign m_db_ch     = out_data[PF_W+:CHN*CH_W];
    assign m_db_pflags = out_data[PF_W-1:0];

endmodule
