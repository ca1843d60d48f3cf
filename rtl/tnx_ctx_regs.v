// ============================================================================
// tnx_ctx_regs.v
// Register file, write execution and checks
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_regs #(
    parameter AXI_ADDR_W = 40,
    parameter CONTEXTS   = `TNX_CTX_N
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] i_instance_id,

    // Register commands
    input  wire        i_wr_valid,
    input  wire [15:0] i_wr_addr,
    input  wire [31:0] i_wr_data,
    output wire        o_wr_done,
    output wire [ 1:0] o_wr_resp,
    input  wire        i_rd_valid,
    input  wire [15:0] i_rd_addr,
    output wire        o_rd_done,
    output wire [31:0] o_rd_data,
    output wire [ 1:0] o_rd_resp,

    // Global settings
    output wire                    o_enable,
    output wire [ `TNX_RAMP_W-1:0] o_ramp_log2,
    output wire [  `TNX_LAT_W-1:0] o_lat,
    output wire [`TNX_GUARD_W-1:0] o_guard_min,
    output wire [             7:0] o_guard_bins,
    output wire                    o_guard_write,

    // Pipeline and context state
    input wire                        i_busy,
    input wire                        i_take_any,
    input wire [                 1:0] i_bank_busy,
    input wire [  `TNX_LIM_LINES-1:0] i_line_busy,
    input wire [    `TNX_CTX_N*3-1:0] i_queue_count,
    input wire [  `TNX_LIM_LINES-1:0] i_queue_line_used,
    input wire [      `TNX_CTX_N-1:0] i_running,
    input wire [                 1:0] i_sweep_bank_used,
    input wire [  `TNX_LIM_LINES-1:0] i_sweep_line_used,
    input wire [`TNX_RAMP_LOG2_MAX:0] i_queue_settle_below,
    input wire [`TNX_RAMP_LOG2_MAX:0] i_sweep_settle_below,

    // Submit
    output wire                  o_submit_valid,
    output wire [`TNX_CTX_W-1:0] o_submit_ctx,
    output wire [         255:0] o_submit_desc,
    input  wire                  i_submit_done,

    // Abort
    output wire                  o_abort_valid,
    output wire [`TNX_CTX_W-1:0] o_abort_ctx,

    // Rings
    output wire [  `TNX_CTX_N*AXI_ADDR_W-1:0] o_ring_base,
    output wire [`TNX_CTX_N*`TNX_RSIZE_W-1:0] o_ring_size_log2,
    output wire [ `TNX_CTX_N*`TNX_HEAD_W-1:0] o_ring_tail,
    output wire [             `TNX_CTX_N-1:0] o_ring_reset,
    input  wire [ `TNX_CTX_N*`TNX_HEAD_W-1:0] i_ring_head,
    input  wire [             `TNX_CTX_N-1:0] i_ring_halted,
    input  wire [             `TNX_CTX_N-1:0] i_ctx_inflight,

    // Record completion and runtime errors
    input wire                  i_rec_done_valid,
    input wire [`TNX_CTX_W-1:0] i_rec_done_ctx,
    input wire                  i_rec_done_last,
    input wire                  i_rec_done_irq,
    input wire                  i_rec_done_err,
    input wire                  i_list_err_valid,
    input wire [`TNX_CTX_W-1:0] i_list_err_ctx,
    input wire [`TNX_ERR_W-1:0] i_list_err_code,

    // Calibration
    output wire                           o_cal_job_valid,
    output wire [         `TNX_FCW_W-1:0] o_cal_step,
    input  wire                           i_cal_job_done,
    input  wire [                   31:0] i_cal_mant,
    input  wire [                    5:0] i_cal_shift,
    output wire                           o_cal_load_start,
    output wire                           o_cal_load_bank,
    output wire [         AXI_ADDR_W-1:0] o_cal_load_addr,
    output wire [  `TNX_CAL_POINTS_W-1:0] o_cal_load_points,
    input  wire                           i_cal_load_done,
    input  wire                           i_cal_load_err,
    output wire [       2*`TNX_FCW_W-1:0] o_cal_f0,
    output wire [               2*32-1:0] o_cal_recip_mant,
    output wire [                2*6-1:0] o_cal_recip_shift,
    output wire [2*`TNX_CAL_POINTS_W-1:0] o_cal_points,
    output wire                           o_active_bank,
    output wire [                    1:0] o_bank_valid,

    // Limit lines
    output wire                  o_lim_load_start,
    output wire [           3:0] o_lim_load_line,
    output wire [AXI_ADDR_W-1:0] o_lim_load_addr,
    input  wire                  i_lim_load_done,
    input  wire                  i_lim_load_err,

    // Counters
    output wire                                o_clear_valid,
    output wire [              `TNX_CTX_W-1:0] o_clear_ctx,
    output wire [                         1:0] o_clear_sel,
    input  wire [           `TNX_CTX_N*32-1:0] i_points_done,
    input  wire [           `TNX_CTX_N*32-1:0] i_deferrals,
    input  wire [           `TNX_CTX_N*32-1:0] i_overflows,
    input  wire [`TNX_CTX_N*`TNX_MARGIN_W-1:0] i_worst_margin,

    output wire o_irq
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam FW = `TNX_FCW_W;
    localparam HW = `TNX_HEAD_W;
    localparam LN = `TNX_LIM_LINES;
    localparam CPW = `TNX_CAL_POINTS_W;
    localparam HI_W = AXI_ADDR_W - 32;
    localparam CHECK_WAIT = 2'd3;

    // The write side uses only some of the register identifiers.
    // verilator lint_off UNUSEDPARAM
    `include "tnx_ctx_regs.vh"
    // verilator lint_on UNUSEDPARAM

    // Write states
    localparam [2:0] WS_IDLE = 3'd0;
    localparam [2:0] WS_EXEC = 3'd1;
    localparam [2:0] WS_CHECK = 3'd2;
    localparam [2:0] WS_DECIDE = 3'd3;
    localparam [2:0] WS_SUBMIT = 3'd4;
    localparam [2:0] WS_ABORT = 3'd5;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg enable_reg;
    reg [`TNX_RAMP_W-1:0] ramp_reg;
    reg [`TNX_LAT_W-1:0] lat_reg;
    reg [`TNX_GUARD_W-1:0] guard_min_reg;
    reg [7:0] guard_bins_reg;
    reg guard_write_reg;
    reg [IRQ_N-1:0] irq_enable_reg;

    reg [31:4] cal_addr_lo_reg;
    reg [HI_W-1:0] cal_addr_hi_reg;
    reg [FW-1:0] cal_f0_reg;
    reg [FW-1:0] cal_step_reg;
    reg [CPW-1:0] cal_points_reg;
    reg cal_running_reg;
    reg cal_bank_reg;
    reg [AXI_ADDR_W-1:0] cal_load_addr_reg;
    reg [CPW-1:0] cal_load_points_reg;
    reg cal_job_reg;
    reg cal_start_reg;
    reg active_bank_reg;
    reg [1:0] bank_valid_reg;
    reg [FW-1:0] bank_f0_reg[0:1];
    reg [CPW-1:0] bank_points_reg[0:1];
    reg [31:0] bank_mant_reg[0:1];
    reg [5:0] bank_shift_reg[0:1];
    reg [1:0] bank_used_reg;
    reg [`TNX_RAMP_LOG2_MAX:0] settle_below_reg;

    reg [31:4] lim_addr_lo_reg;
    reg [HI_W-1:0] lim_addr_hi_reg;
    reg lim_running_reg;
    reg lim_failed_reg;
    reg [3:0] lim_line_reg;
    reg [LN-1:0] line_valid_reg;
    reg [LN-1:0] line_used_reg;
    reg lim_start_reg;
    reg [AXI_ADDR_W-1:0] lim_load_addr_reg;

    reg [31:0] staging_reg[0:CONTEXTS*8-1];
    reg [31:6] ring_lo_reg[0:CONTEXTS-1];
    reg [HI_W-1:0] ring_hi_reg[0:CONTEXTS-1];
    reg [`TNX_RSIZE_W-1:0] ring_size_reg[0:CONTEXTS-1];
    reg [HW-1:0] ring_tail_reg[0:CONTEXTS-1];
    reg [CONTEXTS-1:0] ring_reset_reg;
    reg [`TNX_ERR_W-1:0] err_code_reg[0:CONTEXTS-1];

    // ------------------------------------------------------------------------
    // Write command
    // ------------------------------------------------------------------------
    reg [2:0] ws_reg;
    reg [5:0] wid_reg;
    reg [CW-1:0] wctx_reg;
    reg [2:0] wword_reg;
    reg [31:0] wdata_reg;
    reg wdone_reg;
    reg [1:0] wresp_reg;
    reg [1:0] wait_reg;
    reg [255:0] check_desc_reg;
    reg clear_valid_reg;
    reg [1:0] clear_sel_reg;

    reg [CONTEXTS-1:0] abort_pend_reg;
    reg abort_valid_reg;
    reg [CW-1:0] abort_ctx_reg;

    wire [11:0] wr_decoded;
    wire [`TNX_ERR_W-1:0] check_code;
    wire [`TNX_ERR_W-1:0] submit_code;
    wire [2:0] wqueue_count = i_queue_count[wctx_reg*3+:3];
    wire wctx_idle = wqueue_count == 3'd0 && !i_running[wctx_reg] && !i_ctx_inflight[wctx_reg];
    wire [31:0] wring_mask = (32'd1 << ring_size_reg[wctx_reg]) - 32'd1;
    wire [`TNX_RAMP_W-1:0] wramp = wdata_reg[`TNX_RAMP_W-1:0];
    wire wramp_range = wramp >= `TNX_RAMP_LOG2_MIN && wramp <= `TNX_RAMP_LOG2_MAX;
    wire [15:0] settle_below_all = {{15 - `TNX_RAMP_LOG2_MAX{1'b0}}, settle_below_reg};
    wire wramp_short = settle_below_all[wramp];
    wire [`TNX_RSIZE_W-1:0] wsize = wdata_reg[`TNX_RSIZE_W-1:0];
    wire [CPW-1:0] cal_points_min = {{CPW - 2{1'b0}}, 2'd2};
    wire exec = ws_reg == WS_EXEC && abort_pend_reg == {CONTEXTS{1'b0}};
    reg wresp_ok;

    tnx_ctx_check u_check (
        .clk          (clk),
        .i_instance_id(i_instance_id),
        .i_desc       (check_desc_reg),
        .i_ramp_log2  (ramp_reg),
        .i_queue_full (wqueue_count == `TNX_QUEUE_DEPTH),
        .i_line_valid (line_valid_reg),
        .o_code       (check_code)
    );

    // A halted ring refuses submits until the ring is restarted
    assign submit_code = (check_code != `TNX_ERR_NONE) ? check_code :
                         i_ring_halted[wctx_reg] ? `TNX_ERR_REC_WRITE : `TNX_ERR_NONE;


    always @(posedge clk) begin
        if (!rst_n) begin
            ws_reg          <= WS_IDLE;
            wdone_reg       <= 1'b0;
            wresp_reg       <= `TNX_RESP_OKAY;
            wait_reg        <= 2'd0;
            clear_valid_reg <= 1'b0;
            clear_sel_reg   <= 2'd0;
        end else begin
            wdone_reg       <= 1'b0;
            clear_valid_reg <= 1'b0;

            case (ws_reg)
                WS_IDLE: begin
                    if (i_wr_valid) begin
                        ws_reg    <= WS_EXEC;
                        wid_reg   <= wr_decoded[11:6];
                        wctx_reg  <= wr_decoded[5:3];
                        wword_reg <= wr_decoded[2:0];
                        wdata_reg <= i_wr_data;
                    end
                end

                WS_EXEC: begin
                    if (exec) begin
                        if (wid_reg == C_DESC && wword_reg == 3'd7) begin
                            ws_reg   <= WS_CHECK;
                            wait_reg <= CHECK_WAIT;
                        end else if (wid_reg == C_CTRL && wdata_reg[0]) begin
                            ws_reg <= WS_ABORT;
                        end else begin
                            ws_reg    <= WS_IDLE;
                            wdone_reg <= 1'b1;
                            wresp_reg <= wresp_ok ? `TNX_RESP_OKAY : `TNX_RESP_SLVERR;
                        end

                        if (wid_reg >= C_POINTS_DONE) begin
                            clear_valid_reg <= 1'b1;
                            clear_sel_reg   <= wid_reg[1:0];
                        end
                    end
                end

                WS_CHECK: begin
                    wait_reg <= wait_reg - 2'd1;
                    if (wait_reg == 2'd1) ws_reg <= WS_DECIDE;
                end

                WS_DECIDE: begin
                    if (submit_code == `TNX_ERR_NONE) begin
                        ws_reg <= WS_SUBMIT;
                    end else begin
                        ws_reg    <= WS_IDLE;
                        wdone_reg <= 1'b1;
                        wresp_reg <= `TNX_RESP_SLVERR;
                    end
                end

                WS_SUBMIT: begin
                    if (i_submit_done) begin
                        ws_reg    <= WS_IDLE;
                        wdone_reg <= 1'b1;
                        wresp_reg <= `TNX_RESP_OKAY;
                    end
                end

                WS_ABORT: begin
                    if (abort_valid_reg && abort_ctx_reg == wctx_reg && abort_pend_reg == {CONTEXTS{1'b0}}) begin
                        ws_reg    <= WS_IDLE;
                        wdone_reg <= 1'b1;
                        wresp_reg <= `TNX_RESP_OKAY;
                    end
                end

                default: ws_reg <= WS_IDLE;
            endcase
        end
    end

    // Points in flight
    // A point stays in flight until its record's write response, which can
    // come well after the scheduler has its credit back at the last W beat.
    wire point_in_flight = i_busy || (|i_ctx_inflight);

    // Accepted writes of plain register fields
    wire accept = exec && wresp_ok;

    always @(*) begin
        wresp_ok = 1'b1;
        case (wid_reg)
            // The scheduler reports a point in flight from the cycle after its
            // take, so a take in the write cycle refuses the write as well.
            R_RAMP: wresp_ok = !point_in_flight && !i_take_any && wramp_range && !wramp_short;
            R_LATENCY, R_GUARD_MIN, R_GUARD_BINS: wresp_ok = !point_in_flight && !i_take_any;
            R_CAL_CTRL:
            wresp_ok = !(wdata_reg[0] && wdata_reg[1])
                    && !(wdata_reg[0] && (cal_running_reg || bank_used_reg[!active_bank_reg]
                                          || cal_points_reg < cal_points_min
                                          || cal_points_reg >
            `TNX_CAL_POINTS_MAX
            || cal_step_reg == {FW{1'b0}})) && !(wdata_reg[1] && cal_running_reg);
            R_LIM_CTRL:
            wresp_ok = !(wdata_reg[8] && (lim_running_reg || line_used_reg[wdata_reg[3:0]]));
            C_RING_BASE_LO, C_RING_BASE_HI: wresp_ok = wctx_idle;
            C_RING_SIZE: wresp_ok = wctx_idle && wsize >= `TNX_RSIZE_MIN && wsize <= `TNX_RSIZE_MAX;
            C_RING_TAIL: wresp_ok = (wdata_reg[HW-1:0] & ~wring_mask[HW-1:0]) == {HW{1'b0}};
            R_NONE, R_ID, R_STATUS, R_CAL_STATUS, R_LIM_STATUS, R_LIM_INUSE, C_RING_HEAD:
            wresp_ok = 1'b0;
            default: wresp_ok = 1'b1;
        endcase
    end

    wire accept_cal_load = accept && wid_reg == R_CAL_CTRL && wdata_reg[0];
    wire accept_cal_swap = accept && wid_reg == R_CAL_CTRL && wdata_reg[1];
    wire accept_lim_load = accept && wid_reg == R_LIM_CTRL && wdata_reg[8];

    // Descriptor for the checks and the queue
    always @(posedge clk) begin : p_check_desc
        integer w;
        for (w = 0; w < 8; w = w + 1) begin
            check_desc_reg[w*32+:32] <= staging_reg[{wctx_reg, w[2:0]}];
        end
    end

    // ------------------------------------------------------------------------
    // Global settings and table control
    // ------------------------------------------------------------------------
    always @(posedge clk) begin : p_settings
        integer c;
        if (!rst_n) begin
            enable_reg      <= 1'b0;
            ramp_reg        <= `TNX_RAMP_LOG2_MIN;
            lat_reg         <= {`TNX_LAT_W{1'b0}};
            guard_min_reg   <= {`TNX_GUARD_W{1'b0}};
            guard_bins_reg  <= 8'd8;
            guard_write_reg <= 1'b0;
            irq_enable_reg  <= {IRQ_N{1'b0}};
            cal_addr_lo_reg <= 28'd0;
            cal_addr_hi_reg <= {HI_W{1'b0}};
            cal_f0_reg      <= {FW{1'b0}};
            cal_step_reg    <= {FW{1'b0}};
            cal_points_reg  <= {CPW{1'b0}};
            cal_running_reg <= 1'b0;
            cal_bank_reg    <= 1'b0;
            cal_job_reg     <= 1'b0;
            cal_start_reg   <= 1'b0;
            active_bank_reg <= 1'b0;
            bank_valid_reg  <= 2'b00;
            lim_addr_lo_reg <= 28'd0;
            lim_addr_hi_reg <= {HI_W{1'b0}};
            lim_running_reg <= 1'b0;
            lim_failed_reg  <= 1'b0;
            lim_line_reg    <= 4'd0;
            line_valid_reg  <= {LN{1'b0}};
            lim_start_reg   <= 1'b0;
            for (c = 0; c < 2; c = c + 1) begin
                bank_f0_reg[c]     <= {FW{1'b0}};
                bank_points_reg[c] <= {CPW{1'b0}};
                bank_mant_reg[c]   <= 32'd0;
                bank_shift_reg[c]  <= 6'd0;
            end
        end else begin
            cal_job_reg <= accept_cal_load;
            cal_start_reg <= i_cal_job_done;
            lim_start_reg <= accept_lim_load;

            // Raised with the new guard setting, so the scheduler drops the
            // guards it built from the old one in the same cycle.
            guard_write_reg <= accept && (wid_reg == R_GUARD_MIN || wid_reg == R_GUARD_BINS);

            if (accept) begin
                case (wid_reg)
                    R_CTRL:        enable_reg <= wdata_reg[0];
                    R_RAMP:        ramp_reg <= wramp;
                    R_LATENCY:     lat_reg <= wdata_reg[`TNX_LAT_W-1:0];
                    R_GUARD_MIN:   guard_min_reg <= wdata_reg;
                    R_GUARD_BINS:  guard_bins_reg <= wdata_reg[7:0];
                    R_IRQ_ENABLE:  irq_enable_reg <= wdata_reg[IRQ_N-1:0];
                    R_CAL_ADDR_LO: cal_addr_lo_reg <= wdata_reg[31:4];
                    R_CAL_ADDR_HI: cal_addr_hi_reg <= wdata_reg[HI_W-1:0];
                    R_CAL_F0_LO:   cal_f0_reg[31:0] <= wdata_reg;
                    R_CAL_F0_HI:   cal_f0_reg[FW-1:32] <= wdata_reg[FW-33:0];
                    R_CAL_STEP_LO: cal_step_reg[31:0] <= wdata_reg;
                    R_CAL_STEP_HI: cal_step_reg[FW-1:32] <= wdata_reg[FW-33:0];
                    R_CAL_POINTS:  cal_points_reg <= wdata_reg[CPW-1:0];
                    R_LIM_ADDR_LO: lim_addr_lo_reg <= wdata_reg[31:4];
                    R_LIM_ADDR_HI: lim_addr_hi_reg <= wdata_reg[HI_W-1:0];
                    default:       ;
                endcase
            end

            // Calibration load and swap
            if (accept_cal_load) begin
                cal_running_reg                   <= 1'b1;
                cal_bank_reg                      <= !active_bank_reg;
                bank_valid_reg[!active_bank_reg]  <= 1'b0;
                bank_f0_reg[!active_bank_reg]     <= cal_f0_reg;
                bank_points_reg[!active_bank_reg] <= cal_points_reg;
                cal_load_addr_reg                 <= {cal_addr_hi_reg, cal_addr_lo_reg, 4'b0000};
                cal_load_points_reg               <= cal_points_reg;
            end
            if (accept_cal_swap) active_bank_reg <= !active_bank_reg;

            if (i_cal_job_done) begin
                bank_mant_reg[cal_bank_reg]  <= i_cal_mant;
                bank_shift_reg[cal_bank_reg] <= i_cal_shift;
            end
            if (i_cal_load_done) begin
                bank_valid_reg[cal_bank_reg] <= 1'b1;
                cal_running_reg              <= 1'b0;
            end
            if (i_cal_load_err) cal_running_reg <= 1'b0;

            // Limit line load
            if (accept_lim_load) begin
                lim_running_reg                <= 1'b1;
                lim_line_reg                   <= wdata_reg[3:0];
                line_valid_reg[wdata_reg[3:0]] <= 1'b0;
                lim_load_addr_reg              <= {lim_addr_hi_reg, lim_addr_lo_reg, 4'b0000};
            end
            if (i_lim_load_done) begin
                line_valid_reg[lim_line_reg] <= 1'b1;
                lim_running_reg              <= 1'b0;
                lim_failed_reg               <= 1'b0;
            end
            if (i_lim_load_err) begin
                lim_running_reg <= 1'b0;
                lim_failed_reg  <= 1'b1;
            end
        end
    end

    // Bank, line and settle use, registered
    always @(posedge clk) begin
        if (!rst_n) begin
            bank_used_reg    <= 2'b00;
            line_used_reg    <= {LN{1'b0}};
            settle_below_reg <= {`TNX_RAMP_LOG2_MAX + 1{1'b0}};
        end else begin
            bank_used_reg    <= i_sweep_bank_used | i_bank_busy;
            line_used_reg    <= i_queue_line_used | i_sweep_line_used | i_line_busy;
            settle_below_reg <= i_queue_settle_below | i_sweep_settle_below;
        end
    end

    // ------------------------------------------------------------------------
    // Per-context registers
    // ------------------------------------------------------------------------
    wire wctx_write = accept && wid_reg >= C_DESC;

    always @(posedge clk) begin : p_context
        integer c;
        integer w;
        if (!rst_n) begin
            ring_reset_reg <= {CONTEXTS{1'b0}};
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                ring_lo_reg[c]   <= 26'd0;
                ring_hi_reg[c]   <= {HI_W{1'b0}};
                ring_size_reg[c] <= `TNX_RSIZE_MIN;
                ring_tail_reg[c] <= {HW{1'b0}};
                err_code_reg[c]  <= `TNX_ERR_NONE;
                for (w = 0; w < 8; w = w + 1) begin
                    staging_reg[c*8+w] <= 32'd0;
                end
            end
        end else begin
            ring_reset_reg <= {CONTEXTS{1'b0}};

            if (wctx_write) begin
                case (wid_reg)
                    C_DESC:      staging_reg[{wctx_reg, wword_reg}] <= wdata_reg;
                    C_RING_BASE_LO: begin
                        ring_lo_reg[wctx_reg]    <= wdata_reg[31:6];
                        ring_tail_reg[wctx_reg]  <= {HW{1'b0}};
                        ring_reset_reg[wctx_reg] <= 1'b1;
                    end
                    C_RING_BASE_HI: begin
                        ring_hi_reg[wctx_reg]    <= wdata_reg[HI_W-1:0];
                        ring_tail_reg[wctx_reg]  <= {HW{1'b0}};
                        ring_reset_reg[wctx_reg] <= 1'b1;
                    end
                    C_RING_SIZE: begin
                        ring_size_reg[wctx_reg]  <= wsize;
                        ring_tail_reg[wctx_reg]  <= {HW{1'b0}};
                        ring_reset_reg[wctx_reg] <= 1'b1;
                    end
                    C_RING_TAIL: ring_tail_reg[wctx_reg] <= wdata_reg[HW-1:0];
                    C_STATUS:    err_code_reg[wctx_reg] <= `TNX_ERR_NONE;
                    default:     ;
                endcase
            end

            // Error codes, an event wins over a clear in the same cycle
            if (ws_reg == WS_DECIDE && submit_code != `TNX_ERR_NONE) begin
                err_code_reg[wctx_reg] <= submit_code;
            end
            if (i_list_err_valid) err_code_reg[i_list_err_ctx] <= i_list_err_code;
            if (i_rec_done_valid && i_rec_done_err)
                err_code_reg[i_rec_done_ctx] <= `TNX_ERR_REC_WRITE;
        end
    end

    // ------------------------------------------------------------------------
    // Abort issue
    // ------------------------------------------------------------------------
    // Aborts from record write errors go first, and every abort is followed
    // by an idle cycle so that two never arrive back to back.
    reg          pend_found;
    reg [CW-1:0] pend_ctx;

    always @(*) begin : p_pend_pick
        integer c;
        pend_found = 1'b0;
        pend_ctx   = {CW{1'b0}};
        for (c = CONTEXTS - 1; c >= 0; c = c - 1) begin
            if (abort_pend_reg[c]) begin
                pend_found = 1'b1;
                pend_ctx   = c[CW-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            abort_pend_reg  <= {CONTEXTS{1'b0}};
            abort_valid_reg <= 1'b0;
            abort_ctx_reg   <= {CW{1'b0}};
        end else begin
            abort_valid_reg <= 1'b0;
            if (!abort_valid_reg) begin
                if (pend_found) begin
                    abort_valid_reg          <= 1'b1;
                    abort_ctx_reg            <= pend_ctx;
                    abort_pend_reg[pend_ctx] <= 1'b0;
                end else if (ws_reg == WS_ABORT) begin
                    abort_valid_reg <= 1'b1;
                    abort_ctx_reg   <= wctx_reg;
                end
            end
            if (i_rec_done_valid && i_rec_done_err) abort_pend_reg[i_rec_done_ctx] <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Register map
    // ------------------------------------------------------------------------
    wire [IRQ_N-1:0] irq_clear = (accept && wid_reg == R_IRQ_STATUS) ? wdata_reg[IRQ_N-1:0] : {IRQ_N{1'b0}};

    wire [CONTEXTS*8*32-1:0] staging_all;
    wire [CONTEXTS*26-1:0] ring_lo_all;
    wire [CONTEXTS*HI_W-1:0] ring_hi_all;
    wire [CONTEXTS*`TNX_RSIZE_W-1:0] ring_size_all;
    wire [CONTEXTS*HW-1:0] ring_tail_all;
    wire [CONTEXTS*`TNX_ERR_W-1:0] err_code_all;

    tnx_ctx_regmap #(
        .AXI_ADDR_W(AXI_ADDR_W),
        .CONTEXTS  (CONTEXTS)
    ) u_regmap (
        .clk              (clk),
        .rst_n            (rst_n),
        .i_instance_id    (i_instance_id),
        .i_wr_addr        (i_wr_addr),
        .o_wr_decoded     (wr_decoded),
        .i_rd_valid       (i_rd_valid),
        .i_rd_addr        (i_rd_addr),
        .o_rd_done        (o_rd_done),
        .o_rd_data        (o_rd_data),
        .o_rd_resp        (o_rd_resp),
        .i_enable         (enable_reg),
        .i_ramp_log2      (ramp_reg),
        .i_lat            (lat_reg),
        .i_guard_min      (guard_min_reg),
        .i_guard_bins     (guard_bins_reg),
        .i_point_in_flight(point_in_flight),
        .i_cal_addr_lo    (cal_addr_lo_reg),
        .i_cal_addr_hi    (cal_addr_hi_reg),
        .i_cal_f0         (cal_f0_reg),
        .i_cal_step       (cal_step_reg),
        .i_cal_points     (cal_points_reg),
        .i_cal_running    (cal_running_reg),
        .i_bank_used      (bank_used_reg),
        .i_bank_valid     (bank_valid_reg),
        .i_active_bank    (active_bank_reg),
        .i_lim_addr_lo    (lim_addr_lo_reg),
        .i_lim_addr_hi    (lim_addr_hi_reg),
        .i_lim_running    (lim_running_reg),
        .i_lim_failed     (lim_failed_reg),
        .i_line_valid     (line_valid_reg),
        .i_line_used      (line_used_reg),
        .i_staging        (staging_all),
        .i_ring_base_lo   (ring_lo_all),
        .i_ring_base_hi   (ring_hi_all),
        .i_ring_size_log2 (ring_size_all),
        .i_ring_tail      (ring_tail_all),
        .i_err_code       (err_code_all),
        .i_ring_head      (i_ring_head),
        .i_ring_halted    (i_ring_halted),
        .i_queue_count    (i_queue_count),
        .i_running        (i_running),
        .i_points_done    (i_points_done),
        .i_deferrals      (i_deferrals),
        .i_overflows      (i_overflows),
        .i_worst_margin   (i_worst_margin),
        .i_irq_enable     (irq_enable_reg),
        .i_irq_clear      (irq_clear),
        .i_rec_done_valid (i_rec_done_valid),
        .i_rec_done_ctx   (i_rec_done_ctx),
        .i_rec_done_last  (i_rec_done_last),
        .i_rec_done_irq   (i_rec_done_irq),
        .i_rec_done_err   (i_rec_done_err),
        .i_list_err_valid (i_list_err_valid),
        .i_list_err_ctx   (i_list_err_ctx),
        .i_cal_load_done  (i_cal_load_done),
        .i_cal_load_err   (i_cal_load_err),
        .i_lim_load_done  (i_lim_load_done),
        .i_lim_load_err   (i_lim_load_err),
        .o_irq            (o_irq)
    );

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign o_wr_done = wdone_reg;
    assign o_wr_resp = wresp_reg;

    assign o_enable = enable_reg;
    assign o_ramp_log2 = ramp_reg;
    assign o_lat = lat_reg;
    assign o_guard_min = guard_min_reg;
    assign o_guard_bins = guard_bins_reg;
    assign o_guard_write = guard_write_reg;

    assign o_submit_valid = ws_reg == WS_SUBMIT && abort_pend_reg == {CONTEXTS{1'b0}} && !abort_valid_reg;
    assign o_submit_ctx = wctx_reg;
    assign o_submit_desc = check_desc_reg;

    assign o_abort_valid = abort_valid_reg;
    assign o_abort_ctx = abort_ctx_reg;

    genvar g;
    generate
        for (g = 0; g < CONTEXTS; g = g + 1) begin : g_ring
            assign o_ring_base[g*AXI_ADDR_W+:AXI_ADDR_W] = {ring_hi_reg[g], ring_lo_reg[g], 6'd0};
            assign o_ring_size_log2[g*`TNX_RSIZE_W+:`TNX_RSIZE_W] = ring_size_reg[g];
            assign o_ring_tail[g*HW+:HW] = ring_tail_reg[g];
            assign o_ring_reset[g] = ring_reset_reg[g];

            // Register map view
            assign ring_lo_all[g*26+:26] = ring_lo_reg[g];
            assign ring_hi_all[g*HI_W+:HI_W] = ring_hi_reg[g];
            assign ring_size_all[g*`TNX_RSIZE_W+:`TNX_RSIZE_W] = ring_size_reg[g];
            assign ring_tail_all[g*HW+:HW] = ring_tail_reg[g];
            assign err_code_all[g*`TNX_ERR_W+:`TNX_ERR_W] = err_code_reg[g];
        end

        for (g = 0; g < CONTEXTS * 8; g = g + 1) begin : g_staging
            assign staging_all[g*32+:32] = staging_reg[g];
        end

        // Contexts not built
        for (g = CONTEXTS; g < CN; g = g + 1) begin : g_ring_absent
            assign o_ring_base[g*AXI_ADDR_W+:AXI_ADDR_W] = {AXI_ADDR_W{1'b0}};
            assign o_ring_size_log2[g*`TNX_RSIZE_W+:`TNX_RSIZE_W] = {`TNX_RSIZE_W{1'b0}};
            assign o_ring_tail[g*HW+:HW] = {HW{1'b0}};
            assign o_ring_reset[g] = 1'b0;
        end

        for (g = 0; g < 2; g = g + 1) begin : g_bank
            assign o_cal_f0[g*FW+:FW]         = bank_f0_reg[g];
            assign o_cal_recip_mant[g*32+:32] = bank_mant_reg[g];
            assign o_cal_recip_shift[g*6+:6]  = bank_shift_reg[g];
            assign o_cal_points[g*CPW+:CPW]   = bank_points_reg[g];
        end
    endgenerate

    assign o_cal_job_valid   = cal_job_reg;
    assign o_cal_step        = cal_step_reg;
    assign o_cal_load_start  = cal_start_reg;
    assign o_cal_load_bank   = cal_bank_reg;
    assign o_cal_load_addr   = cal_load_addr_reg;
    assign o_cal_load_points = cal_load_points_reg;
    assign o_active_bank     = active_bank_reg;
    assign o_bank_valid      = bank_valid_reg;

    assign o_lim_load_start  = lim_start_reg;
    assign o_lim_load_line   = lim_line_reg;
    assign o_lim_load_addr   = lim_load_addr_reg;

    assign o_clear_valid     = clear_valid_reg;
    assign o_clear_ctx       = wctx_reg;
    assign o_clear_sel       = clear_sel_reg;

endmodule
