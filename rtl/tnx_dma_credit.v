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
    localparam OFFSET_W    = 4;
    localparam OFFSETS     = 1 << OFFSET_W;
    localparam BLOCK_W     = HW - OFFSET_W;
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
    reg  [CN-1:0] credit_reg;
    reg  [CN-1:0] inflight_any_reg;
    wire [CN-1:0] tail_no_room;

    genvar g;
    genvar v;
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
            wire [        HW-1:0] span_start;
            wire [   BLOCK_W-1:0] span_block;
            wire [   BLOCK_W-1:0] span_block_mask;
            wire [   OFFSETS-1:0] span_hit;
            wire [   OFFSETS-1:0] span_above;
            wire [   OFFSETS-1:0] span_first;
            wire                  head_step;
            reg  [   BLOCK_W-1:0] same_block_reg;
            reg  [   BLOCK_W-1:0] wrap_block_reg;
            reg  [   OFFSETS-1:0] same_hit_reg;
            reg  [   OFFSETS-1:0] wrap_hit_reg;
            wire [   BLOCK_W-1:0] tail_block;
            wire [  OFFSET_W-1:0] tail_offset;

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

            // Tails without room
            // The registered credit still holds the room of the previous tail,
            // and a tail write can take it away. The tails that leave no slot
            // beyond the points in flight run from head + 1 to head + 1 + in
            // flight, modulo the size. With at most 15 in flight and 16 slots
            // or more, that span lies in one block of 16 and the next, so its
            // block numbers and hit vectors are registered and the new tail
            // only selects and compares. The register refuses a tail at or
            // above the size, so the tail needs no mask.
            assign span_start      = (i_ring_head[g*HW+:HW] + 1'b1) & i_ring_mask[g*HW+:HW];
            assign span_block      = span_start[HW-1:OFFSET_W];
            assign span_block_mask = i_ring_mask[g*HW+OFFSET_W+:BLOCK_W];

            for (v = 0; v < OFFSETS; v = v + 1) begin : g_offset
                localparam [OFFSET_W-1:0] OFFSET = v;

                assign span_hit[v] = ({1'b0, OFFSET - span_start[OFFSET_W-1:0]} <= inflight_next);
            end

            assign span_above = {OFFSETS{1'b1}} << span_start[OFFSET_W-1:0];

            // Head step in the compare cycle
            // A response reported now moves the head in the next cycle, in
            // which these vectors are compared with the tail. The new head
            // then sits on the first slot of the span, and a tail written
            // there leaves the ring empty, so that slot is dropped.
            assign head_step  = i_done_valid && (i_done_ctx == CTX);
            assign span_first = span_above & ~(span_above << 1);

            always @(posedge clk) begin
                if (!rst_n) begin
                    same_block_reg <= {BLOCK_W{1'b0}};
                    wrap_block_reg <= {BLOCK_W{1'b0}};
                    same_hit_reg   <= {OFFSETS{1'b0}};
                    wrap_hit_reg   <= {OFFSETS{1'b0}};
                end else begin
                    same_block_reg <= span_block;
                    wrap_block_reg <= (span_block + 1'b1) & span_block_mask;
                    same_hit_reg   <= span_hit & span_above & ~(span_first & {OFFSETS{head_step}});
                    wrap_hit_reg   <= span_hit & ~span_above;
                end
            end

            assign tail_block      = i_ring_tail[g*HW+OFFSET_W+:BLOCK_W];
            assign tail_offset     = i_ring_tail[g*HW+:OFFSET_W];
            assign tail_no_room[g] = ((tail_block == same_block_reg) && same_hit_reg[tail_offset])
                                  || ((tail_block == wrap_block_reg) && wrap_hit_reg[tail_offset]);
        end
    endgenerate

    // A halt lands one cycle before the registered credit sees it. With an
    // unchanged tail the span check agrees with the registered credit.
    assign o_ring_credit  = credit_reg & ~i_ring_halted & ~tail_no_room;
    assign o_ctx_inflight = inflight_any_reg;

endmodule
