// ============================================================================
// tnx_gate_macros.v
// SRAM macro models for gate-level simulation
// ============================================================================

`timescale 1ps / 1ps

// The PDK's own models cannot stand in here. Its fakeram7_2048x39 ORs each
// write into the old word and reads X while ce_in is low, and its
// fakeram7_64x256 is an empty black box. Both models below behave as the
// behavioral branch of tnx_ram_sp, so the netlist is simulated against the
// memory behaviour that the RTL tests assumed.

// ----------------------------------------------------------------------------
// 2048 x 39
// ----------------------------------------------------------------------------
module fakeram7_2048x39 (
    output reg  [38:0] rd_out,
    input  wire [10:0] addr_in,
    input  wire        we_in,
    input  wire [38:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

    reg [38:0] mem [0:2047];

    always @(posedge clk) begin
        if (ce_in) begin
            if (we_in)
                mem[addr_in] <= wd_in;
            else
                rd_out <= mem[addr_in];
        end
    end

endmodule

// ----------------------------------------------------------------------------
// 64 x 256
// ----------------------------------------------------------------------------
module fakeram7_64x256 (
    output reg  [255:0] rd_out,
    input  wire [5:0]   addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

    reg [255:0] mem [0:63];

    always @(posedge clk) begin
        if (ce_in) begin
            if (we_in)
                mem[addr_in] <= wd_in;
            else
                rd_out <= mem[addr_in];
        end
    end

endmodule
