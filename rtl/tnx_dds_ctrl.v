// ============================================================================
// tnx_dds_ctrl.v
// Synthesizer pending register, point timer and reports
// ============================================================================

`include "tnx_defs.vh"

module tnx_dds_ctrl #(
    parameter PIPE_LAT     = 9,
    parameter DITHER_STAGE = 5
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`TNX_RAMP_W-1:0] i_ramp_log2,

    // Point in
    input  wire                 s_point_valid,
    output wire                 s_point_ready,
    input  wire [`TNX_PT_W-1:0] s_point_data,
    output wire                 o_point_start,

    // Abort
    input  wire                   i_abort_valid,
    input  wire [ `TNX_CTX_W-1:0] i_abort_ctx,
    output wire                   o_withdraw_valid,
    output wire [`TNX_SLOT_W-1:0] o_withdraw_slot,
    output wire [ `TNX_CTX_W-1:0] o_withdraw_ctx,

    // Capture
    output wire                   o_cap_start_valid,
    output wire [  `TNX_PT_W-1:0] o_cap_start_point,
    output wire                   o_cap_cut_valid,
    output wire [`TNX_SLOT_W-1:0] o_cap_cut_slot,

    // Sideband
    output wire                    m_tone_active_valid,
    output wire [ `TNX_TONE_W-1:0] m_tone_active_word,
    output wire [`TNX_GUARD_W-1:0] m_tone_active_guard,

    // Phase accumulators
    output wire                     o_acc_load,
    output wire [`TNX_LANES*24-1:0] o_acc_init_low,
    output wire                     o_gen_first,
    output wire [   `TNX_FCW_W-1:0] o_play_fcw,
    output wire [ `TNX_FCW_W/2-1:0] o_play_fcw3_high,
    output wire [`TNX_PHASE0_W-1:0] o_play_phase,

    // Ramp positions
    output wire               o_gen_valid,
    output wire               o_gen_tail,
    output wire               o_gen_up,
    output wire        [ 7:0] o_gen_up_cycle,
    output wire signed [11:0] o_gen_k0,
    output wire        [ 9:0] o_gen_hold,
    output wire        [ 3:0] o_gen_ramp_log2,

    // Dither restart
    output wire o_dither_restart
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam PTW        = `TNX_PT_W;
    localparam FCW_W      = `TNX_FCW_W;
    localparam HALF_W     = FCW_W / 2;
    localparam SPAN_W     = `TNX_DWELL_W + 1;
    localparam BODY_W     = SPAN_W - 2;
    localparam POS_W      = 10;
    localparam K_W        = 12;
    localparam UP_W       = 8;
    localparam GAP_W      = 6;
    localparam DRAIN_W    = 4;
    localparam integer       GAP_CYCLES      = `TNX_MIN_START_GAP - 1;
    localparam [GAP_W-1:0]   GAP_LAST        = GAP_CYCLES[GAP_W-1:0];
    localparam [1:0]         PREP_DONE       = 2'd2;
    localparam [DRAIN_W-1:0] DRAIN_FULL      = PIPE_LAT;
    localparam [BODY_W-1:0]  BODY_LAST_TWO   = 2;
    localparam [SPAN_W-1:0]  DWELL_END_FIRST = 4;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // State
    // ------------------------------------------------------------------------
    reg active_reg;

    reg pend_valid_reg;
    reg [PTW-1:0] pend_point_reg;
    reg [1:0] pend_age_reg;
    reg [HALF_W-1:0] pend_fcw3_low_reg;
    reg pend_fcw3_carry_reg;
    reg [HALF_W-1:0] pend_fcw3_high_reg;
    reg [SPAN_W-1:0] pend_dwell_end_reg;
    reg [`TNX_RAMP_W-1:0] pend_ramp_reg;
    reg [POS_W-1:0] pend_ramp_last_reg;
    reg signed [K_W-1:0] pend_k0_last_reg;

    reg [PTW-1:0] play_point_reg;
    reg [HALF_W-1:0] play_fcw3_high_reg;
    reg play_valid_reg;
    reg play_tail_reg;
    reg play_up_reg;
    reg [UP_W-1:0] play_up_cycle_reg;
    reg [BODY_W-1:0] play_body_reg;
    reg [1:0] play_end_lane_reg;
    reg signed [K_W-1:0] play_k0_reg;
    reg [POS_W-1:0] play_hold_reg;
    reg play_ending_reg;
    reg [`TNX_RAMP_W-1:0] play_ramp_reg;
    reg [UP_W-1:0] play_up_last_reg;
    reg signed [K_W-1:0] play_k0_last_reg;

    reg start_reg;
    reg [GAP_W-1:0] since_start_reg;
    reg [PIPE_LAT-1:0] start_pipe_reg;
    reg cap_sent_reg;
    reg cut_wait_reg;

    reg withdraw_valid_reg;
    reg [`TNX_SLOT_W-1:0] withdraw_slot_reg;
    reg [`TNX_CTX_W-1:0] withdraw_ctx_reg;

    reg tone_valid_reg;
    reg [`TNX_TONE_W-1:0] tone_word_reg;
    reg [`TNX_GUARD_W-1:0] tone_guard_reg;
    reg [DRAIN_W-1:0] drain_reg;

    // ------------------------------------------------------------------------
    // Fields
    // ------------------------------------------------------------------------
    wire [`TNX_CTX_W-1:0] pend_ctx = pend_point_reg[`TNX_PT_CTX];
    wire [`TNX_SLOT_W-1:0] pend_slot = pend_point_reg[`TNX_PT_SLOT];
    wire [FCW_W-1:0] pend_fcw = pend_point_reg[`TNX_PT_FCW];
    wire [`TNX_CTX_W-1:0] play_ctx = play_point_reg[`TNX_PT_CTX];
    wire [FCW_W-1:0] pend_fcw2 = {pend_fcw[FCW_W-2:0], 1'b0};

    // ------------------------------------------------------------------------
    // Decisions
    // ------------------------------------------------------------------------
    wire handshake = s_point_valid && s_point_ready;

    wire abort_pend = i_abort_valid && pend_valid_reg && (i_abort_ctx == pend_ctx);

    // The next cycle holds the last dwell sample. It is the cycle before the
    // ramp down, or the first ramp-down cycle where the dwell ends inside it.
    wire dwell_ends_next = (play_body_reg == {{(BODY_W - 1) {1'b0}}, 1'b1}) ||
        ((play_body_reg == BODY_LAST_TWO) && (play_end_lane_reg == 2'd0));
    wire abort_play = i_abort_valid && play_valid_reg && (i_abort_ctx == play_ctx) &&
        !play_ending_reg;

    // Last cycle starts where lane 3 reaches ramp-down sample R-1
    wire play_last = play_valid_reg && play_tail_reg && (play_k0_reg >= play_k0_last_reg);

    wire start_fire = pend_valid_reg && (pend_age_reg == PREP_DONE) &&
        (!play_valid_reg || play_last) && (since_start_reg == GAP_LAST) && !abort_pend;

    wire cap_start = start_pipe_reg[PIPE_LAT-1];

    // ------------------------------------------------------------------------
    // Pending register
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg     <= 1'b0;
            pend_valid_reg <= 1'b0;
            pend_age_reg   <= 2'd0;
        end else begin
            active_reg <= 1'b1;
            if (handshake) begin
                pend_valid_reg <= 1'b1;
                pend_age_reg   <= 2'd0;
            end else begin
                if (start_fire || abort_pend) pend_valid_reg <= 1'b0;
                if (pend_age_reg != PREP_DONE) pend_age_reg <= pend_age_reg + 2'd1;
            end
        end
    end

    // A point keeps the ramp length of its selection. RAMP may change once
    // the point's record is answered, while its ramp down still plays.
    always @(posedge clk) begin
        if (handshake) pend_point_reg <= s_point_data;
        if (handshake) pend_ramp_reg <= i_ramp_log2;
    end

    // ------------------------------------------------------------------------
    // Start preparation
    // ------------------------------------------------------------------------
    // 3F is added in two halves over the first two cycles after the
    // handshake, so a point can start from the third.
    wire [POS_W:0] pend_ramp_len = {{POS_W{1'b0}}, 1'b1} << pend_ramp_reg;

    always @(posedge clk) begin
        {pend_fcw3_carry_reg, pend_fcw3_low_reg} <= pend_fcw[HALF_W-1:0] + pend_fcw2[HALF_W-1:0];
        pend_fcw3_high_reg <= pend_fcw[FCW_W-1:HALF_W] + pend_fcw2[FCW_W-1:HALF_W] +
            {{(HALF_W - 1) {1'b0}}, pend_fcw3_carry_reg};
        pend_dwell_end_reg <= {1'b0, pend_point_reg[`TNX_PT_SETTLE]} +
            {1'b0, pend_point_reg[`TNX_PT_DWELL]};
        pend_ramp_last_reg <= pend_ramp_len[POS_W-1:0] - 1'b1;
        pend_k0_last_reg <= $signed({1'b0, pend_ramp_len}) - 12'sd4;
    end

    // ------------------------------------------------------------------------
    // Point timer
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            play_valid_reg    <= 1'b0;
            play_tail_reg     <= 1'b0;
            play_up_reg       <= 1'b0;
            play_up_cycle_reg <= {UP_W{1'b0}};
            play_body_reg     <= {BODY_W{1'b0}};
            play_end_lane_reg <= 2'd0;
            play_k0_reg       <= {K_W{1'b0}};
            play_hold_reg     <= {POS_W{1'b0}};
            play_ending_reg   <= 1'b0;
            play_ramp_reg     <= `TNX_RAMP_LOG2_MIN;
            play_up_last_reg  <= {UP_W{1'b0}};
            play_k0_last_reg  <= {K_W{1'b0}};
        end else if (start_fire) begin
            play_valid_reg    <= 1'b1;
            play_tail_reg     <= 1'b0;
            play_up_reg       <= 1'b1;
            play_up_cycle_reg <= {UP_W{1'b0}};
            play_body_reg     <= pend_dwell_end_reg[SPAN_W-1:2];
            play_end_lane_reg <= pend_dwell_end_reg[1:0];
            play_k0_reg       <= {K_W{1'b0}};
            play_hold_reg     <= pend_ramp_last_reg;
            play_ending_reg   <= (pend_dwell_end_reg == DWELL_END_FIRST);
            play_ramp_reg     <= pend_ramp_reg;
            play_up_last_reg  <= pend_ramp_last_reg[POS_W-1:2];
            play_k0_last_reg  <= pend_k0_last_reg;
        end else if (play_valid_reg) begin
            if (play_last) play_valid_reg <= 1'b0;

            // From the last dwell cycle on the point can no longer be cut
            if (abort_play || dwell_ends_next) play_ending_reg <= 1'b1;

            if (play_up_reg) begin
                play_up_cycle_reg <= play_up_cycle_reg + 1'b1;
                if (play_up_cycle_reg == play_up_last_reg) play_up_reg <= 1'b0;
            end

            // A cut in the ramp up holds the last level reached
            if (abort_play) begin
                play_tail_reg <= 1'b1;
                play_up_reg   <= 1'b0;
                play_k0_reg   <= {K_W{1'b0}};
                if (play_up_reg) play_hold_reg <= {play_up_cycle_reg, 2'b11};
            end else if (!play_tail_reg) begin
                play_body_reg <= play_body_reg - 1'b1;
                if (play_body_reg == {{(BODY_W - 1) {1'b0}}, 1'b1}) begin
                    play_tail_reg <= 1'b1;
                    play_k0_reg   <= -$signed({{(K_W - 2) {1'b0}}, play_end_lane_reg});
                end
            end else begin
                play_k0_reg <= play_k0_reg + 12'sd4;
            end
        end
    end

    always @(posedge clk) begin
        if (start_fire) begin
            play_point_reg     <= pend_point_reg;
            play_fcw3_high_reg <= pend_fcw3_high_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Start spacing and markers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            start_reg       <= 1'b0;
            since_start_reg <= GAP_LAST;
            start_pipe_reg  <= {PIPE_LAT{1'b0}};
            cap_sent_reg    <= 1'b0;
            cut_wait_reg    <= 1'b0;
        end else begin
            start_reg      <= start_fire;
            start_pipe_reg <= {start_pipe_reg[PIPE_LAT-2:0], start_reg};

            if (start_fire) since_start_reg <= {GAP_W{1'b0}};
            else if (since_start_reg != GAP_LAST) since_start_reg <= since_start_reg + 1'b1;

            if (start_fire) cap_sent_reg <= 1'b0;
            else if (cap_start) cap_sent_reg <= 1'b1;

            if (abort_play) cut_wait_reg <= 1'b1;
            else if (cap_sent_reg) cut_wait_reg <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Withdraw report
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            withdraw_valid_reg <= 1'b0;
        end else begin
            withdraw_valid_reg <= abort_pend;
        end
    end

    always @(posedge clk) begin
        if (abort_pend) begin
            withdraw_slot_reg <= pend_slot;
            withdraw_ctx_reg  <= pend_ctx;
        end
    end

    // ------------------------------------------------------------------------
    // Active tone
    // ------------------------------------------------------------------------
    // After the last generation cycle the tone stays up for PIPE_LAT cycles,
    // until the last ramp-down sample has left the DAC port.
    always @(posedge clk) begin
        if (!rst_n) begin
            tone_valid_reg <= 1'b0;
            tone_word_reg  <= {`TNX_TONE_W{1'b0}};
            tone_guard_reg <= {`TNX_GUARD_W{1'b0}};
            drain_reg      <= {DRAIN_W{1'b0}};
        end else begin
            tone_valid_reg <= start_fire || play_valid_reg || (drain_reg > {{(DRAIN_W - 1) {1'b0}}, 1'b1});

            if (start_fire) begin
                tone_word_reg  <= pend_fcw[FCW_W-1-:`TNX_TONE_W];
                tone_guard_reg <= pend_point_reg[`TNX_PT_GUARD];
            end

            if (start_fire) drain_reg <= {DRAIN_W{1'b0}};
            else if (play_last) drain_reg <= DRAIN_FULL;
            else if (drain_reg != {DRAIN_W{1'b0}}) drain_reg <= drain_reg - 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign s_point_ready = active_reg && !pend_valid_reg && (!play_valid_reg || play_ending_reg);
    assign o_point_start = start_reg;

    assign o_withdraw_valid = withdraw_valid_reg;
    assign o_withdraw_slot = withdraw_slot_reg;
    assign o_withdraw_ctx = withdraw_ctx_reg;

    assign o_cap_start_valid = cap_start;
    assign o_cap_start_point = play_point_reg;
    assign o_cap_cut_valid = cut_wait_reg && cap_sent_reg;
    assign o_cap_cut_slot = play_point_reg[`TNX_PT_SLOT];

    assign m_tone_active_valid = tone_valid_reg;
    assign m_tone_active_word = tone_word_reg;
    assign m_tone_active_guard = tone_guard_reg;

    assign o_acc_load = start_fire;
    assign o_acc_init_low = {
        pend_fcw3_low_reg, pend_fcw2[HALF_W-1:0], pend_fcw[HALF_W-1:0], {HALF_W{1'b0}}
    };
    assign o_gen_first = start_reg;
    assign o_play_fcw = play_point_reg[`TNX_PT_FCW];
    assign o_play_fcw3_high = play_fcw3_high_reg;
    assign o_play_phase = play_point_reg[`TNX_PT_PHASE];

    assign o_gen_valid = play_valid_reg;
    assign o_gen_tail = play_tail_reg;
    assign o_gen_up = play_up_reg;
    assign o_gen_up_cycle = play_up_cycle_reg;
    assign o_gen_k0 = play_k0_reg;
    assign o_gen_hold = play_hold_reg;
    assign o_gen_ramp_log2 = play_ramp_reg;

    assign o_dither_restart = start_pipe_reg[DITHER_STAGE-1];

endmodule
