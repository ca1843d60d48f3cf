// ============================================================================
// tnx_ram_macro.v
// ASAP7 SRAM macro selection for tnx_ram_sp
// ============================================================================

module tnx_ram_macro #(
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

    localparam BITS = DEPTH * WIDTH;

    generate
        if (BITS <= 4096) begin : g_flops
            // Small arrays stay in flops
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
        end else if (DEPTH <= 64 && WIDTH <= 256) begin : g_64x256
            // Read bits above WIDTH are padding of the macro word
            // verilator lint_off UNUSEDSIGNAL
            wire [255:0] rdata;
            // verilator lint_on UNUSEDSIGNAL
            reg  [5:0]   addr;
            reg  [255:0] wdata;

            always @(*) begin
                addr                       = 6'd0;
                addr[$clog2(DEPTH)-1:0]    = i_addr;
                wdata                      = 256'd0;
                wdata[WIDTH-1:0]           = i_wdata;
            end

            fakeram7_64x256 u_ram (
                .clk     (clk),
                .ce_in   (i_en),
                .we_in   (i_we),
                .addr_in (addr),
                .wd_in   (wdata),
                .rd_out  (rdata)
            );

            assign o_rdata = rdata[WIDTH-1:0];
        end else if (DEPTH <= 2048 && WIDTH <= 39) begin : g_2048x39
            // Read bits above WIDTH are padding of the macro word
            // verilator lint_off UNUSEDSIGNAL
            wire [38:0] rdata;
            // verilator lint_on UNUSEDSIGNAL
            reg  [10:0] addr;
            reg  [38:0] wdata;

            always @(*) begin
                addr                    = 11'd0;
                addr[$clog2(DEPTH)-1:0] = i_addr;
                wdata                   = 39'd0;
                wdata[WIDTH-1:0]        = i_wdata;
            end

            fakeram7_2048x39 u_ram (
                .clk     (clk),
                .ce_in   (i_en),
                .we_in   (i_we),
                .addr_in (addr),
                .wd_in   (wdata),
                .rd_out  (rdata)
            );

            assign o_rdata = rdata[WIDTH-1:0];
        end else begin : g_unsupported
            // Elaboration stops here: no macro fits this shape
            tnx_ram_macro_shape_not_supported u_missing ();
        end
    endgenerate

endmodule
