// ============================================================================
// tnx_vec_correct.v
// Correction operations of each point, in point order
// ============================================================================

`include "tnx_defs.vh"

module tnx_vec_correct #(
    parameter SLOTS  = 3,
    parameter SLOT_W = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [  SLOTS-1:0] i_slot_ready,
    input wire [  SLOTS-1:0] i_slot_rl,
    input wire [4*SLOTS-1:0] i_slot_mask,
    input wire               i_wake,

    output wire              o_take,
    output wire [SLOT_W-1:0] o_take_slot,

    output wire              o_op_valid,
    output wire [SLOT_W-1:0] o_op_slot,
    output wire [       3:0] o_op_x,
    output wire [       3:0] o_op_y,
    output wire [       3:0] o_op_z,
    output wire              o_op_z_zero,
    output wire              o_op_subtract,
    output wire [       3:0] o_op_dest,
    output wire              o_op_write,
    output wire              o_op_last,
    output wire              o_op_wake
);

    // ------------------------------------------------------------------------
    // Slot entries
    // ------------------------------------------------------------------------
    localparam [3:0] ENTRY_A = 4'd0;
    localparam [3:0] ENTRY_TERM = 4'd6;
    localparam [3:0] ENTRY_U = 4'd10;
    localparam [3:0] ENTRY_V = 4'd11;
    localparam [3:0] ENTRY_DEN = 4'd11;

    localparam [SLOT_W-1:0] SLOT_LAST = SLOTS - 1;

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam [2:0] STATE_IDLE = 3'd0;
    localparam [2:0] STATE_RL_U = 3'd1;
    localparam [2:0] STATE_RL_V = 3'd2;
    localparam [2:0] STATE_RL_WAIT = 3'd3;
    localparam [2:0] STATE_RL_DEN = 3'd4;
    localparam [2:0] STATE_NEXT = 3'd5;
    localparam [2:0] STATE_MARK = 3'd6;

    reg  [       2:0] state_reg;
    reg  [       2:0] state_next;
    reg  [SLOT_W-1:0] slot_reg;
    reg  [       3:0] pending_reg;

    wire              ready = i_slot_ready[slot_reg];
    wire              rl = i_slot_rl[slot_reg];
    wire [       3:0] mask = i_slot_mask[slot_reg*4+:4];

    // Lowest pending pair. A return-loss point has exactly its own pair in
    // the mask.
    reg  [       1:0] pair;

    always @(*) begin
        if (pending_reg[0]) begin
            pair = 2'd0;
        end else if (pending_reg[1]) begin
            pair = 2'd1;
        end else if (pending_reg[2]) begin
            pair = 2'd2;
        end else begin
            pair = 2'd3;
        end
    end

    wire [3:0] pair_bit = 4'd1 << pair;
    wire [3:0] pair_b = 4'd1 + {2'b00, pair};
    wire pair_final = ((pending_reg & ~pair_bit) == 4'd0);
    wire       point_end = (state_reg == STATE_RL_DEN) || (state_reg == STATE_MARK) || ((state_reg == STATE_NEXT) && pair_final);

    always @(*) begin
        state_next = state_reg;
        case (state_reg)
            STATE_IDLE: begin
                if (ready) begin
                    if (rl) begin
                        state_next = STATE_RL_U;
                    end else if (mask != 4'd0) begin
                        state_next = STATE_NEXT;
                    end else begin
                        state_next = STATE_MARK;
                    end
                end
            end
            STATE_RL_U: begin
                state_next = STATE_RL_V;
            end
            STATE_RL_V: begin
                state_next = STATE_RL_WAIT;
            end
            STATE_RL_WAIT: begin
                if (i_wake) begin
                    state_next = STATE_RL_DEN;
                end
            end
            STATE_NEXT: begin
                if (pair_final) begin
                    state_next = STATE_IDLE;
                end
            end
            default: begin
                state_next = STATE_IDLE;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg   <= STATE_IDLE;
            slot_reg    <= {SLOT_W{1'b0}};
            pending_reg <= 4'd0;
        end else begin
            state_reg <= state_next;
            if ((state_reg == STATE_IDLE) && ready) begin
                pending_reg <= mask;
            end else if (state_reg == STATE_NEXT) begin
                pending_reg <= pending_reg & ~pair_bit;
            end
            if (point_end) begin
                slot_reg <= (slot_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
            end
        end
    end

    assign o_take      = (state_reg == STATE_IDLE) && ready;
    assign o_take_slot = slot_reg;

    // ------------------------------------------------------------------------
    // Operations
    // ------------------------------------------------------------------------
    // u = b - E_D a, v = E_T a, den = E_S u + v for the own pair. A NEXT pair
    // p gets den = a N_p. A point without correction sends one empty
    // operation so that its completion keeps its place in the order.
    reg [3:0] op_x;
    reg [3:0] op_y;
    reg [3:0] op_z;
    reg       op_z_zero;
    reg       op_subtract;
    reg [3:0] op_dest;
    reg       op_write;
    reg       op_wake;

    always @(*) begin
        op_x        = ENTRY_A;
        op_y        = ENTRY_TERM;
        op_z        = ENTRY_A;
        op_z_zero   = 1'b1;
        op_subtract = 1'b0;
        op_dest     = ENTRY_U;
        op_write    = 1'b1;
        op_wake     = 1'b0;
        case (state_reg)
            STATE_RL_U: begin
                op_z        = pair_b;
                op_z_zero   = 1'b0;
                op_subtract = 1'b1;
            end
            STATE_RL_V: begin
                op_y    = ENTRY_TERM + 4'd1;
                op_dest = ENTRY_V;
                op_wake = 1'b1;
            end
            STATE_RL_DEN: begin
                op_x      = ENTRY_U;
                op_y      = ENTRY_TERM + 4'd2;
                op_z      = ENTRY_V;
                op_z_zero = 1'b0;
                op_dest   = ENTRY_DEN + pair_b;
            end
            STATE_NEXT: begin
                op_y    = ENTRY_TERM + {2'b00, pair};
                op_dest = ENTRY_DEN + pair_b;
            end
            default: begin
                op_write = 1'b0;
            end
        endcase
    end

    assign o_op_valid    = (state_reg != STATE_IDLE) && (state_reg != STATE_RL_WAIT);
    assign o_op_slot     = slot_reg;
    assign o_op_x        = op_x;
    assign o_op_y        = op_y;
    assign o_op_z        = op_z;
    assign o_op_z_zero   = op_z_zero;
    assign o_op_subtract = op_subtract;
    assign o_op_dest     = op_dest;
    assign o_op_write    = op_write;
    assign o_op_last     = point_end;
    assign o_op_wake     = op_wake;

endmodule
