// ============================================================================
// tnx_tb_axil_monitor.sv
// AXI4-Lite slave response monitor
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_tb_axil_monitor
    import tnx_tb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic        clk,
    input logic        rst_n,

    input logic        awvalid,
    input logic        awready,
    input logic        wvalid,
    input logic        wready,
    input logic        bvalid,
    input logic        bready,
    input logic [1:0]  bresp,
    input logic        arvalid,
    input logic        arready,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [1:0]  rresp
);

    logic        b_wait     = 1'b0;
    logic        r_wait     = 1'b0;
    logic [1:0]  b_held     = '0;
    logic [33:0] r_held     = '0;
    logic        reset_seen = 1'b0;
    int          aw_count   = 0;
    int          w_count    = 0;
    int          b_count    = 0;
    int          ar_count   = 0;
    int          r_count    = 0;

    function automatic bit legal_resp(logic [1:0] resp);
        return resp == RESP_OKAY || resp == RESP_SLVERR;
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin

            // Outputs settle one edge into a synchronous reset
            if (reset_seen && (awready || wready || arready || bvalid || rvalid))
                tb_error($sformatf("inst %0d: AXI4-Lite ready or valid asserted during reset", INDEX));
            reset_seen = 1'b1;
            b_wait     = 1'b0;
            r_wait     = 1'b0;
            aw_count   = 0;
            w_count    = 0;
            b_count    = 0;
            ar_count   = 0;
            r_count    = 0;
        end else begin
            reset_seen = 1'b0;

            // Response held until taken
            if (b_wait && !bvalid) tb_error($sformatf("inst %0d: BVALID dropped before BREADY", INDEX));
            if (b_wait && bvalid && bresp != b_held)
                tb_error($sformatf("inst %0d: BRESP changed before BREADY", INDEX));
            if (r_wait && !rvalid) tb_error($sformatf("inst %0d: RVALID dropped before RREADY", INDEX));
            if (r_wait && rvalid && {rresp, rdata} != r_held)
                tb_error($sformatf("inst %0d: RDATA or RRESP changed before RREADY", INDEX));
            b_wait = bvalid && !bready;
            r_wait = rvalid && !rready;
            b_held = bresp;
            r_held = {rresp, rdata};

            // Response codes
            if (bvalid && !legal_resp(bresp))
                tb_error($sformatf("inst %0d: BRESP %0d is neither OKAY nor SLVERR", INDEX, bresp));
            if (rvalid && !legal_resp(rresp))
                tb_error($sformatf("inst %0d: RRESP %0d is neither OKAY nor SLVERR", INDEX, rresp));

            // Response only after its request
            if (bvalid && (aw_count <= b_count || w_count <= b_count))
                tb_error($sformatf("inst %0d: BVALID without a completed write request", INDEX));
            if (rvalid && ar_count <= r_count)
                tb_error($sformatf("inst %0d: RVALID without a read request", INDEX));

            if (awvalid && awready) aw_count++;
            if (wvalid && wready) w_count++;
            if (bvalid && bready) b_count++;
            if (arvalid && arready) ar_count++;
            if (rvalid && rready) r_count++;
        end
    end

endmodule
