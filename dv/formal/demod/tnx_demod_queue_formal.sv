// ============================================================================
// tnx_demod_queue_formal.sv
// Pending start queue against a shadow queue
// ============================================================================

`include "tnx_defs.vh"

module tnx_demod_queue_formal (
    input wire clk,
    input wire rst_n_in,

    // Free choices of the environment
    input wire                   push_in,
    input wire [            6:0] push_point_in,
    input wire [            3:0] push_time_in,
    input wire                   cut_in,
    input wire [`TNX_SLOT_W-1:0] cut_slot_in,
    input wire                   arm_take_in,
    input wire                   retire_take_in
);

    localparam SN = `TNX_SLOT_N;
    localparam SW = `TNX_SLOT_W;
    localparam QW = SW + 1;

    // Points keep the slot field and a sequence tag in the context field
    // and bit 6
    localparam PW = 7;
    localparam TW = 4;

    function automatic [QW-1:0] tag(input [PW-1:0] point);
        tag = {point[6], point[2:0]};
    endfunction

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Shadow queue
    // ------------------------------------------------------------------------
    // Every start carries its sequence number, modulo 16, as its tag and as
    // its start time. Positions are sequence numbers modulo 8.
    reg  [  QW-1:0] push_seq_reg;
    reg  [  QW-1:0] arm_seq_reg;
    reg  [  QW-1:0] retire_seq_reg;
    reg  [  SW-1:0] shadow_slot       [0:SN-1];
    reg  [  SN-1:0] shadow_cut;

    wire [  QW-1:0] count = push_seq_reg - retire_seq_reg;
    wire [  QW-1:0] pending = push_seq_reg - arm_seq_reg;
    wire [  SW-1:0] push_slot = push_point_in[`TNX_PT_SLOT];

    reg  [  SN-1:0] window;
    reg  [  SN-1:0] live;
    integer         s;

    always @(*) begin
        window = {SN{1'b0}};
        live   = {SN{1'b0}};
        for (s = 0; s < SN; s = s + 1) begin
            if (s[QW-1:0] < count) begin
                window[retire_seq_reg[SW-1:0]+s[SW-1:0]] = 1'b1;
                live[shadow_slot[retire_seq_reg[SW-1:0]+s[SW-1:0]]] = 1'b1;
            end
        end
    end

    // Environment rules: a start takes a free slot, a cut names a live slot
    // other than the one starting, the controller arms a pending start and
    // retires an armed one
    wire push = push_in && rst_n;
    wire cut = cut_in && rst_n;
    wire arm_take = arm_take_in && rst_n;
    wire retire_take = retire_take_in && rst_n;

    always @(*) begin
        if (rst_n) begin
            assume (!push_in || !live[push_slot]);
            assume (!push_in || ((tag(push_point_in) == push_seq_reg) && (push_time_in == push_seq_reg)));
            assume (!cut_in || (live[cut_slot_in] && !(push_in && (cut_slot_in == push_slot))));
            assume (!arm_take_in || (pending != 0));
            assume (!retire_take_in || (retire_seq_reg != arm_seq_reg));
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            push_seq_reg   <= {QW{1'b0}};
            arm_seq_reg    <= {QW{1'b0}};
            retire_seq_reg <= {QW{1'b0}};
        end else begin
            if (push) begin
                push_seq_reg <= push_seq_reg + 1'b1;
            end
            if (arm_take) begin
                arm_seq_reg <= arm_seq_reg + 1'b1;
            end
            if (retire_take) begin
                retire_seq_reg <= retire_seq_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        for (s = 0; s < SN; s = s + 1) begin
            if (cut && window[s] && (shadow_slot[s] == cut_slot_in)) begin
                shadow_cut[s] <= 1'b1;
            end
        end
        if (push) begin
            shadow_slot[push_seq_reg[SW-1:0]] <= push_slot;
            shadow_cut[push_seq_reg[SW-1:0]]  <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Unit
    // ------------------------------------------------------------------------
    wire                 arm_valid;
    wire [       PW-1:0] arm_point;
    wire [       TW-1:0] arm_time;
    wire                 arm_aborted;
    wire [       PW-1:0] retire_point;
    wire                 retire_aborted;
    wire [       SW:0] queue_count;

    tnx_demod_queue #(
        .TIME_W (TW),
        .POINT_W(PW)
    ) u_queue (
        .clk             (clk),
        .rst_n           (rst_n),
        .i_push_valid    (push),
        .i_push_point    (push_point_in),
        .i_push_time     (push_time_in),
        .i_cut_valid     (cut),
        .i_cut_slot      (cut_slot_in),
        .o_arm_valid     (arm_valid),
        .o_arm_point     (arm_point),
        .o_arm_time      (arm_time),
        .o_arm_aborted   (arm_aborted),
        .i_arm_take      (arm_take),
        .o_retire_point  (retire_point),
        .o_retire_aborted(retire_aborted),
        .i_retire_take   (retire_take),
        .o_count         (queue_count)
    );

    // ------------------------------------------------------------------------
    // Expected heads
    // ------------------------------------------------------------------------
    wire [SW-1:0] arm_position = arm_seq_reg[SW-1:0];
    wire [SW-1:0] retire_position = retire_seq_reg[SW-1:0];

    wire arm_cut_expect = shadow_cut[arm_position] || (cut && (cut_slot_in == shadow_slot[arm_position]));
    wire retire_cut_expect = shadow_cut[retire_position] ||
        (cut && (cut_slot_in == shadow_slot[retire_position]));

    // Stored entries and slot flags, the inductive part of the proof
    reg          store_match;
    reg          flag_match;
    reg          slots_distinct;
    reg [QW-1:0] position_seq;
    integer      t;

    always @(*) begin
        store_match    = 1'b1;
        flag_match     = 1'b1;
        slots_distinct = 1'b1;
        for (s = 0; s < SN; s = s + 1) begin
            position_seq = retire_seq_reg + s[QW-1:0];
            if (s[QW-1:0] < count) begin
                if ((u_queue.point_reg[position_seq[SW-1:0]][`TNX_PT_SLOT] != shadow_slot[position_seq[SW-1:0]]) ||
                    (tag(u_queue.point_reg[position_seq[SW-1:0]]) != position_seq) ||
                    (u_queue.start_time_reg[position_seq[SW-1:0]] != position_seq)) begin
                    store_match = 1'b0;
                end
                if (u_queue.aborted_slot_reg[shadow_slot[position_seq[SW-1:0]]] != shadow_cut[position_seq[SW-1:0]]) begin
                    flag_match = 1'b0;
                end
                for (t = 0; t < SN; t = t + 1) begin
                    if ((t < s) && (shadow_slot[position_seq[SW-1:0]] ==
                                    shadow_slot[retire_seq_reg[SW-1:0]+t[SW-1:0]])) begin
                        slots_distinct = 1'b0;
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            // No overflow, counts follow the handshakes
            count_bound: assert (queue_count <= SN);
            count_exact: assert (queue_count == count);
            pending_exact: assert (u_queue.pending_reg == pending);
            arm_valid_pending: assert (arm_valid == (pending != 0));
            armed_held: assert (pending <= count);
            live_slots: assert (u_queue.live_slot_reg == live);

            // Order kept, start time with its point
            arm_order: assert (!arm_valid || ((tag(arm_point) == arm_seq_reg) &&
                (arm_time == arm_seq_reg) && (arm_point[`TNX_PT_SLOT] == shadow_slot[arm_position])));
            retire_order: assert ((count == 0) || ((tag(retire_point) == retire_seq_reg) &&
                (retire_point[`TNX_PT_SLOT] == shadow_slot[retire_position])));

            // Abort flag with its own point
            arm_abort: assert (!arm_valid || (arm_aborted == arm_cut_expect));
            retire_abort: assert ((count == 0) || (retire_aborted == retire_cut_expect));

            // Inductive support
            pointers: assert ((u_queue.write_ptr_reg == push_seq_reg[SW-1:0]) &&
                (u_queue.arm_ptr_reg == arm_seq_reg[SW-1:0]) && (u_queue.retire_ptr_reg == retire_seq_reg[SW-1:0]));
            stored: assert (store_match);
            flags: assert (flag_match);
            distinct: assert (slots_distinct);
        end
    end

endmodule
