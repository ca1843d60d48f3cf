// ============================================================================
// tnx_demod_queue.v
// Pending capture starts, in start order
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_queue #(
    parameter TIME_W  = 12,
    parameter POINT_W = `TNX_PT_W,
    // Fewer entries than slots is for layout at reduced size only. The depth
    // must be a power of two, because the pointers wrap by overflow.
    parameter DEPTH   = `TNX_SLOT_N
) (
    input wire clk,
    input wire rst_n,

    // Start from the synthesizer
    input wire                 i_push_valid,
    input wire [  POINT_W-1:0] i_push_point,
    input wire [   TIME_W-1:0] i_push_time,

    // Cut point
    input wire                   i_cut_valid,
    input wire [`TNX_SLOT_W-1:0] i_cut_slot,

    // Next start for the capture controller
    output wire                 o_arm_valid,
    output wire [  POINT_W-1:0] o_arm_point,
    output wire [   TIME_W-1:0] o_arm_time,
    output wire                 o_arm_aborted,
    input  wire                 i_arm_take,

    // Oldest point, leaving with its result
    output wire [  POINT_W-1:0] o_retire_point,
    output wire                 o_retire_aborted,
    input  wire                 i_retire_take,

    output wire [`TNX_SLOT_W:0] o_count
);

    // verilog_format: off
    localparam PTW     = POINT_W;
    localparam SLOT_N  = `TNX_SLOT_N;
    localparam SLOT_W  = `TNX_SLOT_W;
    localparam PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam COUNT_W = SLOT_W + 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Storage
    // ------------------------------------------------------------------------
    reg [    PTW-1:0] point_reg      [0:DEPTH-1];
    reg [ TIME_W-1:0] start_time_reg [0:DEPTH-1];

    reg [  PTR_W-1:0] write_ptr_reg;
    reg [  PTR_W-1:0] arm_ptr_reg;
    reg [  PTR_W-1:0] retire_ptr_reg;
    reg [COUNT_W-1:0] pending_reg;
    reg [COUNT_W-1:0] count_reg;

    always @(posedge clk) begin
        if (i_push_valid) begin
            point_reg[write_ptr_reg]      <= i_push_point;
            start_time_reg[write_ptr_reg] <= i_push_time;
        end
    end

    // ------------------------------------------------------------------------
    // Slot flags
    // ------------------------------------------------------------------------
    // Slots are unique among points holding a pipeline credit, so a cut is
    // recorded against its slot and read when the point is armed or retired.
    reg  [ SLOT_N-1:0] aborted_slot_reg;

    // Slots between start and retirement, read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [ SLOT_N-1:0] live_slot_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    wire [ SLOT_W-1:0] push_slot = i_push_point[`TNX_PT_SLOT];
    wire [ SLOT_W-1:0] arm_slot = point_reg[arm_ptr_reg][`TNX_PT_SLOT];
    wire [ SLOT_W-1:0] retire_slot = point_reg[retire_ptr_reg][`TNX_PT_SLOT];

    wire [ SLOT_N-1:0] push_mask = {{(SLOT_N - 1) {1'b0}}, i_push_valid} << push_slot;
    wire [ SLOT_N-1:0] cut_mask = {{(SLOT_N - 1) {1'b0}}, i_cut_valid} << i_cut_slot;
    wire [ SLOT_N-1:0] retire_mask = {{(SLOT_N - 1) {1'b0}}, i_retire_take} << retire_slot;

    // ------------------------------------------------------------------------
    // Pointers and counts
    // ------------------------------------------------------------------------
    wire [COUNT_W-1:0] push_one = {{(COUNT_W - 1) {1'b0}}, i_push_valid};
    wire [COUNT_W-1:0] arm_one = {{(COUNT_W - 1) {1'b0}}, i_arm_take};
    wire [COUNT_W-1:0] retire_one = {{(COUNT_W - 1) {1'b0}}, i_retire_take};

    always @(posedge clk) begin
        if (!rst_n) begin
            write_ptr_reg    <= {PTR_W{1'b0}};
            arm_ptr_reg      <= {PTR_W{1'b0}};
            retire_ptr_reg   <= {PTR_W{1'b0}};
            pending_reg      <= {COUNT_W{1'b0}};
            count_reg        <= {COUNT_W{1'b0}};
            aborted_slot_reg <= {SLOT_N{1'b0}};
            live_slot_reg    <= {SLOT_N{1'b0}};
        end else begin
            if (i_push_valid) begin
                write_ptr_reg <= write_ptr_reg + 1'b1;
            end
            if (i_arm_take) begin
                arm_ptr_reg <= arm_ptr_reg + 1'b1;
            end
            if (i_retire_take) begin
                retire_ptr_reg <= retire_ptr_reg + 1'b1;
            end
            pending_reg      <= pending_reg + push_one - arm_one;
            count_reg        <= count_reg + push_one - retire_one;
            aborted_slot_reg <= (aborted_slot_reg & ~push_mask) | cut_mask;
            live_slot_reg    <= (live_slot_reg & ~retire_mask) | push_mask;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    wire arm_cut = i_cut_valid && (i_cut_slot == arm_slot);
    wire retire_cut = i_cut_valid && (i_cut_slot == retire_slot);

    assign o_arm_valid      = (pending_reg != {COUNT_W{1'b0}});
    assign o_arm_point      = point_reg[arm_ptr_reg];
    assign o_arm_time       = start_time_reg[arm_ptr_reg];
    assign o_arm_aborted    = aborted_slot_reg[arm_slot] || arm_cut;
    assign o_retire_point   = point_reg[retire_ptr_reg];
    assign o_retire_aborted = aborted_slot_reg[retire_slot] || retire_cut;
    assign o_count          = count_reg;

endmodule
