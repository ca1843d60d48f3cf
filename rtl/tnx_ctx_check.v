// ============================================================================
// tnx_ctx_check.v
// Descriptor checks at submit
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_check (
    input  wire                      clk,
    input  wire [               1:0] i_instance_id,
    // verilator lint_off UNUSEDSIGNAL
    // Phase, interrupt flag and reserved bits are not checked.
    input  wire [             255:0] i_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [   `TNX_RAMP_W-1:0] i_ramp_log2,
    input  wire                      i_queue_full,
    input  wire [`TNX_LIM_LINES-1:0] i_line_valid,
    output wire [    `TNX_ERR_W-1:0] o_code
);

    localparam FW = `TNX_FCW_W;

    // Check order, first failing one gives the code
    localparam CHECK_N = 11;

    // ------------------------------------------------------------------------
    // Fields
    // ------------------------------------------------------------------------
    wire [1:0] kind = i_desc[`TNX_D0_KIND];
    wire [2:0] standard = i_desc[`TNX_D0_STD];
    wire [3:0] mask = i_desc[`TNX_D0_MASK];
    wire list = i_desc[`TNX_D0_LIST];
    wire lim_en = i_desc[`TNX_D0_LIM_EN];
    wire [3:0] line = i_desc[`TNX_D0_LINE];
    wire [`TNX_WEIGHT_W-1:0] weight = i_desc[`TNX_D0_WEIGHT];
    // verilator lint_off UNUSEDSIGNAL
    wire [31:0] word1 = i_desc[63:32];
    // verilator lint_on UNUSEDSIGNAL
    wire [`TNX_POINTS_W-1:0] points = word1[`TNX_D1_POINTS];
    wire [FW-1:0] f_start = {i_desc[3*32+:16], i_desc[2*32+:32]};
    wire [FW-1:0] f_stop = {i_desc[5*32+:16], i_desc[4*32+:32]};
    wire [`TNX_DWELL_W-1:0] dwell = i_desc[6*32+:`TNX_DWELL_W];
    wire [`TNX_SETTLE_W-1:0] settle = i_desc[7*32+:`TNX_SETTLE_W];
    wire [3:0] own_pair = 4'b0001 << i_instance_id;

    // Settle must cover the ramp and never be below 64
    wire [`TNX_SETTLE_W-1:0] ramp_len = {{`TNX_SETTLE_W - 1{1'b0}}, 1'b1} << i_ramp_log2;
    wire [`TNX_SETTLE_W-1:0] settle_min = (ramp_len > `TNX_SETTLE_MIN) ? ramp_len : `TNX_SETTLE_MIN;

    // ------------------------------------------------------------------------
    // Failing checks, registered
    // ------------------------------------------------------------------------
    wire [CHECK_N-1:0] fail;

    assign fail[0] = i_queue_full;
    assign fail[1] = kind != `TNX_KIND_RL && kind != `TNX_KIND_NEXT;
    assign fail[2] = standard > `TNX_STD_THROUGH;
    assign fail[3] = points == {`TNX_POINTS_W{1'b0}};
    assign fail[4] = dwell < `TNX_DWELL_MIN || dwell > `TNX_DWELL_MAX;
    assign fail[5] = settle < settle_min || settle > `TNX_SETTLE_MAX;
    assign fail[6] = weight == {`TNX_WEIGHT_W{1'b0}};
    assign fail[7] = !list && (f_start > `TNX_FCW_MAX || f_stop > `TNX_FCW_MAX);
    assign fail[8] = list && i_desc[2*32+:4] != 4'd0;
    assign fail[9]  = (kind == `TNX_KIND_RL) ? (mask != own_pair) : (mask == 4'd0 || (mask & own_pair) != 4'd0);
    assign fail[10] = lim_en && !i_line_valid[line];

    reg     [   CHECK_N-1:0] fail_reg;
    reg     [`TNX_ERR_W-1:0] code_reg;
    reg     [`TNX_ERR_W-1:0] code_next;

    integer                  k;

    always @(*) begin
        code_next = `TNX_ERR_NONE;
        for (k = CHECK_N - 1; k >= 0; k = k - 1) begin
            if (fail_reg[k]) code_next = k[`TNX_ERR_W-1:0] + 1'b1;
        end
    end

    always @(posedge clk) begin
        fail_reg <= fail;
        code_reg <= code_next;
    end

    assign o_code = code_reg;

endmodule
