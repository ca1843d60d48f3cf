// ============================================================================
// tnx_ctx_regmap.v
// Register address decode, read mux and interrupt status
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_regmap #(
    parameter AXI_ADDR_W = 40,
    parameter CONTEXTS   = `TNX_CTX_N
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] i_instance_id,

    // Register commands
    input  wire [15:0] i_wr_addr,
    output wire [11:0] o_wr_decoded,
    input  wire        i_rd_valid,
    input  wire [15:0] i_rd_addr,
    output wire        o_rd_done,
    output wire [31:0] o_rd_data,
    output wire [ 1:0] o_rd_resp,

    // Global settings
    input wire                    i_enable,
    input wire [ `TNX_RAMP_W-1:0] i_ramp_log2,
    input wire [  `TNX_LAT_W-1:0] i_lat,
    input wire [`TNX_GUARD_W-1:0] i_guard_min,
    input wire [             7:0] i_guard_bins,
    input wire                    i_point_in_flight,

    // Calibration and limit tables
    input wire [                 31:4] i_cal_addr_lo,
    input wire [      AXI_ADDR_W-33:0] i_cal_addr_hi,
    input wire [       `TNX_FCW_W-1:0] i_cal_f0,
    input wire [       `TNX_FCW_W-1:0] i_cal_step,
    input wire [`TNX_CAL_POINTS_W-1:0] i_cal_points,
    input wire                         i_cal_running,
    input wire [                  1:0] i_bank_used,
    input wire [                  1:0] i_bank_valid,
    input wire                         i_active_bank,
    input wire [                 31:4] i_lim_addr_lo,
    input wire [      AXI_ADDR_W-33:0] i_lim_addr_hi,
    input wire                         i_lim_running,
    input wire                         i_lim_failed,
    input wire [   `TNX_LIM_LINES-1:0] i_line_valid,
    input wire [   `TNX_LIM_LINES-1:0] i_line_used,

    // Per-context registers, context c at bits c times the field width
    input wire [           CONTEXTS*8*32-1:0] i_staging,
    input wire [             CONTEXTS*26-1:0] i_ring_base_lo,
    input wire [CONTEXTS*(AXI_ADDR_W-32)-1:0] i_ring_base_hi,
    input wire [   CONTEXTS*`TNX_RSIZE_W-1:0] i_ring_size_log2,
    input wire [    CONTEXTS*`TNX_HEAD_W-1:0] i_ring_tail,
    input wire [     CONTEXTS*`TNX_ERR_W-1:0] i_err_code,

    // Context state
    input wire [  `TNX_CTX_N*`TNX_HEAD_W-1:0] i_ring_head,
    input wire [              `TNX_CTX_N-1:0] i_ring_halted,
    input wire [            `TNX_CTX_N*3-1:0] i_queue_count,
    input wire [              `TNX_CTX_N-1:0] i_running,
    input wire [           `TNX_CTX_N*32-1:0] i_points_done,
    input wire [           `TNX_CTX_N*32-1:0] i_deferrals,
    input wire [           `TNX_CTX_N*32-1:0] i_overflows,
    input wire [`TNX_CTX_N*`TNX_MARGIN_W-1:0] i_worst_margin,

    // Interrupts
    input  wire [`TNX_IRQ_LIM_ERROR:0] i_irq_enable,
    input  wire [`TNX_IRQ_LIM_ERROR:0] i_irq_clear,
    input  wire                        i_rec_done_valid,
    input  wire [      `TNX_CTX_W-1:0] i_rec_done_ctx,
    input  wire                        i_rec_done_last,
    input  wire                        i_rec_done_irq,
    input  wire                        i_rec_done_err,
    input  wire                        i_list_err_valid,
    input  wire [      `TNX_CTX_W-1:0] i_list_err_ctx,
    input  wire                        i_cal_load_done,
    input  wire                        i_cal_load_err,
    input  wire                        i_lim_load_done,
    input  wire                        i_lim_load_err,
    output wire                        o_irq
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam [CW:0] CTX_LIMIT = CONTEXTS;
    localparam FW = `TNX_FCW_W;
    localparam HW = `TNX_HEAD_W;
    localparam LN = `TNX_LIM_LINES;
    localparam CPW = `TNX_CAL_POINTS_W;
    localparam HI_W = AXI_ADDR_W - 32;
    localparam RW = `TNX_RSIZE_W;
    localparam EW = `TNX_ERR_W;

    `include "tnx_ctx_regs.vh"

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

    assign o_wr_decoded = decode(i_wr_addr);

    // ------------------------------------------------------------------------
    // Interrupts
    // ------------------------------------------------------------------------
    reg [IRQ_N-1:0] irq_status_reg;
    reg             irq_reg;
    reg [IRQ_N-1:0] irq_event;

    always @(*) begin
        irq_event = {IRQ_N{1'b0}};
        if (i_rec_done_valid && !i_rec_done_err && i_rec_done_last && i_rec_done_irq)
            irq_event[{2'b00, i_rec_done_ctx}] = 1'b1;
        if (i_rec_done_valid && i_rec_done_err) irq_event[CN+{2'b00, i_rec_done_ctx}] = 1'b1;
        if (i_list_err_valid) irq_event[CN+{2'b00, i_list_err_ctx}] = 1'b1;
        irq_event[`TNX_IRQ_CAL_DONE]  = i_cal_load_done;
        irq_event[`TNX_IRQ_CAL_ERROR] = i_cal_load_err;
        irq_event[`TNX_IRQ_LIM_DONE]  = i_lim_load_done;
        irq_event[`TNX_IRQ_LIM_ERROR] = i_lim_load_err;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            irq_status_reg <= {IRQ_N{1'b0}};
            irq_reg        <= 1'b0;
        end else begin
            irq_status_reg <= (irq_status_reg & ~i_irq_clear) | irq_event;
            irq_reg        <= (irq_status_reg & i_irq_enable) != {IRQ_N{1'b0}};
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
            R_CTRL: rvalue = {31'd0, i_enable};
            R_STATUS:
            rvalue = {26'd0, i_instance_id, 1'b0, i_lim_running, i_cal_running, i_point_in_flight};
            R_RAMP: rvalue = {{32 - `TNX_RAMP_W{1'b0}}, i_ramp_log2};
            R_LATENCY: rvalue = {{32 - `TNX_LAT_W{1'b0}}, i_lat};
            R_GUARD_MIN: rvalue = i_guard_min;
            R_GUARD_BINS: rvalue = {24'd0, i_guard_bins};
            R_IRQ_STATUS: rvalue = {{32 - IRQ_N{1'b0}}, irq_status_reg};
            R_IRQ_ENABLE: rvalue = {{32 - IRQ_N{1'b0}}, i_irq_enable};
            R_CAL_ADDR_LO: rvalue = {i_cal_addr_lo, 4'd0};
            R_CAL_ADDR_HI: rvalue = {{32 - HI_W{1'b0}}, i_cal_addr_hi};
            R_CAL_F0_LO: rvalue = i_cal_f0[31:0];
            R_CAL_F0_HI: rvalue = {{64 - FW{1'b0}}, i_cal_f0[FW-1:32]};
            R_CAL_STEP_LO: rvalue = i_cal_step[31:0];
            R_CAL_STEP_HI: rvalue = {{64 - FW{1'b0}}, i_cal_step[FW-1:32]};
            R_CAL_POINTS: rvalue = {{32 - CPW{1'b0}}, i_cal_points};
            R_CAL_STATUS: rvalue = {26'd0, i_bank_used, i_cal_running, i_bank_valid, i_active_bank};
            R_LIM_ADDR_LO: rvalue = {i_lim_addr_lo, 4'd0};
            R_LIM_ADDR_HI: rvalue = {{32 - HI_W{1'b0}}, i_lim_addr_hi};
            R_LIM_STATUS: rvalue = {14'd0, i_lim_failed, i_lim_running, i_line_valid};
            R_LIM_INUSE: rvalue = {{32 - LN{1'b0}}, i_line_used};
            C_DESC: rvalue = i_staging[{rctx_reg, rword_reg}*32+:32] & desc_mask(rword_reg);
            C_RING_BASE_LO: rvalue = {i_ring_base_lo[rctx_reg*26+:26], 6'd0};
            C_RING_BASE_HI: rvalue = {{32 - HI_W{1'b0}}, i_ring_base_hi[rctx_reg*HI_W+:HI_W]};
            C_RING_SIZE: rvalue = {{32 - RW{1'b0}}, i_ring_size_log2[rctx_reg*RW+:RW]};
            C_RING_HEAD: rvalue = {{32 - HW{1'b0}}, i_ring_head[rctx_reg*HW+:HW]};
            C_RING_TAIL: rvalue = {{32 - HW{1'b0}}, i_ring_tail[rctx_reg*HW+:HW]};
            C_STATUS:
            rvalue = {
                16'd0,
                i_err_code[rctx_reg*EW+:EW],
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
    assign o_rd_done = rdone_reg;
    assign o_rd_data = rdata_reg;
    assign o_rd_resp = rresp_reg;
    assign o_irq     = irq_reg;

endmodule
