// ============================================================================
// tnx_dtf_tb_lite.sv
// Register bus switch with paired accesses and ignored fields
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_dtf_tb_lite
    import tnx_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,

    // Host model
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [2:0]  s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [3:0]  s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [1:0]  s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [2:0]  s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0]  s_axil_rresp,

    // Engine
    output logic        m_axil_awvalid,
    input  logic        m_axil_awready,
    output logic [15:0] m_axil_awaddr,
    output logic [2:0]  m_axil_awprot,
    output logic        m_axil_wvalid,
    input  logic        m_axil_wready,
    output logic [31:0] m_axil_wdata,
    output logic [3:0]  m_axil_wstrb,
    input  logic        m_axil_bvalid,
    output logic        m_axil_bready,
    input  logic [1:0]  m_axil_bresp,
    output logic        m_axil_arvalid,
    input  logic        m_axil_arready,
    output logic [15:0] m_axil_araddr,
    output logic [2:0]  m_axil_arprot,
    input  logic        m_axil_rvalid,
    output logic        m_axil_rready,
    input  logic [31:0] m_axil_rdata,
    input  logic [1:0]  m_axil_rresp
);

    localparam int FIELD_HOST   = -1;
    localparam int FIELD_RANDOM = 16;

    // ------------------------------------------------------------------------
    // Ignored fields
    // ------------------------------------------------------------------------
    // WSTRB, AWPROT and ARPROT come from the host, a fixed value or a value
    // drawn again after every transfer of their channel.
    int         strobe_mode = FIELD_HOST;
    int         prot_mode   = FIELD_HOST;
    rng_t       field_rng;
    logic [3:0] strobe_value = 4'hF;
    logic [2:0] awprot_value = 3'd0;
    logic [2:0] arprot_value = 3'd0;

    function automatic void seed_fields(longint unsigned seed);
        field_rng = rng_seed(seed, 40);
    endfunction

    function automatic void set_strobe(int mode);
        strobe_mode = mode;
        if (mode != FIELD_RANDOM && mode != FIELD_HOST) strobe_value = 4'(mode);
        if (mode == FIELD_RANDOM) strobe_value = 4'(rng_range(field_rng, 0, 15));
    endfunction

    function automatic void set_prot(int mode);
        prot_mode = mode;
        if (mode != FIELD_RANDOM && mode != FIELD_HOST) begin
            awprot_value = 3'(mode);
            arprot_value = 3'(mode);
        end
        if (mode == FIELD_RANDOM) begin
            awprot_value = 3'(rng_range(field_rng, 0, 7));
            arprot_value = 3'(rng_range(field_rng, 0, 7));
        end
    endfunction

    always @(posedge clk) begin
        if (strobe_mode == FIELD_RANDOM && m_axil_wvalid && m_axil_wready)
            strobe_value <= 4'(rng_range(field_rng, 0, 15));
        if (prot_mode == FIELD_RANDOM && m_axil_awvalid && m_axil_awready)
            awprot_value <= 3'(rng_range(field_rng, 0, 7));
        if (prot_mode == FIELD_RANDOM && m_axil_arvalid && m_axil_arready)
            arprot_value <= 3'(rng_range(field_rng, 0, 7));
    end

    // ------------------------------------------------------------------------
    // Switch
    // ------------------------------------------------------------------------
    bit          own = 1'b0;
    logic        pair_awvalid = 1'b0;
    logic [15:0] pair_awaddr  = '0;
    logic        pair_wvalid  = 1'b0;
    logic [31:0] pair_wdata   = '0;
    logic        pair_bready  = 1'b0;
    logic        pair_arvalid = 1'b0;
    logic [15:0] pair_araddr  = '0;
    logic        pair_rready  = 1'b0;

    always_comb begin
        m_axil_awvalid = own ? pair_awvalid : s_axil_awvalid;
        m_axil_awaddr  = own ? pair_awaddr : s_axil_awaddr;
        m_axil_wvalid  = own ? pair_wvalid : s_axil_wvalid;
        m_axil_wdata   = own ? pair_wdata : s_axil_wdata;
        m_axil_bready  = own ? pair_bready : s_axil_bready;
        m_axil_arvalid = own ? pair_arvalid : s_axil_arvalid;
        m_axil_araddr  = own ? pair_araddr : s_axil_araddr;
        m_axil_rready  = own ? pair_rready : s_axil_rready;

        m_axil_wstrb  = (strobe_mode == FIELD_HOST) ? (own ? 4'hF : s_axil_wstrb) : strobe_value;
        m_axil_awprot = (prot_mode == FIELD_HOST) ? (own ? 3'd0 : s_axil_awprot) : awprot_value;
        m_axil_arprot = (prot_mode == FIELD_HOST) ? (own ? 3'd0 : s_axil_arprot) : arprot_value;

        s_axil_awready = !own && m_axil_awready;
        s_axil_wready  = !own && m_axil_wready;
        s_axil_bvalid  = !own && m_axil_bvalid;
        s_axil_bresp   = m_axil_bresp;
        s_axil_arready = !own && m_axil_arready;
        s_axil_rvalid  = !own && m_axil_rvalid;
        s_axil_rdata   = m_axil_rdata;
        s_axil_rresp   = m_axil_rresp;
    end

    // ------------------------------------------------------------------------
    // Paired access
    // ------------------------------------------------------------------------
    // A write and a read presented together, the read LEAD cycles after the
    // write's AW and W (before them when negative). Entered and left just
    // after a rising edge, while the host model is idle. The switch is taken
    // with a nonblocking write, because the engine and the trace sample the
    // host's last handshake at that edge, and handed back one idle cycle
    // after the last response. The accept cycles are those of the trace: the
    // later of AW and W, and AR.
    task automatic pair(input bit [15:0] write_address, input bit [31:0] write_data,
                        input bit [15:0] read_address, input int lead,
                        output bit [1:0] write_resp, output bit [31:0] read_data,
                        output bit [1:0] read_resp, output longint unsigned write_accept,
                        output longint unsigned read_accept);
        int              write_start;
        int              read_start;
        int              waited;
        bit              aw_done;
        bit              w_done;
        bit              b_done;
        bit              ar_done;
        bit              r_done;
        longint unsigned aw_cycle;
        longint unsigned w_cycle;

        write_start = (lead < 0) ? -lead : 0;
        read_start  = (lead > 0) ? lead : 0;
        aw_done     = 1'b0;
        w_done      = 1'b0;
        b_done      = 1'b0;
        ar_done     = 1'b0;
        r_done      = 1'b0;
        waited      = 0;
        own <= 1'b1;
        while (!(b_done && r_done)) begin
            if (waited == write_start) begin
                pair_awvalid <= 1'b1;
                pair_awaddr  <= write_address;
                pair_wvalid  <= 1'b1;
                pair_wdata   <= write_data;
            end
            if (waited == read_start) begin
                pair_arvalid <= 1'b1;
                pair_araddr  <= read_address;
            end
            pair_bready <= aw_done && w_done && !b_done;
            pair_rready <= ar_done && !r_done;

            @(posedge clk);
            waited++;

            if (pair_bready && m_axil_bvalid) begin
                write_resp = m_axil_bresp;
                b_done     = 1'b1;
            end
            if (pair_rready && m_axil_rvalid) begin
                read_data = m_axil_rdata;
                read_resp = m_axil_rresp;
                r_done    = 1'b1;
            end
            if (pair_awvalid && m_axil_awready) begin
                aw_done  = 1'b1;
                aw_cycle = cycle;
                pair_awvalid <= 1'b0;
            end
            if (pair_wvalid && m_axil_wready) begin
                w_done  = 1'b1;
                w_cycle = cycle;
                pair_wvalid <= 1'b0;
            end
            if (pair_arvalid && m_axil_arready) begin
                ar_done     = 1'b1;
                read_accept = cycle;
                pair_arvalid <= 1'b0;
            end
        end
        write_accept = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
        pair_bready <= 1'b0;
        pair_rready <= 1'b0;
        @(posedge clk);
        own = 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Access cut by a reset
    // ------------------------------------------------------------------------
    // AW, W and AR as the mode asks, with the responses never taken. The
    // command layer starts the reset at the first accept and hands the port
    // back after it.
    task automatic start_cut(input bit with_aw, input bit with_w, input bit with_ar,
                             input bit [15:0] address, input bit [31:0] data);
        own <= 1'b1;
        pair_awvalid <= with_aw;
        pair_awaddr  <= address;
        pair_wvalid  <= with_w;
        pair_wdata   <= data;
        pair_arvalid <= with_ar;
        pair_araddr  <= address;
        pair_bready  <= 1'b0;
        pair_rready  <= 1'b0;
    endtask

    function automatic string cut_accepts();
        string text;
        text = "";
        if (pair_awvalid && m_axil_awready) text = {text, " AW"};
        if (pair_wvalid && m_axil_wready) text = {text, " W"};
        if (pair_arvalid && m_axil_arready) text = {text, " AR"};
        return text;
    endfunction

    task automatic stop_cut();
        pair_awvalid <= 1'b0;
        pair_wvalid  <= 1'b0;
        pair_arvalid <= 1'b0;
    endtask

    // Called while both sides are idle, in the first cycle after the reset
    function automatic void release_port();
        own = 1'b0;
    endfunction

endmodule
