// ============================================================================
// tnx_sched_slots.v
// Pipeline credit slots and their table
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_slots (
    input wire clk,
    input wire rst_n,

    // Allocation at issue
    input  wire                   i_alloc,
    input  wire [ `TNX_CTX_W-1:0] i_alloc_ctx,
    input  wire                   i_alloc_bank,
    input  wire                   i_alloc_bank_valid,
    input  wire                   i_alloc_lim_en,
    input  wire [            3:0] i_alloc_line,
    output wire [`TNX_SLOT_W-1:0] o_alloc_slot,
    output wire                   o_full,

    // Release
    input  wire                   i_free_oldest,
    input  wire                   i_free_youngest,
    input  wire [`TNX_SLOT_W-1:0] i_free_slot,
    output wire [ `TNX_CTX_W-1:0] o_free_ctx,

    // Occupancy
    output wire                      o_busy,
    output wire [               1:0] o_bank_busy,
    output wire [`TNX_LIM_LINES-1:0] o_line_busy
);

    localparam SN = `TNX_SLOT_N;
    localparam SW = `TNX_SLOT_W;
    localparam CW = `TNX_CTX_W;
    localparam LN = `TNX_LIM_LINES;

    integer          s;
    integer          l;

    // ------------------------------------------------------------------------
    // Pointers and held slots
    // ------------------------------------------------------------------------
    // Slots are taken in issue order and returned oldest first, except a
    // withdrawn point, which is always the youngest. The next slot to
    // allocate is still held only when all eight are held.
    reg     [SW-1:0] alloc_ptr_reg;
    reg     [SW-1:0] free_ptr_reg;
    reg     [SN-1:0] held_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            alloc_ptr_reg <= {SW{1'b0}};
            free_ptr_reg  <= {SW{1'b0}};
            held_reg      <= {SN{1'b0}};
        end else begin
            if (i_alloc) begin
                alloc_ptr_reg           <= alloc_ptr_reg + 1'b1;
                held_reg[alloc_ptr_reg] <= 1'b1;
            end else if (i_free_youngest) begin
                alloc_ptr_reg         <= i_free_slot;
                held_reg[i_free_slot] <= 1'b0;
            end
            if (i_free_oldest) begin
                free_ptr_reg           <= free_ptr_reg + 1'b1;
                held_reg[free_ptr_reg] <= 1'b0;
            end
        end
    end

    assign o_alloc_slot = alloc_ptr_reg;
    assign o_full       = held_reg[alloc_ptr_reg];
    assign o_busy       = |held_reg;

    // ------------------------------------------------------------------------
    // Table
    // ------------------------------------------------------------------------
    reg [CW-1:0] ctx_reg        [0:SN-1];
    reg [SN-1:0] bank_reg;
    reg [SN-1:0] bank_valid_reg;
    reg [SN-1:0] lim_en_reg;
    reg [   3:0] line_reg       [0:SN-1];

    always @(posedge clk) begin
        if (i_alloc) begin
            ctx_reg[alloc_ptr_reg]        <= i_alloc_ctx;
            bank_reg[alloc_ptr_reg]       <= i_alloc_bank;
            bank_valid_reg[alloc_ptr_reg] <= i_alloc_bank_valid;
            lim_en_reg[alloc_ptr_reg]     <= i_alloc_lim_en;
            line_reg[alloc_ptr_reg]       <= i_alloc_line;
        end
    end

    assign o_free_ctx = ctx_reg[i_free_slot];

    // ------------------------------------------------------------------------
    // Bank and line occupancy
    // ------------------------------------------------------------------------
    reg [   1:0] bank_busy;
    reg [LN-1:0] line_busy;

    always @(*) begin
        bank_busy = 2'b00;
        line_busy = {LN{1'b0}};
        for (s = 0; s < SN; s = s + 1) begin
            if (held_reg[s] && bank_valid_reg[s]) begin
                bank_busy[bank_reg[s]] = 1'b1;
            end
            for (l = 0; l < LN; l = l + 1) begin
                if (held_reg[s] && lim_en_reg[s] && (line_reg[s] == l[3:0])) begin
                    line_busy[l] = 1'b1;
                end
            end
        end
    end

    assign o_bank_busy = bank_busy;
    assign o_line_busy = line_busy;

endmodule
