// ============================================================================
// tnx_gate_flops.v
// Flip-flop cell models for the Verilator gate-level build
// ============================================================================

`timescale 1ps / 1ps

// These replace the PDK's flip-flops, which are user-defined primitives, in
// the Verilator build only. A case on an instance whose context unit alone
// was a netlist wrote no record with the primitives in Verilator, while in
// Icarus that netlist raised its first claim and AXI4 write in the same
// cycles as the RTL. Latches, clock gates, scan and set/reset flops have no
// model here, so a netlist that uses them fails to elaborate.

// ----------------------------------------------------------------------------
// Rising edge
// ----------------------------------------------------------------------------
module DFFHQNx1_ASAP7_75t_R (output reg QN, input wire D, input wire CLK);
    always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (output reg QN, input wire D, input wire CLK);
    always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (output reg QN, input wire D, input wire CLK);
    always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (output reg Q, input wire D, input wire CLK);
    always @(posedge CLK) Q <= D;
endmodule

// ----------------------------------------------------------------------------
// Falling edge
// ----------------------------------------------------------------------------
module DFFLQNx1_ASAP7_75t_R (output reg QN, input wire D, input wire CLK);
    always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (output reg QN, input wire D, input wire CLK);
    always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (output reg QN, input wire D, input wire CLK);
    always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (output reg Q, input wire D, input wire CLK);
    always @(negedge CLK) Q <= D;
endmodule
