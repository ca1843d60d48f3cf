// ============================================================================
// tnx_gate_shell.v
// Parameter shell around the synthesized instance
// ============================================================================

`include "tnx_defs.vh"

// The netlist's own top is renamed tnx_gate_netlist when it is copied into
// the build, and this module takes the name tnx_top, so the testbench can
// keep its parameter overrides. The netlist was synthesized with the default
// parameters, and any other value stops elaboration.
module tnx_top #(
    parameter AXI_ADDR_W = 40,
    parameter SB_LAT     = 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [1:0]                   i_instance_id,

    // AXI4-Lite slave
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [15:0]                  s_axil_awaddr,
    input  wire [2:0]                   s_axil_awprot,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    input  wire [31:0]                  s_axil_wdata,
    input  wire [3:0]                   s_axil_wstrb,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    output wire [1:0]                   s_axil_bresp,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    input  wire [15:0]                  s_axil_araddr,
    input  wire [2:0]                   s_axil_arprot,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    output wire [31:0]                  s_axil_rdata,
    output wire [1:0]                   s_axil_rresp,

    // AXI4 master
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [3:0]                   m_axi_awid,
    output wire [AXI_ADDR_W-1:0]        m_axi_awaddr,
    output wire [7:0]                   m_axi_awlen,
    output wire [2:0]                   m_axi_awsize,
    output wire [1:0]                   m_axi_awburst,
    output wire [3:0]                   m_axi_awcache,
    output wire [2:0]                   m_axi_awprot,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    output wire [127:0]                 m_axi_wdata,
    output wire [15:0]                  m_axi_wstrb,
    output wire                         m_axi_wlast,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    input  wire [3:0]                   m_axi_bid,
    input  wire [1:0]                   m_axi_bresp,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    output wire [3:0]                   m_axi_arid,
    output wire [AXI_ADDR_W-1:0]        m_axi_araddr,
    output wire [7:0]                   m_axi_arlen,
    output wire [2:0]                   m_axi_arsize,
    output wire [1:0]                   m_axi_arburst,
    output wire [3:0]                   m_axi_arcache,
    output wire [2:0]                   m_axi_arprot,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,
    input  wire [3:0]                   m_axi_rid,
    input  wire [127:0]                 m_axi_rdata,
    input  wire [1:0]                   m_axi_rresp,
    input  wire                         m_axi_rlast,

    // Converters
    input  wire [`TNX_ADC_BUS_W-1:0]    s_adc_data,
    input  wire [`TNX_STREAMS-1:0]      s_adc_ovr,
    output wire [`TNX_DAC_BUS_W-1:0]    m_dac_data,

    // Sideband, own outputs
    output wire                         m_tone_active_valid,
    output wire [`TNX_TONE_W-1:0]       m_tone_active_word,
    output wire [`TNX_GUARD_W-1:0]      m_tone_active_guard,
    output wire                         m_tone_claim_valid,
    output wire [`TNX_TONE_W-1:0]       m_tone_claim_word,
    output wire [`TNX_GUARD_W-1:0]      m_tone_claim_guard,

    // Sideband, all four instances by index
    input  wire [`TNX_INST_N-1:0]                s_tone_active_valid,
    input  wire [`TNX_INST_N*`TNX_TONE_W-1:0]    s_tone_active_word,
    input  wire [`TNX_INST_N*`TNX_GUARD_W-1:0]   s_tone_active_guard,
    input  wire [`TNX_INST_N-1:0]                s_tone_claim_valid,
    input  wire [`TNX_INST_N*`TNX_TONE_W-1:0]    s_tone_claim_word,
    input  wire [`TNX_INST_N*`TNX_GUARD_W-1:0]   s_tone_claim_guard,

    output wire                         irq
);

    generate
        if (AXI_ADDR_W != 40 || SB_LAT != 2) begin : g_mismatch
            tnx_gate_parameters_differ_from_netlist u_missing ();
        end
    endgenerate

    tnx_gate_netlist u_netlist (
        .clk                 (clk),
        .rst_n               (rst_n),
        .i_instance_id       (i_instance_id),
        .s_axil_awvalid      (s_axil_awvalid),
        .s_axil_awready      (s_axil_awready),
        .s_axil_awaddr       (s_axil_awaddr),
        .s_axil_awprot       (s_axil_awprot),
        .s_axil_wvalid       (s_axil_wvalid),
        .s_axil_wready       (s_axil_wready),
        .s_axil_wdata        (s_axil_wdata),
        .s_axil_wstrb        (s_axil_wstrb),
        .s_axil_bvalid       (s_axil_bvalid),
        .s_axil_bready       (s_axil_bready),
        .s_axil_bresp        (s_axil_bresp),
        .s_axil_arvalid      (s_axil_arvalid),
        .s_axil_arready      (s_axil_arready),
        .s_axil_araddr       (s_axil_araddr),
        .s_axil_arprot       (s_axil_arprot),
        .s_axil_rvalid       (s_axil_rvalid),
        .s_axil_rready       (s_axil_rready),
        .s_axil_rdata        (s_axil_rdata),
        .s_axil_rresp        (s_axil_rresp),
        .m_axi_awvalid       (m_axi_awvalid),
        .m_axi_awready       (m_axi_awready),
        .m_axi_awid          (m_axi_awid),
        .m_axi_awaddr        (m_axi_awaddr),
        .m_axi_awlen         (m_axi_awlen),
        .m_axi_awsize        (m_axi_awsize),
        .m_axi_awburst       (m_axi_awburst),
        .m_axi_awcache       (m_axi_awcache),
        .m_axi_awprot        (m_axi_awprot),
        .m_axi_wvalid        (m_axi_wvalid),
        .m_axi_wready        (m_axi_wready),
        .m_axi_wdata         (m_axi_wdata),
        .m_axi_wstrb         (m_axi_wstrb),
        .m_axi_wlast         (m_axi_wlast),
        .m_axi_bvalid        (m_axi_bvalid),
        .m_axi_bready        (m_axi_bready),
        .m_axi_bid           (m_axi_bid),
        .m_axi_bresp         (m_axi_bresp),
        .m_axi_arvalid       (m_axi_arvalid),
        .m_axi_arready       (m_axi_arready),
        .m_axi_arid          (m_axi_arid),
        .m_axi_araddr        (m_axi_araddr),
        .m_axi_arlen         (m_axi_arlen),
        .m_axi_arsize        (m_axi_arsize),
        .m_axi_arburst       (m_axi_arburst),
        .m_axi_arcache       (m_axi_arcache),
        .m_axi_arprot        (m_axi_arprot),
        .m_axi_rvalid        (m_axi_rvalid),
        .m_axi_rready        (m_axi_rready),
        .m_axi_rid           (m_axi_rid),
        .m_axi_rdata         (m_axi_rdata),
        .m_axi_rresp         (m_axi_rresp),
        .m_axi_rlast         (m_axi_rlast),
        .s_adc_data          (s_adc_data),
        .s_adc_ovr           (s_adc_ovr),
        .m_dac_data          (m_dac_data),
        .m_tone_active_valid (m_tone_active_valid),
        .m_tone_active_word  (m_tone_active_word),
        .m_tone_active_guard (m_tone_active_guard),
        .m_tone_claim_valid  (m_tone_claim_valid),
        .m_tone_claim_word   (m_tone_claim_word),
        .m_tone_claim_guard  (m_tone_claim_guard),
        .s_tone_active_valid (s_tone_active_valid),
        .s_tone_active_word  (s_tone_active_word),
        .s_tone_active_guard (s_tone_active_guard),
        .s_tone_claim_valid  (s_tone_claim_valid),
        .s_tone_claim_word   (s_tone_claim_word),
        .s_tone_claim_guard  (s_tone_claim_guard),
        .irq                 (irq)
    );

endmodule
