// ============================================================================
// tnx_ram_sp.v
// Single-port RAM wrapper, one-cycle read
// ============================================================================

module tnx_ram_sp #(
    parameter DEPTH = 32,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     i_en,
    input  wire                     i_we,
    input  wire [$clog2(DEPTH)-1:0] i_addr,
    input  wire [WIDTH-1:0]         i_wdata,
    output wire [WIDTH-1:0]         o_rdata
);

`ifdef TNX_SYNTH_MACROS
    tnx_ram_macro #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH)
    ) u_macro (
        .clk     (clk),
        .i_en    (i_en),
        .i_we    (i_we),
        .i_addr  (i_addr),
        .i_wdata (i_wdata),
        .o_rdata (o_rdata)
    );
`else
    // Behavioral model
    reg [WIDTH-1:0] mem_reg [0:DEPTH-1];
    reg [WIDTH-1:0] rdata_reg;

    always @(posedge clk) begin
        if (i_en) begin
            if (i_we)
                mem_reg[i_addr] <= i_wdata;
            else
                rdata_reg <= mem_reg[i_addr];
        end
    end

    assign o_rdata = rdata_reg;
`endif

endmodule
