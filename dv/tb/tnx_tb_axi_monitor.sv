// ============================================================================
// tnx_tb_axi_monitor.sv
// AXI4 master protocol monitor
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_tb_axi_monitor
    import tnx_tb_pkg::*;
#(
    parameter int INDEX  = 0,
    parameter int ADDR_W = 40
) (
    input logic              clk,
    input logic              rst_n,

    input logic              awvalid,
    input logic              awready,
    input logic [3:0]        awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0]        awlen,
    input logic [2:0]        awsize,
    input logic [1:0]        awburst,
    input logic [3:0]        awcache,
    input logic [2:0]        awprot,
    input logic              wvalid,
    input logic              wready,
    input logic [127:0]      wdata,
    input logic [15:0]       wstrb,
    input logic              wlast,
    input logic              bvalid,
    input logic              bready,
    input logic              arvalid,
    input logic              arready,
    input logic [3:0]        arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0]        arlen,
    input logic [2:0]        arsize,
    input logic [1:0]        arburst,
    input logic [3:0]        arcache,
    input logic [2:0]        arprot,
    input logic              rready
);

    localparam int       MAX_BEATS = 16;
    localparam int       BEAT_SIZE = 4;
    localparam int       PAGE      = 4096;
    localparam int       MAX_OPEN  = 4;
    localparam bit [3:0] RECORD_ID = 4'd0;
    localparam bit [3:0] CACHE     = 4'b0011;
    localparam bit [2:0] PROT      = 3'b000;

    typedef struct packed {
        logic [3:0]        id;
        logic [ADDR_W-1:0] addr;
        logic [7:0]        len;
        logic [2:0]        size;
        logic [1:0]        burst;
        logic [3:0]        cache;
        logic [2:0]        prot;
    } addr_beat_t;

    typedef struct packed {
        logic [127:0] data;
        logic [15:0]  strb;
        logic         last;
    } data_beat_t;

    addr_beat_t aw_now;
    addr_beat_t aw_held;
    addr_beat_t ar_now;
    addr_beat_t ar_held;
    data_beat_t w_now;
    data_beat_t w_held;
    logic       aw_wait    = 1'b0;
    logic       w_wait     = 1'b0;
    logic       ar_wait    = 1'b0;
    logic       reset_seen = 1'b0;
    int         aw_lengths [$];
    int         w_lengths [$];
    int         w_count    = 0;
    int         aw_open    = 0;
    int         w_open     = 0;

    assign aw_now = '{awid, awaddr, awlen, awsize, awburst, awcache, awprot};
    assign ar_now = '{arid, araddr, arlen, arsize, arburst, arcache, arprot};
    assign w_now  = '{wdata, wstrb, wlast};

    function automatic void check_burst(string channel, addr_beat_t beat);
        longint unsigned offset;
        offset = 64'(beat.addr) % 64'(PAGE);
        if (beat.burst != 2'b01)
            tb_error($sformatf("inst %0d: %s burst type %0d is not INCR", INDEX, channel, beat.burst));
        if (beat.size != 3'(BEAT_SIZE))
            tb_error($sformatf("inst %0d: %s size %0d is not 16 bytes", INDEX, channel, beat.size));
        if (int'(beat.len) + 1 > MAX_BEATS)
            tb_error($sformatf("inst %0d: %s burst of %0d beats", INDEX, channel, int'(beat.len) + 1));
        if (offset + (64'(beat.len) + 1) * 16 > 64'(PAGE))
            tb_error($sformatf("inst %0d: %s burst at %0h, %0d beats crosses 4 KB", INDEX, channel,
                               beat.addr, int'(beat.len) + 1));
        if (beat.cache != CACHE)
            tb_error($sformatf("inst %0d: %s cache 0x%0h is not 0x3", INDEX, channel, beat.cache));
        if (beat.prot != PROT)
            tb_error($sformatf("inst %0d: %s protection %0d is not 0", INDEX, channel, beat.prot));
    endfunction

    // A read must lie in a list, calibration table or limit line that the
    // host pointed the instance at, and carry the ARID of that client
    function automatic void check_read_client(addr_beat_t beat);
        longint unsigned low;
        longint unsigned high;
        bit [15:0]       readers;
        string           names;

        low     = 64'(beat.addr);
        high    = low + (64'(beat.len) + 1) * 16;
        readers = '0;
        foreach (read_windows[INDEX][w])
            if (low >= read_windows[INDEX][w].low && high <= read_windows[INDEX][w].high)
                readers[read_windows[INDEX][w].id] = 1'b1;
        if (readers == '0) begin
            tb_error($sformatf("inst %0d: read at %0h of %0d beats, ARID %0d, outside every %s", INDEX,
                               beat.addr, int'(beat.len) + 1, beat.id,
                               "list, calibration table and limit line"));
            return;
        end
        if (!readers[beat.id]) begin
            names = "";
            if (readers[LIST_ID]) names = {names, " list (1)"};
            if (readers[CAL_ID]) names = {names, " calibration (2)"};
            if (readers[LIMIT_ID]) names = {names, " limit (3)"};
            tb_error($sformatf("inst %0d: read at %0h with ARID %0d, where the host placed:%s", INDEX,
                               beat.addr, beat.id, names));
        end
        if (beat.id == LIST_ID && beat.len != 0)
            tb_error($sformatf("inst %0d: list read of %0d beats", INDEX, int'(beat.len) + 1));
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin

            // Outputs settle one edge into a synchronous reset
            if (reset_seen && (awvalid || wvalid || arvalid || bready || rready))
                tb_error($sformatf("inst %0d: AXI4 valid or ready asserted during reset", INDEX));
            reset_seen = 1'b1;
            aw_wait    = 1'b0;
            w_wait     = 1'b0;
            ar_wait    = 1'b0;
            aw_lengths.delete();
            w_lengths.delete();
            w_count    = 0;
            aw_open    = 0;
            w_open     = 0;
        end else begin
            reset_seen = 1'b0;

            // Valid held, payload stable
            if (aw_wait && !awvalid) tb_error($sformatf("inst %0d: AWVALID dropped before AWREADY", INDEX));
            if (aw_wait && awvalid && aw_now != aw_held)
                tb_error($sformatf("inst %0d: AW payload changed before AWREADY", INDEX));
            if (w_wait && !wvalid) tb_error($sformatf("inst %0d: WVALID dropped before WREADY", INDEX));
            if (w_wait && wvalid && w_now != w_held)
                tb_error($sformatf("inst %0d: W payload changed before WREADY", INDEX));
            if (ar_wait && !arvalid) tb_error($sformatf("inst %0d: ARVALID dropped before ARREADY", INDEX));
            if (ar_wait && arvalid && ar_now != ar_held)
                tb_error($sformatf("inst %0d: AR payload changed before ARREADY", INDEX));

            aw_wait = awvalid && !awready;
            w_wait  = wvalid && !wready;
            ar_wait = arvalid && !arready;
            aw_held = aw_now;
            w_held  = w_now;
            ar_held = ar_now;

            // Burst shape
            if (awvalid && awready) begin
                check_burst("AW", aw_now);
                if (awid != RECORD_ID)
                    tb_error($sformatf("inst %0d: write with AWID %0d", INDEX, awid));
                aw_lengths.push_back(int'(awlen) + 1);
            end
            if (arvalid && arready) begin
                check_burst("AR", ar_now);
                check_read_client(ar_now);
            end

            // WLAST placement and whole-word records
            if (wvalid && wready) begin
                if (wstrb != '1)
                    tb_error($sformatf("inst %0d: W beat with WSTRB 0x%04h, records use all ones",
                                       INDEX, wstrb));
                w_count++;
                if (wlast) begin
                    w_lengths.push_back(w_count);
                    w_count = 0;
                end else if (w_count >= MAX_BEATS) begin
                    tb_error($sformatf("inst %0d: %0d W beats without WLAST", INDEX, w_count));
                    w_count = 0;
                end
            end
            while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
                int expected;
                int seen;
                expected = aw_lengths.pop_front();
                seen     = w_lengths.pop_front();
                if (expected != seen)
                    tb_error($sformatf("inst %0d: WLAST after %0d beats of a %0d-beat burst",
                                       INDEX, seen, expected));
            end

            // Record bursts outstanding, counted by address and by data
            if (awvalid && awready) aw_open++;
            if (wvalid && wready && wlast) w_open++;
            if (bvalid && bready) begin
                aw_open--;
                w_open--;
            end
            if (aw_open > MAX_OPEN || w_open > MAX_OPEN)
                tb_error($sformatf("inst %0d: %0d write bursts outstanding by address, %0d by data, at most %0d",
                                   INDEX, aw_open, w_open, MAX_OPEN));
        end
    end

endmodule
