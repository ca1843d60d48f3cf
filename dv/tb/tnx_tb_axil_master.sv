// ============================================================================
// tnx_tb_axil_master.sv
// AXI4-Lite master with register access tasks
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_tb_axil_master
    import tnx_tb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input  logic        clk,
    input  logic        rst_n,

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

    // Address and data skew, in percent of writes
    localparam int SKEW_PERCENT  = 30;
    localparam int READY_PERCENT = 30;

    bit skew_enable = 1'b1;

    initial begin
        m_axil_awvalid = 1'b0;
        m_axil_awaddr  = '0;
        m_axil_awprot  = '0;
        m_axil_wvalid  = 1'b0;
        m_axil_wdata   = '0;
        m_axil_wstrb   = '0;
        m_axil_bready  = 1'b0;
        m_axil_arvalid = 1'b0;
        m_axil_araddr  = '0;
        m_axil_arprot  = '0;
        m_axil_rready  = 1'b0;
    end

    // ------------------------------------------------------------------------
    // Write
    // ------------------------------------------------------------------------
    // Every task is entered and left just after a rising edge, so the first
    // valid is driven into the cycle that starts at that edge.
    task automatic write_raw(input bit [15:0] address, input bit [31:0] data,
                             input bit no_skew, output bit [1:0] resp);
        int  aw_delay;
        int  w_delay;
        int  b_delay;
        bit  aw_done;
        bit  w_done;
        bit  b_done;
        int  waited;

        aw_delay = 0;
        w_delay  = 0;
        if (!no_skew && skew_enable && rng_percent(host_rng[INDEX], SKEW_PERCENT)) begin
            if (rng_percent(host_rng[INDEX], 50)) aw_delay = rng_range(host_rng[INDEX], 1, 3);
            else w_delay = rng_range(host_rng[INDEX], 1, 3);
        end
        b_delay = rng_percent(host_rng[INDEX], READY_PERCENT) ? rng_range(host_rng[INDEX], 1, 3) : 0;

        aw_done = 1'b0;
        w_done  = 1'b0;
        b_done  = 1'b0;
        waited  = 0;
        while (!b_done) begin
            if (!aw_done && waited == aw_delay) begin
                m_axil_awvalid <= 1'b1;
                m_axil_awaddr  <= address;
            end
            if (!w_done && waited == w_delay) begin
                m_axil_wvalid <= 1'b1;
                m_axil_wdata  <= data;
                m_axil_wstrb  <= 4'hF;
            end
            if (aw_done && w_done) m_axil_bready <= (b_delay == 0);
            if (aw_done && w_done && b_delay > 0) b_delay--;

            @(posedge clk);
            waited++;

            if (aw_done && w_done && m_axil_bvalid && m_axil_bready) begin
                resp   = m_axil_bresp;
                b_done = 1'b1;
                m_axil_bready <= 1'b0;
            end
            if (m_axil_awvalid && m_axil_awready) begin
                aw_done = 1'b1;
                m_axil_awvalid <= 1'b0;
            end
            if (m_axil_wvalid && m_axil_wready) begin
                w_done = 1'b1;
                m_axil_wvalid <= 1'b0;
            end
        end
    endtask

    task automatic axil_write(input bit [15:0] address, input bit [31:0] data,
                              input bit [1:0] exp_resp);
        bit [1:0] resp;
        write_raw(address, data, 1'b0, resp);
        if (resp != exp_resp)
            tb_error($sformatf("inst %0d: write %04h = %08h answered %s, expected %s", INDEX,
                               address, data, resp_name(resp), resp_name(exp_resp)));
    endtask

    // ------------------------------------------------------------------------
    // Read
    // ------------------------------------------------------------------------
    task automatic read_raw(input bit [15:0] address, output bit [31:0] data_out,
                            output bit [1:0] resp_out);
        int r_delay;
        bit ar_done;
        bit r_done;

        r_delay = rng_percent(host_rng[INDEX], READY_PERCENT) ? rng_range(host_rng[INDEX], 1, 3) : 0;
        ar_done = 1'b0;
        r_done  = 1'b0;
        m_axil_arvalid <= 1'b1;
        m_axil_araddr  <= address;
        while (!r_done) begin
            if (ar_done) m_axil_rready <= (r_delay == 0);
            if (ar_done && r_delay > 0) r_delay--;

            @(posedge clk);

            if (ar_done && m_axil_rvalid && m_axil_rready) begin
                data_out = m_axil_rdata;
                resp_out = m_axil_rresp;
                r_done   = 1'b1;
                m_axil_rready <= 1'b0;
            end
            if (m_axil_arvalid && m_axil_arready) begin
                ar_done = 1'b1;
                m_axil_arvalid <= 1'b0;
            end
        end

        read_count++;
        if (regs_fd != 0)
            $fdisplay(regs_fd, "R %0d %0d %04h %08h %0d", INDEX, cycle, address, data_out, resp_out);
    endtask

    task automatic axil_read(input bit [15:0] address, output bit [31:0] data_out,
                             output bit [1:0] resp_out);
        read_raw(address, data_out, resp_out);
    endtask

    // ------------------------------------------------------------------------
    // Write and read presented together
    // ------------------------------------------------------------------------
    // AW, W and AR are driven into the same cycle without skew, and each
    // handshake cycle is returned, with the cycle in which BVALID rose.
    task automatic overlap_raw(input bit [15:0] write_address, input bit [31:0] write_data,
                               input bit [15:0] read_address, output bit [1:0] write_resp,
                               output bit [31:0] read_data, output bit [1:0] read_resp,
                               output longint unsigned write_taken,
                               output longint unsigned read_taken,
                               output longint unsigned response_rise);
        bit aw_done;
        bit w_done;
        bit b_done;
        bit ar_done;
        bit r_done;

        aw_done       = 1'b0;
        w_done        = 1'b0;
        b_done        = 1'b0;
        ar_done       = 1'b0;
        r_done        = 1'b0;
        write_taken   = 0;
        response_rise = 0;
        m_axil_awvalid <= 1'b1;
        m_axil_awaddr  <= write_address;
        m_axil_wvalid  <= 1'b1;
        m_axil_wdata   <= write_data;
        m_axil_wstrb   <= 4'hF;
        m_axil_arvalid <= 1'b1;
        m_axil_araddr  <= read_address;
        while (!b_done || !r_done) begin
            @(posedge clk);

            if (aw_done && w_done && m_axil_bvalid && response_rise == 0) response_rise = cycle;
            if (aw_done && w_done && m_axil_bvalid && m_axil_bready) begin
                write_resp = m_axil_bresp;
                b_done     = 1'b1;
                m_axil_bready <= 1'b0;
            end
            if (ar_done && m_axil_rvalid && m_axil_rready) begin
                read_data = m_axil_rdata;
                read_resp = m_axil_rresp;
                r_done    = 1'b1;
                m_axil_rready <= 1'b0;
            end
            if (m_axil_awvalid && m_axil_awready) begin
                aw_done = 1'b1;
                write_taken = (cycle > write_taken) ? cycle : write_taken;
                m_axil_awvalid <= 1'b0;
            end
            if (m_axil_wvalid && m_axil_wready) begin
                w_done = 1'b1;
                write_taken = (cycle > write_taken) ? cycle : write_taken;
                m_axil_wvalid <= 1'b0;
            end
            if (m_axil_arvalid && m_axil_arready) begin
                ar_done    = 1'b1;
                read_taken = cycle;
                m_axil_arvalid <= 1'b0;
            end
            if (aw_done && w_done && !b_done) m_axil_bready <= 1'b1;
            if (ar_done && !r_done) m_axil_rready <= 1'b1;
        end

        read_count++;
        if (regs_fd != 0)
            $fdisplay(regs_fd, "R %0d %0d %04h %08h %0d", INDEX, cycle, read_address, read_data,
                      read_resp);
    endtask

    // ------------------------------------------------------------------------
    // Write and read in a chosen cycle
    // ------------------------------------------------------------------------
    // The valids go out without skew into the cycle that starts at the entry
    // edge. The cycle of the handshake is returned, for a write the later of
    // AW and W, and the cycle in which the response rose. The ready of the
    // response is high from the cycle after the handshake.
    task automatic write_timed(input bit [15:0] address, input bit [31:0] data,
                               output bit [1:0] resp, output longint unsigned taken,
                               output longint unsigned rise);
        bit aw_done;
        bit w_done;
        bit b_done;

        aw_done = 1'b0;
        w_done  = 1'b0;
        b_done  = 1'b0;
        taken   = 0;
        rise    = 0;
        m_axil_awvalid <= 1'b1;
        m_axil_awaddr  <= address;
        m_axil_wvalid  <= 1'b1;
        m_axil_wdata   <= data;
        m_axil_wstrb   <= 4'hF;
        while (!b_done) begin
            @(posedge clk);

            if (aw_done && w_done && m_axil_bvalid && rise == 0) rise = cycle;
            if (aw_done && w_done && m_axil_bvalid && m_axil_bready) begin
                resp   = m_axil_bresp;
                b_done = 1'b1;
                m_axil_bready <= 1'b0;
            end
            if (m_axil_awvalid && m_axil_awready) begin
                aw_done = 1'b1;
                taken   = (cycle > taken) ? cycle : taken;
                m_axil_awvalid <= 1'b0;
            end
            if (m_axil_wvalid && m_axil_wready) begin
                w_done = 1'b1;
                taken  = (cycle > taken) ? cycle : taken;
                m_axil_wvalid <= 1'b0;
            end
            if (aw_done && w_done && !b_done) m_axil_bready <= 1'b1;
        end
    endtask

    task automatic read_timed(input bit [15:0] address, output bit [31:0] data_out,
                              output bit [1:0] resp_out, output longint unsigned taken,
                              output longint unsigned rise);
        bit ar_done;
        bit r_done;

        ar_done = 1'b0;
        r_done  = 1'b0;
        taken   = 0;
        rise    = 0;
        m_axil_arvalid <= 1'b1;
        m_axil_araddr  <= address;
        while (!r_done) begin
            @(posedge clk);

            if (ar_done && m_axil_rvalid && rise == 0) rise = cycle;
            if (ar_done && m_axil_rvalid && m_axil_rready) begin
                data_out = m_axil_rdata;
                resp_out = m_axil_rresp;
                r_done   = 1'b1;
                m_axil_rready <= 1'b0;
            end
            if (m_axil_arvalid && m_axil_arready) begin
                ar_done = 1'b1;
                taken   = cycle;
                m_axil_arvalid <= 1'b0;
            end
            if (ar_done && !r_done) m_axil_rready <= 1'b1;
        end

        read_count++;
        if (regs_fd != 0)
            $fdisplay(regs_fd, "R %0d %0d %04h %08h %0d", INDEX, cycle, address, data_out, resp_out);
    endtask

    function automatic string resp_name(bit [1:0] resp);
        case (resp)
            RESP_OKAY:   return "OKAY";
            RESP_SLVERR: return "SLVERR";
            2'b01:       return "EXOKAY";
            default:     return "DECERR";
        endcase
    endfunction

endmodule
