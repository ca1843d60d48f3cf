// ============================================================================
// tnx_ctx_axil.v
// AXI4-Lite slave channel handling
// ============================================================================

module tnx_ctx_axil (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // Write command
    output wire        o_wr_valid,
    output wire [15:0] o_wr_addr,
    output wire [31:0] o_wr_data,
    input  wire        i_wr_done,
    input  wire [ 1:0] i_wr_resp,

    // Read command
    output wire        o_rd_valid,
    output wire [15:0] o_rd_addr,
    input  wire        i_rd_done,
    input  wire [31:0] i_rd_data,
    input  wire [ 1:0] i_rd_resp
);

    // ------------------------------------------------------------------------
    // Write channels
    // ------------------------------------------------------------------------
    reg         aw_held_reg;
    reg         w_held_reg;
    reg         wr_issued_reg;
    reg  [15:0] aw_addr_reg;
    reg  [31:0] w_data_reg;
    reg         bvalid_reg;
    reg  [ 1:0] bresp_reg;

    wire        aw_fire = s_axil_awvalid && s_axil_awready;
    wire        w_fire = s_axil_wvalid && s_axil_wready;
    wire        b_fire = bvalid_reg && s_axil_bready;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_held_reg   <= 1'b0;
            w_held_reg    <= 1'b0;
            wr_issued_reg <= 1'b0;
            bvalid_reg    <= 1'b0;
            bresp_reg     <= 2'b00;
        end else begin
            if (aw_fire) begin
                aw_held_reg <= 1'b1;
                aw_addr_reg <= s_axil_awaddr;
            end
            if (w_fire) begin
                w_held_reg <= 1'b1;
                w_data_reg <= s_axil_wdata;
            end

            if (o_wr_valid) wr_issued_reg <= 1'b1;

            if (i_wr_done) begin
                bvalid_reg <= 1'b1;
                bresp_reg  <= i_wr_resp;
            end

            if (b_fire) begin
                bvalid_reg    <= 1'b0;
                aw_held_reg   <= 1'b0;
                w_held_reg    <= 1'b0;
                wr_issued_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read channels
    // ------------------------------------------------------------------------
    reg         ar_held_reg;
    reg         rd_issued_reg;
    reg  [15:0] ar_addr_reg;
    reg         rvalid_reg;
    reg  [31:0] rdata_reg;
    reg  [ 1:0] rresp_reg;

    wire        ar_fire = s_axil_arvalid && s_axil_arready;
    wire        r_fire = rvalid_reg && s_axil_rready;

    always @(posedge clk) begin
        if (!rst_n) begin
            ar_held_reg   <= 1'b0;
            rd_issued_reg <= 1'b0;
            rvalid_reg    <= 1'b0;
            rdata_reg     <= 32'd0;
            rresp_reg     <= 2'b00;
        end else begin
            if (ar_fire) begin
                ar_held_reg <= 1'b1;
                ar_addr_reg <= s_axil_araddr;
            end

            if (o_rd_valid) rd_issued_reg <= 1'b1;

            if (i_rd_done) begin
                rvalid_reg <= 1'b1;
                rdata_reg  <= i_rd_data;
                rresp_reg  <= i_rd_resp;
            end

            if (r_fire) begin
                rvalid_reg    <= 1'b0;
                ar_held_reg   <= 1'b0;
                rd_issued_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    // Readies and valids are gated by reset so that nothing is accepted or
    // offered before the first clock edge of reset has cleared the state.
    assign s_axil_awready = rst_n && !aw_held_reg;
    assign s_axil_wready  = rst_n && !w_held_reg;
    assign s_axil_bvalid  = rst_n && bvalid_reg;
    assign s_axil_bresp   = bresp_reg;
    assign s_axil_arready = rst_n && !ar_held_reg;
    assign s_axil_rvalid  = rst_n && rvalid_reg;
    assign s_axil_rdata   = rdata_reg;
    assign s_axil_rresp   = rresp_reg;

    assign o_wr_valid     = aw_held_reg && w_held_reg && !wr_issued_reg;
    assign o_wr_addr      = aw_addr_reg;
    assign o_wr_data      = w_data_reg;
    assign o_rd_valid     = ar_held_reg && !rd_issued_reg;
    assign o_rd_addr      = ar_addr_reg;

endmodule
