// ============================================================================
// tnx_dma_split.v
// Load request split into 4 KB-safe bursts
// ============================================================================

module tnx_dma_split #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // Load request
    input  wire                  s_req_valid,
    output wire                  s_req_ready,
    // Loads start on a beat boundary, so the byte offset is ignored
    // verilator lint_off UNUSEDSIGNAL
    input  wire [AXI_ADDR_W-1:0] s_req_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [          15:0] s_req_beats,

    // Bursts to the read address arbiter
    output wire                  m_burst_valid,
    input  wire                  m_burst_ready,
    output wire [AXI_ADDR_W-1:0] m_burst_addr,
    output wire [           7:0] m_burst_len,

    // Returned beats of this client
    input  wire i_beat_fire,
    input  wire i_beat_rlast,
    output wire o_beat_last
);

    // ------------------------------------------------------------------------
    // Sizes and states
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam BEATS_W         = 16;
    localparam LEN_W           = 5;
    localparam BEAT_SHIFT      = 4;
    localparam PAGE_SHIFT      = 12;
    localparam PAGE_W          = AXI_ADDR_W - PAGE_SHIFT;
    localparam INPAGE_W        = PAGE_SHIFT - BEAT_SHIFT;
    localparam MAX_LEN         = 16;
    localparam MAX_OUTSTANDING = 4;
    localparam OUTSTANDING_W   = 3;

    localparam [1:0] SPLIT_IDLE  = 2'd0;
    localparam [1:0] SPLIT_SIZE  = 2'd1;
    localparam [1:0] SPLIT_ISSUE = 2'd2;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Out of reset
    // ------------------------------------------------------------------------
    reg active_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= 1'b0;
        end else begin
            active_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Split state
    // ------------------------------------------------------------------------
    reg  [              1:0] state_reg;
    reg  [       PAGE_W-1:0] page_reg;
    reg  [     INPAGE_W-1:0] beat_pos_reg;
    reg  [      BEATS_W-1:0] remain_reg;
    reg  [        LEN_W-1:0] len_reg;
    reg                      burst_valid_reg;
    reg  [   AXI_ADDR_W-1:0] burst_addr_reg;
    reg  [              7:0] burst_len_reg;
    reg  [OUTSTANDING_W-1:0] outstanding_reg;
    reg  [      BEATS_W-1:0] expect_reg;

    wire                     req_fire;
    wire                     burst_fire;
    wire                     burst_load;
    wire                     burst_done;
    wire [        LEN_W-1:0] page_room;
    wire                     remain_short;
    wire [       INPAGE_W:0] next_pos;

    assign s_req_ready = active_reg && (state_reg == SPLIT_IDLE) && (expect_reg == {BEATS_W{1'b0}});
    assign req_fire = s_req_valid && s_req_ready;
    assign burst_fire = burst_valid_reg && m_burst_ready;
    assign burst_load  = (state_reg == SPLIT_ISSUE) && !burst_valid_reg
                       && (outstanding_reg != MAX_OUTSTANDING[OUTSTANDING_W-1:0]);
    assign burst_done = i_beat_fire && i_beat_rlast;

    // Only the last 256 bytes of a page limit a burst below 16 beats
    assign page_room    = (&beat_pos_reg[INPAGE_W-1:INPAGE_W-4])
                        ? (MAX_LEN[LEN_W-1:0] - {1'b0, beat_pos_reg[3:0]})
                        : MAX_LEN[LEN_W-1:0];
    assign remain_short = (remain_reg[BEATS_W-1:LEN_W] == {(BEATS_W - LEN_W) {1'b0}})
                        && (remain_reg[LEN_W-1:0] < page_room);
    assign next_pos = {1'b0, beat_pos_reg} + {{(INPAGE_W + 1 - LEN_W) {1'b0}}, len_reg};

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= SPLIT_IDLE;
        end else begin
            case (state_reg)
                SPLIT_IDLE: begin
                    if (req_fire && (s_req_beats != {BEATS_W{1'b0}})) begin
                        state_reg <= SPLIT_SIZE;
                    end
                end

                SPLIT_SIZE: begin
                    state_reg <= SPLIT_ISSUE;
                end

                default: begin
                    if (burst_load) begin
                        if (remain_reg == {{(BEATS_W - LEN_W) {1'b0}}, len_reg}) begin
                            state_reg <= SPLIT_IDLE;
                        end else begin
                            state_reg <= SPLIT_SIZE;
                        end
                    end
                end
            endcase
        end
    end

    // Burst size, then address and remainder update
    always @(posedge clk) begin
        if (req_fire) begin
            page_reg     <= s_req_addr[AXI_ADDR_W-1:PAGE_SHIFT];
            beat_pos_reg <= s_req_addr[PAGE_SHIFT-1:BEAT_SHIFT];
            remain_reg   <= s_req_beats;
        end else if (state_reg == SPLIT_SIZE) begin
            len_reg <= remain_short ? remain_reg[LEN_W-1:0] : page_room;
        end else if (burst_load) begin
            beat_pos_reg <= next_pos[INPAGE_W-1:0];
            page_reg     <= page_reg + {{(PAGE_W - 1) {1'b0}}, next_pos[INPAGE_W]};
            remain_reg   <= remain_reg - {{(BEATS_W - LEN_W) {1'b0}}, len_reg};
        end
    end

    // ------------------------------------------------------------------------
    // Burst register
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            burst_valid_reg <= 1'b0;
        end else if (burst_load) begin
            burst_valid_reg <= 1'b1;
        end else if (burst_fire) begin
            burst_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (burst_load) begin
            burst_addr_reg <= {page_reg, beat_pos_reg, {BEAT_SHIFT{1'b0}}};
            burst_len_reg  <= {{(8 - LEN_W) {1'b0}}, len_reg - 1'b1};
        end
    end

    assign m_burst_valid = burst_valid_reg;
    assign m_burst_addr  = burst_addr_reg;
    assign m_burst_len   = burst_len_reg;

    // ------------------------------------------------------------------------
    // Bursts and beats outstanding
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            outstanding_reg <= {OUTSTANDING_W{1'b0}};
        end else if (burst_load && !burst_done) begin
            outstanding_reg <= outstanding_reg + 1'b1;
        end else if (burst_done && !burst_load) begin
            outstanding_reg <= outstanding_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            expect_reg <= {BEATS_W{1'b0}};
        end else if (req_fire) begin
            expect_reg <= s_req_beats;
        end else if (i_beat_fire) begin
            expect_reg <= expect_reg - 1'b1;
        end
    end

    assign o_beat_last = (expect_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});

endmodule
