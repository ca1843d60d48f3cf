// ============================================================================
// tnx_demod_ctrl.v
// Capture timing, LO and window start values
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_ctrl #(
    parameter TIME_W       = 12,
    parameter LO_TO_SAMPLE = 7
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`TNX_LAT_W-1:0] i_lat,

    // Start time stamp for a start in this cycle
    output wire [TIME_W-1:0] o_start_time,

    // Next start from the queue
    input  wire                     i_arm_valid,
    input  wire [  `TNX_SLOT_W-1:0] i_arm_slot,
    input  wire [   `TNX_FCW_W-1:0] i_arm_fcw,
    input  wire [`TNX_PHASE0_W-1:0] i_arm_phase,
    input  wire [ `TNX_DWELL_W-1:0] i_arm_dwell,
    input  wire [`TNX_SETTLE_W-1:0] i_arm_settle,
    input  wire [   `TNX_INC_W-1:0] i_arm_increment,
    input  wire [       TIME_W-1:0] i_arm_time,
    input  wire                     i_arm_aborted,
    output wire                     o_arm_take,

    input wire                   i_cut_valid,
    input wire [`TNX_SLOT_W-1:0] i_cut_slot,

    // Lane accumulators
    output wire                             o_lo_load,
    output wire                             o_lo_step,
    output wire [`TNX_LANES*`TNX_FCW_W-1:0] o_lo_init_sum,
    output wire [`TNX_LANES*`TNX_FCW_W-1:0] o_lo_init_carry,
    output wire [           `TNX_FCW_W-1:0] o_lo_increment,
    output wire                             o_window_load,
    output wire                             o_window_step,
    output wire [        `TNX_LANES*32-1:0] o_window_init_sum,
    output wire [        `TNX_LANES*32-1:0] o_window_init_carry,
    output wire [                     31:0] o_window_increment,

    // Control word, one cycle after the accumulators
    output wire [`TNX_LANES-1:0] o_lane_enable,
    output wire                  o_first,
    output wire                  o_end,
    output wire                  o_aborted
);

    // verilog_format: off
    localparam LANES        = `TNX_LANES;
    localparam PHASE_W      = `TNX_FCW_W;
    localparam WINDOW_W     = 32;
    localparam LAT_W        = `TNX_LAT_W;
    localparam SLOT_W       = `TNX_SLOT_W;
    localparam DWELL_W      = `TNX_DWELL_W;
    localparam SETTLE_W     = `TNX_SETTLE_W;
    localparam INC_W        = `TNX_INC_W;
    localparam PHASE0_W     = `TNX_PHASE0_W;
    localparam OFFSET_W     = SETTLE_W + 1;
    localparam COUNT_W      = OFFSET_W - 2;

    // The LO starts LEAD_CYCLES after the delayed point start, at sample
    // LEAD_SAMPLES - (LAT mod 4) of the point. The settle minimum of 64
    // samples keeps every dwell sample after that start, and the lead gives
    // the controller time to prepare a point that arrives with LAT = 0.
    localparam LEAD_CYCLES  = 16;
    localparam LEAD_SAMPLES = LEAD_CYCLES * LANES;
    localparam START_DELAY  = LEAD_CYCLES - LO_TO_SAMPLE - 1;

    localparam [2:0] STATE_IDLE   = 3'd0;
    localparam [2:0] STATE_OFFSET = 3'd1;
    localparam [2:0] STATE_LOAD   = 3'd2;
    localparam [2:0] STATE_WINDOW = 3'd3;
    localparam [2:0] STATE_WAIT   = 3'd4;
    localparam [2:0] STATE_RUN    = 3'd5;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Time base and latency
    // ------------------------------------------------------------------------
    reg [TIME_W-1:0] time_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            time_reg <= {TIME_W{1'b0}};
        end else begin
            time_reg <= time_reg + 1'b1;
        end
    end

    // LAT is a static setting, written only while no point is in flight
    wire [TIME_W-1:0] lat_cycles = {{(TIME_W - LAT_W + 2) {1'b0}}, i_lat[LAT_W-1:2]};

    assign o_start_time = time_reg + lat_cycles + START_DELAY[TIME_W-1:0];

    wire [         1:0] lat_lane = i_lat[1:0];

    // ------------------------------------------------------------------------
    // Current point
    // ------------------------------------------------------------------------
    reg  [         2:0] state_reg;
    reg  [  SLOT_W-1:0] current_slot_reg;
    reg  [  TIME_W-1:0] current_time_reg;
    reg  [ PHASE_W-1:0] current_fcw_reg;
    reg  [PHASE0_W-1:0] current_phase_reg;
    reg  [ DWELL_W-1:0] current_dwell_reg;
    reg  [SETTLE_W-1:0] current_settle_reg;
    reg  [   INC_W-1:0] current_increment_reg;
    reg                 current_aborted_reg;

    wire                cut_current = i_cut_valid && (i_cut_slot == current_slot_reg);
    wire                take = (state_reg == STATE_IDLE) && i_arm_valid;

    always @(posedge clk) begin
        if (take) begin
            current_slot_reg      <= i_arm_slot;
            current_time_reg      <= i_arm_time;
            current_fcw_reg       <= i_arm_fcw;
            current_phase_reg     <= i_arm_phase;
            current_dwell_reg     <= i_arm_dwell;
            current_settle_reg    <= i_arm_settle;
            current_increment_reg <= i_arm_increment;
        end
    end

    // ------------------------------------------------------------------------
    // Dwell position
    // ------------------------------------------------------------------------
    // Run cycle c, lane l carries point sample LEAD_SAMPLES - (LAT mod 4)
    // + 4c + l. The dwell covers run positions first_offset to last_offset.
    reg  [OFFSET_W-1:0] first_offset_reg;
    reg  [ DWELL_W-1:0] dwell_last_reg;
    reg  [OFFSET_W-1:0] last_offset_reg;

    wire [OFFSET_W-1:0] lead = LEAD_SAMPLES[OFFSET_W-1:0] - {{(OFFSET_W - 2) {1'b0}}, lat_lane};

    always @(posedge clk) begin
        if (state_reg == STATE_OFFSET) begin
            first_offset_reg <= {1'b0, current_settle_reg} - lead;
            dwell_last_reg   <= current_dwell_reg - 1'b1;
        end
        if (state_reg == STATE_LOAD) begin
            last_offset_reg <= first_offset_reg + {1'b0, dwell_last_reg};
        end
    end

    wire [COUNT_W-1:0] first_cycle = first_offset_reg[OFFSET_W-1:2];
    wire [COUNT_W-1:0] last_cycle = last_offset_reg[OFFSET_W-1:2];
    wire [1:0] first_lane = first_offset_reg[1:0];
    wire [1:0] last_lane = last_offset_reg[1:0];

    // ------------------------------------------------------------------------
    // LO start values
    // ------------------------------------------------------------------------
    // Lane l starts at PHASE * 2^32 + (LEAD_SAMPLES + l - LAT mod 4) * FCW.
    // The lane offset of -3 to 3 FCW is formed from +-FCW and +-2 FCW in
    // carry-save form, and the lane accumulator adds the two vectors.
    reg [LANES*PHASE_W-1:0] lo_sum_reg;
    reg [LANES*PHASE_W-1:0] lo_carry_reg;

    wire [PHASE_W-1:0] lo_base = {current_phase_reg, {(PHASE_W - PHASE0_W) {1'b0}}};
    wire [PHASE_W-1:0] lo_lead = {current_fcw_reg[PHASE_W-7:0], 6'd0};
    wire [PHASE_W-1:0] lo_single = current_fcw_reg;
    wire [PHASE_W-1:0] lo_double = {current_fcw_reg[PHASE_W-2:0], 1'b0};

    // ------------------------------------------------------------------------
    // Window start values
    // ------------------------------------------------------------------------
    // Lane l starts at INC / 2 + (l - first_lane) * INC, built the same way.
    reg [LANES*WINDOW_W-1:0] window_sum_reg;
    reg [LANES*WINDOW_W-1:0] window_carry_reg;

    wire [WINDOW_W-1:0] window_base = {
        {(WINDOW_W - INC_W + 1) {1'b0}}, current_increment_reg[INC_W-1:1]
    };
    wire [WINDOW_W-1:0] window_single = {{(WINDOW_W - INC_W) {1'b0}}, current_increment_reg};
    wire [WINDOW_W-1:0] window_double = {
        {(WINDOW_W - INC_W - 1) {1'b0}}, current_increment_reg, 1'b0
    };

    genvar l;
    generate
        for (l = 0; l < LANES; l = l + 1) begin : gen_lane
            // Lane offsets as sign and magnitude
            localparam [2:0] LANE = l;

            wire [2:0] lo_up = LANE - {1'b0, lat_lane};
            wire lo_negative = lo_up[2];
            wire [1:0] lo_magnitude = lo_negative ? (~lo_up[1:0] + 1'b1) : lo_up[1:0];

            wire [2:0] window_up = LANE - {1'b0, first_lane};
            wire window_negative = window_up[2];
            wire [1:0] window_magnitude = window_negative ? (~window_up[1:0] + 1'b1) : window_up[1:0];

            // The carry out of the top bit leaves the modulo sum
            /* verilator lint_off UNUSEDSIGNAL */

            // LO terms
            wire [PHASE_W-1:0] lo_term1 = !lo_magnitude[0] ? {PHASE_W{1'b0}} :
                lo_negative ? ~lo_single : lo_single;
            wire [PHASE_W-1:0] lo_term2 = !lo_magnitude[1] ? {PHASE_W{1'b0}} :
                lo_negative ? ~lo_double : lo_double;

            wire [PHASE_W-1:0] lo_sum1 = lo_base ^ lo_lead ^ lo_term1;
            wire [PHASE_W-1:0] lo_major1 = (lo_base & lo_lead) | (lo_base & lo_term1) | (lo_lead & lo_term1);
            wire [PHASE_W-1:0] lo_carry1 = {lo_major1[PHASE_W-2:0], lo_negative && lo_magnitude[0]};
            wire [PHASE_W-1:0] lo_sum2 = lo_sum1 ^ lo_carry1 ^ lo_term2;
            wire [PHASE_W-1:0] lo_major2 = (lo_sum1 & lo_carry1) | (lo_sum1 & lo_term2) | (lo_carry1 & lo_term2);
            wire [PHASE_W-1:0] lo_carry2 = {lo_major2[PHASE_W-2:0], lo_negative && lo_magnitude[1]};

            // Window terms
            wire [WINDOW_W-1:0] window_term1 = !window_magnitude[0] ? {WINDOW_W{1'b0}} :
                window_negative ? ~window_single : window_single;
            wire [WINDOW_W-1:0] window_term2 = !window_magnitude[1] ? {WINDOW_W{1'b0}} :
                window_negative ? ~window_double : window_double;

            wire [WINDOW_W-1:0] window_sum1 = window_base ^ window_term1 ^ window_term2;
            wire [WINDOW_W-1:0] window_major1 = (window_base & window_term1) | (window_base & window_term2) | (window_term1 & window_term2);
            wire [WINDOW_W-1:0] window_carry1 = {
                window_major1[WINDOW_W-2:0], window_negative && window_magnitude[0]
            };

            // The second correction bit goes into the free carry position
            // of a half adder stage
            wire [WINDOW_W-1:0] window_sum2 = window_sum1 ^ window_carry1;
            wire [WINDOW_W-1:0] window_major2 = window_sum1 & window_carry1;
            wire [WINDOW_W-1:0] window_carry2 = {
                window_major2[WINDOW_W-2:0], window_negative && window_magnitude[1]
            };

            /* verilator lint_on UNUSEDSIGNAL */

            always @(posedge clk) begin
                if (state_reg == STATE_OFFSET) begin
                    lo_sum_reg[l*PHASE_W+:PHASE_W]   <= lo_sum2;
                    lo_carry_reg[l*PHASE_W+:PHASE_W] <= lo_carry2;
                end
                if (state_reg == STATE_LOAD) begin
                    window_sum_reg[l*WINDOW_W+:WINDOW_W]   <= window_sum2;
                    window_carry_reg[l*WINDOW_W+:WINDOW_W] <= window_carry2;
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------
    reg  [COUNT_W-1:0] count_reg;
    reg                dwell_reg;
    reg  [  LANES-1:0] lane_enable_reg;
    reg                first_reg;
    reg                end_reg;
    reg                aborted_reg;

    wire [ TIME_W-1:0] wait_left = time_reg - current_time_reg;
    wire               start_reached = !wait_left[TIME_W-1];
    wire               aborted_now = current_aborted_reg || cut_current;
    wire               at_first = (count_reg == first_cycle);
    wire               at_last = (count_reg == last_cycle);
    wire [  LANES-1:0] first_mask = {LANES{1'b1}} << first_lane;
    wire [  LANES-1:0] last_mask = {LANES{1'b1}} >> (2'd3 - last_lane);

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg           <= STATE_IDLE;
            current_aborted_reg <= 1'b0;
            count_reg           <= {COUNT_W{1'b0}};
            dwell_reg           <= 1'b0;
            lane_enable_reg     <= {LANES{1'b0}};
            first_reg           <= 1'b0;
            end_reg             <= 1'b0;
            aborted_reg         <= 1'b0;
        end else begin
            lane_enable_reg <= {LANES{1'b0}};
            first_reg       <= 1'b0;
            end_reg         <= 1'b0;
            aborted_reg     <= 1'b0;

            case (state_reg)
                STATE_IDLE: begin
                    if (i_arm_valid) begin
                        state_reg           <= STATE_OFFSET;
                        current_aborted_reg <= i_arm_aborted;
                    end
                end

                STATE_OFFSET, STATE_LOAD, STATE_WINDOW: begin
                    state_reg <= state_reg + 3'd1;
                    if (cut_current) begin
                        current_aborted_reg <= 1'b1;
                    end
                end

                STATE_WAIT: begin
                    count_reg <= {COUNT_W{1'b0}};
                    if (cut_current) begin
                        current_aborted_reg <= 1'b1;
                    end
                    // A cut point is reported at its start time, which
                    // keeps the results of a burst of cuts apart
                    if (start_reached) begin
                        if (aborted_now) begin
                            state_reg   <= STATE_IDLE;
                            end_reg     <= 1'b1;
                            aborted_reg <= 1'b1;
                        end else begin
                            state_reg <= STATE_RUN;
                        end
                    end
                end

                STATE_RUN: begin
                    count_reg <= count_reg + 1'b1;
                    if (cut_current) begin
                        state_reg   <= STATE_IDLE;
                        dwell_reg   <= 1'b0;
                        end_reg     <= 1'b1;
                        aborted_reg <= 1'b1;
                    end else if (at_first) begin
                        dwell_reg       <= 1'b1;
                        lane_enable_reg <= first_mask;
                        first_reg       <= 1'b1;
                    end else if (at_last) begin
                        state_reg       <= STATE_IDLE;
                        dwell_reg       <= 1'b0;
                        lane_enable_reg <= last_mask;
                        end_reg         <= 1'b1;
                    end else if (dwell_reg) begin
                        lane_enable_reg <= {LANES{1'b1}};
                    end
                end

                default: begin
                    state_reg <= STATE_IDLE;
                end
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign o_arm_take          = take;

    assign o_lo_load           = (state_reg == STATE_LOAD);
    assign o_lo_step           = (state_reg == STATE_RUN);
    assign o_lo_init_sum       = lo_sum_reg;
    assign o_lo_init_carry     = lo_carry_reg;
    assign o_lo_increment      = {current_fcw_reg[PHASE_W-3:0], 2'b00};

    assign o_window_load       = (state_reg == STATE_WINDOW);
    assign o_window_step       = (state_reg == STATE_RUN) && (at_first || dwell_reg);
    assign o_window_init_sum   = window_sum_reg;
    assign o_window_init_carry = window_carry_reg;
    assign o_window_increment  = {{(WINDOW_W - INC_W - 2) {1'b0}}, current_increment_reg, 2'b00};

    assign o_lane_enable       = lane_enable_reg;
    assign o_first             = first_reg;
    assign o_end               = end_reg;
    assign o_aborted           = aborted_reg;

endmodule
