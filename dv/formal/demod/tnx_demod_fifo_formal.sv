// ============================================================================
// tnx_demod_fifo_formal.sv
// Result FIFO of the demodulator against a shadow count
// ============================================================================

module tnx_demod_fifo_formal (
    input wire clk,
    input wire rst_n_in,

    // Free choices of the environment
    input wire       push_in,
    input wire       aborted_in,
    input wire       pop_in
);

    // Depth as in tnx_demod. Results carry a sequence tag modulo 8 and their
    // aborted flag.
    localparam DEPTH = 4;
    localparam SEQ_W = 3;
    localparam WIDTH = SEQ_W + 1;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Unit
    // ------------------------------------------------------------------------
    wire             s_ready;
    wire             m_valid;
    wire [WIDTH-1:0] m_data;
    wire [      2:0] count;

    reg  [SEQ_W-1:0] push_seq_reg;
    reg  [SEQ_W-1:0] pop_seq_reg;
    reg  [DEPTH-1:0] shadow_aborted;

    wire             push = push_in && s_ready && rst_n;
    wire             pop = pop_in && m_valid && rst_n;

    tnx_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(push_in),
        .s_ready(s_ready),
        .s_data ({push_seq_reg, aborted_in}),
        .m_valid(m_valid),
        .m_ready(pop_in),
        .m_data (m_data),
        .o_count(count)
    );

    // ------------------------------------------------------------------------
    // Shadow
    // ------------------------------------------------------------------------
    wire [SEQ_W-1:0] held = push_seq_reg - pop_seq_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            push_seq_reg <= {SEQ_W{1'b0}};
            pop_seq_reg  <= {SEQ_W{1'b0}};
        end else begin
            if (push) begin
                push_seq_reg <= push_seq_reg + 1'b1;
            end
            if (pop) begin
                pop_seq_reg <= pop_seq_reg + 1'b1;
            end
        end
        if (push) begin
            shadow_aborted[push_seq_reg[1:0]] <= aborted_in;
        end
    end

    // Stored entries from the oldest onward
    reg             store_match;
    reg [SEQ_W-1:0] entry_seq;
    reg [      1:0] entry_slot;
    integer         s;

    always @(*) begin
        store_match = 1'b1;
        for (s = 0; s < DEPTH; s = s + 1) begin
            entry_seq  = pop_seq_reg + s[SEQ_W-1:0];
            entry_slot = u_fifo.rd_ptr_reg + s[1:0];
            if ((s[SEQ_W-1:0] < held) &&
                (u_fifo.mem_reg[entry_slot] != {entry_seq, shadow_aborted[entry_seq[1:0]]})) begin
                store_match = 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            // No overflow, counts follow the handshakes
            count_bound: assert (count <= DEPTH);
            count_exact: assert (count == held);
            ready_room: assert (s_ready == (held != DEPTH));
            valid_held: assert (m_valid == (held != 0));

            // Order kept, aborted flag with its own result
            head_order: assert (!m_valid || (m_data == {pop_seq_reg, shadow_aborted[pop_seq_reg[1:0]]}));

            // Inductive support
            pointers: assert (u_fifo.wr_ptr_reg == u_fifo.rd_ptr_reg + held[1:0]);
            stored: assert (store_match);
        end
    end

endmodule
