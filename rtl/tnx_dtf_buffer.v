// ============================================================================
// tnx_dtf_buffer.v
// Transform buffer of two parity banks
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_buffer (
    input wire clk,

    input wire [                     1:0] i_read_bank,
    input wire [`TNX_DTF_BANK_ADDR_W-1:0] i_read_addr0,
    input wire [`TNX_DTF_BANK_ADDR_W-1:0] i_read_addr1,

    input wire [                     1:0] i_write_bank,
    input wire [`TNX_DTF_BANK_ADDR_W-1:0] i_write_addr0,
    input wire [`TNX_DTF_BANK_ADDR_W-1:0] i_write_addr1,
    input wire [ `TNX_DTF_BUF_WORD_W-1:0] i_write_data0,
    input wire [ `TNX_DTF_BUF_WORD_W-1:0] i_write_data1,

    output wire [`TNX_DTF_BUF_WORD_W-1:0] o_read_data0,
    output wire [`TNX_DTF_BUF_WORD_W-1:0] o_read_data1
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam COMP_W  = `TNX_DTF_BUF_COMP_W;
    localparam DEPTH   = `TNX_DTF_BANK_DEPTH;
    localparam ADDR_W  = `TNX_DTF_BANK_ADDR_W;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Bank ports
    // ------------------------------------------------------------------------
    // A write wins the port. The sequencer never asks for both in one cycle.
    wire [ADDR_W-1:0] bank0_addr = i_write_bank[0] ? i_write_addr0 : i_read_addr0;
    wire [ADDR_W-1:0] bank1_addr = i_write_bank[1] ? i_write_addr1 : i_read_addr1;
    wire              bank0_en = i_read_bank[0] || i_write_bank[0];
    wire              bank1_en = i_read_bank[1] || i_write_bank[1];

    // ------------------------------------------------------------------------
    // Bank 0
    // ------------------------------------------------------------------------
    tnx_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(COMP_W)
    ) u_bank0_re (
        .clk    (clk),
        .i_en   (bank0_en),
        .i_we   (i_write_bank[0]),
        .i_addr (bank0_addr),
        .i_wdata(i_write_data0[COMP_W-1:0]),
        .o_rdata(o_read_data0[COMP_W-1:0])
    );

    tnx_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(COMP_W)
    ) u_bank0_im (
        .clk    (clk),
        .i_en   (bank0_en),
        .i_we   (i_write_bank[0]),
        .i_addr (bank0_addr),
        .i_wdata(i_write_data0[2*COMP_W-1:COMP_W]),
        .o_rdata(o_read_data0[2*COMP_W-1:COMP_W])
    );

    // ------------------------------------------------------------------------
    // Bank 1
    // ------------------------------------------------------------------------
    tnx_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(COMP_W)
    ) u_bank1_re (
        .clk    (clk),
        .i_en   (bank1_en),
        .i_we   (i_write_bank[1]),
        .i_addr (bank1_addr),
        .i_wdata(i_write_data1[COMP_W-1:0]),
        .o_rdata(o_read_data1[COMP_W-1:0])
    );

    tnx_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(COMP_W)
    ) u_bank1_im (
        .clk    (clk),
        .i_en   (bank1_en),
        .i_we   (i_write_bank[1]),
        .i_addr (bank1_addr),
        .i_wdata(i_write_data1[2*COMP_W-1:COMP_W]),
        .o_rdata(o_read_data1[2*COMP_W-1:COMP_W])
    );

endmodule
