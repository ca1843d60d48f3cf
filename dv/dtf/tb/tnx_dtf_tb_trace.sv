// ============================================================================
// tnx_dtf_tb_trace.sv
// Port trace of the distance-to-fault engine
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_dtf_tb_trace
    import tnx_tb_pkg::*;
#(
    parameter int ADDR_W = 40
) (
    input logic              clk,
    input logic              rst_n,
    input int                trace_fd,

    // AXI4-Lite
    input logic              s_axil_awvalid,
    input logic              s_axil_awready,
    input logic [11:0]       s_axil_awaddr,
    input logic [2:0]        s_axil_awprot,
    input logic              s_axil_wvalid,
    input logic              s_axil_wready,
    input logic [31:0]       s_axil_wdata,
    input logic [3:0]        s_axil_wstrb,
    input logic              s_axil_bvalid,
    input logic              s_axil_bready,
    input logic [1:0]        s_axil_bresp,
    input logic              s_axil_arvalid,
    input logic              s_axil_arready,
    input logic [11:0]       s_axil_araddr,
    input logic [2:0]        s_axil_arprot,
    input logic              s_axil_rvalid,
    input logic              s_axil_rready,
    input logic [31:0]       s_axil_rdata,
    input logic [1:0]        s_axil_rresp,

    // AXI4
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [3:0]        m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0]        m_axi_awlen,
    input logic [2:0]        m_axi_awsize,
    input logic [1:0]        m_axi_awburst,
    input logic [3:0]        m_axi_awcache,
    input logic [2:0]        m_axi_awprot,
    input logic              m_axi_wvalid,
    input logic              m_axi_wready,
    input logic [127:0]      m_axi_wdata,
    input logic [15:0]       m_axi_wstrb,
    input logic              m_axi_wlast,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready,
    input logic [3:0]        m_axi_bid,
    input logic [1:0]        m_axi_bresp,
    input logic              m_axi_arvalid,
    input logic              m_axi_arready,
    input logic [3:0]        m_axi_arid,
    input logic [ADDR_W-1:0] m_axi_araddr,
    input logic [7:0]        m_axi_arlen,
    input logic [2:0]        m_axi_arsize,
    input logic [1:0]        m_axi_arburst,
    input logic [3:0]        m_axi_arcache,
    input logic [2:0]        m_axi_arprot,
    input logic              m_axi_rvalid,
    input logic              m_axi_rready,
    input logic [3:0]        m_axi_rid,
    input logic [1:0]        m_axi_rresp,
    input logic              m_axi_rlast,

    input logic              irq
);

    longint unsigned aw_cycle;
    longint unsigned w_cycle;
    longint unsigned ar_cycle;
    logic [11:0]     lite_awaddr;
    logic [2:0]      lite_awprot;
    logic [31:0]     lite_wdata;
    logic [3:0]      lite_wstrb;
    logic [11:0]     lite_araddr;
    logic [2:0]      lite_arprot;
    longint unsigned aw_rise;
    longint unsigned ar_rise;
    bit              aw_pending = 1'b0;
    bit              ar_pending = 1'b0;
    bit              started    = 1'b0;
    logic            reset_last = 1'b0;
    logic            irq_last   = 1'b0;

    // Every line starts with a tag and the cycle of the edge that took it
    always @(posedge clk) begin
        if (trace_fd != 0) begin

            // Reset and interrupt
            if (!started || rst_n != reset_last) $fdisplay(trace_fd, "X %0d %0d", cycle, rst_n);
            if (!started || irq != irq_last) $fdisplay(trace_fd, "I %0d %0d", cycle, irq);
            reset_last = rst_n;
            irq_last   = irq;
            started    = 1'b1;

            if (!rst_n) begin
                aw_pending = 1'b0;
                ar_pending = 1'b0;
            end else begin

                // Register writes, logged at their response
                if (s_axil_awvalid && s_axil_awready) begin
                    aw_cycle    = cycle;
                    lite_awaddr = s_axil_awaddr;
                    lite_awprot = s_axil_awprot;
                end
                if (s_axil_wvalid && s_axil_wready) begin
                    w_cycle    = cycle;
                    lite_wdata = s_axil_wdata;
                    lite_wstrb = s_axil_wstrb;
                end
                if (s_axil_bvalid && s_axil_bready)
                    $fdisplay(trace_fd, "LW %0d %03h %08h %0d %0d %0h %0d", cycle, lite_awaddr,
                              lite_wdata, s_axil_bresp, (aw_cycle > w_cycle) ? aw_cycle : w_cycle,
                              lite_wstrb, lite_awprot);

                // Register reads
                if (s_axil_arvalid && s_axil_arready) begin
                    ar_cycle    = cycle;
                    lite_araddr = s_axil_araddr;
                    lite_arprot = s_axil_arprot;
                end
                if (s_axil_rvalid && s_axil_rready)
                    $fdisplay(trace_fd, "LR %0d %03h %08h %0d %0d %0d", cycle, lite_araddr,
                              s_axil_rdata, s_axil_rresp, ar_cycle, lite_arprot);

                // Memory reads
                if (m_axi_arvalid && !ar_pending) begin
                    ar_rise    = cycle;
                    ar_pending = 1'b1;
                end
                if (m_axi_arvalid && m_axi_arready) begin
                    $fdisplay(trace_fd, "AR %0d %0h %0d %0d %0d %0d %0d %0d %0d", cycle, m_axi_araddr,
                              m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid, m_axi_arcache,
                              m_axi_arprot, ar_rise);
                    ar_pending = 1'b0;
                end
                if (m_axi_rvalid && m_axi_rready)
                    $fdisplay(trace_fd, "R %0d %0d %0d %0d", cycle, m_axi_rresp, m_axi_rlast, m_axi_rid);

                // Memory writes
                if (m_axi_awvalid && !aw_pending) begin
                    aw_rise    = cycle;
                    aw_pending = 1'b1;
                end
                if (m_axi_awvalid && m_axi_awready) begin
                    $fdisplay(trace_fd, "AW %0d %0h %0d %0d %0d %0d %0d %0d %0d", cycle, m_axi_awaddr,
                              m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid, m_axi_awcache,
                              m_axi_awprot, aw_rise);
                    aw_pending = 1'b0;
                end
                if (m_axi_wvalid && m_axi_wready)
                    $fdisplay(trace_fd, "W %0d %032h %04h %0d", cycle, m_axi_wdata, m_axi_wstrb,
                              m_axi_wlast);
                if (m_axi_bvalid && m_axi_bready)
                    $fdisplay(trace_fd, "B %0d %0d %0d", cycle, m_axi_bresp, m_axi_bid);
            end
        end
    end

endmodule
