// ============================================================================
// tnx_ctx_counters.v
// Per-context status counters and worst margin
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_counters #(
    parameter CONTEXTS = `TNX_CTX_N
) (
    input wire clk,
    input wire rst_n,

    // Events
    input wire                     i_rec_done_valid,
    input wire [   `TNX_CTX_W-1:0] i_rec_done_ctx,
    input wire                     i_rec_done_err,
    input wire [   `TNX_CTX_N-1:0] i_defer_inc,
    input wire [   `TNX_CTX_N-1:0] i_ovf_inc,
    input wire                     i_margin_valid,
    input wire [   `TNX_CTX_W-1:0] i_margin_ctx,
    input wire [`TNX_MARGIN_W-1:0] i_margin_value,

    // Clear on register write
    input wire                  i_clear_valid,
    input wire [`TNX_CTX_W-1:0] i_clear_ctx,
    input wire [           1:0] i_clear_sel,

    // Values
    output wire [           `TNX_CTX_N*32-1:0] o_points_done,
    output wire [           `TNX_CTX_N*32-1:0] o_deferrals,
    output wire [           `TNX_CTX_N*32-1:0] o_overflows,
    output wire [`TNX_CTX_N*`TNX_MARGIN_W-1:0] o_worst_margin,
    output wire                                o_pending_full
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam MW = `TNX_MARGIN_W;
    localparam EVN = 2 * CONTEXTS;
    localparam EVW = CW + 1;
    localparam PEND_W = 3;

    // Counter selectors
    localparam [1:0] SEL_POINTS = 2'd0;
    localparam [1:0] SEL_DEFER = 2'd1;
    localparam [1:0] SEL_OVERFLOW = 2'd2;
    localparam [1:0] SEL_MARGIN = 2'd3;

    reg [      31:0] points_reg       [0:CONTEXTS-1];
    reg [      31:0] event_reg        [     0:EVN-1];
    reg [    MW-1:0] margin_reg       [0:CONTEXTS-1];
    reg [PEND_W-1:0] pend_reg         [     0:EVN-1];


    // ------------------------------------------------------------------------
    // Event capture
    // ------------------------------------------------------------------------
    reg              done_valid_reg;
    reg [    CW-1:0] done_ctx_reg;
    reg              margin_valid_reg;
    reg [    CW-1:0] margin_ctx_reg;
    reg [    MW-1:0] margin_value_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            done_valid_reg   <= 1'b0;
            margin_valid_reg <= 1'b0;
        end else begin
            done_valid_reg   <= i_rec_done_valid && !i_rec_done_err;
            margin_valid_reg <= i_margin_valid;
        end
        done_ctx_reg     <= i_rec_done_ctx;
        margin_ctx_reg   <= i_margin_ctx;
        margin_value_reg <= i_margin_value;
    end

    function automatic clear_hit;
        input [CW-1:0] ctx;
        input [1:0] sel;
        begin
            clear_hit = i_clear_valid && i_clear_ctx == ctx && i_clear_sel == sel;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Points done and worst margin, one context per cycle
    // ------------------------------------------------------------------------
    wire [31:0] points_next = points_reg[done_ctx_reg] + 32'd1;
    wire        margin_lower = $signed(margin_value_reg) < $signed(margin_reg[margin_ctx_reg]);

    always @(posedge clk) begin : p_points
        integer c;
        if (!rst_n) begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                points_reg[c] <= 32'd0;
                margin_reg[c] <= `TNX_MARGIN_MAX;
            end
        end else begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                // An event in the cycle of a clear counts after the clear
                if (clear_hit(c[CW-1:0], SEL_POINTS)) begin
                    points_reg[c] <= 32'd0;
                    if (done_valid_reg && done_ctx_reg == c[CW-1:0]) points_reg[c] <= 32'd1;
                end else if (done_valid_reg && done_ctx_reg == c[CW-1:0]) begin
                    points_reg[c] <= points_next;
                end

                if (clear_hit(c[CW-1:0], SEL_MARGIN)) begin
                    margin_reg[c] <= `TNX_MARGIN_MAX;
                    if (margin_valid_reg && margin_ctx_reg == c[CW-1:0])
                        margin_reg[c] <= margin_value_reg;
                end else if (margin_valid_reg && margin_ctx_reg == c[CW-1:0] && margin_lower) begin
                    margin_reg[c] <= margin_value_reg;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Deferrals and overflows through one shared incrementer
    // ------------------------------------------------------------------------
    // Event e < CONTEXTS counts deferrals of context e, event CONTEXTS + e
    // overflows.
    wire [EVN-1:0] ev_pulse = {i_ovf_inc[CONTEXTS-1:0], i_defer_inc[CONTEXTS-1:0]};

    reg  [EVN-1:0] ev_clear;
    reg  [EVN-1:0] ev_pending;
    reg            pick_found;
    reg  [EVW-1:0] pick;

    always @(*) begin : p_pick
        integer c;
        integer e;
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            ev_clear[c]          = clear_hit(c[CW-1:0], SEL_DEFER);
            ev_clear[CONTEXTS+c] = clear_hit(c[CW-1:0], SEL_OVERFLOW);
        end
        for (e = 0; e < EVN; e = e + 1) begin
            ev_pending[e] = pend_reg[e] != {PEND_W{1'b0}};
        end
        pick_found = 1'b0;
        pick       = {EVW{1'b0}};
        for (e = EVN - 1; e >= 0; e = e - 1) begin
            if (ev_pending[e]) begin
                pick_found = 1'b1;
                pick       = e[EVW-1:0];
            end
        end
    end

    reg            upd_valid_reg;
    reg  [EVW-1:0] upd_sel_reg;
    wire [   31:0] upd_next = event_reg[upd_sel_reg] + 32'd1;

    always @(posedge clk) begin : p_events
        integer e;
        if (!rst_n) begin
            upd_valid_reg <= 1'b0;
            upd_sel_reg   <= {EVW{1'b0}};
            for (e = 0; e < EVN; e = e + 1) begin
                pend_reg[e]  <= {PEND_W{1'b0}};
                event_reg[e] <= 32'd0;
            end
        end else begin
            upd_valid_reg <= pick_found;
            upd_sel_reg   <= pick;

            for (e = 0; e < EVN; e = e + 1) begin
                pend_reg[e] <= pend_reg[e] + {{PEND_W - 1{1'b0}}, ev_pulse[e]}
                               - {{PEND_W - 1{1'b0}}, pick_found && pick == e[EVW-1:0]};

                // A clear removes only what the counter already shows. Events
                // still pending or in the update stage have no cycle at the
                // register port yet, so they count after the clear.
                if (ev_clear[e]) begin
                    event_reg[e] <= {31'd0, upd_valid_reg && upd_sel_reg == e[EVW-1:0]};
                end else if (upd_valid_reg && upd_sel_reg == e[EVW-1:0]) begin
                    event_reg[e] <= upd_next;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    reg pending_full;

    always @(*) begin : p_full
        integer e;
        pending_full = 1'b0;
        for (e = 0; e < EVN; e = e + 1) begin
            if (pend_reg[e] == {PEND_W{1'b1}}) pending_full = 1'b1;
        end
    end

    genvar g;
    generate
        for (g = 0; g < CONTEXTS; g = g + 1) begin : g_out
            assign o_points_done[g*32+:32]  = points_reg[g];
            assign o_deferrals[g*32+:32]    = event_reg[g];
            assign o_overflows[g*32+:32]    = event_reg[CONTEXTS+g];
            assign o_worst_margin[g*MW+:MW] = margin_reg[g];
        end

        for (g = CONTEXTS; g < CN; g = g + 1) begin : g_out_absent
            assign o_points_done[g*32+:32]  = 32'd0;
            assign o_deferrals[g*32+:32]    = 32'd0;
            assign o_overflows[g*32+:32]    = 32'd0;
            assign o_worst_margin[g*MW+:MW] = {MW{1'b0}};
        end
    endgenerate

    assign o_pending_full = pending_full;

endmodule
