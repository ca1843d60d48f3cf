// ============================================================================
// tnx_ctx_list.v
// Frequency list prefetch and per-context entry buffers
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_list #(
    parameter AXI_ADDR_W = 40,
    parameter CONTEXTS   = `TNX_CTX_N
) (
    input wire clk,
    input wire rst_n,

    // Sweep start and end
    input wire                  i_load_valid,
    input wire [`TNX_CTX_W-1:0] i_load_ctx,
    // verilator lint_off UNUSEDSIGNAL
    // Only the list flag, point count and list address are used here.
    input wire [         255:0] i_load_desc,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`TNX_CTX_N-1:0] i_flush,

    // Entry buffers
    input  wire [           `TNX_CTX_N-1:0] i_pop,
    output wire [         `TNX_CTX_N*3-1:0] o_count,
    output wire [`TNX_CTX_N*`TNX_FCW_W-1:0] o_entry,
    output wire [         `TNX_CTX_N*2-1:0] o_code,

    // Read requests and responses
    output wire                  m_list_req_valid,
    input  wire                  m_list_req_ready,
    output wire [`TNX_CTX_W-1:0] m_list_req_ctx,
    output wire [AXI_ADDR_W-1:0] m_list_req_addr,
    input  wire                  s_list_rsp_valid,
    input  wire [`TNX_CTX_W-1:0] s_list_rsp_ctx,
    input  wire [         127:0] s_list_rsp_data,
    input  wire                  s_list_rsp_err
);

    localparam CN = `TNX_CTX_N;
    localparam CW = `TNX_CTX_W;
    localparam FW = `TNX_FCW_W;
    localparam PW = `TNX_POINTS_W;
    localparam BEAT_W = AXI_ADDR_W - 4;
    localparam DEPTH = 4;

    // Entry codes
    localparam [1:0] ENTRY_OK = 2'd0;
    localparam [1:0] ENTRY_HIGH = 2'd1;
    localparam [1:0] ENTRY_READ = 2'd2;

    // ------------------------------------------------------------------------
    // Per-context prefetch state
    // ------------------------------------------------------------------------
    reg  [BEAT_W-1:0] beat_reg         [      0:CONTEXTS-1];
    reg  [    PW-1:0] left_reg         [      0:CONTEXTS-1];
    reg  [       1:0] live_reg         [      0:CONTEXTS-1];
    reg  [       1:0] drop_reg         [      0:CONTEXTS-1];
    reg               single_reg       [      0:CONTEXTS-1];

    reg  [    FW-1:0] entry_reg        [0:CONTEXTS*DEPTH-1];
    reg  [       1:0] code_reg         [0:CONTEXTS*DEPTH-1];
    reg  [       1:0] wr_ptr_reg       [      0:CONTEXTS-1];
    reg  [       1:0] rd_ptr_reg       [      0:CONTEXTS-1];
    reg  [       2:0] count_reg        [      0:CONTEXTS-1];


    // verilator lint_off UNUSEDSIGNAL
    wire [      31:0] load_word1 = i_load_desc[63:32];
    // verilator lint_on UNUSEDSIGNAL

    // ------------------------------------------------------------------------
    // Request selection
    // ------------------------------------------------------------------------
    reg               req_valid_reg;
    reg  [    CW-1:0] req_ctx_reg;
    reg  [BEAT_W-1:0] req_beat_reg;
    reg  [    PW-1:0] req_left_reg;
    reg               req_stale_reg;
    reg  [    CW-1:0] req_rr_reg;

    wire              req_fire = req_valid_reg && m_list_req_ready;
    wire              req_drop = req_stale_reg || i_flush[req_ctx_reg];
    wire              req_single = req_left_reg == {{PW - 1{1'b0}}, 1'b1};

    reg  [    CN-1:0] req_want;
    reg               pick_found;
    reg  [    CW-1:0] pick_ctx;
    reg  [    CW-1:0] probe;

    // Room for a whole beat, counting beats still on their way
    always @(*) begin : p_req_want
        integer c;
        req_want = {CN{1'b0}};
        for (c = 0; c < CONTEXTS; c = c + 1) begin
            req_want[c] = left_reg[c] != {PW{1'b0}}
                && ({1'b0, count_reg[c]} + {1'b0, live_reg[c], 1'b0}) <= 4'd2
                && ({1'b0, live_reg[c]} + {1'b0, drop_reg[c]}) < 3'd2
                && !(req_valid_reg && req_ctx_reg == c[CW-1:0])
                && !i_flush[c];
        end
    end

    always @(*) begin : p_pick
        integer c;
        pick_found = 1'b0;
        pick_ctx   = {CW{1'b0}};
        for (c = CN - 1; c >= 0; c = c - 1) begin
            probe = req_rr_reg + c[CW-1:0];
            if (req_want[probe]) begin
                pick_found = 1'b1;
                pick_ctx   = probe;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            req_valid_reg <= 1'b0;
            req_stale_reg <= 1'b0;
            req_rr_reg    <= {CW{1'b0}};
        end else begin
            if (!req_valid_reg || req_fire) begin
                req_valid_reg <= pick_found;
                req_stale_reg <= 1'b0;
                if (pick_found) begin
                    req_ctx_reg  <= pick_ctx;
                    req_beat_reg <= beat_reg[pick_ctx];
                    req_left_reg <= left_reg[pick_ctx];
                    req_rr_reg   <= pick_ctx + 1'b1;
                end
            end else if (i_flush[req_ctx_reg]) begin
                req_stale_reg <= 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Response input register and entry check
    // ------------------------------------------------------------------------
    reg          rsp_valid_reg;
    reg [CW-1:0] rsp_ctx_reg;
    // verilator lint_off UNUSEDSIGNAL
    // Entry bits [63:48] are ignored.
    reg [ 127:0] rsp_data_reg;
    // verilator lint_on UNUSEDSIGNAL
    reg          rsp_err_reg;

    always @(posedge clk) begin
        if (!rst_n) rsp_valid_reg <= 1'b0;
        else rsp_valid_reg <= s_list_rsp_valid;
        rsp_ctx_reg  <= s_list_rsp_ctx;
        rsp_data_reg <= s_list_rsp_data;
        rsp_err_reg  <= s_list_rsp_err;
    end

    wire [FW-1:0] rsp_entry0 = rsp_data_reg[FW-1:0];
    wire [FW-1:0] rsp_entry1 = rsp_data_reg[64+:FW];
    wire [1:0]    rsp_code0 = rsp_err_reg ? ENTRY_READ : (rsp_entry0 > `TNX_FCW_MAX) ? ENTRY_HIGH : ENTRY_OK;
    wire [1:0]    rsp_code1 = rsp_err_reg ? ENTRY_READ : (rsp_entry1 > `TNX_FCW_MAX) ? ENTRY_HIGH : ENTRY_OK;
    wire rsp_to_drop = drop_reg[rsp_ctx_reg] != 2'd0;
    wire rsp_one = single_reg[rsp_ctx_reg] && live_reg[rsp_ctx_reg] == 2'd1;

    // ------------------------------------------------------------------------
    // Context update
    // ------------------------------------------------------------------------
    wire [CONTEXTS-1:0] hit_rsp;
    wire [CONTEXTS-1:0] hit_req;
    wire [CONTEXTS-1:0] push_live;
    wire [1:0] push_n = rsp_one ? 2'd1 : 2'd2;
    wire [1:0] slot = wr_ptr_reg[rsp_ctx_reg];

    genvar g;
    generate
        for (g = 0; g < CONTEXTS; g = g + 1) begin : g_hit
            assign hit_rsp[g]   = rsp_valid_reg && rsp_ctx_reg == g[CW-1:0];
            assign hit_req[g]   = req_fire && req_ctx_reg == g[CW-1:0];
            assign push_live[g] = hit_rsp[g] && !rsp_to_drop;
        end
    endgenerate

    always @(posedge clk) begin : p_context
        integer c;
        if (!rst_n) begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                left_reg[c]   <= {PW{1'b0}};
                live_reg[c]   <= 2'd0;
                drop_reg[c]   <= 2'd0;
                single_reg[c] <= 1'b0;
                wr_ptr_reg[c] <= 2'd0;
                rd_ptr_reg[c] <= 2'd0;
                count_reg[c]  <= 3'd0;
            end
        end else begin
            for (c = 0; c < CONTEXTS; c = c + 1) begin
                if (i_flush[c]) begin
                    // Beats still on their way are dropped when they arrive
                    drop_reg[c]   <= drop_reg[c] - {1'b0, hit_rsp[c] && rsp_to_drop}
                                     + live_reg[c] - {1'b0, push_live[c]}
                                     + {1'b0, hit_req[c]};
                    live_reg[c] <= 2'd0;
                    left_reg[c] <= {PW{1'b0}};
                    single_reg[c] <= 1'b0;
                    wr_ptr_reg[c] <= 2'd0;
                    rd_ptr_reg[c] <= 2'd0;
                    count_reg[c] <= 3'd0;
                end else begin
                    drop_reg[c] <= drop_reg[c] - {1'b0, hit_rsp[c] && rsp_to_drop}
                                   + {1'b0, hit_req[c] && req_drop};
                    live_reg[c] <= live_reg[c] - {1'b0, push_live[c]} + {1'b0, hit_req[c] && !req_drop};

                    if (i_load_valid && i_load_ctx == c[CW-1:0] && i_load_desc[`TNX_D0_LIST]) begin
                        beat_reg[c] <= {i_load_desc[3*32+:AXI_ADDR_W-32], i_load_desc[2*32+4+:28]};
                        left_reg[c] <= load_word1[`TNX_D1_POINTS];
                        single_reg[c] <= 1'b0;
                    end else if (hit_req[c] && !req_drop) begin
                        beat_reg[c] <= req_beat_reg + 1'b1;
                        left_reg[c]   <= req_single ? {PW{1'b0}} : req_left_reg - {{PW - 2{1'b0}}, 2'd2};
                        single_reg[c] <= req_single;
                    end

                    if (push_live[c]) begin
                        wr_ptr_reg[c] <= wr_ptr_reg[c] + push_n;
                        if (rsp_one) single_reg[c] <= 1'b0;
                    end
                    if (i_pop[c]) rd_ptr_reg[c] <= rd_ptr_reg[c] + 2'd1;
                    count_reg[c] <= count_reg[c] + (push_live[c] ? {1'b0, push_n} : 3'd0)
                                    - {2'b00, i_pop[c]};
                end
            end
        end
    end

    // Entry storage, data only
    always @(posedge clk) begin
        if (rsp_valid_reg && !rsp_to_drop && !i_flush[rsp_ctx_reg]) begin
            entry_reg[{rsp_ctx_reg, slot}] <= rsp_entry0;
            code_reg[{rsp_ctx_reg, slot}]  <= rsp_code0;
            if (!rsp_one) begin
                entry_reg[{rsp_ctx_reg, slot+2'd1}] <= rsp_entry1;
                code_reg[{rsp_ctx_reg, slot+2'd1}]  <= rsp_code1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    generate
        for (g = 0; g < CONTEXTS; g = g + 1) begin : g_out
            assign o_count[g*3+:3]   = count_reg[g];
            assign o_entry[g*FW+:FW] = entry_reg[g*DEPTH+rd_ptr_reg[g]];
            assign o_code[g*2+:2]    = code_reg[g*DEPTH+rd_ptr_reg[g]];
        end

        for (g = CONTEXTS; g < CN; g = g + 1) begin : g_out_absent
            assign o_count[g*3+:3]   = 3'd0;
            assign o_entry[g*FW+:FW] = {FW{1'b0}};
            assign o_code[g*2+:2]    = 2'd0;
        end
    endgenerate

    assign m_list_req_valid = req_valid_reg;
    assign m_list_req_ctx   = req_ctx_reg;
    assign m_list_req_addr  = {req_beat_reg, 4'b0000};

endmodule
