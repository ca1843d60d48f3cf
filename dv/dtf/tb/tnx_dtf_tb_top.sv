// ============================================================================
// tnx_dtf_tb_top.sv
// Distance-to-fault engine testbench harness
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_dtf_tb_top
    import tnx_tb_pkg::*;
#(
    parameter int AXI_ADDR_W = 40
);

    localparam int     RESET_CYCLES    = 16;
    localparam int     DRAIN_CYCLES    = 200;
    localparam longint WATCHDOG_CYCLES = 400000;
    localparam time    HALF_PERIOD     = 1111;

    // libc exit gives a non-zero status with the verdict as the last line,
    // where $fatal would print its own lines after it.
    import "DPI-C" function void exit(input int status);

    // ------------------------------------------------------------------------
    // Clock, reset and cycle count
    // ------------------------------------------------------------------------
    logic            clk   = 1'b0;
    logic            rst_n = 1'b0;
    longint unsigned watchdog_limit = WATCHDOG_CYCLES;
    int              trace_fd = 0;

    always #HALF_PERIOD clk = ~clk;

    always @(posedge clk) cycle <= cycle + 1;

    // ------------------------------------------------------------------------
    // Buses
    // ------------------------------------------------------------------------
    logic                  axil_awvalid;
    logic                  axil_awready;
    logic [15:0]           axil_awaddr;
    logic [2:0]            axil_awprot;
    logic                  axil_wvalid;
    logic                  axil_wready;
    logic [31:0]           axil_wdata;
    logic [3:0]            axil_wstrb;
    logic                  axil_bvalid;
    logic                  axil_bready;
    logic [1:0]            axil_bresp;
    logic                  axil_arvalid;
    logic                  axil_arready;
    logic [15:0]           axil_araddr;
    logic [2:0]            axil_arprot;
    logic                  axil_rvalid;
    logic                  axil_rready;
    logic [31:0]           axil_rdata;
    logic [1:0]            axil_rresp;

    logic                  axi_awvalid;
    logic                  axi_awready;
    logic [3:0]            axi_awid;
    logic [AXI_ADDR_W-1:0] axi_awaddr;
    logic [7:0]            axi_awlen;
    logic [2:0]            axi_awsize;
    logic [1:0]            axi_awburst;
    logic [3:0]            axi_awcache;
    logic [2:0]            axi_awprot;
    logic                  axi_wvalid;
    logic                  axi_wready;
    logic [127:0]          axi_wdata;
    logic [15:0]           axi_wstrb;
    logic                  axi_wlast;
    logic                  axi_bvalid;
    logic                  axi_bready;
    logic [3:0]            axi_bid;
    logic [1:0]            axi_bresp;
    logic                  axi_arvalid;
    logic                  axi_arready;
    logic [3:0]            axi_arid;
    logic [AXI_ADDR_W-1:0] axi_araddr;
    logic [7:0]            axi_arlen;
    logic [2:0]            axi_arsize;
    logic [1:0]            axi_arburst;
    logic [3:0]            axi_arcache;
    logic [2:0]            axi_arprot;
    logic                  axi_rvalid;
    logic                  axi_rready;
    logic [3:0]            axi_rid;
    logic [127:0]          axi_rdata;
    logic [1:0]            axi_rresp;
    logic                  axi_rlast;
    logic                  irq;

    logic                  host_awvalid;
    logic                  host_awready;
    logic [15:0]           host_awaddr;
    logic [2:0]            host_awprot;
    logic                  host_wvalid;
    logic                  host_wready;
    logic [31:0]           host_wdata;
    logic [3:0]            host_wstrb;
    logic                  host_bvalid;
    logic                  host_bready;
    logic [1:0]            host_bresp;
    logic                  host_arvalid;
    logic                  host_arready;
    logic [15:0]           host_araddr;
    logic [2:0]            host_arprot;
    logic                  host_rvalid;
    logic                  host_rready;
    logic [31:0]           host_rdata;
    logic [1:0]            host_rresp;

    // ------------------------------------------------------------------------
    // Host
    // ------------------------------------------------------------------------
    // The host model has a 16-bit address. The engine takes the low 12 bits,
    // and the command layer refuses any register address above them.
    tnx_tb_axil_master #(
        .INDEX (0)
    ) u_host (
        .clk            (clk),
        .rst_n          (rst_n),
        .m_axil_awvalid (host_awvalid),
        .m_axil_awready (host_awready),
        .m_axil_awaddr  (host_awaddr),
        .m_axil_awprot  (host_awprot),
        .m_axil_wvalid  (host_wvalid),
        .m_axil_wready  (host_wready),
        .m_axil_wdata   (host_wdata),
        .m_axil_wstrb   (host_wstrb),
        .m_axil_bvalid  (host_bvalid),
        .m_axil_bready  (host_bready),
        .m_axil_bresp   (host_bresp),
        .m_axil_arvalid (host_arvalid),
        .m_axil_arready (host_arready),
        .m_axil_araddr  (host_araddr),
        .m_axil_arprot  (host_arprot),
        .m_axil_rvalid  (host_rvalid),
        .m_axil_rready  (host_rready),
        .m_axil_rdata   (host_rdata),
        .m_axil_rresp   (host_rresp)
    );

    // Paired accesses and the fields that the engine ignores
    tnx_dtf_tb_lite u_lite (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_axil_awvalid (host_awvalid),
        .s_axil_awready (host_awready),
        .s_axil_awaddr  (host_awaddr),
        .s_axil_awprot  (host_awprot),
        .s_axil_wvalid  (host_wvalid),
        .s_axil_wready  (host_wready),
        .s_axil_wdata   (host_wdata),
        .s_axil_wstrb   (host_wstrb),
        .s_axil_bvalid  (host_bvalid),
        .s_axil_bready  (host_bready),
        .s_axil_bresp   (host_bresp),
        .s_axil_arvalid (host_arvalid),
        .s_axil_arready (host_arready),
        .s_axil_araddr  (host_araddr),
        .s_axil_arprot  (host_arprot),
        .s_axil_rvalid  (host_rvalid),
        .s_axil_rready  (host_rready),
        .s_axil_rdata   (host_rdata),
        .s_axil_rresp   (host_rresp),
        .m_axil_awvalid (axil_awvalid),
        .m_axil_awready (axil_awready),
        .m_axil_awaddr  (axil_awaddr),
        .m_axil_awprot  (axil_awprot),
        .m_axil_wvalid  (axil_wvalid),
        .m_axil_wready  (axil_wready),
        .m_axil_wdata   (axil_wdata),
        .m_axil_wstrb   (axil_wstrb),
        .m_axil_bvalid  (axil_bvalid),
        .m_axil_bready  (axil_bready),
        .m_axil_bresp   (axil_bresp),
        .m_axil_arvalid (axil_arvalid),
        .m_axil_arready (axil_arready),
        .m_axil_araddr  (axil_araddr),
        .m_axil_arprot  (axil_arprot),
        .m_axil_rvalid  (axil_rvalid),
        .m_axil_rready  (axil_rready),
        .m_axil_rdata   (axil_rdata),
        .m_axil_rresp   (axil_rresp)
    );

    // ------------------------------------------------------------------------
    // Engine
    // ------------------------------------------------------------------------
    tnx_dtf #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) u_dtf (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_axil_awvalid (axil_awvalid),
        .s_axil_awready (axil_awready),
        .s_axil_awaddr  (axil_awaddr[11:0]),
        .s_axil_awprot  (axil_awprot),
        .s_axil_wvalid  (axil_wvalid),
        .s_axil_wready  (axil_wready),
        .s_axil_wdata   (axil_wdata),
        .s_axil_wstrb   (axil_wstrb),
        .s_axil_bvalid  (axil_bvalid),
        .s_axil_bready  (axil_bready),
        .s_axil_bresp   (axil_bresp),
        .s_axil_arvalid (axil_arvalid),
        .s_axil_arready (axil_arready),
        .s_axil_araddr  (axil_araddr[11:0]),
        .s_axil_arprot  (axil_arprot),
        .s_axil_rvalid  (axil_rvalid),
        .s_axil_rready  (axil_rready),
        .s_axil_rdata   (axil_rdata),
        .s_axil_rresp   (axil_rresp),
        .m_axi_awvalid  (axi_awvalid),
        .m_axi_awready  (axi_awready),
        .m_axi_awid     (axi_awid),
        .m_axi_awaddr   (axi_awaddr),
        .m_axi_awlen    (axi_awlen),
        .m_axi_awsize   (axi_awsize),
        .m_axi_awburst  (axi_awburst),
        .m_axi_awcache  (axi_awcache),
        .m_axi_awprot   (axi_awprot),
        .m_axi_wvalid   (axi_wvalid),
        .m_axi_wready   (axi_wready),
        .m_axi_wdata    (axi_wdata),
        .m_axi_wstrb    (axi_wstrb),
        .m_axi_wlast    (axi_wlast),
        .m_axi_bvalid   (axi_bvalid),
        .m_axi_bready   (axi_bready),
        .m_axi_bid      (axi_bid),
        .m_axi_bresp    (axi_bresp),
        .m_axi_arvalid  (axi_arvalid),
        .m_axi_arready  (axi_arready),
        .m_axi_arid     (axi_arid),
        .m_axi_araddr   (axi_araddr),
        .m_axi_arlen    (axi_arlen),
        .m_axi_arsize   (axi_arsize),
        .m_axi_arburst  (axi_arburst),
        .m_axi_arcache  (axi_arcache),
        .m_axi_arprot   (axi_arprot),
        .m_axi_rvalid   (axi_rvalid),
        .m_axi_rready   (axi_rready),
        .m_axi_rid      (axi_rid),
        .m_axi_rdata    (axi_rdata),
        .m_axi_rresp    (axi_rresp),
        .m_axi_rlast    (axi_rlast),
        .irq            (irq)
    );

    // ------------------------------------------------------------------------
    // Memory
    // ------------------------------------------------------------------------
    tnx_tb_axi_mem #(
        .INDEX  (0),
        .ADDR_W (AXI_ADDR_W)
    ) u_memory (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axi_awvalid (axi_awvalid),
        .s_axi_awready (axi_awready),
        .s_axi_awid    (axi_awid),
        .s_axi_awaddr  (axi_awaddr),
        .s_axi_awlen   (axi_awlen),
        .s_axi_wvalid  (axi_wvalid),
        .s_axi_wready  (axi_wready),
        .s_axi_wdata   (axi_wdata),
        .s_axi_wstrb   (axi_wstrb),
        .s_axi_wlast   (axi_wlast),
        .s_axi_bvalid  (axi_bvalid),
        .s_axi_bready  (axi_bready),
        .s_axi_bid     (axi_bid),
        .s_axi_bresp   (axi_bresp),
        .s_axi_arvalid (axi_arvalid),
        .s_axi_arready (axi_arready),
        .s_axi_arid    (axi_arid),
        .s_axi_araddr  (axi_araddr),
        .s_axi_arlen   (axi_arlen),
        .s_axi_arsize  (axi_arsize),
        .s_axi_rvalid  (axi_rvalid),
        .s_axi_rready  (axi_rready),
        .s_axi_rid     (axi_rid),
        .s_axi_rdata   (axi_rdata),
        .s_axi_rresp   (axi_rresp),
        .s_axi_rlast   (axi_rlast)
    );

    // ------------------------------------------------------------------------
    // Trace for the checker
    // ------------------------------------------------------------------------
    tnx_dtf_tb_trace #(
        .ADDR_W (AXI_ADDR_W)
    ) u_trace (
        .clk            (clk),
        .rst_n          (rst_n),
        .trace_fd       (trace_fd),
        .s_axil_awvalid (axil_awvalid),
        .s_axil_awready (axil_awready),
        .s_axil_awaddr  (axil_awaddr[11:0]),
        .s_axil_awprot  (axil_awprot),
        .s_axil_wvalid  (axil_wvalid),
        .s_axil_wready  (axil_wready),
        .s_axil_wdata   (axil_wdata),
        .s_axil_wstrb   (axil_wstrb),
        .s_axil_bvalid  (axil_bvalid),
        .s_axil_bready  (axil_bready),
        .s_axil_bresp   (axil_bresp),
        .s_axil_arvalid (axil_arvalid),
        .s_axil_arready (axil_arready),
        .s_axil_araddr  (axil_araddr[11:0]),
        .s_axil_arprot  (axil_arprot),
        .s_axil_rvalid  (axil_rvalid),
        .s_axil_rready  (axil_rready),
        .s_axil_rdata   (axil_rdata),
        .s_axil_rresp   (axil_rresp),
        .m_axi_awvalid  (axi_awvalid),
        .m_axi_awready  (axi_awready),
        .m_axi_awid     (axi_awid),
        .m_axi_awaddr   (axi_awaddr),
        .m_axi_awlen    (axi_awlen),
        .m_axi_awsize   (axi_awsize),
        .m_axi_awburst  (axi_awburst),
        .m_axi_awcache  (axi_awcache),
        .m_axi_awprot   (axi_awprot),
        .m_axi_wvalid   (axi_wvalid),
        .m_axi_wready   (axi_wready),
        .m_axi_wdata    (axi_wdata),
        .m_axi_wstrb    (axi_wstrb),
        .m_axi_wlast    (axi_wlast),
        .m_axi_bvalid   (axi_bvalid),
        .m_axi_bready   (axi_bready),
        .m_axi_bid      (axi_bid),
        .m_axi_bresp    (axi_bresp),
        .m_axi_arvalid  (axi_arvalid),
        .m_axi_arready  (axi_arready),
        .m_axi_arid     (axi_arid),
        .m_axi_araddr   (axi_araddr),
        .m_axi_arlen    (axi_arlen),
        .m_axi_arsize   (axi_arsize),
        .m_axi_arburst  (axi_arburst),
        .m_axi_arcache  (axi_arcache),
        .m_axi_arprot   (axi_arprot),
        .m_axi_rvalid   (axi_rvalid),
        .m_axi_rready   (axi_rready),
        .m_axi_rid      (axi_rid),
        .m_axi_rresp    (axi_rresp),
        .m_axi_rlast    (axi_rlast),
        .irq            (irq)
    );

    // ------------------------------------------------------------------------
    // Memory traffic for the trigger command
    // ------------------------------------------------------------------------
    int read_beats_open   = 0;
    int write_bursts_open = 0;
    bit read_burst_split  = 1'b0;
    bit write_burst_split = 1'b0;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_beats_open   = 0;
            write_bursts_open = 0;
            read_burst_split  = 1'b0;
            write_burst_split = 1'b0;
        end else begin
            if (axi_arvalid && axi_arready) read_beats_open += int'(axi_arlen) + 1;
            if (axi_rvalid && axi_rready) read_beats_open -= 1;
            if (axi_wvalid && axi_wready && axi_wlast) write_bursts_open += 1;
            if (axi_bvalid && axi_bready) write_bursts_open -= 1;
            read_burst_split  = axi_rvalid && axi_rready && !axi_rlast;
            write_burst_split = axi_wvalid && axi_wready && !axi_wlast;
        end
    end

    // ------------------------------------------------------------------------
    // Command interpreter
    // ------------------------------------------------------------------------
    `include "tnx_dtf_tb_commands.svh"

    // ------------------------------------------------------------------------
    // Verdict
    // ------------------------------------------------------------------------
    function automatic void finish_run();
        $display("cycles %0d, register reads %0d, errors %0d", cycle, read_count, error_count);
        if (trace_fd != 0) begin
            $fdisplay(trace_fd, "F %0d %0d", cycle, error_count);
            $fclose(trace_fd);
        end
        if (error_count == 0) begin
            $display("PASS");
            $fflush();
            exit(0);
        end else begin
            $display("FAIL %s (%0d errors)", first_error, error_count);
            $fflush();
            exit(1);
        end
    endfunction

    // ------------------------------------------------------------------------
    // Watchdog
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (cycle >= watchdog_limit) begin
            tb_error($sformatf("watchdog expired at %0d cycles", watchdog_limit));
            finish_run();
        end
    end

    // ------------------------------------------------------------------------
    // Main sequence
    // ------------------------------------------------------------------------
    initial begin
        record_tracking = 1'b0;
        latency_split   = 1'b1;
        settings_reset();
        u_lite.seed_fields(1);
        open_logs();
        read_case();

        repeat (RESET_CYCLES) @(posedge clk);
        rst_n <= 1'b1;

        run_case();

        repeat (DRAIN_CYCLES) @(posedge clk);
        finish_run();
    end

endmodule
