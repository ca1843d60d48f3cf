// ============================================================================
// tnx_tb_top.sv
// Engine testbench harness with one or four instances
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_tb_top
    import tnx_tb_pkg::*;
#(
    parameter int NINST = 1
);

    localparam int       ADDR_W         = 40;
    localparam int       TONE_W         = 32;
    localparam int       RESET_CYCLES   = 16;
    localparam int       DRAIN_CYCLES   = 1000;
    localparam longint   WATCHDOG_CYCLES = 2000000;
    localparam time      HALF_PERIOD    = 1111;

    // libc exit gives a non-zero status with the verdict as the last line,
    // where $fatal would print its own lines after it.
    import "DPI-C" function void exit(input int status);

    // ------------------------------------------------------------------------
    // Clock, reset and cycle count
    // ------------------------------------------------------------------------
    logic            clk   = 1'b0;
    logic            rst_n = 1'b0;
    longint unsigned watchdog_limit = WATCHDOG_CYCLES;

    always #HALF_PERIOD clk = ~clk;

    always @(posedge clk) cycle <= cycle + 1;

    // ------------------------------------------------------------------------
    // Shared converter streams and sideband
    // ------------------------------------------------------------------------
    logic [55:0]           dac_data [MAX_INST];
    logic [383:0]          adc_data;
    logic [7:0]            adc_ovr;
    logic [MAX_INST-1:0]   irq_bus;

    logic [MAX_INST-1:0]          tone_active_valid;
    logic [MAX_INST*TONE_W-1:0]   tone_active_word;
    logic [MAX_INST*TONE_W-1:0]   tone_active_guard;
    logic [MAX_INST-1:0]          tone_claim_valid;
    logic [MAX_INST*TONE_W-1:0]   tone_claim_word;
    logic [MAX_INST*TONE_W-1:0]   tone_claim_guard;

    tnx_tb_plant u_plant (
        .clk        (clk),
        .i_dac_data (dac_data),
        .m_adc_data (adc_data),
        .m_adc_ovr  (adc_ovr)
    );

    // ------------------------------------------------------------------------
    // Instance slots
    // ------------------------------------------------------------------------
    // Every slot holds a host model so that the command tasks can name it
    // by a constant path. Only the first NINST slots hold an engine.
    for (genvar k = 0; k < MAX_INST; k++) begin : slot
        logic              axil_awvalid;
        logic              axil_awready;
        logic [15:0]       axil_awaddr;
        logic [2:0]        axil_awprot;
        logic              axil_wvalid;
        logic              axil_wready;
        logic [31:0]       axil_wdata;
        logic [3:0]        axil_wstrb;
        logic              axil_bvalid;
        logic              axil_bready;
        logic [1:0]        axil_bresp;
        logic              axil_arvalid;
        logic              axil_arready;
        logic [15:0]       axil_araddr;
        logic [2:0]        axil_arprot;
        logic              axil_rvalid;
        logic              axil_rready;
        logic [31:0]       axil_rdata;
        logic [1:0]        axil_rresp;

        tnx_tb_axil_master #(
            .INDEX (k)
        ) u_host (
            .clk            (clk),
            .rst_n          (rst_n),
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

        if (k < NINST) begin : live
            logic              axi_awvalid;
            logic              axi_awready;
            logic [3:0]        axi_awid;
            logic [ADDR_W-1:0] axi_awaddr;
            logic [7:0]        axi_awlen;
            logic [2:0]        axi_awsize;
            logic [1:0]        axi_awburst;
            logic [3:0]        axi_awcache;
            logic [2:0]        axi_awprot;
            logic              axi_wvalid;
            logic              axi_wready;
            logic [127:0]      axi_wdata;
            logic [15:0]       axi_wstrb;
            logic              axi_wlast;
            logic              axi_bvalid;
            logic              axi_bready;
            logic [3:0]        axi_bid;
            logic [1:0]        axi_bresp;
            logic              axi_arvalid;
            logic              axi_arready;
            logic [3:0]        axi_arid;
            logic [ADDR_W-1:0] axi_araddr;
            logic [7:0]        axi_arlen;
            logic [2:0]        axi_arsize;
            logic [1:0]        axi_arburst;
            logic [3:0]        axi_arcache;
            logic [2:0]        axi_arprot;
            logic              axi_rvalid;
            logic              axi_rready;
            logic [3:0]        axi_rid;
            logic [127:0]      axi_rdata;
            logic [1:0]        axi_rresp;
            logic              axi_rlast;
            logic [55:0]       dac;
            logic              irq;

            tnx_top #(
                .AXI_ADDR_W (ADDR_W)
            ) u_top (
                .clk                 (clk),
                .rst_n               (rst_n),
                .i_instance_id       (2'(k)),
                .s_axil_awvalid      (axil_awvalid),
                .s_axil_awready      (axil_awready),
                .s_axil_awaddr       (axil_awaddr),
                .s_axil_awprot       (axil_awprot),
                .s_axil_wvalid       (axil_wvalid),
                .s_axil_wready       (axil_wready),
                .s_axil_wdata        (axil_wdata),
                .s_axil_wstrb        (axil_wstrb),
                .s_axil_bvalid       (axil_bvalid),
                .s_axil_bready       (axil_bready),
                .s_axil_bresp        (axil_bresp),
                .s_axil_arvalid      (axil_arvalid),
                .s_axil_arready      (axil_arready),
                .s_axil_araddr       (axil_araddr),
                .s_axil_arprot       (axil_arprot),
                .s_axil_rvalid       (axil_rvalid),
                .s_axil_rready       (axil_rready),
                .s_axil_rdata        (axil_rdata),
                .s_axil_rresp        (axil_rresp),
                .m_axi_awvalid       (axi_awvalid),
                .m_axi_awready       (axi_awready),
                .m_axi_awid          (axi_awid),
                .m_axi_awaddr        (axi_awaddr),
                .m_axi_awlen         (axi_awlen),
                .m_axi_awsize        (axi_awsize),
                .m_axi_awburst       (axi_awburst),
                .m_axi_awcache       (axi_awcache),
                .m_axi_awprot        (axi_awprot),
                .m_axi_wvalid        (axi_wvalid),
                .m_axi_wready        (axi_wready),
                .m_axi_wdata         (axi_wdata),
                .m_axi_wstrb         (axi_wstrb),
                .m_axi_wlast         (axi_wlast),
                .m_axi_bvalid        (axi_bvalid),
                .m_axi_bready        (axi_bready),
                .m_axi_bid           (axi_bid),
                .m_axi_bresp         (axi_bresp),
                .m_axi_arvalid       (axi_arvalid),
                .m_axi_arready       (axi_arready),
                .m_axi_arid          (axi_arid),
                .m_axi_araddr        (axi_araddr),
                .m_axi_arlen         (axi_arlen),
                .m_axi_arsize        (axi_arsize),
                .m_axi_arburst       (axi_arburst),
                .m_axi_arcache       (axi_arcache),
                .m_axi_arprot        (axi_arprot),
                .m_axi_rvalid        (axi_rvalid),
                .m_axi_rready        (axi_rready),
                .m_axi_rid           (axi_rid),
                .m_axi_rdata         (axi_rdata),
                .m_axi_rresp         (axi_rresp),
                .m_axi_rlast         (axi_rlast),
                .s_adc_data          (adc_data),
                .s_adc_ovr           (adc_ovr),
                .m_dac_data          (dac),
                .m_tone_active_valid (tone_active_valid[k]),
                .m_tone_active_word  (tone_active_word[k*TONE_W+:TONE_W]),
                .m_tone_active_guard (tone_active_guard[k*TONE_W+:TONE_W]),
                .m_tone_claim_valid  (tone_claim_valid[k]),
                .m_tone_claim_word   (tone_claim_word[k*TONE_W+:TONE_W]),
                .m_tone_claim_guard  (tone_claim_guard[k*TONE_W+:TONE_W]),
                .s_tone_active_valid (tone_active_valid),
                .s_tone_active_word  (tone_active_word),
                .s_tone_active_guard (tone_active_guard),
                .s_tone_claim_valid  (tone_claim_valid),
                .s_tone_claim_word   (tone_claim_word),
                .s_tone_claim_guard  (tone_claim_guard),
                .irq                 (irq)
            );

            assign dac_data[k] = dac;
            assign irq_bus[k]  = irq;

            tnx_tb_axi_mem #(
                .INDEX  (k),
                .ADDR_W (ADDR_W)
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
                .s_axi_rvalid  (axi_rvalid),
                .s_axi_rready  (axi_rready),
                .s_axi_rid     (axi_rid),
                .s_axi_rdata   (axi_rdata),
                .s_axi_rresp   (axi_rresp),
                .s_axi_rlast   (axi_rlast)
            );

            tnx_tb_axi_monitor #(
                .INDEX  (k),
                .ADDR_W (ADDR_W)
            ) u_axi_monitor (
                .clk     (clk),
                .rst_n   (rst_n),
                .awvalid (axi_awvalid),
                .awready (axi_awready),
                .awid    (axi_awid),
                .awaddr  (axi_awaddr),
                .awlen   (axi_awlen),
                .awsize  (axi_awsize),
                .awburst (axi_awburst),
                .awcache (axi_awcache),
                .awprot  (axi_awprot),
                .wvalid  (axi_wvalid),
                .wready  (axi_wready),
                .wdata   (axi_wdata),
                .wstrb   (axi_wstrb),
                .wlast   (axi_wlast),
                .bvalid  (axi_bvalid),
                .bready  (axi_bready),
                .arvalid (axi_arvalid),
                .arready (axi_arready),
                .arid    (axi_arid),
                .araddr  (axi_araddr),
                .arlen   (axi_arlen),
                .arsize  (axi_arsize),
                .arburst (axi_arburst),
                .arcache (axi_arcache),
                .arprot  (axi_arprot),
                .rready  (axi_rready)
            );

            tnx_tb_axil_monitor #(
                .INDEX (k)
            ) u_axil_monitor (
                .clk     (clk),
                .rst_n   (rst_n),
                .awvalid (axil_awvalid),
                .awready (axil_awready),
                .wvalid  (axil_wvalid),
                .wready  (axil_wready),
                .bvalid  (axil_bvalid),
                .bready  (axil_bready),
                .bresp   (axil_bresp),
                .arvalid (axil_arvalid),
                .arready (axil_arready),
                .rvalid  (axil_rvalid),
                .rready  (axil_rready),
                .rdata   (axil_rdata),
                .rresp   (axil_rresp)
            );
        end else begin : absent
            assign axil_awready                   = 1'b0;
            assign axil_wready                    = 1'b0;
            assign axil_bvalid                    = 1'b0;
            assign axil_bresp                     = '0;
            assign axil_arready                   = 1'b0;
            assign axil_rvalid                    = 1'b0;
            assign axil_rdata                     = '0;
            assign axil_rresp                     = '0;
            assign dac_data[k]                    = '0;
            assign irq_bus[k]                     = 1'b0;
            assign tone_active_valid[k]           = 1'b0;
            assign tone_active_word[k*TONE_W+:TONE_W]  = '0;
            assign tone_active_guard[k*TONE_W+:TONE_W] = '0;
            assign tone_claim_valid[k]            = 1'b0;
            assign tone_claim_word[k*TONE_W+:TONE_W]   = '0;
            assign tone_claim_guard[k*TONE_W+:TONE_W]  = '0;
        end
    end

    // ------------------------------------------------------------------------
    // Sideband rules across all instances
    // ------------------------------------------------------------------------
    tnx_sched_sideband_checker u_sideband_checker (
        .clk          (clk),
        .rst_n        (rst_n),
        .active_valid (tone_active_valid),
        .active_word  (tone_active_word),
        .active_guard (tone_active_guard),
        .claim_valid  (tone_claim_valid),
        .claim_word   (tone_claim_word),
        .claim_guard  (tone_claim_guard)
    );

    // ------------------------------------------------------------------------
    // Sideband trace
    // ------------------------------------------------------------------------
    // One line per instance and cycle in which any of its tone outputs
    // changed, and one for every instance when the trace is turned on.
    typedef logic [2*TONE_W+2*TONE_W+1:0] tone_state_t;

    tone_state_t sideband_last [MAX_INST];

    always @(posedge clk) begin
        if (trace_sideband && sideband_fd != 0) begin
            for (int i = 0; i < NINST; i++) begin
                tone_state_t now;
                now = {tone_claim_valid[i], tone_claim_word[i*TONE_W+:TONE_W],
                       tone_claim_guard[i*TONE_W+:TONE_W], tone_active_valid[i],
                       tone_active_word[i*TONE_W+:TONE_W], tone_active_guard[i*TONE_W+:TONE_W]};
                if (sideband_fresh || now !== sideband_last[i])
                    $fdisplay(sideband_fd, "%0d %0d %0d %08x %08x %0d %08x %08x", cycle, i,
                              tone_claim_valid[i], tone_claim_word[i*TONE_W+:TONE_W],
                              tone_claim_guard[i*TONE_W+:TONE_W], tone_active_valid[i],
                              tone_active_word[i*TONE_W+:TONE_W],
                              tone_active_guard[i*TONE_W+:TONE_W]);
                sideband_last[i] = now;
            end
            sideband_fresh = 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Interrupt trace
    // ------------------------------------------------------------------------
    // One line per instance and cycle in which irq changed, and one for
    // every instance in the first cycle, for the whole case.
    int                  irq_fd = 0;
    logic [MAX_INST-1:0] irq_last;
    bit                  irq_fresh = 1'b1;

    always @(posedge clk) begin
        if (irq_fd != 0) begin
            for (int i = 0; i < NINST; i++)
                if (irq_fresh || irq_bus[i] !== irq_last[i])
                    $fdisplay(irq_fd, "%0d %0d %0d", cycle, i, irq_bus[i]);
            irq_last  = irq_bus;
            irq_fresh = 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Command interpreter
    // ------------------------------------------------------------------------
    `include "tnx_tb_commands.svh"

    // ------------------------------------------------------------------------
    // Verdict
    // ------------------------------------------------------------------------
    function automatic void finish_run();
        controls_used();
        $display("cycles %0d, write bursts %0d, register reads %0d, errors %0d",
                 cycle, burst_count, read_count, error_count);
        if (records_fd != 0) $fclose(records_fd);
        if (regs_fd != 0) $fclose(regs_fd);
        if (dac_fd != 0) $fclose(dac_fd);
        if (adc_fd != 0) $fclose(adc_fd);
        if (sideband_fd != 0) $fclose(sideband_fd);
        if (errors_fd != 0) $fclose(errors_fd);
        if (irq_fd != 0) $fclose(irq_fd);
        if (points_fd != 0) $fclose(points_fd);
        if (timed_fd != 0) $fclose(timed_fd);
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
    // Controls that never acted
    // ------------------------------------------------------------------------
    // A counted error still to come, reordering that reordered nothing or
    // overlapped accesses that never met in one cycle mean that the case
    // did not test what it names.
    function automatic void controls_used();
        for (int i = 0; i < NINST; i++) begin
            if (write_error_count[i] > 0)
                tb_error($sformatf("inst %0d: counted write error still %0d bursts away at the end",
                                   i, write_error_count[i]));
            if (read_error_count[i] > 0)
                tb_error($sformatf("inst %0d: counted list read error still %0d reads away at the end",
                                   i, read_error_count[i]));
        end
        if (overlap_commands > 0) begin
            $display("overlapped accesses %0d, read and write taken in one cycle %0d",
                     overlap_commands, overlap_same_cycle);
            if (overlap_same_cycle == 0)
                tb_error("no overlapped read was taken in the cycle its write was accepted");
        end
        if (read_order_peak != ORDER_KEEP)
            $display("read bursts overtaking an older one %0d, interleaved beats %0d",
                     read_overtakes, read_interleaves);
        if (read_order_peak >= ORDER_BURST && read_overtakes == 0)
            tb_error("read reordering was on, but no read burst overtook an older one");
        if (read_order_peak == ORDER_BEAT && read_interleaves == 0)
            tb_error("read interleaving was on, but no beat went out inside another burst");
    endfunction

    // ------------------------------------------------------------------------
    // Converter, sideband and interrupt in reset
    // ------------------------------------------------------------------------
    // Registered outputs clear at the first edge of a synchronous reset, so
    // the check starts one edge in. The interrupt follows IRQ_STATUS and
    // IRQ_ENABLE, which hold their reset value of 0 from that edge on.
    logic reset_held = 1'b0;

    always @(posedge clk) begin
        if (!rst_n && reset_held) begin
            for (int i = 0; i < NINST; i++) begin
                if (dac_data[i] != '0)
                    tb_error($sformatf("inst %0d: DAC word not zero during reset", i));
                if (irq_bus[i])
                    tb_error($sformatf("inst %0d: irq high during reset", i));
            end
            if ((tone_active_valid | tone_claim_valid) != '0)
                tb_error("sideband valid asserted during reset");
        end
        reset_held <= !rst_n;
    end

    // ------------------------------------------------------------------------
    // Interrupt output after IRQ_STATUS reads
    // ------------------------------------------------------------------------
    // The read was taken at least one edge before its data was accepted, so
    // the output must be high in the cycle after the acceptance.
    always @(posedge clk) begin
        for (int i = 0; i < NINST; i++) begin
            if (irq_due[i] != 0 && cycle >= irq_due[i]) begin
                if (rst_n && !irq_bus[i])
                    tb_error($sformatf("inst %0d: irq low after an IRQ_STATUS read with an enabled bit set", i));
                irq_due[i] = 0;
            end
        end
    end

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
        active_instances = NINST;
        settings_reset();
        rings_reset_all();
        reset_shadows();
        open_logs();
        irq_fd = $fopen({out_dir, "/irq.log"}, "w");
        if (irq_fd == 0) tb_error($sformatf("cannot open irq.log in %s", out_dir));
        read_case();

        repeat (RESET_CYCLES) @(posedge clk);
        if (records_fd != 0) $fdisplay(records_fd, "X %0d reset", 0);
        rst_n <= 1'b1;

        run_case();

        repeat (DRAIN_CYCLES) @(posedge clk);
        finish_run();
    end

endmodule
