// ============================================================================
// tnx_gate_reset_tb.v
// Netlist reset from unknown state, Icarus testbench
// ============================================================================

`timescale 1ps / 1ps

`include "tnx_defs.vh"

// TNX_GATE_DTF selects the distance-to-fault engine in place of the instance.
// Both have the same register and memory ports, so only the instance's
// converters and sideband, the register map and the data report differ.
module tnx_gate_reset_tb;

    localparam HALF_PERIOD  = 1111;
    localparam RESET_CYCLES = 16;
    localparam IDLE_CYCLES  = 256;
    localparam WAIT_LIMIT   = 64;

`ifdef TNX_GATE_DTF
    localparam CONTROL_N       = 11;
    localparam ADDR_W          = 12;
    localparam ADDR_ID         = 16'h0000;
    localparam ADDR_STATUS     = 16'h0008;
    localparam ADDR_IRQ_ENABLE = 16'h0014;
    localparam ADDR_IN_STRIDE  = 16'h0048;
    localparam ADDR_RESULT     = 16'h00C0;
    localparam BLOCK_ID        = 32'h54444601;
`else
    localparam CONTROL_N       = 13;
    localparam ADDR_W          = 16;
    localparam ADDR_ID         = 16'h0000;
    localparam ADDR_STATUS     = 16'h0008;
    localparam ADDR_LATENCY    = 16'h0010;
    localparam BLOCK_ID        = 32'h544E5801;
`endif

    // ------------------------------------------------------------------------
    // Clock, reset and inputs
    // ------------------------------------------------------------------------
    reg         clk   = 1'b0;
    reg         rst_n = 1'b0;
    integer     cycle = 0;
    integer     seed  = 7;

    reg         s_axil_awvalid = 1'b0;
    reg  [15:0] s_axil_awaddr  = 16'd0;
    reg         s_axil_wvalid  = 1'b0;
    reg  [31:0] s_axil_wdata   = 32'd0;
    reg  [3:0]  s_axil_wstrb   = 4'd0;
    reg         s_axil_bready  = 1'b0;
    reg         s_axil_arvalid = 1'b0;
    reg  [15:0] s_axil_araddr  = 16'd0;
    reg         s_axil_rready  = 1'b0;

    always #HALF_PERIOD clk = ~clk;

    always @(posedge clk) cycle <= cycle + 1;

`ifndef TNX_GATE_DTF
    reg  [`TNX_ADC_BUS_W-1:0] adc_data = {`TNX_ADC_BUS_W{1'b0}};

    // ADC streams never stop, so they carry known random words from the start
    always @(negedge clk) begin : adc_drive
        integer i;
        for (i = 0; i < `TNX_ADC_BUS_W / 32; i = i + 1)
            adc_data[i*32 +: 32] = $random(seed);
    end
`endif

    // ------------------------------------------------------------------------
    // Netlist
    // ------------------------------------------------------------------------
    wire                       s_axil_awready;
    wire                       s_axil_wready;
    wire                       s_axil_bvalid;
    wire [1:0]                 s_axil_bresp;
    wire                       s_axil_arready;
    wire                       s_axil_rvalid;
    wire [31:0]                s_axil_rdata;
    wire [1:0]                 s_axil_rresp;
    wire                       m_axi_awvalid;
    wire [3:0]                 m_axi_awid;
    wire [39:0]                m_axi_awaddr;
    wire [7:0]                 m_axi_awlen;
    wire [2:0]                 m_axi_awsize;
    wire [1:0]                 m_axi_awburst;
    wire [3:0]                 m_axi_awcache;
    wire [2:0]                 m_axi_awprot;
    wire                       m_axi_wvalid;
    wire [127:0]               m_axi_wdata;
    wire [15:0]                m_axi_wstrb;
    wire                       m_axi_wlast;
    wire                       m_axi_bready;
    wire                       m_axi_arvalid;
    wire [3:0]                 m_axi_arid;
    wire [39:0]                m_axi_araddr;
    wire [7:0]                 m_axi_arlen;
    wire [2:0]                 m_axi_arsize;
    wire [1:0]                 m_axi_arburst;
    wire [3:0]                 m_axi_arcache;
    wire [2:0]                 m_axi_arprot;
    wire                       m_axi_rready;
    wire                       irq;

`ifndef TNX_GATE_DTF
    wire [`TNX_DAC_BUS_W-1:0]  m_dac_data;
    wire                       m_tone_active_valid;
    wire [`TNX_TONE_W-1:0]     m_tone_active_word;
    wire [`TNX_GUARD_W-1:0]    m_tone_active_guard;
    wire                       m_tone_claim_valid;
    wire [`TNX_TONE_W-1:0]     m_tone_claim_word;
    wire [`TNX_GUARD_W-1:0]    m_tone_claim_guard;

    // Own sideband outputs return in slot 0, the other slots are empty
    wire [`TNX_INST_N-1:0]              tone_active_valid;
    wire [`TNX_INST_N*`TNX_TONE_W-1:0]  tone_active_word;
    wire [`TNX_INST_N*`TNX_GUARD_W-1:0] tone_active_guard;
    wire [`TNX_INST_N-1:0]              tone_claim_valid;
    wire [`TNX_INST_N*`TNX_TONE_W-1:0]  tone_claim_word;
    wire [`TNX_INST_N*`TNX_GUARD_W-1:0] tone_claim_guard;

    assign tone_active_valid = {{(`TNX_INST_N-1){1'b0}}, m_tone_active_valid};
    assign tone_active_word  = {{((`TNX_INST_N-1)*`TNX_TONE_W){1'b0}}, m_tone_active_word};
    assign tone_active_guard = {{((`TNX_INST_N-1)*`TNX_GUARD_W){1'b0}}, m_tone_active_guard};
    assign tone_claim_valid  = {{(`TNX_INST_N-1){1'b0}}, m_tone_claim_valid};
    assign tone_claim_word   = {{((`TNX_INST_N-1)*`TNX_TONE_W){1'b0}}, m_tone_claim_word};
    assign tone_claim_guard  = {{((`TNX_INST_N-1)*`TNX_GUARD_W){1'b0}}, m_tone_claim_guard};
`endif

`ifdef TNX_GATE_DTF
    tnx_dtf u_top (
`else
    tnx_top u_top (
        .i_instance_id       (2'd0),
        .s_adc_data          (adc_data),
        .s_adc_ovr           ({`TNX_STREAMS{1'b0}}),
        .m_dac_data          (m_dac_data),
        .m_tone_active_valid (m_tone_active_valid),
        .m_tone_active_word  (m_tone_active_word),
        .m_tone_active_guard (m_tone_active_guard),
        .m_tone_claim_valid  (m_tone_claim_valid),
        .m_tone_claim_word   (m_tone_claim_word),
        .m_tone_claim_guard  (m_tone_claim_guard),
        .s_tone_active_valid (tone_active_valid),
        .s_tone_active_word  (tone_active_word),
        .s_tone_active_guard (tone_active_guard),
        .s_tone_claim_valid  (tone_claim_valid),
        .s_tone_claim_word   (tone_claim_word),
        .s_tone_claim_guard  (tone_claim_guard),
`endif
        .clk                 (clk),
        .rst_n               (rst_n),
        .s_axil_awvalid      (s_axil_awvalid),
        .s_axil_awready      (s_axil_awready),
        .s_axil_awaddr       (s_axil_awaddr[ADDR_W-1:0]),
        .s_axil_awprot       (3'd0),
        .s_axil_wvalid       (s_axil_wvalid),
        .s_axil_wready       (s_axil_wready),
        .s_axil_wdata        (s_axil_wdata),
        .s_axil_wstrb        (s_axil_wstrb),
        .s_axil_bvalid       (s_axil_bvalid),
        .s_axil_bready       (s_axil_bready),
        .s_axil_bresp        (s_axil_bresp),
        .s_axil_arvalid      (s_axil_arvalid),
        .s_axil_arready      (s_axil_arready),
        .s_axil_araddr       (s_axil_araddr[ADDR_W-1:0]),
        .s_axil_arprot       (3'd0),
        .s_axil_rvalid       (s_axil_rvalid),
        .s_axil_rready       (s_axil_rready),
        .s_axil_rdata        (s_axil_rdata),
        .s_axil_rresp        (s_axil_rresp),
        .m_axi_awvalid       (m_axi_awvalid),
        .m_axi_awready       (1'b1),
        .m_axi_awid          (m_axi_awid),
        .m_axi_awaddr        (m_axi_awaddr),
        .m_axi_awlen         (m_axi_awlen),
        .m_axi_awsize        (m_axi_awsize),
        .m_axi_awburst       (m_axi_awburst),
        .m_axi_awcache       (m_axi_awcache),
        .m_axi_awprot        (m_axi_awprot),
        .m_axi_wvalid        (m_axi_wvalid),
        .m_axi_wready        (1'b1),
        .m_axi_wdata         (m_axi_wdata),
        .m_axi_wstrb         (m_axi_wstrb),
        .m_axi_wlast         (m_axi_wlast),
        .m_axi_bvalid        (1'b0),
        .m_axi_bready        (m_axi_bready),
        .m_axi_bid           (4'd0),
        .m_axi_bresp         (2'd0),
        .m_axi_arvalid       (m_axi_arvalid),
        .m_axi_arready       (1'b1),
        .m_axi_arid          (m_axi_arid),
        .m_axi_araddr        (m_axi_araddr),
        .m_axi_arlen         (m_axi_arlen),
        .m_axi_arsize        (m_axi_arsize),
        .m_axi_arburst       (m_axi_arburst),
        .m_axi_arcache       (m_axi_arcache),
        .m_axi_arprot        (m_axi_arprot),
        .m_axi_rvalid        (1'b0),
        .m_axi_rready        (m_axi_rready),
        .m_axi_rid           (4'd0),
        .m_axi_rdata         (128'd0),
        .m_axi_rresp         (2'd0),
        .m_axi_rlast         (1'b0),
        .irq                 (irq)
    );

    // ------------------------------------------------------------------------
    // Control outputs
    // ------------------------------------------------------------------------
    wire [CONTROL_N-1:0] control = {
`ifndef TNX_GATE_DTF
        m_tone_active_valid,
        m_tone_claim_valid,
`endif
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_rready,
        irq
    };

    function [8*20-1:0] control_name;
        input integer index;
        begin
            case (index)
                12: control_name = "m_tone_active_valid";
                11: control_name = "m_tone_claim_valid";
                10: control_name = "s_axil_awready";
                9:  control_name = "s_axil_wready";
                8:  control_name = "s_axil_bvalid";
                7:  control_name = "s_axil_arready";
                6:  control_name = "s_axil_rvalid";
                5:  control_name = "m_axi_awvalid";
                4:  control_name = "m_axi_wvalid";
                3:  control_name = "m_axi_bready";
                2:  control_name = "m_axi_arvalid";
                1:  control_name = "m_axi_rready";
                0:  control_name = "irq";
                default: control_name = "none";
            endcase
        end
    endfunction

    // ------------------------------------------------------------------------
    // Unknown output check
    // ------------------------------------------------------------------------
    // Registered outputs of a synchronous reset clear at its first edge, so
    // the check starts at the second edge of the reset. WLAST is judged only
    // with WVALID, as the AXI4 rules allow it to be unknown otherwise.
    // Within the reset every control output must also be low.
    integer errors    = 0;
    reg     checking  = 1'b0;

    always @(negedge clk) begin : check_known
        integer i;
        if (checking) begin
            for (i = 0; i < CONTROL_N; i = i + 1) begin
                if (control[i] !== 1'b0 && control[i] !== 1'b1) begin
                    errors = errors + 1;
                    if (errors <= 20)
                        $display("ERROR cycle %0d: %0s is %b", cycle, control_name(i), control[i]);
                end else if (!rst_n && control[i] !== 1'b0) begin
                    errors = errors + 1;
                    if (errors <= 20)
                        $display("ERROR cycle %0d: %0s is high in reset", cycle, control_name(i));
                end
            end
            if (m_axi_wvalid === 1'b1 && m_axi_wlast !== 1'b0 && m_axi_wlast !== 1'b1) begin
                errors = errors + 1;
                if (errors <= 20)
                    $display("ERROR cycle %0d: m_axi_wlast is %b with m_axi_wvalid", cycle, m_axi_wlast);
            end
        end
    end

    // Data outputs are reported, not judged
    function integer unknown_bits;
        input [255:0] value;
        input integer width;
        integer       i;
        begin
            unknown_bits = 0;
            for (i = 0; i < width; i = i + 1)
                if (value[i] !== 1'b0 && value[i] !== 1'b1)
                    unknown_bits = unknown_bits + 1;
        end
    endfunction

    task report_data;
        input [8*8-1:0] stage;
        begin
`ifdef TNX_GATE_DTF
            $display("%0s: unknown data output bits: awaddr %0d, araddr %0d, request fields %0d, wdata %0d, wstrb %0d, rdata %0d",
                     stage,
                     unknown_bits(m_axi_awaddr, 40),
                     unknown_bits(m_axi_araddr, 40),
                     unknown_bits({m_axi_awid, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                                   m_axi_awcache, m_axi_awprot, m_axi_arid, m_axi_arlen,
                                   m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot}, 48),
                     unknown_bits(m_axi_wdata, 128),
                     unknown_bits(m_axi_wstrb, 16),
                     unknown_bits(s_axil_rdata, 32));
`else
            $display("%0s: unknown data output bits: dac %0d, tone words %0d, awaddr %0d, araddr %0d, wdata %0d, rdata %0d",
                     stage,
                     unknown_bits(m_dac_data, `TNX_DAC_BUS_W),
                     unknown_bits({m_tone_active_word, m_tone_active_guard,
                                   m_tone_claim_word, m_tone_claim_guard}, 4 * 32),
                     unknown_bits(m_axi_awaddr, 40),
                     unknown_bits(m_axi_araddr, 40),
                     unknown_bits(m_axi_wdata, 128),
                     unknown_bits(s_axil_rdata, 32));
`endif
        end
    endtask

    task fail;
        input [8*64-1:0] message;
        begin
            errors = errors + 1;
            $display("ERROR cycle %0d: %0s", cycle, message);
        end
    endtask

    // ------------------------------------------------------------------------
    // Register access
    // ------------------------------------------------------------------------
    // Inputs change at the falling edge and handshakes are judged there, so
    // the zero-delay cells never race the bench.
    task axil_write;
        input [15:0] address;
        input [31:0] data;
        integer      waited;
        reg          aw_fire;
        reg          w_fire;
        begin
            s_axil_awvalid = 1'b1;
            s_axil_awaddr  = address;
            s_axil_wvalid  = 1'b1;
            s_axil_wdata   = data;
            s_axil_wstrb   = 4'hF;
            s_axil_bready  = 1'b1;
            waited         = 0;
            while ((s_axil_awvalid || s_axil_wvalid) && waited < WAIT_LIMIT) begin
                aw_fire = s_axil_awvalid && s_axil_awready === 1'b1;
                w_fire  = s_axil_wvalid && s_axil_wready === 1'b1;
                @(negedge clk);
                if (aw_fire) s_axil_awvalid = 1'b0;
                if (w_fire)  s_axil_wvalid  = 1'b0;
                waited = waited + 1;
            end
            while (s_axil_bvalid !== 1'b1 && waited < WAIT_LIMIT) begin
                @(negedge clk);
                waited = waited + 1;
            end
            if (waited >= WAIT_LIMIT)
                fail("write handshake timed out");
            else if (s_axil_bresp !== 2'd0)
                fail("write response not OKAY");
            @(negedge clk);
            s_axil_bready  = 1'b0;
            s_axil_awvalid = 1'b0;
            s_axil_wvalid  = 1'b0;
        end
    endtask

    task axil_read;
        input [15:0] address;
        input [31:0] expected;
        integer      waited;
        reg          ar_fire;
        begin
            s_axil_arvalid = 1'b1;
            s_axil_araddr  = address;
            s_axil_rready  = 1'b1;
            waited         = 0;
            while (s_axil_arvalid && waited < WAIT_LIMIT) begin
                ar_fire = s_axil_arready === 1'b1;
                @(negedge clk);
                if (ar_fire) s_axil_arvalid = 1'b0;
                waited = waited + 1;
            end
            while (s_axil_rvalid !== 1'b1 && waited < WAIT_LIMIT) begin
                @(negedge clk);
                waited = waited + 1;
            end
            if (waited >= WAIT_LIMIT) begin
                fail("read handshake timed out");
            end else if (s_axil_rresp !== 2'd0 || s_axil_rdata !== expected) begin
                errors = errors + 1;
                $display("ERROR cycle %0d: read %h gave %h resp %b, expected %h OKAY",
                         cycle, address, s_axil_rdata, s_axil_rresp, expected);
            end
            @(negedge clk);
            s_axil_rready  = 1'b0;
            s_axil_arvalid = 1'b0;
        end
    endtask

    // ------------------------------------------------------------------------
    // Sequence
    // ------------------------------------------------------------------------
    initial begin
        @(posedge clk);
        @(negedge clk);
        checking = 1'b1;
        repeat (RESET_CYCLES - 1) @(negedge clk);
        report_data("reset");

        // Access in the first cycle after reset
        rst_n = 1'b1;
        axil_read(ADDR_ID, BLOCK_ID);
`ifdef TNX_GATE_DTF
        axil_read(ADDR_IN_STRIDE, 32'd8);
        axil_write(ADDR_IRQ_ENABLE, 32'd7);
        axil_read(ADDR_IRQ_ENABLE, 32'd7);
        axil_read(ADDR_STATUS, 32'd0);
        axil_read(ADDR_RESULT, 32'd0);
`else
        axil_write(ADDR_LATENCY, 32'd64);
        axil_read(ADDR_LATENCY, 32'd64);
        axil_read(ADDR_STATUS, 32'd0);
`endif

        repeat (IDLE_CYCLES) @(negedge clk);
        report_data("idle");
        $display("cycles %0d, errors %0d", cycle, errors);
        if (errors == 0)
            $display("PASS");
        else
            $display("FAIL %0d unknown control outputs or access errors", errors);
        $finish;
    end

endmodule
