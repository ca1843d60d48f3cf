// ============================================================================
// tnx_vec.v
// Ratio pairs in block floating point
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec #(
    parameter AXI_ADDR_W = 40
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] i_instance_id,

    // Demodulator results
    input  wire                              s_res_valid,
    output wire                              s_res_ready,
    input  wire [             `TNX_PT_W-1:0] s_res_point,
    input  wire                              s_res_aborted,
    input  wire [           `TNX_CHAN_N-1:0] s_res_ovr,
    input  wire [`TNX_CHAN_N*`TNX_ACC_W-1:0] s_res_i,
    input  wire [`TNX_CHAN_N*`TNX_ACC_W-1:0] s_res_q,

    // Numerators and denominators
    output wire                              m_vec_valid,
    input  wire                              m_vec_ready,
    output wire [             `TNX_PT_W-1:0] m_vec_point,
    output wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] m_vec_num,
    output wire [`TNX_CHAN_N*`TNX_BFP_W-1:0] m_vec_den,
    output wire [         `TNX_CHAN_N*8-1:0] m_vec_chflags,
    output wire [           `TNX_CHAN_N-1:0] m_vec_limit_ch,
    output wire [             `TNX_PF_W-1:0] m_vec_pflags,

    // Calibration table load and grid
    // verilator lint_off UNUSEDSIGNAL
    // The calibration store is not built yet, so its inputs are not read.
    input  wire                           i_cal_load_start,
    input  wire                           i_cal_load_bank,
    input  wire [         AXI_ADDR_W-1:0] i_cal_load_addr,
    input  wire [  `TNX_CAL_POINTS_W-1:0] i_cal_load_points,
    output wire                           o_cal_load_done,
    output wire                           o_cal_load_err,
    input  wire [       2*`TNX_FCW_W-1:0] i_cal_f0,
    input  wire [               2*32-1:0] i_cal_recip_mant,
    input  wire [                2*6-1:0] i_cal_recip_shift,
    input  wire [2*`TNX_CAL_POINTS_W-1:0] i_cal_points,
    output wire                           m_rd_req_valid,
    input  wire                           m_rd_req_ready,
    output wire [         AXI_ADDR_W-1:0] m_rd_req_addr,
    output wire [                   15:0] m_rd_req_beats,
    input  wire                           s_rd_valid,
    output wire                           s_rd_ready,
    input  wire [                  127:0] s_rd_data,
    input  wire                           s_rd_last,
    input  wire                           s_rd_err
    // verilator lint_on UNUSEDSIGNAL
);

    // ------------------------------------------------------------------------
    // Widths and fields
    // ------------------------------------------------------------------------
    localparam PTW = `TNX_PT_W;
    localparam CHN = `TNX_CHAN_N;
    localparam ACC_W = `TNX_ACC_W;
    localparam BFP_W = `TNX_BFP_W;
    localparam PF_W = `TNX_PF_W;
    localparam FLAGS_W = 8;
    localparam DWELL_W = `TNX_DWELL_W;
    localparam ITEMS = CHN + 1;
    localparam ITEM_W = 3;
    localparam KFS_LOW_W = 13;
    localparam KFS_HIGH_W = 13;
    localparam REF_W = DWELL_W + KFS_LOW_W + KFS_HIGH_W;

    // Two points in flight cover the 12-cycle latency at one point per
    // 32 cycles, and the output FIFO holds both.
    localparam INFLIGHT = 2;
    localparam INFLIGHT_W = 2;

    localparam META_W = PTW + CHN * FLAGS_W + CHN + PF_W;
    localparam OUT_W = PTW + 2 * CHN * BFP_W + CHN * FLAGS_W + CHN + PF_W;

    localparam [INFLIGHT_W-1:0] INFLIGHT_MAX = INFLIGHT;
    localparam [ITEM_W-1:0] ITEM_REF = ITEMS - 1;
    localparam [31:0] KFS = `TNX_KFS;

    // ------------------------------------------------------------------------
    // Correction cases and flags
    // ------------------------------------------------------------------------
    // Without a calibration store every channel that a sweep would correct
    // leaves as b / a with the uncorrected flag.
    wire [            1:0] in_kind = s_res_point[`TNX_PT_KIND];
    wire                   in_std_none = (s_res_point[`TNX_PT_STD] == `TNX_STD_NONE);
    wire [            3:0] in_mask = s_res_point[`TNX_PT_MASK];
    wire [        CHN-1:0] in_correct;
    wire [CHN*FLAGS_W-1:0] in_chflags;

    assign in_correct[0] = 1'b0;

    genvar c;
    generate
        for (c = 1; c < CHN; c = c + 1) begin : g_case
            localparam integer PAIR = c - 1;
            wire own_pair = (i_instance_id == PAIR[1:0]);
            assign in_correct[c] = in_std_none && (((in_kind == `TNX_KIND_RL) && own_pair) || ((in_kind == `TNX_KIND_NEXT) && in_mask[c-1]));
        end

        for (c = 0; c < CHN; c = c + 1) begin : g_flags
            wire [FLAGS_W-1:0] flags;
            assign flags[`TNX_CHF_OVR]            = s_res_ovr[c] && !s_res_aborted;
            assign flags[`TNX_CHF_DEFERRED]       = s_res_point[`TNX_PT_DEFERRED];
            assign flags[`TNX_CHF_ABORTED]        = s_res_aborted;
            assign flags[`TNX_CHF_NOLIMIT]        = 1'b0;
            assign flags[`TNX_CHF_CLAMPED]        = 1'b0;
            assign flags[`TNX_CHF_UNCORR]         = in_correct[c] && !s_res_aborted;
            assign flags[`TNX_CHF_ZERO]           = 1'b0;
            assign flags[FLAGS_W-1]               = 1'b0;
            assign in_chflags[c*FLAGS_W+:FLAGS_W] = flags;
        end
    endgenerate

    wire [PF_W-1:0] in_pflags;

    assign in_pflags[`TNX_PF_DEFERRED] = s_res_point[`TNX_PT_DEFERRED];
    assign in_pflags[`TNX_PF_ABORTED]  = s_res_aborted;
    assign in_pflags[`TNX_PF_LAST]     = s_res_point[`TNX_PT_LAST];
    assign in_pflags[`TNX_PF_CLAMPED]  = 1'b0;
    assign in_pflags[`TNX_PF_UNCORR]   = (|in_correct) && !s_res_aborted;
    assign in_pflags[PF_W-1:5]         = {(PF_W - 5) {1'b0}};

    // ------------------------------------------------------------------------
    // Input and issue
    // ------------------------------------------------------------------------
    reg                   in_busy_reg;
    reg  [    ITEM_W-1:0] item_count_reg;
    reg  [ CHN*ACC_W-1:0] item_i_reg;
    reg  [ CHN*ACC_W-1:0] item_q_reg;
    reg  [   DWELL_W-1:0] dwell_reg;
    reg  [INFLIGHT_W-1:0] inflight_reg;

    wire                  out_valid;
    wire                  accept = s_res_valid && s_res_ready;
    wire                  out_pop = out_valid && m_vec_ready;
    wire                  issue_last = in_busy_reg && (item_count_reg == ITEM_REF);

    assign s_res_ready = rst_n && !in_busy_reg && (inflight_reg != INFLIGHT_MAX);

    always @(posedge clk) begin
        if (!rst_n) begin
            in_busy_reg    <= 1'b0;
            item_count_reg <= {ITEM_W{1'b0}};
            inflight_reg   <= {INFLIGHT_W{1'b0}};
        end else begin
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
            item_i_reg <= s_res_i;
            item_q_reg <= s_res_q;
            dwell_reg  <= s_res_point[`TNX_PT_DWELL];
        end else if (in_busy_reg) begin
            item_i_reg <= {{ACC_W{1'b0}}, item_i_reg[CHN*ACC_W-1:ACC_W]};
            item_q_reg <= {{ACC_W{1'b0}}, item_q_reg[CHN*ACC_W-1:ACC_W]};
        end
    end

    // ------------------------------------------------------------------------
    // Full-scale reference D * KFS
    // ------------------------------------------------------------------------
    // The reference is issued last, five cycles after the product starts.
    reg [DWELL_W+KFS_HIGH_W-1:0] ref_high_reg;
    reg [ DWELL_W+KFS_LOW_W-1:0] ref_low_reg;
    reg [             REF_W-1:0] ref_reg;

    always @(posedge clk) begin
        ref_high_reg <= dwell_reg * KFS[KFS_LOW_W+:KFS_HIGH_W];
        ref_low_reg  <= dwell_reg * KFS[KFS_LOW_W-1:0];
        ref_reg      <= {ref_high_reg, {KFS_LOW_W{1'b0}}} + {{KFS_HIGH_W{1'b0}}, ref_low_reg};
    end

    // ------------------------------------------------------------------------
    // Normalization
    // ------------------------------------------------------------------------
    wire [ACC_W-1:0] issue_re = (item_count_reg == ITEM_REF) ? {{(ACC_W - REF_W) {1'b0}}, ref_reg} : item_i_reg[ACC_W-1:0];
    wire [ACC_W-1:0] issue_im = (item_count_reg == ITEM_REF) ? {ACC_W{1'b0}} : item_q_reg[ACC_W-1:0];

    wire norm_valid;
    wire [BFP_W-1:0] norm_value;

    tnx_vec_bfp u_bfp (
        .clk    (clk),
        .rst_n  (rst_n),
        .i_valid(in_busy_reg),
        .i_re   (issue_re),
        .i_im   (issue_im),
        .o_valid(norm_valid),
        .o_value(norm_value)
    );

    // ------------------------------------------------------------------------
    // Points in flight
    // ------------------------------------------------------------------------
    wire [    META_W-1:0] meta_data;
    wire                  meta_pop;

    // verilator lint_off UNUSEDSIGNAL
    // FIFO status is read by the bound checker only.
    wire                  meta_valid;
    wire                  meta_ready;
    wire [INFLIGHT_W-1:0] meta_count;
    wire                  out_ready;
    wire [INFLIGHT_W-1:0] out_count;
    // verilator lint_on UNUSEDSIGNAL

    tnx_fifo #(
        .WIDTH(META_W),
        .DEPTH(INFLIGHT)
    ) u_meta (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(accept),
        .s_ready(meta_ready),
        .s_data ({s_res_point, in_chflags, in_correct & {CHN{1'b0}}, in_pflags}),
        .m_valid(meta_valid),
        .m_ready(meta_pop),
        .m_data (meta_data),
        .o_count(meta_count)
    );

    // ------------------------------------------------------------------------
    // Numerator and denominator assembly
    // ------------------------------------------------------------------------
    reg  [       ITEM_W-1:0] tail_count_reg;
    reg  [    CHN*BFP_W-1:0] num_reg;
    reg  [(CHN-1)*BFP_W-1:0] den_reg;

    wire                     tail_ref = norm_valid && (tail_count_reg == ITEM_REF);

    always @(posedge clk) begin
        if (!rst_n) begin
            tail_count_reg <= {ITEM_W{1'b0}};
        end else if (norm_valid) begin
            tail_count_reg <= tail_ref ? {ITEM_W{1'b0}} : tail_count_reg + 1'b1;
        end
    end

    integer k;

    always @(posedge clk) begin
        if (norm_valid) begin
            if (tail_count_reg == {ITEM_W{1'b0}}) begin
                num_reg[BFP_W-1:0] <= norm_value;
                for (k = 0; k < CHN - 1; k = k + 1) begin
                    den_reg[k*BFP_W+:BFP_W] <= norm_value;
                end
            end else if (!tail_ref) begin
                num_reg[tail_count_reg*BFP_W+:BFP_W] <= norm_value;
            end
        end
    end

    assign meta_pop = tail_ref;

    // ------------------------------------------------------------------------
    // Output
    // ------------------------------------------------------------------------
    wire [OUT_W-1:0] out_data;

    tnx_fifo #(
        .WIDTH(OUT_W),
        .DEPTH(INFLIGHT)
    ) u_out (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(tail_ref),
        .s_ready(out_ready),
        .s_data({
            meta_data[META_W-1-:PTW], num_reg, den_reg, norm_value, meta_data[META_W-PTW-1:0]
        }),
        .m_valid(out_valid),
        .m_ready(m_vec_ready),
        .m_data(out_data),
        .o_count(out_count)
    );

    assign m_vec_valid     = out_valid;
    assign m_vec_point     = out_data[OUT_W-1-:PTW];
    assign m_vec_num       = out_data[OUT_W-PTW-1-:CHN*BFP_W];
    assign m_vec_den       = out_data[OUT_W-PTW-CHN*BFP_W-1-:CHN*BFP_W];
    assign m_vec_chflags   = out_data[PF_W+CHN+:CHN*FLAGS_W];
    assign m_vec_limit_ch  = out_data[PF_W+:CHN];
    assign m_vec_pflags    = out_data[PF_W-1:0];

    // ------------------------------------------------------------------------
    // Calibration store held idle
    // ------------------------------------------------------------------------
    assign o_cal_load_done = 1'b0;
    assign o_cal_load_err  = 1'b0;
    assign m_rd_req_valid  = 1'b0;
    assign m_rd_req_addr   = {AXI_ADDR_W{1'b0}};
    assign m_rd_req_beats  = 16'd0;
    assign s_rd_ready      = 1'b1;

endmodule
