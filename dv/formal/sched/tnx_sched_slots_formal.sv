// ============================================================================
// tnx_sched_slots_formal.sv
// Pipeline credit slots against a shadow queue
// ============================================================================

`include "tnx_defs.vh"

module tnx_sched_slots_formal (
    input wire clk,
    input wire rst_n_in,

    // Free choices of the environment
    input wire                  alloc_in,
    input wire [`TNX_CTX_W-1:0] alloc_ctx_in,
    input wire                  alloc_bank_in,
    input wire                  alloc_bank_valid_in,
    input wire                  alloc_lim_en_in,
    input wire [           3:0] alloc_line_in,
    input wire                  free_oldest_in,
    input wire                  free_youngest_in
);

    localparam SN = `TNX_SLOT_N;
    localparam SW = `TNX_SLOT_W;
    localparam CW = `TNX_CTX_W;
    localparam LN = `TNX_LIM_LINES;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Shadow queue
    // ------------------------------------------------------------------------
    // count is allocated minus freed, oldest the slot that the next record
    // completion returns
    reg  [  SW:0] count_reg;
    reg  [SW-1:0] oldest_reg;
    reg  [CW-1:0] shadow_ctx       [0:SN-1];
    reg  [SN-1:0] shadow_bank;
    reg  [SN-1:0] shadow_bank_valid;
    reg  [SN-1:0] shadow_lim_en;
    reg  [   3:0] shadow_line      [0:SN-1];
    reg           started_reg;

    wire          full;
    wire [SW-1:0] youngest = oldest_reg + count_reg[SW-1:0] - 1'b1;

    // A withdrawal takes back the youngest point, which has not started and
    // so can never be the oldest record to complete in the same cycle
    wire          alloc = alloc_in && !full && rst_n;
    wire          free_youngest = free_youngest_in && !alloc_in && (count_reg != 0) && rst_n;
    wire          free_oldest = free_oldest_in && (count_reg > (free_youngest ? 1 : 0)) && rst_n;

    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg   <= {(SW + 1) {1'b0}};
            oldest_reg  <= {SW{1'b0}};
            started_reg <= 1'b0;
        end else begin
            started_reg <= 1'b1;
            count_reg   <= count_reg + (alloc ? 1'b1 : 1'b0) - (free_oldest ? 1'b1 : 1'b0)
                - (free_youngest ? 1'b1 : 1'b0);
            if (free_oldest) begin
                oldest_reg <= oldest_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (alloc) begin
            shadow_ctx[oldest_reg+count_reg[SW-1:0]]        <= alloc_ctx_in;
            shadow_bank[oldest_reg+count_reg[SW-1:0]]       <= alloc_bank_in;
            shadow_bank_valid[oldest_reg+count_reg[SW-1:0]] <= alloc_bank_valid_in;
            shadow_lim_en[oldest_reg+count_reg[SW-1:0]]     <= alloc_lim_en_in;
            shadow_line[oldest_reg+count_reg[SW-1:0]]       <= alloc_line_in;
        end
    end

    // ------------------------------------------------------------------------
    // Unit
    // ------------------------------------------------------------------------
    wire [SW-1:0] alloc_slot;
    wire [CW-1:0] free_ctx;
    wire          busy;
    wire [   1:0] bank_busy;
    wire [LN-1:0] line_busy;

    tnx_sched_slots u_slots (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_alloc           (alloc),
        .i_alloc_ctx       (alloc_ctx_in),
        .i_alloc_bank      (alloc_bank_in),
        .i_alloc_bank_valid(alloc_bank_valid_in),
        .i_alloc_lim_en    (alloc_lim_en_in),
        .i_alloc_line      (alloc_line_in),
        .o_alloc_slot      (alloc_slot),
        .o_full            (full),
        .i_free_oldest     (free_oldest),
        .i_free_youngest   (free_youngest),
        .i_free_slot       (youngest),
        .o_free_ctx        (free_ctx),
        .o_busy            (busy),
        .o_bank_busy       (bank_busy),
        .o_line_busy       (line_busy)
    );

    // ------------------------------------------------------------------------
    // Expected held set, from the oldest slot onward
    // ------------------------------------------------------------------------
    reg [SN-1:0] window;
    reg [   3:0] held_count;
    reg [   1:0] bank_expect;
    reg [LN-1:0] line_expect;
    reg          table_match;
    integer      s;

    always @(*) begin
        window      = {SN{1'b0}};
        held_count  = 4'd0;
        bank_expect = 2'b00;
        line_expect = {LN{1'b0}};
        for (s = 0; s < SN; s = s + 1) begin
            if (s[SW:0] < count_reg) begin
                window[oldest_reg+s[SW-1:0]] = 1'b1;
            end
            held_count = held_count + {3'd0, u_slots.held_reg[s]};
        end
        table_match = 1'b1;
        for (s = 0; s < SN; s = s + 1) begin
            if (window[s] && ((u_slots.ctx_reg[s] != shadow_ctx[s]) || (u_slots.bank_reg[s] != shadow_bank[s]) ||
                              (u_slots.bank_valid_reg[s] != shadow_bank_valid[s]) ||
                              (u_slots.lim_en_reg[s] != shadow_lim_en[s]) ||
                              (u_slots.line_reg[s] != shadow_line[s]))) begin
                table_match = 1'b0;
            end
            if (window[s] && shadow_bank_valid[s]) begin
                bank_expect[shadow_bank[s]] = 1'b1;
            end
            if (window[s] && shadow_lim_en[s]) begin
                line_expect[shadow_line[s]] = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n && started_reg) begin
            // Nothing lost or duplicated
            held_is_count: assert ({1'b0, count_reg} == held_count);
            held_in_order: assert (u_slots.held_reg == window);
            oldest_returns: assert (u_slots.free_ptr_reg == oldest_reg);
            next_after_youngest: assert (alloc_slot == oldest_reg + count_reg[SW-1:0]);
            full_at_eight: assert (full == (count_reg == SN));
            busy_when_held: assert (busy == (count_reg != 0));

            // Table read back
            table_held: assert (table_match);
            withdraw_ctx: assert (!free_youngest || (free_ctx == shadow_ctx[youngest]));
            bank_in_use: assert (bank_busy == bank_expect);
            line_in_use: assert (line_busy == line_expect);
        end
    end

endmodule
