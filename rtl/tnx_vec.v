// ============================================================================
// tnx_vec.v
// Calibrated ratio pairs in block floating point
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec #(
    parameter AXI_ADDR_W = 40,

    // Three slots hold points from acceptance until tnx_db takes them. The
    // longest point, a return-loss correction, stays about 60 cycles, so
    // three slots keep one point every 32 cycles with margin. Fewer slots
    // are built only for a reduced layout. No more than the eight pipeline
    // credits of points are ever held, so SLOTS runs from 1 to 8.
    parameter SLOTS = 3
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
);

    // ------------------------------------------------------------------------
    // Widths and fields
    // ------------------------------------------------------------------------
    localparam PTW = `TNX_PT_W;
    localparam CHN = `TNX_CHAN_N;
    localparam ACC_W = `TNX_ACC_W;
    localparam BFP_W = `TNX_BFP_W;
    localparam PF_W = `TNX_PF_W;
    localparam FCW_W = `TNX_FCW_W;
    localparam PTS_W = `TNX_CAL_POINTS_W;
    localparam TERMS = `TNX_CAL_TERMS;
    localparam TERM_W = `TNX_CAL_TERM_W;
    localparam FLAGS_W = 8;
    localparam DWELL_W = `TNX_DWELL_W;
    localparam ITEMS = CHN + 1;
    localparam ITEM_W = 3;
    localparam KFS_LOW_W = 13;
    localparam KFS_HIGH_W = 13;
    localparam REF_W = DWELL_W + KFS_LOW_W + KFS_HIGH_W;
    localparam BFP_LAT = 4;

    localparam SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
    localparam SLOT_SPACE = 1 << SLOT_W;
    localparam ENTRIES = 16;
    localparam ENTRY_W = 4;
    localparam GRID_TAG_W = SLOT_W + 6;
    localparam READ_TAG_W = SLOT_W + 5;
    localparam CMAC_TAG_W = SLOT_W + ENTRY_W + 3;

    localparam [SLOT_W-1:0] SLOT_LAST = SLOTS - 1;
    localparam [ITEM_W-1:0] ITEM_REF = ITEMS - 1;
    localparam [31:0] KFS = `TNX_KFS;

    // Slot entries: a, b1 to b4 and the full-scale reference, four
    // interpolated terms, u and v of the return-loss correction, and the
    // corrected denominators of channels 1 to 4
    localparam [ENTRY_W-1:0] ENTRY_A = 4'd0;
    localparam [ENTRY_W-1:0] ENTRY_REF = 4'd5;
    localparam [ENTRY_W-1:0] ENTRY_U = 4'd10;
    localparam [ENTRY_W-1:0] ENTRY_DEN = 4'd11;

    // ------------------------------------------------------------------------
    // Parameter range
    // ------------------------------------------------------------------------
    // Verilog-2005 has no $error, so a size out of range instantiates a
    // module that does not exist. Elaboration then stops in every tool, and
    // the module name says which size is wrong.
    generate
        if (SLOTS < 1 || SLOTS > `TNX_SLOT_N) begin : g_slots_out_of_range
            tnx_vec_slots_out_of_range u_error ();
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Correction cases and flags
    // ------------------------------------------------------------------------
    wire [            1:0] in_kind = s_res_point[`TNX_PT_KIND];
    wire                   in_std_none = (s_res_point[`TNX_PT_STD] == `TNX_STD_NONE);
    wire [            3:0] in_mask = s_res_point[`TNX_PT_MASK];
    wire                   in_bank = s_res_point[`TNX_PT_BANK];
    wire                   in_bank_valid = s_res_point[`TNX_PT_BANK_VALID];
    wire [        CHN-1:0] in_correct;
    wire [        CHN-1:0] in_corrected = in_correct & {CHN{in_bank_valid && !s_res_aborted}};
    wire [        CHN-1:0] in_uncorr = in_correct & {CHN{!in_bank_valid && !s_res_aborted}};
    wire                   in_need_grid = |in_corrected;
    wire                   in_rl = (in_kind == `TNX_KIND_RL) && in_need_grid;
    wire [            3:0] in_pair_mask = in_corrected[CHN-1:1];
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
            assign flags[`TNX_CHF_UNCORR]         = in_uncorr[c];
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
    assign in_pflags[`TNX_PF_UNCORR]   = |in_uncorr;
    assign in_pflags[PF_W-1:5]         = {(PF_W - 5) {1'b0}};

    // ------------------------------------------------------------------------
    // Slot state
    // ------------------------------------------------------------------------
    reg  [    SLOTS-1:0] slot_busy_reg;
    reg  [    SLOTS-1:0] slot_items_reg;
    reg  [    SLOTS-1:0] slot_terms_reg;
    reg  [    SLOTS-1:0] slot_taken_reg;
    reg  [    SLOTS-1:0] slot_complete_reg;
    reg  [    SLOTS-1:0] slot_clamped_reg;
    reg  [   SLOT_W-1:0] alloc_slot_reg;
    reg  [   SLOT_W-1:0] out_slot_reg;

    reg                  in_busy_reg;
    reg  [   ITEM_W-1:0] item_count_reg;
    reg  [   SLOT_W-1:0] item_slot_reg;
    reg  [CHN*ACC_W-1:0] item_i_reg;
    reg  [CHN*ACC_W-1:0] item_q_reg;
    reg  [  DWELL_W-1:0] dwell_reg;

    wire                 accept = s_res_valid && s_res_ready;
    wire                 out_pop = m_vec_valid && m_vec_ready;
    wire                 issue_last = in_busy_reg && (item_count_reg == ITEM_REF);

    wire                 items_done;
    wire [   SLOT_W-1:0] items_done_slot;
    wire                 terms_done;
    wire [   SLOT_W-1:0] terms_done_slot;
    wire                 grid_valid;
    wire [   SLOT_W-1:0] grid_slot;
    wire                 grid_clamped;
    wire                 take;
    wire [   SLOT_W-1:0] take_slot;
    wire                 complete;
    wire [   SLOT_W-1:0] complete_slot;

    assign s_res_ready = rst_n && !in_busy_reg && !slot_busy_reg[alloc_slot_reg];

    function [SLOT_W-1:0] slot_inc;
        input [SLOT_W-1:0] slot;
        begin
            slot_inc = (slot == SLOT_LAST) ? {SLOT_W{1'b0}} : slot + 1'b1;
        end
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            slot_busy_reg     <= {SLOTS{1'b0}};
            slot_items_reg    <= {SLOTS{1'b0}};
            slot_terms_reg    <= {SLOTS{1'b0}};
            slot_taken_reg    <= {SLOTS{1'b0}};
            slot_complete_reg <= {SLOTS{1'b0}};
            slot_clamped_reg  <= {SLOTS{1'b0}};
            alloc_slot_reg    <= {SLOT_W{1'b0}};
            out_slot_reg      <= {SLOT_W{1'b0}};
        end else begin
            if (accept) begin
                slot_busy_reg[alloc_slot_reg]     <= 1'b1;
                slot_items_reg[alloc_slot_reg]    <= 1'b0;
                slot_terms_reg[alloc_slot_reg]    <= !in_need_grid;
                slot_taken_reg[alloc_slot_reg]    <= 1'b0;
                slot_complete_reg[alloc_slot_reg] <= 1'b0;
                slot_clamped_reg[alloc_slot_reg]  <= 1'b0;
                alloc_slot_reg                    <= slot_inc(alloc_slot_reg);
            end
            if (grid_valid) begin
                slot_clamped_reg[grid_slot] <= grid_clamped;
            end
            if (items_done) begin
                slot_items_reg[items_done_slot] <= 1'b1;
            end
            if (terms_done) begin
                slot_terms_reg[terms_done_slot] <= 1'b1;
            end
            if (take) begin
                slot_taken_reg[take_slot] <= 1'b1;
            end
            if (complete) begin
                slot_complete_reg[complete_slot] <= 1'b1;
            end
            if (out_pop) begin
                slot_busy_reg[out_slot_reg]     <= 1'b0;
                slot_complete_reg[out_slot_reg] <= 1'b0;
                out_slot_reg                    <= slot_inc(out_slot_reg);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Slot point data
    // ------------------------------------------------------------------------
    reg [        PTW-1:0] meta_point_reg    [0:SLOTS-1];
    reg [CHN*FLAGS_W-1:0] meta_chflags_reg  [0:SLOTS-1];
    reg [       PF_W-1:0] meta_pflags_reg   [0:SLOTS-1];
    reg [        CHN-1:0] meta_corrected_reg[0:SLOTS-1];
    reg [      SLOTS-1:0] meta_rl_reg;
    reg [    4*SLOTS-1:0] meta_mask_reg;

    always @(posedge clk) begin
        if (accept) begin
            meta_point_reg[alloc_slot_reg]     <= s_res_point;
            meta_chflags_reg[alloc_slot_reg]   <= in_chflags;
            meta_pflags_reg[alloc_slot_reg]    <= in_pflags;
            meta_corrected_reg[alloc_slot_reg] <= in_corrected;
            meta_rl_reg[alloc_slot_reg]        <= in_rl;
            meta_mask_reg[alloc_slot_reg*4+:4] <= in_pair_mask;
        end
    end

    // ------------------------------------------------------------------------
    // Item issue
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            in_busy_reg    <= 1'b0;
            item_count_reg <= {ITEM_W{1'b0}};
        end else begin
            if (accept) begin
                in_busy_reg    <= 1'b1;
                item_count_reg <= {ITEM_W{1'b0}};
            end else if (issue_last) begin
                in_busy_reg <= 1'b0;
            end else if (in_busy_reg) begin
                item_count_reg <= item_count_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            item_i_reg    <= s_res_i;
            item_q_reg    <= s_res_q;
            dwell_reg     <= s_res_point[`TNX_PT_DWELL];
            item_slot_reg <= alloc_slot_reg;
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
    // Normalization of the accumulators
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

    // Slot and item travel beside the converter
    reg     [SLOT_W+ITEM_W-1:0] norm_tag_reg[0:BFP_LAT-1];

    integer                     d;

    always @(posedge clk) begin
        norm_tag_reg[0] <= {item_slot_reg, item_count_reg};
        for (d = 1; d < BFP_LAT; d = d + 1) begin
            norm_tag_reg[d] <= norm_tag_reg[d-1];
        end
    end

    wire [SLOT_W-1:0] norm_slot = norm_tag_reg[BFP_LAT-1][ITEM_W+:SLOT_W];
    wire [ITEM_W-1:0] norm_item = norm_tag_reg[BFP_LAT-1][ITEM_W-1:0];

    assign items_done      = norm_valid && (norm_item == ITEM_REF);
    assign items_done_slot = norm_slot;

    // ------------------------------------------------------------------------
    // Grid position
    // ------------------------------------------------------------------------
    wire [           9:0] grid_index;
    wire [           7:0] grid_frac;
    wire [GRID_TAG_W-1:0] grid_tag;

    tnx_vec_grid #(
        .TAG_W(GRID_TAG_W)
    ) u_grid (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_valid      (accept && in_need_grid),
        .i_fcw        (s_res_point[`TNX_PT_FCW]),
        .i_f0         (i_cal_f0[in_bank*FCW_W+:FCW_W]),
        .i_recip_mant (i_cal_recip_mant[in_bank*32+:32]),
        .i_recip_shift(i_cal_recip_shift[in_bank*6+:6]),
        .i_points     (i_cal_points[in_bank*PTS_W+:PTS_W]),
        .i_tag        ({alloc_slot_reg, in_bank, in_rl, in_pair_mask}),
        .o_valid      (grid_valid),
        .o_index      (grid_index),
        .o_frac       (grid_frac),
        .o_clamped    (grid_clamped),
        .o_tag        (grid_tag)
    );

    assign grid_slot = grid_tag[GRID_TAG_W-1-:SLOT_W];

    // ------------------------------------------------------------------------
    // Calibration store
    // ------------------------------------------------------------------------
    wire                    read_valid;
    wire [TERMS*TERM_W-1:0] read_low;
    wire [TERMS*TERM_W-1:0] read_high;
    wire [             7:0] read_frac;
    wire [  READ_TAG_W-1:0] read_tag;

    // verilator lint_off UNUSEDSIGNAL
    // Load activity is read by the bound checker only.
    wire                    load_active;
    // verilator lint_on UNUSEDSIGNAL

    tnx_vec_cal #(
        .AXI_ADDR_W(AXI_ADDR_W),
        .TAG_W     (READ_TAG_W)
    ) u_cal (
        .clk           (clk),
        .rst_n         (rst_n),
        .i_load_start  (i_cal_load_start),
        .i_load_bank   (i_cal_load_bank),
        .i_load_addr   (i_cal_load_addr),
        .i_load_points (i_cal_load_points),
        .o_load_done   (o_cal_load_done),
        .o_load_err    (o_cal_load_err),
        .o_load_active (load_active),
        .m_rd_req_valid(m_rd_req_valid),
        .m_rd_req_ready(m_rd_req_ready),
        .m_rd_req_addr (m_rd_req_addr),
        .m_rd_req_beats(m_rd_req_beats),
        .s_rd_valid    (s_rd_valid),
        .s_rd_ready    (s_rd_ready),
        .s_rd_data     (s_rd_data),
        .s_rd_last     (s_rd_last),
        .s_rd_err      (s_rd_err),
        .i_read_valid  (grid_valid),
        .i_read_bank   (grid_tag[5]),
        .i_read_index  (grid_index),
        .i_read_frac   (grid_frac),
        .i_read_tag    ({grid_tag[GRID_TAG_W-1-:SLOT_W], grid_tag[4:0]}),
        .o_read_valid  (read_valid),
        .o_read_low    (read_low),
        .o_read_high   (read_high),
        .o_read_frac   (read_frac),
        .o_read_tag    (read_tag)
    );

    // ------------------------------------------------------------------------
    // Interpolation
    // ------------------------------------------------------------------------
    wire              interp_valid;
    wire              interp_write;
    wire              interp_last;
    wire [SLOT_W-1:0] interp_slot;
    wire [       1:0] interp_position;
    wire [ BFP_W-1:0] interp_value;

    // verilator lint_off UNUSEDSIGNAL
    // Read by the bound checker only.
    wire              interp_busy;
    // verilator lint_on UNUSEDSIGNAL

    tnx_vec_interp #(
        .SLOT_W(SLOT_W)
    ) u_interp (
        .clk       (clk),
        .rst_n     (rst_n),
        .i_valid   (read_valid),
        .i_low     (read_low),
        .i_high    (read_high),
        .i_frac    (read_frac),
        .i_slot    (read_tag[READ_TAG_W-1-:SLOT_W]),
        .i_rl      (read_tag[4]),
        .i_mask    (read_tag[3:0]),
        .o_busy    (interp_busy),
        .o_valid   (interp_valid),
        .o_write   (interp_write),
        .o_last    (interp_last),
        .o_slot    (interp_slot),
        .o_position(interp_position),
        .o_value   (interp_value)
    );

    assign terms_done      = interp_valid && interp_last;
    assign terms_done_slot = interp_slot;

    // ------------------------------------------------------------------------
    // Slot entries
    // ------------------------------------------------------------------------
    // Every entry has exactly one writer: the converter for entries 0 to 5,
    // the interpolator for 6 to 9 and the multiply-add for 10 to 15.
    wire                                cmac_valid;
    wire [                   BFP_W-1:0] cmac_value;
    wire [              CMAC_TAG_W-1:0] cmac_tag;

    wire [                  SLOT_W-1:0] cmac_slot = cmac_tag[CMAC_TAG_W-1-:SLOT_W];
    wire [                 ENTRY_W-1:0] cmac_dest = cmac_tag[3+:ENTRY_W];
    wire                                cmac_write = cmac_valid && cmac_tag[2];
    wire                                cmac_last = cmac_valid && cmac_tag[1];
    wire                                cmac_wake = cmac_valid && cmac_tag[0];

    wire [SLOT_SPACE*ENTRIES*BFP_W-1:0] entries;

    genvar s;
    genvar e;
    generate
        for (s = 0; s < SLOT_SPACE; s = s + 1) begin : g_slot
            for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
                if (s >= SLOTS) begin : g_none
                    assign entries[(s*ENTRIES+e)*BFP_W+:BFP_W] = {BFP_W{1'b0}};
                end else begin : g_value
                    reg  [BFP_W-1:0] value_reg;

                    wire             write;
                    wire [BFP_W-1:0] value;

                    if (e < ITEMS) begin : g_item
                        assign write = norm_valid && (norm_slot == s) && (norm_item == e);
                        assign value = norm_value;
                    end else if (e < ITEMS + 4) begin : g_term
                        localparam integer POSITION = e - ITEMS;
                        assign write = interp_valid && interp_write && (interp_slot == s) && (interp_position == POSITION[1:0]);
                        assign value = interp_value;
                    end else begin : g_result
                        assign write = cmac_write && (cmac_slot == s) && (cmac_dest == e);
                        assign value = cmac_value;
                    end

                    always @(posedge clk) begin
                        if (write) begin
                            value_reg <= value;
                        end
                    end

                    assign entries[(s*ENTRIES+e)*BFP_W+:BFP_W] = value_reg;
                end
            end
        end
    endgenerate

    function [BFP_W-1:0] entry_of;
        input [SLOT_W-1:0] slot;
        input [ENTRY_W-1:0] entry;
        begin
            entry_of = entries[{slot, entry}*BFP_W+:BFP_W];
        end
    endfunction

    // ------------------------------------------------------------------------
    // Correction sequence
    // ------------------------------------------------------------------------
    wire [SLOTS-1:0] seq_ready = slot_busy_reg & slot_items_reg & slot_terms_reg & ~slot_taken_reg;
    wire op_valid;
    wire [SLOT_W-1:0] op_slot;
    wire [ENTRY_W-1:0] op_x;
    wire [ENTRY_W-1:0] op_y;
    wire [ENTRY_W-1:0] op_z;
    wire op_z_zero;
    wire op_subtract;
    wire [ENTRY_W-1:0] op_dest;
    wire op_write;
    wire op_last;
    wire op_wake;

    tnx_vec_correct #(
        .SLOTS (SLOTS),
        .SLOT_W(SLOT_W)
    ) u_correct (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_slot_ready (seq_ready),
        .i_slot_rl    (meta_rl_reg),
        .i_slot_mask  (meta_mask_reg),
        .i_wake       (cmac_wake),
        .o_take       (take),
        .o_take_slot  (take_slot),
        .o_op_valid   (op_valid),
        .o_op_slot    (op_slot),
        .o_op_x       (op_x),
        .o_op_y       (op_y),
        .o_op_z       (op_z),
        .o_op_z_zero  (op_z_zero),
        .o_op_subtract(op_subtract),
        .o_op_dest    (op_dest),
        .o_op_write   (op_write),
        .o_op_last    (op_last),
        .o_op_wake    (op_wake)
    );

    // ------------------------------------------------------------------------
    // Operands and multiply-add
    // ------------------------------------------------------------------------
    reg                  operand_valid_reg;
    reg [     BFP_W-1:0] operand_x_reg;
    reg [     BFP_W-1:0] operand_y_reg;
    reg [     BFP_W-1:0] operand_z_reg;
    reg                  operand_subtract_reg;
    reg [CMAC_TAG_W-1:0] operand_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            operand_valid_reg <= 1'b0;
        end else begin
            operand_valid_reg <= op_valid;
        end
    end

    always @(posedge clk) begin
        operand_x_reg        <= entry_of(op_slot, op_x);
        operand_y_reg        <= entry_of(op_slot, op_y);
        operand_z_reg        <= op_z_zero ? {BFP_W{1'b0}} : entry_of(op_slot, op_z);
        operand_subtract_reg <= op_subtract;
        operand_tag_reg      <= {op_slot, op_dest, op_write, op_last, op_wake};
    end

    tnx_vec_cmac #(
        .TAG_W(CMAC_TAG_W)
    ) u_cmac (
        .clk       (clk),
        .rst_n     (rst_n),
        .i_valid   (operand_valid_reg),
        .i_x       (operand_x_reg),
        .i_y       (operand_y_reg),
        .i_z       (operand_z_reg),
        .i_subtract(operand_subtract_reg),
        .i_tag     (operand_tag_reg),
        .o_valid   (cmac_valid),
        .o_value   (cmac_value),
        .o_tag     (cmac_tag)
    );

    assign complete      = cmac_last;
    assign complete_slot = cmac_slot;

    // ------------------------------------------------------------------------
    // Output
    // ------------------------------------------------------------------------
    wire [        CHN-1:0] out_corrected = meta_corrected_reg[out_slot_reg];
    wire                   out_rl = meta_rl_reg[out_slot_reg];
    wire                   out_clamped = slot_clamped_reg[out_slot_reg];
    wire [CHN*FLAGS_W-1:0] out_chflags_base = meta_chflags_reg[out_slot_reg];
    wire [       PF_W-1:0] out_pflags_base = meta_pflags_reg[out_slot_reg];

    assign m_vec_valid         = slot_complete_reg[out_slot_reg];
    assign m_vec_point         = meta_point_reg[out_slot_reg];

    assign m_vec_num[0+:BFP_W] = entry_of(out_slot_reg, ENTRY_A);
    assign m_vec_den[0+:BFP_W] = entry_of(out_slot_reg, ENTRY_REF);

    generate
        for (c = 1; c < CHN; c = c + 1) begin : g_out
            localparam [ENTRY_W-1:0] ENTRY_B = c;
            wire own_corrected = out_rl && out_corrected[c];
            assign m_vec_num[c*BFP_W+:BFP_W] = own_corrected ? entry_of(
                out_slot_reg, ENTRY_U
            ) : entry_of(
                out_slot_reg, ENTRY_B
            );
            assign m_vec_den[c*BFP_W+:BFP_W] = out_corrected[c] ? entry_of(
                out_slot_reg, ENTRY_DEN + ENTRY_B
            ) : entry_of(
                out_slot_reg, ENTRY_A
            );
        end

        for (c = 0; c < CHN; c = c + 1) begin : g_out_flags
            wire [FLAGS_W-1:0] clamp_flag = {{(FLAGS_W - 1) {1'b0}}, out_clamped && out_corrected[c]} << `TNX_CHF_CLAMPED;
            assign m_vec_chflags[c*FLAGS_W+:FLAGS_W] = out_chflags_base[c*FLAGS_W+:FLAGS_W] | clamp_flag;
        end
    endgenerate

    wire [PF_W-1:0] point_clamp_flag = {{(PF_W - 1) {1'b0}}, out_clamped && (|out_corrected)} << `TNX_PF_CLAMPED;

    assign m_vec_pflags   = out_pflags_base | point_clamp_flag;
    assign m_vec_limit_ch = out_corrected;

endmodule
