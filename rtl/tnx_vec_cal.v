// ============================================================================
// tnx_vec_cal.v
// Calibration term store, table load and point reads
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_cal #(
    parameter AXI_ADDR_W = 40,
    parameter TAG_W      = 4
) (
    input wire clk,
    input wire rst_n,

    // Table load
    input  wire                         i_load_start,
    input  wire                         i_load_bank,
    input  wire [       AXI_ADDR_W-1:0] i_load_addr,
    input  wire [`TNX_CAL_POINTS_W-1:0] i_load_points,
    output wire                         o_load_done,
    output wire                         o_load_err,
    output wire                         o_load_active,

    output wire                  m_rd_req_valid,
    input  wire                  m_rd_req_ready,
    output wire [AXI_ADDR_W-1:0] m_rd_req_addr,
    output wire [          15:0] m_rd_req_beats,
    input  wire                  s_rd_valid,
    output wire                  s_rd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Bits above each 38-bit term are padding in the table layout, and the
    // beat count, not the last flag, ends the load.
    input  wire [         127:0] s_rd_data,
    input  wire                  s_rd_last,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                  s_rd_err,

    // Point reads of entries k and k + 1
    input wire             i_read_valid,
    input wire             i_read_bank,
    input wire [      9:0] i_read_index,
    input wire [      7:0] i_read_frac,
    input wire [TAG_W-1:0] i_read_tag,

    output wire                                      o_read_valid,
    output wire [`TNX_CAL_TERMS*`TNX_CAL_TERM_W-1:0] o_read_low,
    output wire [`TNX_CAL_TERMS*`TNX_CAL_TERM_W-1:0] o_read_high,
    output wire [                               7:0] o_read_frac,
    output wire [                         TAG_W-1:0] o_read_tag
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam TERMS = `TNX_CAL_TERMS;
    localparam TERM_W = `TNX_CAL_TERM_W;
    localparam DEPTH = 2048;
    localparam ADDR_W = 11;
    localparam INDEX_W = 10;
    localparam PTS_W = `TNX_CAL_POINTS_W;
    localparam BEATS_W = PTS_W + 2;
    localparam HALF_W = 64;

    // ------------------------------------------------------------------------
    // Point reads
    // ------------------------------------------------------------------------
    // The low entry is read in the first cycle and the high entry in the
    // second. Both cycles stall the load, which never sees a RAM port busy.
    reg                     read_first_reg;
    reg                     read_second_reg;
    reg                     read_out_reg;
    reg  [      ADDR_W-1:0] read_low_addr_reg;
    reg  [      ADDR_W-1:0] read_high_addr_reg;
    reg  [             7:0] read_frac_reg;
    reg  [       TAG_W-1:0] read_tag_reg;
    reg  [TERMS*TERM_W-1:0] read_low_reg;

    wire [TERMS*TERM_W-1:0] ram_rdata;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_first_reg  <= 1'b0;
            read_second_reg <= 1'b0;
            read_out_reg    <= 1'b0;
        end else begin
            read_first_reg  <= i_read_valid;
            read_second_reg <= read_first_reg;
            read_out_reg    <= read_second_reg;
        end
    end

    // A zero fraction makes entry k + 1 irrelevant, so k is read twice and
    // the address never leaves the table.
    always @(posedge clk) begin
        if (i_read_valid) begin
            read_low_addr_reg <= {i_read_bank, i_read_index};
            read_high_addr_reg <= {
                i_read_bank, i_read_index + {{(INDEX_W - 1) {1'b0}}, (i_read_frac != 8'd0)}
            };
            read_frac_reg <= i_read_frac;
            read_tag_reg <= i_read_tag;
        end
        if (read_second_reg) begin
            read_low_reg <= ram_rdata;
        end
    end

    assign o_read_valid = read_out_reg;
    assign o_read_low   = read_low_reg;
    assign o_read_high  = ram_rdata;
    assign o_read_frac  = read_frac_reg;
    assign o_read_tag   = read_tag_reg;

    // ------------------------------------------------------------------------
    // Load request and beat count
    // ------------------------------------------------------------------------
    reg                   load_active_reg;
    reg                   load_bank_reg;
    reg                   request_valid_reg;
    reg  [AXI_ADDR_W-1:0] request_addr_reg;
    reg  [   BEATS_W-1:0] beats_total_reg;
    reg  [   BEATS_W-1:0] beat_count_reg;
    reg                   error_seen_reg;
    reg                   done_reg;
    reg                   err_reg;

    wire                  read_busy = read_first_reg || read_second_reg;
    wire                  beat = s_rd_valid && s_rd_ready;
    wire                  beat_final = beat && (beat_count_reg == beats_total_reg - 1'b1);
    wire [   INDEX_W-1:0] beat_point = beat_count_reg[INDEX_W+1:2];
    wire [           1:0] beat_slot = beat_count_reg[1:0];

    assign s_rd_ready     = rst_n && load_active_reg && !read_busy;
    assign m_rd_req_valid = rst_n && request_valid_reg;
    assign m_rd_req_addr  = request_addr_reg;
    assign m_rd_req_beats = {{(16 - BEATS_W) {1'b0}}, beats_total_reg};
    assign o_load_done    = done_reg;
    assign o_load_err     = err_reg;
    assign o_load_active  = load_active_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            load_active_reg   <= 1'b0;
            request_valid_reg <= 1'b0;
            beat_count_reg    <= {BEATS_W{1'b0}};
            error_seen_reg    <= 1'b0;
            done_reg          <= 1'b0;
            err_reg           <= 1'b0;
        end else begin
            done_reg <= beat_final && !error_seen_reg && !s_rd_err;
            err_reg  <= beat_final && (error_seen_reg || s_rd_err);

            if (i_load_start && !load_active_reg) begin
                load_active_reg   <= 1'b1;
                request_valid_reg <= 1'b1;
                beat_count_reg    <= {BEATS_W{1'b0}};
                error_seen_reg    <= 1'b0;
            end else begin
                if (m_rd_req_valid && m_rd_req_ready) begin
                    request_valid_reg <= 1'b0;
                end
                if (beat) begin
                    beat_count_reg <= beat_count_reg + 1'b1;
                    error_seen_reg <= error_seen_reg || s_rd_err;
                end
                if (beat_final) begin
                    load_active_reg <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (i_load_start && !load_active_reg) begin
            load_bank_reg    <= i_load_bank;
            request_addr_reg <= i_load_addr;
            beats_total_reg  <= {i_load_points, 2'b00};
        end
    end

    // ------------------------------------------------------------------------
    // Term RAMs
    // ------------------------------------------------------------------------
    // Beat b of a point holds term 2b in its low half and term 2b + 1 in its
    // high half, so term t is written by beat t / 2.
    wire [ADDR_W-1:0] write_addr = {load_bank_reg, beat_point};

    genvar t;
    generate
        for (t = 0; t < TERMS; t = t + 1) begin : g_term
            localparam integer BEAT_OF_TERM = t / 2;
            localparam integer HALF = t % 2;

            wire write = beat && (beat_slot == BEAT_OF_TERM[1:0]);
            wire enable = read_busy || write;
            wire [ADDR_W-1:0] addr = read_first_reg ? read_low_addr_reg : read_second_reg ? read_high_addr_reg : write_addr;

            tnx_ram_sp #(
                .DEPTH(DEPTH),
                .WIDTH(TERM_W)
            ) u_ram (
                .clk    (clk),
                .i_en   (enable),
                .i_we   (!read_busy),
                .i_addr (addr),
                .i_wdata(s_rd_data[HALF*HALF_W+:TERM_W]),
                .o_rdata(ram_rdata[t*TERM_W+:TERM_W])
            );
        end
    endgenerate

endmodule
