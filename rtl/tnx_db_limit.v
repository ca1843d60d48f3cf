// ============================================================================
// tnx_db_limit.v
// Limit line store, load and lookup
// ============================================================================

`include "tnx_defs.vh"

module tnx_db_limit #(
    parameter AXI_ADDR_W = 40,
    parameter LINE_W     = 4
) (
    input wire clk,
    input wire rst_n,

    // Line load
    input  wire                  i_load_start,
    input  wire [    LINE_W-1:0] i_load_line,
    input  wire [AXI_ADDR_W-1:0] i_load_addr,
    output wire                  o_load_done,
    output wire                  o_load_err,

    // Memory reads
    output wire                  m_rd_req_valid,
    input  wire                  m_rd_req_ready,
    output wire [AXI_ADDR_W-1:0] m_rd_req_addr,
    output wire [          15:0] m_rd_req_beats,
    input  wire                  s_rd_valid,
    output wire                  s_rd_ready,
    input  wire [         127:0] s_rd_data,
    input  wire                  s_rd_err,

    // Point lookup
    input  wire                  i_lookup_valid,
    input  wire [`TNX_FCW_W-1:0] i_lookup_fcw,
    input  wire [    LINE_W-1:0] i_lookup_line,
    output wire                  o_limit_valid,
    output wire [`TNX_MAG_W-1:0] o_limit
);

    // ------------------------------------------------------------------------
    // Widths and states
    // ------------------------------------------------------------------------
    localparam BP_W = 7;
    localparam ADDR_W = LINE_W + BP_W;
    localparam LIM_W = `TNX_MAG_W;
    localparam FCW_W = `TNX_FCW_W;
    localparam OCTAVE_W = 4;
    localparam FRAC_W = 8;
    localparam BEAT_W = 5;
    localparam WORD_W = 2;
    localparam WORDS = 4;
    localparam SPAN_W = 3 + FRAC_W;

    localparam [15:0] LINE_BEATS = `TNX_LIM_BEATS_LINE;

    localparam [1:0] LOAD_IDLE = 2'd0;
    localparam [1:0] LOAD_REQUEST = 2'd1;
    localparam [1:0] LOAD_DATA = 2'd2;

    // ------------------------------------------------------------------------
    // Lookup stage 1: octave of the tuning word
    // ------------------------------------------------------------------------
    // Breakpoints start at 2^32, so the octave is the leading one of [47:32].
    function [OCTAVE_W-1:0] octave_of;
        input [15:0] high;
        integer k;
        begin
            octave_of = {OCTAVE_W{1'b0}};
            for (k = 1; k < 16; k = k + 1) begin
                if (high[k]) begin
                    octave_of = k[OCTAVE_W-1:0];
                end
            end
        end
    endfunction

    reg                octave_valid_reg;
    reg                octave_under_reg;
    reg [OCTAVE_W-1:0] octave_reg;
    reg [   FCW_W-1:0] octave_fcw_reg;
    reg [  LINE_W-1:0] octave_line_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            octave_valid_reg <= 1'b0;
        end else begin
            octave_valid_reg <= i_lookup_valid;
        end
    end

    always @(posedge clk) begin
        octave_under_reg <= (i_lookup_fcw[FCW_W-1:32] == 16'd0);
        octave_reg       <= octave_of(i_lookup_fcw[FCW_W-1:32]);
        octave_fcw_reg   <= i_lookup_fcw;
        octave_line_reg  <= i_lookup_line;
    end

    // ------------------------------------------------------------------------
    // Lookup stage 2: breakpoint and fraction
    // ------------------------------------------------------------------------
    wire [SPAN_W-1:0] span = octave_fcw_reg[31+octave_reg-:SPAN_W];
    wire [  BP_W-1:0] breakpoint = {octave_reg, span[SPAN_W-1-:3]};

    reg               point_valid_reg;
    reg  [ADDR_W-1:0] point_addr_reg;
    reg  [ADDR_W-1:0] point_next_addr_reg;
    reg  [FRAC_W-1:0] point_frac_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            point_valid_reg <= 1'b0;
        end else begin
            point_valid_reg <= octave_valid_reg;
        end
    end

    // Below 2^32 and at the last breakpoint both reads hit the same entry,
    // which makes the interpolation return that entry unchanged.
    always @(posedge clk) begin
        if (octave_under_reg) begin
            point_addr_reg      <= {octave_line_reg, {BP_W{1'b0}}};
            point_next_addr_reg <= {octave_line_reg, {BP_W{1'b0}}};
            point_frac_reg      <= {FRAC_W{1'b0}};
        end else if (breakpoint == {BP_W{1'b1}}) begin
            point_addr_reg      <= {octave_line_reg, breakpoint};
            point_next_addr_reg <= {octave_line_reg, breakpoint};
            point_frac_reg      <= {FRAC_W{1'b0}};
        end else begin
            point_addr_reg      <= {octave_line_reg, breakpoint};
            point_next_addr_reg <= {octave_line_reg, breakpoint + 1'b1};
            point_frac_reg      <= span[FRAC_W-1:0];
        end
    end

    // ------------------------------------------------------------------------
    // Lookup stages 3 to 7: two reads, slope, product, sum
    // ------------------------------------------------------------------------
    reg                            first_valid_reg;
    reg         [      ADDR_W-1:0] first_next_addr_reg;
    reg         [      FRAC_W-1:0] first_frac_reg;
    reg                            second_valid_reg;
    reg         [      FRAC_W-1:0] second_frac_reg;
    reg         [       LIM_W-1:0] low_value_reg;
    reg                            slope_valid_reg;
    reg         [      FRAC_W-1:0] slope_frac_reg;
    reg         [       LIM_W-1:0] slope_base_reg;
    reg signed  [         LIM_W:0] slope_reg;
    reg                            prod_valid_reg;
    reg         [       LIM_W-1:0] prod_base_reg;
    reg signed  [LIM_W+FRAC_W+1:0] prod_reg;
    reg                            limit_valid_reg;
    reg         [       LIM_W-1:0] limit_reg;

    wire        [       LIM_W-1:0] ram_rdata;

    // verilator lint_off UNUSEDSIGNAL
    // The interpolated limit lies between two breakpoints, so the high bits
    // are sign copies.
    wire signed [LIM_W+FRAC_W+1:0] prod_floor = prod_reg >>> FRAC_W;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        if (!rst_n) begin
            first_valid_reg  <= 1'b0;
            second_valid_reg <= 1'b0;
            slope_valid_reg  <= 1'b0;
            prod_valid_reg   <= 1'b0;
            limit_valid_reg  <= 1'b0;
        end else begin
            first_valid_reg  <= point_valid_reg;
            second_valid_reg <= first_valid_reg;
            slope_valid_reg  <= second_valid_reg;
            prod_valid_reg   <= slope_valid_reg;
            limit_valid_reg  <= prod_valid_reg;
        end
    end

    always @(posedge clk) begin
        first_next_addr_reg <= point_next_addr_reg;
        first_frac_reg <= point_frac_reg;
        second_frac_reg <= first_frac_reg;
        low_value_reg <= ram_rdata;
        slope_frac_reg <= second_frac_reg;
        slope_base_reg <= low_value_reg;
        slope_reg <= $signed(
            {ram_rdata[LIM_W-1], ram_rdata}
        ) - $signed(
            {low_value_reg[LIM_W-1], low_value_reg}
        );
        prod_base_reg <= slope_base_reg;
        prod_reg <= slope_reg * $signed({1'b0, slope_frac_reg});
        if (prod_valid_reg) begin
            limit_reg <= prod_base_reg + prod_floor[LIM_W-1:0];
        end
    end

    assign o_limit_valid = limit_valid_reg;
    assign o_limit       = limit_reg;

    // ------------------------------------------------------------------------
    // Load
    // ------------------------------------------------------------------------
    reg     [            1:0] load_state_reg;
    reg     [     LINE_W-1:0] load_line_reg;
    reg     [ AXI_ADDR_W-1:0] load_addr_reg;
    reg     [     BEAT_W-1:0] load_beat_reg;
    reg     [     WORD_W-1:0] load_word_reg;
    reg                       load_err_reg;
    reg                       hold_valid_reg;
    reg     [WORDS*LIM_W-1:0] hold_data_reg;
    reg                       done_reg;
    reg                       err_reg;

    wire                      point_read = point_valid_reg || first_valid_reg;
    wire                      load_write = hold_valid_reg && !point_read;
    wire                      beat_accept = s_rd_valid && s_rd_ready;
    wire                      beat_final = (load_beat_reg == {BEAT_W{1'b1}});
    wire                      word_final = (load_word_reg == {WORD_W{1'b1}});

    integer                   w;

    always @(posedge clk) begin
        if (!rst_n) begin
            load_state_reg <= LOAD_IDLE;
            hold_valid_reg <= 1'b0;
            done_reg       <= 1'b0;
            err_reg        <= 1'b0;
        end else begin
            done_reg <= 1'b0;
            err_reg  <= 1'b0;
            case (load_state_reg)
                LOAD_IDLE: begin
                    if (i_load_start) begin
                        load_state_reg <= LOAD_REQUEST;
                    end
                end
                LOAD_REQUEST: begin
                    if (m_rd_req_ready) begin
                        load_state_reg <= LOAD_DATA;
                    end
                end
                LOAD_DATA: begin
                    if (beat_accept) begin
                        hold_valid_reg <= 1'b1;
                    end else if (load_write && word_final) begin
                        hold_valid_reg <= 1'b0;
                        if (beat_final) begin
                            load_state_reg <= LOAD_IDLE;
                            done_reg       <= !load_err_reg;
                            err_reg        <= load_err_reg;
                        end
                    end
                end
                default: begin
                    load_state_reg <= LOAD_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (load_state_reg == LOAD_IDLE && i_load_start) begin
            load_line_reg <= i_load_line;
            load_addr_reg <= i_load_addr;
            load_beat_reg <= {BEAT_W{1'b0}};
            load_err_reg  <= 1'b0;
        end
        if (beat_accept) begin
            for (w = 0; w < WORDS; w = w + 1) begin
                hold_data_reg[w*LIM_W+:LIM_W] <= s_rd_data[w*32+:LIM_W];
            end
            load_word_reg <= {WORD_W{1'b0}};
            load_err_reg  <= load_err_reg || s_rd_err;
        end else if (load_write) begin
            load_word_reg <= load_word_reg + 1'b1;
            if (word_final) begin
                load_beat_reg <= load_beat_reg + 1'b1;
            end
        end
    end

    assign m_rd_req_valid = (load_state_reg == LOAD_REQUEST);
    assign m_rd_req_addr  = load_addr_reg;
    assign m_rd_req_beats = LINE_BEATS;
    assign s_rd_ready     = (load_state_reg == LOAD_DATA) && !hold_valid_reg;
    assign o_load_done    = done_reg;
    assign o_load_err     = err_reg;

    // ------------------------------------------------------------------------
    // Breakpoint RAM, point reads first
    // ------------------------------------------------------------------------
    reg [ADDR_W-1:0] ram_addr;

    always @(*) begin
        if (point_valid_reg) begin
            ram_addr = point_addr_reg;
        end else if (first_valid_reg) begin
            ram_addr = first_next_addr_reg;
        end else begin
            ram_addr = {load_line_reg, load_beat_reg, load_word_reg};
        end
    end

    tnx_ram_sp #(
        .DEPTH(1 << ADDR_W),
        .WIDTH(LIM_W)
    ) u_ram (
        .clk    (clk),
        .i_en   (point_read || load_write),
        .i_we   (load_write),
        .i_addr (ram_addr),
        .i_wdata(hold_data_reg[load_word_reg*LIM_W+:LIM_W]),
        .o_rdata(ram_rdata)
    );

endmodule
