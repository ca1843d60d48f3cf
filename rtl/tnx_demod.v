// ============================================================================
// tnx_demod.v
// Five-channel coherent I/Q demodulator
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod #(
    // Reduced sizes for layout only. The instance builds every channel,
    // lane and queue entry. Channels run from 1 to 5, lanes from 1 to 4,
    // and the queue holds 2, 4 or 8 entries.
    parameter CHANNELS      = `TNX_CHAN_N,
    parameter BUILT_LANES   = `TNX_LANES,
    parameter QUEUE_ENTRIES = `TNX_SLOT_N
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [           1:0] i_instance_id,
    input wire [`TNX_LAT_W-1:0] i_lat,

    // Converter streams
    input wire [`TNX_ADC_BUS_W-1:0] s_adc_data,
    input wire [  `TNX_STREAMS-1:0] s_adc_ovr,

    // Point starts and cuts from the synthesizer
    input wire                   i_cap_start_valid,
    input wire [  `TNX_PT_W-1:0] i_cap_start_point,
    input wire                   i_cap_cut_valid,
    input wire [`TNX_SLOT_W-1:0] i_cap_cut_slot,

    // Results to the vector unit
    output wire                              m_res_valid,
    input  wire                              m_res_ready,
    output wire [             `TNX_PT_W-1:0] m_res_point,
    output wire                              m_res_aborted,
    output wire [              CHANNELS-1:0] m_res_ovr,
    output wire [   CHANNELS*`TNX_ACC_W-1:0] m_res_i,
    output wire [   CHANNELS*`TNX_ACC_W-1:0] m_res_q
);

    // verilog_format: off
    localparam PTW              = `TNX_PT_W;
    localparam LANES            = `TNX_LANES;
    localparam ADC_W            = `TNX_ADC_W;
    localparam COEF_W           = `TNX_SC_AMP_W;
    localparam PHASE_W          = `TNX_FCW_W;
    localparam ACC_W            = `TNX_ACC_W;
    localparam SLOT_W           = `TNX_SLOT_W;
    localparam STREAM_W         = LANES * ADC_W;
    localparam WINDOW_W         = 32;
    localparam TIME_W           = 12;
    localparam RESULT_W         = PTW + 1 + CHANNELS + 2 * CHANNELS * ACC_W;
    localparam FIFO_DEPTH       = 4;

    // Pipeline stages, counted from the cycle in which the lane
    // accumulators hold the LO and window phases
    localparam ENABLE_STAGE     = 7;
    localparam SAMPLE_STAGE     = 8;
    localparam ACCUMULATE_STAGE = 11;
    localparam RESOLVE_STAGE    = 12;
    // The sample stage register is fed straight from the ports
    localparam LO_TO_SAMPLE     = SAMPLE_STAGE - 1;

    // Control word fields
    localparam CTL_FIRST        = LANES;
    localparam CTL_END          = LANES + 1;
    localparam CTL_ABORTED      = LANES + 2;
    localparam CTL_W            = LANES + 3;
    localparam PIPE_N           = RESOLVE_STAGE - 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Parameter range
    // ------------------------------------------------------------------------
    // Verilog-2005 has no $error, so a size out of range instantiates a
    // module that does not exist. Elaboration then stops in every tool, and
    // the module name says which size is wrong.
    // The queue pointers wrap by overflow, so its depth is a power of two.
    generate
        if (CHANNELS < 1 || CHANNELS > `TNX_CHAN_N) begin : g_channels_out_of_range
            tnx_demod_channels_out_of_range u_error ();
        end

        if (BUILT_LANES < 1 || BUILT_LANES > LANES) begin : g_lanes_out_of_range
            tnx_demod_built_lanes_out_of_range u_error ();
        end

        if (QUEUE_ENTRIES < 2 || QUEUE_ENTRIES > `TNX_SLOT_N ||
            (QUEUE_ENTRIES & (QUEUE_ENTRIES - 1)) != 0) begin : g_queue_out_of_range
            tnx_demod_queue_entries_out_of_range u_error ();
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Channel selection
    // ------------------------------------------------------------------------
    // Channel 0 is the incident stream of the own pair, channel 1 + p the
    // reflected stream of pair p
    reg  [CHANNELS*STREAM_W-1:0] sample_reg;
    reg  [         CHANNELS-1:0] overrange_sample_reg;

    wire [                  2:0] incident_stream = {i_instance_id, 1'b0};

    always @(posedge clk) begin
        sample_reg[0+:STREAM_W] <= s_adc_data[incident_stream*STREAM_W+:STREAM_W];
        overrange_sample_reg[0] <= s_adc_ovr[incident_stream];
    end

    genvar p;
    generate
        for (p = 0; p < CHANNELS - 1; p = p + 1) begin : gen_reflected
            always @(posedge clk) begin
                sample_reg[(p+1)*STREAM_W+:STREAM_W] <= s_adc_data[(2*p+1)*STREAM_W+:STREAM_W];
                overrange_sample_reg[p+1]            <= s_adc_ovr[2*p+1];
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Start queue
    // ------------------------------------------------------------------------
    wire [TIME_W-1:0] start_time;
    wire              arm_valid;
    // The controller reads the timing fields of the point only
    /* verilator lint_off UNUSEDSIGNAL */
    wire [   PTW-1:0] arm_point;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [TIME_W-1:0] arm_time;
    wire              arm_aborted;
    wire              arm_take;
    wire [   PTW-1:0] retire_point;
    wire              retire_aborted;
    wire              retire_take;
    // The occupancy is read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    wire [  SLOT_W:0] queue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    tnx_demod_queue #(
        .TIME_W(TIME_W),
        .DEPTH (QUEUE_ENTRIES)
    ) u_queue (
        .clk             (clk),
        .rst_n           (rst_n),
        .i_push_valid    (i_cap_start_valid),
        .i_push_point    (i_cap_start_point),
        .i_push_time     (start_time),
        .i_cut_valid     (i_cap_cut_valid),
        .i_cut_slot      (i_cap_cut_slot),
        .o_arm_valid     (arm_valid),
        .o_arm_point     (arm_point),
        .o_arm_time      (arm_time),
        .o_arm_aborted   (arm_aborted),
        .i_arm_take      (arm_take),
        .o_retire_point  (retire_point),
        .o_retire_aborted(retire_aborted),
        .i_retire_take   (retire_take),
        .o_count         (queue_count)
    );

    // ------------------------------------------------------------------------
    // Capture controller
    // ------------------------------------------------------------------------
    wire                      lo_load;
    wire                      lo_step;
    wire [ LANES*PHASE_W-1:0] lo_init_sum;
    wire [ LANES*PHASE_W-1:0] lo_init_carry;
    wire [       PHASE_W-1:0] lo_increment;
    wire                      window_load;
    wire                      window_step;
    wire [LANES*WINDOW_W-1:0] window_init_sum;
    wire [LANES*WINDOW_W-1:0] window_init_carry;
    wire [      WINDOW_W-1:0] window_increment;
    wire [         CTL_W-1:0] control;

    tnx_demod_ctrl #(
        .TIME_W      (TIME_W),
        .LO_TO_SAMPLE(LO_TO_SAMPLE)
    ) u_ctrl (
        .clk                (clk),
        .rst_n              (rst_n),
        .i_lat              (i_lat),
        .o_start_time       (start_time),
        .i_arm_valid        (arm_valid),
        .i_arm_slot         (arm_point[`TNX_PT_SLOT]),
        .i_arm_fcw          (arm_point[`TNX_PT_FCW]),
        .i_arm_phase        (arm_point[`TNX_PT_PHASE]),
        .i_arm_dwell        (arm_point[`TNX_PT_DWELL]),
        .i_arm_settle       (arm_point[`TNX_PT_SETTLE]),
        .i_arm_increment    (arm_point[`TNX_PT_INC]),
        .i_arm_time         (arm_time),
        .i_arm_aborted      (arm_aborted),
        .o_arm_take         (arm_take),
        .i_cut_valid        (i_cap_cut_valid),
        .i_cut_slot         (i_cap_cut_slot),
        .o_lo_load          (lo_load),
        .o_lo_step          (lo_step),
        .o_lo_init_sum      (lo_init_sum),
        .o_lo_init_carry    (lo_init_carry),
        .o_lo_increment     (lo_increment),
        .o_window_load      (window_load),
        .o_window_step      (window_step),
        .o_window_init_sum  (window_init_sum),
        .o_window_init_carry(window_init_carry),
        .o_window_increment (window_increment),
        .o_lane_enable      (control[LANES-1:0]),
        .o_first            (control[CTL_FIRST]),
        .o_end              (control[CTL_END]),
        .o_aborted          (control[CTL_ABORTED])
    );

    // ------------------------------------------------------------------------
    // Control pipeline
    // ------------------------------------------------------------------------
    // Slot n holds the control word of stage n + 2
    reg [PIPE_N*CTL_W-1:0] control_pipe_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            control_pipe_reg <= {(PIPE_N * CTL_W) {1'b0}};
        end else begin
            control_pipe_reg <= {control_pipe_reg[(PIPE_N-1)*CTL_W-1:0], control};
        end
    end

    wire [LANES-1:0] lane_enable = control_pipe_reg[(ENABLE_STAGE-2)*CTL_W+:LANES];
    wire [CTL_W-1:0] sample_control = control_pipe_reg[(SAMPLE_STAGE-2)*CTL_W+:CTL_W];
    wire [CTL_W-1:0] accumulate_control = control_pipe_reg[(ACCUMULATE_STAGE-2)*CTL_W+:CTL_W];
    wire [CTL_W-1:0] resolve_control = control_pipe_reg[(RESOLVE_STAGE-2)*CTL_W+:CTL_W];

    wire sample_valid = |sample_control[LANES-1:0];
    wire sample_first = sample_control[CTL_FIRST];
    wire accumulate_valid = |accumulate_control[LANES-1:0];
    wire accumulate_first = accumulate_control[CTL_FIRST];
    wire resolve_end = resolve_control[CTL_END];
    wire resolve_aborted = resolve_control[CTL_ABORTED];

    // ------------------------------------------------------------------------
    // LO and window per lane
    // ------------------------------------------------------------------------
    wire [LANES*COEF_W-1:0] cos_coef;
    wire [LANES*COEF_W-1:0] sin_coef;

    genvar l;
    generate
        for (l = 0; l < BUILT_LANES; l = l + 1) begin : gen_lane
            tnx_demod_lane u_lane (
                .clk                (clk),
                .i_lo_load          (lo_load),
                .i_lo_step          (lo_step),
                .i_lo_init_sum      (lo_init_sum[l*PHASE_W+:PHASE_W]),
                .i_lo_init_carry    (lo_init_carry[l*PHASE_W+:PHASE_W]),
                .i_lo_increment     (lo_increment),
                .i_window_load      (window_load),
                .i_window_step      (window_step),
                .i_window_init_sum  (window_init_sum[l*WINDOW_W+:WINDOW_W]),
                .i_window_init_carry(window_init_carry[l*WINDOW_W+:WINDOW_W]),
                .i_window_increment (window_increment),
                .i_enable           (lane_enable[l]),
                .o_cos_coef         (cos_coef[l*COEF_W+:COEF_W]),
                .o_sin_coef         (sin_coef[l*COEF_W+:COEF_W])
            );
        end

        // A lane that is not built gives zero coefficients, so its samples
        // add nothing. Synthesis then removes the channel products and the
        // controller start values of that lane.
        for (l = BUILT_LANES; l < LANES; l = l + 1) begin : gen_lane_absent
            assign cos_coef[l*COEF_W+:COEF_W] = {COEF_W{1'b0}};
            assign sin_coef[l*COEF_W+:COEF_W] = {COEF_W{1'b0}};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Channels
    // ------------------------------------------------------------------------
    wire [CHANNELS*ACC_W-1:0] sum_i;
    wire [CHANNELS*ACC_W-1:0] sum_q;

    genvar c;
    generate
        for (c = 0; c < CHANNELS; c = c + 1) begin : gen_channel
            tnx_demod_chan u_chan (
                .clk         (clk),
                .i_sample    (sample_reg[c*STREAM_W+:STREAM_W]),
                .i_cos_coef  (cos_coef),
                .i_sin_coef  (sin_coef),
                .i_accumulate(accumulate_valid),
                .i_first     (accumulate_first),
                .i_resolve   (resolve_end),
                .o_i         (sum_i[c*ACC_W+:ACC_W]),
                .o_q         (sum_q[c*ACC_W+:ACC_W])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Overrange
    // ------------------------------------------------------------------------
    // A stream's flag covers a whole cycle, so a cycle with any captured
    // lane counts
    reg [CHANNELS-1:0] overrange_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            overrange_reg <= {CHANNELS{1'b0}};
        end else if (sample_valid) begin
            overrange_reg <= (sample_first ? {CHANNELS{1'b0}} : overrange_reg) | overrange_sample_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Result
    // ------------------------------------------------------------------------
    reg                result_valid_reg;
    reg [     PTW-1:0] result_point_reg;
    reg                result_aborted_reg;
    reg [CHANNELS-1:0] result_overrange_reg;

    assign retire_take = resolve_end;

    always @(posedge clk) begin
        if (!rst_n) begin
            result_valid_reg <= 1'b0;
        end else begin
            result_valid_reg <= resolve_end;
        end
    end

    always @(posedge clk) begin
        if (resolve_end) begin
            result_point_reg     <= retire_point;
            result_aborted_reg   <= resolve_aborted || retire_aborted;
            result_overrange_reg <= overrange_reg;
        end
    end

    // An aborted point reports zero values and no overrange
    wire [RESULT_W-1:0] result_data = {
        result_point_reg,
        result_aborted_reg,
        result_aborted_reg ? {CHANNELS{1'b0}} : result_overrange_reg,
        result_aborted_reg ? {(CHANNELS * ACC_W) {1'b0}} : sum_i,
        result_aborted_reg ? {(CHANNELS * ACC_W) {1'b0}} : sum_q
    };

    // ------------------------------------------------------------------------
    // Output FIFO
    // ------------------------------------------------------------------------
    // The demodulator never waits. A result meeting a full FIFO would be lost,
    // so the checker asserts result_ready with every push, and the ready and
    // count outputs are read by the checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    wire result_ready;
    wire [2:0] fifo_count;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [RESULT_W-1:0] fifo_data;

    tnx_fifo #(
        .WIDTH(RESULT_W),
        .DEPTH(FIFO_DEPTH)
    ) u_result_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(result_valid_reg),
        .s_ready(result_ready),
        .s_data (result_data),
        .m_valid(m_res_valid),
        .m_ready(m_res_ready),
        .m_data (fifo_data),
        .o_count(fifo_count)
    );

    assign m_res_point   = fifo_data[RESULT_W-1-:PTW];
    assign m_res_aborted = fifo_data[2*CHANNELS*ACC_W+CHANNELS];
    assign m_res_ovr     = fifo_data[2*CHANNELS*ACC_W+:CHANNELS];
    assign m_res_i       = fifo_data[CHANNELS*ACC_W+:CHANNELS*ACC_W];
    assign m_res_q       = fifo_data[0+:CHANNELS*ACC_W];

endmodule
