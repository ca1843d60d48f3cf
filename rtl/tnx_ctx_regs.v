// ============================================================================
// tnx_ctx_regs.v
// Register file, write execution and read mux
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
    input wire                      i_busy,
    input wire                      i_take_any,
    input wire [               1:0] i_bank_busy,
    input wire [`TNX_LIM_LINES-1:0] i_line_busy,
    input wire [  `TNX_CTX_N*3-1:0] i_queue_count,
    input wire [`TNX_LIM_LINES-1:0] i_queue_line_used,
    input wire [    `TNX_CTX_N-1:0] i_running,
    input wire [               1:0] i_sweep_bank_used,
    input wire [`TNX_LIM_LINES-1:0] i_sweep_line_used,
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
    localparam [CW:0] CTX_LIMIT = CONTEXTS;
    localparam FW = `TNX_FCW_W;
    localparam HW = `TNX_HEAD_W;
    localparam LN = `TNX_LIM_LINES;
    localparam CPW = `TNX_CAL_POINTS_W;
    localparam HI_W = AXI_ADDR_W - 32;
    localparam IRQ_N = 20;
    localparam CHECK_WAIT = 2'd3;

    // Register identifiers
    localparam [5:0] R_NONE = 6'd0;
    localparam [5:0] R_ID = 6'd1;
    localparam [5:0] R_CTRL = 6'd2;
    localparam [5:0] R_STATUS = 6'd3;
    localparam [5:0] R_RAMP = 6'd4;
    localparam [5:0] R_LATENCY = 6'd5;
    localparam [5:0] R_GUARD_MIN = 6'd6;
    localparam [5:0] R_GUARD_BINS = 6'd7;
    localparam [5:0] R_IRQ_STATUS = 6'd8;
    localparam [5:0] R_IRQ_ENABLE = 6'd9;
    localparam [5:0] R_CAL_ADDR_LO = 6'd10;
    localparam [5:0] R_CAL_ADDR_HI = 6'd11;
    localparam [5:0] R_CAL_F0_LO = 6'd12;
    localparam [5:0] R_CAL_F0_HI = 6'd13;
    localparam [5:0] R_CAL_STEP_LO = 6'd14;
    localparam [5:0] R_CAL_STEP_HI = 6'd15;
    localparam [5:0] R_CAL_POINTS = 6'd16;
    localparam [5:0] R_CAL_CTRL = 6'd17;
    localparam [5:0] R_CAL_STATUS = 6'd18;
    localparam [5:0] R_LIM_ADDR_LO = 6'd19;
    localparam [5:0] R_LIM_ADDR_HI = 6'd20;
    localparam [5:0] R_LIM_CTRL = 6'd21;
    localparam [5:0] R_LIM_STATUS = 6'd22;
    localparam [5:0] R_LIM_INUSE = 6'd23;
    localparam [5:0] C_DESC = 6'd24;
    localparam [5:0] C_RING_BASE_LO = 6'd25;
    localparam [5:0] C_RING_BASE_HI = 6'd26;
    localparam [5:0] C_RING_SIZE = 6'd27;
    localparam [5:0] C_RING_HEAD = 6'd28;
    localparam [5:0] C_RING_TAIL = 6'd29;
    localparam [5:0] C_CTRL = 6'd30;
    localparam [5:0] C_STATUS = 6'd31;
    localparam [5:0] C_POINTS_DONE = 6'd32;
    localparam [5:0] C_DEFERRALS = 6'd33;
    localparam [5:0] C_OVERFLOWS = 6'd34;
    localparam [5:0] C_WORST_MARGIN = 6'd35;

    // Write states
    localparam [2:0] WS_IDLE = 3'd0;
    localparam [2:0] WS_EXEC = 3'd1;
    localparam [2:0] WS_CHECK = 3'd2;
    localparam [2:0] WS_DECIDE = 3'd3;
    localparam [2:0] WS_SUBMIT = 3'd4;
    localparam [2:0] WS_ABORT = 3'd5;

    // ------------------------------------------------------------------------
    // Address decode
    // ------------------------------------------------------------------------
    // Byte address bits [1:0] are ignored, so every access is a whole word.
    // verilator lint_off UNUSEDSIGNAL
    function automatic [11:0] decode;
        input [15:0] addr;
        reg [15:0] word_addr;
        reg [ 7:0] offset;
        reg [ 5:0] id;
        begin
            word_addr = {addr[15:2], 2'b00};
            offset    = word_addr[7:0];
            id        = R_NONE;
            if (word_addr[15:8] == 8'h00) begin
                case (word_addr)
                    `TNX_REG_ID:          id = R_ID;
                    `TNX_REG_CTRL:        id = R_CTRL;
                    `TNX_REG_STATUS:      id = R_STATUS;
                    `TNX_REG_RAMP:        id = R_RAMP;
                    `TNX_REG_LATENCY:     id = R_LATENCY;
                    `TNX_REG_GUARD_MIN:   id = R_GUARD_MIN;
                    `TNX_REG_GUARD_BINS:  id = R_GUARD_BINS;
                    `TNX_REG_IRQ_STATUS:  id = R_IRQ_STATUS;
                    `TNX_REG_IRQ_ENABLE:  id = R_IRQ_ENABLE;
                    `TNX_REG_CAL_ADDR_LO: id = R_CAL_ADDR_LO;
                    `TNX_REG_CAL_ADDR_HI: id = R_CAL_ADDR_HI;
                    `TNX_REG_CAL_F0_LO:   id = R_CAL_F0_LO;
                    `TNX_REG_CAL_F0_HI:   id = R_CAL_F0_HI;
                    `TNX_REG_CAL_STEP_LO: id = R_CAL_STEP_LO;
                    `TNX_REG_CAL_STEP_HI: id = R_CAL_STEP_HI;
                    `TNX_REG_CAL_POINTS:  id = R_CAL_POINTS;
                    `TNX_REG_CAL_CTRL:    id = R_CAL_CTRL;
                    `TNX_REG_CAL_STATUS:  id = R_CAL_STATUS;
                    `TNX_REG_LIM_ADDR_LO: id = R_LIM_ADDR_LO;
                    `TNX_REG_LIM_ADDR_HI: id = R_LIM_ADDR_HI;
                    `TNX_REG_LIM_CTRL:    id = R_LIM_CTRL;
                    `TNX_REG_LIM_STATUS:  id = R_LIM_STATUS;
                    `TNX_REG_LIM_INUSE:   id = R_LIM_INUSE;
                    default:              id = R_NONE;
                endcase
            end else if (word_addr[15:11] == 5'b00010 && {1'b0, word_addr[10:8]} < CTX_LIMIT) begin
                if (offset <= `TNX_CR_DESC7) begin
                    id = C_DESC;
                end else begin
                    case (offset)
                        `TNX_CR_RING_BASE_LO: id = C_RING_BASE_LO;
                        `TNX_CR_RING_BASE_HI: id = C_RING_BASE_HI;
                        `TNX_CR_RING_SIZE:    id = C_RING_SIZE;
                        `TNX_CR_RING_HEAD:    id = C_RING_HEAD;
                        `TNX_CR_RING_TAIL:    id = C_RING_TAIL;
                        `TNX_CR_CTRL:         id = C_CTRL;
                        `TNX_CR_STATUS:       id = C_STATUS;
                        `TNX_CR_POINTS_DONE:  id = C_POINTS_DONE;
                        `TNX_CR_DEFERRALS:    id = C_DEFERRALS;
                        `TNX_CR_OVERFLOWS:    id = C_OVERFLOWS;
                        `TNX_CR_WORST_MARGIN: id = C_WORST_MARGIN;
                        default:              id = R_NONE;
                    endcase
                end
            end
            decode = {id, word_addr[10:8], offset[4:2]};
        end
    endfunction

    // Defined bits of each staging word; reserved bits read 0
    function automatic [31:0] desc_mask;
        input [2:0] word;
        begin
            case (word)
                3'd0:    desc_mask = 32'h0F0F_7F1F;
                3'd3:    desc_mask = 32'h0000_FFFF;
                3'd5:    desc_mask = 32'h0000_FFFF;
                3'd6:    desc_mask = 32'h001F_FFFF;
                3'd7:    desc_mask = 32'h001F_FFFF;
                default: desc_mask = 32'hFFFF_FFFF;
            endcase
        end
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg enable_reg;
    reg [`TNX_RAMP_W-1:0] ramp_reg;
    reg [`TNX_LAT_W-1:0] lat_reg;
    reg [`TNX_GUARD_W-1:0] guard_min_reg;
    reg [7:0] guard_bins_reg;
    reg guard_write_reg;
    reg [IRQ_N-1:0] irq_status_reg;
    reg [IRQ_N-1:0] irq_enable_reg;
    reg irq_reg;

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

    wire [11:0] wr_decoded = decode(i_wr_addr);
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
            C_RING_TAIL: wresp_ok = (wdata_reg & ~wring_mask) == 32'd0;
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
            cal_job_reg   <= accept_cal_load;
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
    // Interrupts
    // ------------------------------------------------------------------------
    reg [IRQ_N-1:0] irq_event;
    reg [IRQ_N-1:0] irq_clear;

    always @(*) begin
        irq_event = {IRQ_N{1'b0}};
        if (i_rec_done_valid && !i_rec_done_err && i_rec_done_last && i_rec_done_irq)
            irq_event[{2'b00, i_rec_done_ctx}] = 1'b1;
        if (i_rec_done_valid && i_rec_done_err) irq_event[CN+{2'b00, i_rec_done_ctx}] = 1'b1;
        if (i_list_err_valid) irq_event[CN+{2'b00, i_list_err_ctx}] = 1'b1;
        irq_event[`TNX_IRQ_CAL_DONE] = i_cal_load_done;
        irq_event[`TNX_IRQ_CAL_ERROR] = i_cal_load_err;
        irq_event[`TNX_IRQ_LIM_DONE] = i_lim_load_done;
        irq_event[`TNX_IRQ_LIM_ERROR] = i_lim_load_err;
        irq_clear = (accept && wid_reg == R_IRQ_STATUS) ? wdata_reg[IRQ_N-1:0] : {IRQ_N{1'b0}};
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            irq_status_reg <= {IRQ_N{1'b0}};
            irq_reg        <= 1'b0;
        end else begin
            irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_event;
            irq_reg        <= (irq_status_reg & irq_enable_reg) != {IRQ_N{1'b0}};
        end
    end

    // ------------------------------------------------------------------------
    // Read mux
    // ------------------------------------------------------------------------
    reg           rd_stage_reg;
    reg  [   5:0] rid_reg;
    reg  [CW-1:0] rctx_reg;
    reg  [   2:0] rword_reg;
    reg           rdone_reg;
    reg  [  31:0] rdata_reg;
    reg  [   1:0] rresp_reg;
    reg  [  31:0] rvalue;

    wire [  11:0] rd_decoded = decode(i_rd_addr);

    always @(*) begin
        rvalue = 32'd0;
        case (rid_reg)
            R_ID: rvalue = `TNX_ID_VALUE;
            R_CTRL: rvalue = {31'd0, enable_reg};
            R_STATUS:
            rvalue = {26'd0, i_instance_id, 1'b0, lim_running_reg, cal_running_reg, point_in_flight};
            R_RAMP: rvalue = {{32 - `TNX_RAMP_W{1'b0}}, ramp_reg};
            R_LATENCY: rvalue = {{32 - `TNX_LAT_W{1'b0}}, lat_reg};
            R_GUARD_MIN: rvalue = guard_min_reg;
            R_GUARD_BINS: rvalue = {24'd0, guard_bins_reg};
            R_IRQ_STATUS: rvalue = {{32 - IRQ_N{1'b0}}, irq_status_reg};
            R_IRQ_ENABLE: rvalue = {{32 - IRQ_N{1'b0}}, irq_enable_reg};
            R_CAL_ADDR_LO: rvalue = {cal_addr_lo_reg, 4'd0};
            R_CAL_ADDR_HI: rvalue = {{32 - HI_W{1'b0}}, cal_addr_hi_reg};
            R_CAL_F0_LO: rvalue = cal_f0_reg[31:0];
            R_CAL_F0_HI: rvalue = {{64 - FW{1'b0}}, cal_f0_reg[FW-1:32]};
            R_CAL_STEP_LO: rvalue = cal_step_reg[31:0];
            R_CAL_STEP_HI: rvalue = {{64 - FW{1'b0}}, cal_step_reg[FW-1:32]};
            R_CAL_POINTS: rvalue = {{32 - CPW{1'b0}}, cal_points_reg};
            R_CAL_STATUS:
            rvalue = {26'd0, bank_used_reg, cal_running_reg, bank_valid_reg, active_bank_reg};
            R_LIM_ADDR_LO: rvalue = {lim_addr_lo_reg, 4'd0};
            R_LIM_ADDR_HI: rvalue = {{32 - HI_W{1'b0}}, lim_addr_hi_reg};
            R_LIM_STATUS: rvalue = {14'd0, lim_failed_reg, lim_running_reg, line_valid_reg};
            R_LIM_INUSE: rvalue = {{32 - LN{1'b0}}, line_used_reg};
            C_DESC: rvalue = staging_reg[{rctx_reg, rword_reg}] & desc_mask(rword_reg);
            C_RING_BASE_LO: rvalue = {ring_lo_reg[rctx_reg], 6'd0};
            C_RING_BASE_HI: rvalue = {{32 - HI_W{1'b0}}, ring_hi_reg[rctx_reg]};
            C_RING_SIZE: rvalue = {{32 - `TNX_RSIZE_W{1'b0}}, ring_size_reg[rctx_reg]};
            C_RING_HEAD: rvalue = {{32 - HW{1'b0}}, i_ring_head[rctx_reg*HW+:HW]};
            C_RING_TAIL: rvalue = {{32 - HW{1'b0}}, ring_tail_reg[rctx_reg]};
            C_STATUS:
            rvalue = {
                16'd0,
                err_code_reg[rctx_reg],
                3'd0,
                i_ring_halted[rctx_reg],
                i_queue_count[rctx_reg*3+:3],
                i_running[rctx_reg]
            };
            C_POINTS_DONE: rvalue = i_points_done[rctx_reg*32+:32];
            C_DEFERRALS: rvalue = i_deferrals[rctx_reg*32+:32];
            C_OVERFLOWS: rvalue = i_overflows[rctx_reg*32+:32];
            C_WORST_MARGIN:
            rvalue = {
                {32 - `TNX_MARGIN_W{i_worst_margin[rctx_reg*`TNX_MARGIN_W+`TNX_MARGIN_W-1]}},
                i_worst_margin[rctx_reg*`TNX_MARGIN_W+:`TNX_MARGIN_W]
            };
            default: rvalue = 32'd0;
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_stage_reg <= 1'b0;
            rdone_reg    <= 1'b0;
        end else begin
            rd_stage_reg <= i_rd_valid;
            rdone_reg    <= rd_stage_reg;
        end
        if (i_rd_valid) begin
            rid_reg   <= rd_decoded[11:6];
            rctx_reg  <= rd_decoded[5:3];
            rword_reg <= rd_decoded[2:0];
        end
        rdata_reg <= rvalue;
        rresp_reg <= (rid_reg == R_NONE) ? `TNX_RESP_SLVERR : `TNX_RESP_OKAY;
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign o_wr_done = wdone_reg;
    assign o_wr_resp = wresp_reg;
    assign o_rd_done = rdone_reg;
    assign o_rd_data = rdata_reg;
    assign o_rd_resp = rresp_reg;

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

    assign o_irq             = irq_reg;

endmodule
