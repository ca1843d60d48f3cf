// ============================================================================
// tnx_fifo.v
// Synchronous valid/ready FIFO in flops
// ============================================================================

module tnx_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,

    input  wire                     s_valid,
    output wire                     s_ready,
    input  wire [WIDTH-1:0]         s_data,

    output wire                     m_valid,
    input  wire                     m_ready,
    output wire [WIDTH-1:0]         m_data,

    output wire [$clog2(DEPTH+1)-1:0] o_count
);

    localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam CNT_W = $clog2(DEPTH + 1);

    reg [WIDTH-1:0] mem_reg [0:DEPTH-1];
    reg [PTR_W-1:0] wr_ptr_reg;
    reg [PTR_W-1:0] rd_ptr_reg;
    reg [CNT_W-1:0] count_reg;

    wire push = s_valid && s_ready;
    wire pop  = m_valid && m_ready;

    assign s_ready = (count_reg != DEPTH[CNT_W-1:0]);
    assign m_valid = (count_reg != {CNT_W{1'b0}});
    assign m_data  = mem_reg[rd_ptr_reg];
    assign o_count = count_reg;

    // Pointers
    function [PTR_W-1:0] ptr_inc;
        input [PTR_W-1:0] ptr;
        begin
            if (ptr == DEPTH[PTR_W-1:0] - 1'b1)
                ptr_inc = {PTR_W{1'b0}};
            else
                ptr_inc = ptr + 1'b1;
        end
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg <= {PTR_W{1'b0}};
            rd_ptr_reg <= {PTR_W{1'b0}};
            count_reg  <= {CNT_W{1'b0}};
        end else begin
            if (push)
                wr_ptr_reg <= ptr_inc(wr_ptr_reg);
            if (pop)
                rd_ptr_reg <= ptr_inc(rd_ptr_reg);
            if (push && !pop)
                count_reg <= count_reg + 1'b1;
            else if (pop && !push)
                count_reg <= count_reg - 1'b1;
        end
    end

    // Storage, data only
    always @(posedge clk) begin
        if (push)
            mem_reg[wr_ptr_reg] <= s_data;
    end

endmodule
