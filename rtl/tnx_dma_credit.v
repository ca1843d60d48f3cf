// ============================================================================
// tnx_dma_credit.v
// Ring credits and points in flight per context
// ============================================================================

`include "tnx_defs.vh"

module tnx_dma_credit (
    input wire clk,
    input wire rst_n,

    // Ring state
    input wire [`TNX_CTX_N*`TNX_HEAD_W-1:0] i_ring_tail,
    input wire [`TNX_CTX_N*`TNX_HEAD_W-1:0] i_ring_head,
    input wire [`TNX_CTX_N*`TNX_HEAD_W-1:0] i_ring_mask,
    input wire [            `TNX_CTX_N-1:0] i_ring_reset,
    input wire [            `TNX_CTX_N-1:0] i_ring_halted,

    // Credit events
    input wire                  i_take_valid,
    input wire [`TNX_CTX_W-1:0] i_take_ctx,
    input wire                  i_return_valid,
    input wire [`TNX_CTX_W-1:0] i_return_ctx,
    input wire                  i_discard_valid,
    input wire [`TNX_CTX_W-1:0] i_discard_ctx,
    input wire                  i_done_valid,
    input wire [`TNX_CTX_W-1:0] i_done_ctx,

    output wire [`TNX_CTX_N-1:0] o_ring_credit,
    output wire [`TNX_CTX_N-1:0] o_ctx_inflight
);

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam CN          = `TNX_CTX_N;
    localparam CW          = `TNX_CTX_W;
    localparam HW          = `TNX_HEAD_W;
    localparam INFLIGHT_W  = 5;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Response retirement
    // ------------------------------------------------------------------------
    // The head moves one cycle after the response is reported, so the point
    // leaves the in-flight count one cycle later too. Both then reach the
    // room computation together and the credit never runs ahead.
    reg          done_delay_reg;
    reg [CW-1:0] done_delay_ctx_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            done_delay_reg <= 1'b0;
        end else begin
            done_delay_reg <= i_done_valid;
        end
    end

    always @(posedge clk) begin
        done_delay_ctx_reg <= i_done_ctx;
    end

    // ------------------------------------------------------------------------
    // Per-context count and credit
    // ------------------------------------------------------------------------
    reg [CN-1:0] credit_reg;
    reg [CN-1:0] inflight_any_reg;

    genvar g;
    generate
        for (g = 0; g < CN; g = g + 1) begin : g_ctx
            localparam [CW-1:0] CTX = g;

            reg  [INFLIGHT_W-1:0] inflight_reg;
            wire [INFLIGHT_W-1:0] inflight_next;
            wire                  take_hit;
            wire                  return_hit;
            wire                  discard_hit;
            wire                  done_hit;
            wire [        HW-1:0] room;
            wire [        HW-1:0] inflight_wide;

            // Points in flight
            assign take_hit = i_take_valid && (i_take_ctx == CTX);
            assign return_hit = i_return_valid && (i_return_ctx == CTX);
            assign discard_hit = i_discard_valid && (i_discard_ctx == CTX);
            assign done_hit = done_delay_reg && (done_delay_ctx_reg == CTX);
            assign inflight_next = inflight_reg
                                 + {{(INFLIGHT_W - 1) {1'b0}}, take_hit}
                                 - {{(INFLIGHT_W - 1) {1'b0}}, return_hit}
                                 - {{(INFLIGHT_W - 1) {1'b0}}, discard_hit}
                                 - {{(INFLIGHT_W - 1) {1'b0}}, done_hit};

            always @(posedge clk) begin
                if (!rst_n) begin
                    inflight_reg <= {INFLIGHT_W{1'b0}};
                end else begin
                    inflight_reg <= inflight_next;
                end
            end

            // Free slots are (size - 1) - ((head - tail) mod size), which is
            // (tail - head - 1) mod size, one add per context.
            assign room = (i_ring_tail[g*HW+:HW] + ~i_ring_head[g*HW+:HW]) & i_ring_mask[g*HW+:HW];
            assign inflight_wide = {{(HW - INFLIGHT_W) {1'b0}}, inflight_next};

            always @(posedge clk) begin
                if (!rst_n) begin
                    credit_reg[g]       <= 1'b0;
                    inflight_any_reg[g] <= 1'b0;
                end else begin
                    credit_reg[g]       <= !i_ring_halted[g]
                                        && !i_ring_reset[g]
                                        && (inflight_wide < room);
                    inflight_any_reg[g] <= (inflight_next != {INFLIGHT_W{1'b0}});
                end
            end
        end
    endgenerate

    // A halt lands one cycle before the registered credit sees it
    assign o_ring_credit  = credit_reg & ~i_ring_halted;
    assign o_ctx_inflight = inflight_any_reg;

endmodule
