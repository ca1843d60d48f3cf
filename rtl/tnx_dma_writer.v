// ============================================================================
// tnx_dma_writer.v
// Record assembly, record buffer and AXI4 write channels
// ============================================================================

`include "tnx_defs.vh"

module tnx_dma_writer #(
    parameter AXI_ADDR_W = 40,
    parameter SLOTS      = 8
) (
    input wire clk,
    input wire rst_n,

    // Records from the dB unit
    input  wire                             s_db_valid,
    output wire                             s_db_ready,
    // The record takes only the header fields of the point bundle
    // verilator lint_off UNUSEDSIGNAL
    input  wire [            `TNX_PT_W-1:0] s_db_point,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`TNX_CHAN_N*`TNX_CH_W-1:0] s_db_ch,
    input  wire [            `TNX_PF_W-1:0] s_db_pflags,

    // Ring state
    input  wire [ `TNX_CTX_N*AXI_ADDR_W-1:0] i_ring_base,
    input  wire [`TNX_CTX_N*`TNX_HEAD_W-1:0] i_ring_mask,
    input  wire [            `TNX_CTX_N-1:0] i_ring_reset,
    output wire [`TNX_CTX_N*`TNX_HEAD_W-1:0] o_ring_head,
    output wire [            `TNX_CTX_N-1:0] o_ring_halted,

    // Retirement
    output wire                  o_discard_valid,
    output wire [`TNX_CTX_W-1:0] o_discard_ctx,
    output wire                  o_credit_return,
    output wire                  o_rec_done_valid,
    output wire [`TNX_CTX_W-1:0] o_rec_done_ctx,
    output wire                  o_rec_done_last,
    output wire                  o_rec_done_irq,
    output wire                  o_rec_done_err,

    // AXI4 write address
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [           3:0] m_axi_awid,
    output wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,

    // AXI4 write data
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,

    // AXI4 write response
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,
    // Every record write uses one ID, so the response ID carries nothing
    // verilator lint_off UNUSEDSIGNAL
    input  wire [3:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [1:0] m_axi_bresp
);

    // ------------------------------------------------------------------------
    // Sizes and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam CN           = `TNX_CTX_N;
    localparam CW           = `TNX_CTX_W;
    localparam HW           = `TNX_HEAD_W;
    localparam SEQ_W        = `TNX_SEQ_W;
    localparam FCW_W        = `TNX_FCW_W;
    localparam BEAT_W       = 128;
    localparam SLOT_W       = $clog2(SLOTS);
    localparam BEATS        = 4;
    localparam BEAT_IDX_W   = 2;
    localparam RAM_DEPTH    = SLOTS * BEATS;
    localparam RAM_ADDR_W   = SLOT_W + BEAT_IDX_W;
    localparam USED_W       = SLOT_W + 1;
    localparam OUTSTANDING  = 4;
    localparam WFIFO_DEPTH  = 3;
    localparam BINFO_W      = CW + 2;

    // Ring offsets: the record index lands on address bits [21:6]
    localparam REC_SHIFT    = 6;
    localparam LOW_MSB      = REC_SHIFT + HW - 1;
    localparam HIGH_W       = AXI_ADDR_W - REC_SHIFT - HW;

    localparam [1:0] LAST_BEAT  = 2'd3;

    // Record burst attributes
    localparam [7:0] AW_LEN     = 8'd3;
    localparam [2:0] AW_SIZE    = 3'd4;
    localparam [1:0] BURST_INCR = 2'b01;
    localparam [3:0] AW_CACHE   = 4'b0011;
    localparam [2:0] AW_PROT    = 3'b000;
    localparam [3:0] WRITE_ID   = 4'd0;

    // Assembly states
    localparam [1:0] ASM_IDLE   = 2'd0;
    localparam [1:0] ASM_LOOKUP = 2'd1;
    localparam [1:0] ASM_UPDATE = 2'd2;
    localparam [1:0] ASM_WRITE  = 2'd3;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Out of reset
    // ------------------------------------------------------------------------
    reg active_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= 1'b0;
        end else begin
            active_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Record buffer occupancy
    // ------------------------------------------------------------------------
    reg  [       1:0] asm_state_reg;
    reg  [USED_W-1:0] used_reg;
    reg  [SLOT_W-1:0] alloc_slot_reg;

    wire              db_fire;
    wire              asm_commit;
    wire              slot_release;

    assign s_db_ready = active_reg && (asm_state_reg == ASM_IDLE) && (used_reg != SLOTS[USED_W-1:0]);
    assign db_fire = s_db_valid && s_db_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            used_reg <= {USED_W{1'b0}};
        end else if (asm_commit && !slot_release) begin
            used_reg <= used_reg + 1'b1;
        end else if (slot_release && !asm_commit) begin
            used_reg <= used_reg - 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Assembly register
    // ------------------------------------------------------------------------
    reg [           CW-1:0] asm_ctx_reg;
    reg [        FCW_W-1:0] asm_fcw_reg;
    reg [`TNX_POINTS_W-1:0] asm_index_reg;
    reg [              1:0] asm_kind_reg;
    reg [              2:0] asm_std_reg;
    reg [    `TNX_PF_W-1:0] asm_pflags_reg;
    reg                     asm_last_reg;
    reg                     asm_irq_reg;
    reg [       BEAT_W-1:0] asm_beat1_reg;
    reg [       BEAT_W-1:0] asm_beat2_reg;
    reg [       BEAT_W-1:0] asm_beat3_reg;

    always @(posedge clk) begin
        if (db_fire) begin
            asm_ctx_reg    <= s_db_point[`TNX_PT_CTX];
            asm_fcw_reg    <= s_db_point[`TNX_PT_FCW];
            asm_index_reg  <= s_db_point[`TNX_PT_INDEX];
            asm_kind_reg   <= s_db_point[`TNX_PT_KIND];
            asm_std_reg    <= s_db_point[`TNX_PT_STD];
            asm_last_reg   <= s_db_point[`TNX_PT_LAST];
            asm_irq_reg    <= s_db_point[`TNX_PT_IRQ];
            asm_pflags_reg <= s_db_pflags;
            asm_beat1_reg  <= s_db_ch[0*BEAT_W+:BEAT_W];
            asm_beat2_reg  <= s_db_ch[1*BEAT_W+:BEAT_W];
            asm_beat3_reg  <= {{(BEAT_W - `TNX_CH_W) {1'b0}}, s_db_ch[4*`TNX_CH_W+:`TNX_CH_W]};
        end
    end

    // ------------------------------------------------------------------------
    // Per-context sequence numbers, write indices, heads
    // ------------------------------------------------------------------------
    wire [          CN*SEQ_W-1:0] seq_flat;
    wire [             CN*HW-1:0] write_index_flat;
    wire [             CN*HW-1:0] head_flat;
    wire [                CN-1:0] halted_flat;

    reg  [             SEQ_W-1:0] seq_sel_reg;
    reg  [                HW-1:0] index_sel_reg;
    reg  [                HW-1:0] mask_sel_reg;
    reg  [AXI_ADDR_W-1:REC_SHIFT] base_sel_reg;
    reg                           discard_sel_reg;

    reg  [                  HW:0] offset_low_reg;
    reg  [        AXI_ADDR_W-1:0] rec_addr_reg;
    reg  [        BEAT_IDX_W-1:0] asm_beat_reg;

    reg                           discard_reg;
    reg  [                CW-1:0] discard_ctx_reg;

    wire                          asm_update_fire;
    wire                          asm_write_fire;
    wire                          ram_read;

    assign asm_update_fire = (asm_state_reg == ASM_UPDATE);
    assign asm_write_fire  = (asm_state_reg == ASM_WRITE) && !ram_read;
    assign asm_commit      = asm_write_fire && (asm_beat_reg == LAST_BEAT);

    // Assembly sequence
    always @(posedge clk) begin
        if (!rst_n) begin
            asm_state_reg <= ASM_IDLE;
            asm_beat_reg  <= {BEAT_IDX_W{1'b0}};
        end else begin
            case (asm_state_reg)
                ASM_IDLE: begin
                    if (db_fire) begin
                        asm_state_reg <= ASM_LOOKUP;
                    end
                end

                ASM_LOOKUP: begin
                    asm_state_reg <= ASM_UPDATE;
                end

                ASM_UPDATE: begin
                    asm_beat_reg <= {BEAT_IDX_W{1'b0}};
                    if (discard_sel_reg) begin
                        asm_state_reg <= ASM_IDLE;
                    end else begin
                        asm_state_reg <= ASM_WRITE;
                    end
                end

                default: begin
                    if (asm_write_fire) begin
                        asm_beat_reg <= asm_beat_reg + 1'b1;
                    end
                    if (asm_commit) begin
                        asm_state_reg <= ASM_IDLE;
                    end
                end
            endcase
        end
    end

    // Context lookup
    always @(posedge clk) begin
        if (asm_state_reg == ASM_LOOKUP) begin
            seq_sel_reg     <= seq_flat[asm_ctx_reg*SEQ_W+:SEQ_W];
            index_sel_reg   <= write_index_flat[asm_ctx_reg*HW+:HW];
            mask_sel_reg    <= i_ring_mask[asm_ctx_reg*HW+:HW];
            base_sel_reg    <= i_ring_base[asm_ctx_reg*AXI_ADDR_W+REC_SHIFT+:AXI_ADDR_W-REC_SHIFT];
            discard_sel_reg <= halted_flat[asm_ctx_reg];
        end
    end

    // Record address, low half then carry into the high half. The high half
    // settles in the first write cycle, well before the commit stores it.
    always @(posedge clk) begin
        if (asm_update_fire) begin
            offset_low_reg <= {1'b0, base_sel_reg[LOW_MSB:REC_SHIFT]} + {1'b0, index_sel_reg};
        end
        if (asm_state_reg == ASM_WRITE) begin
            rec_addr_reg <= {
                base_sel_reg[AXI_ADDR_W-1:LOW_MSB+1] + {{(HIGH_W - 1) {1'b0}}, offset_low_reg[HW]},
                offset_low_reg[HW-1:0],
                {REC_SHIFT{1'b0}}
            };
        end
    end

    // Discard of records that reach a halted ring
    always @(posedge clk) begin
        if (!rst_n) begin
            discard_reg <= 1'b0;
        end else begin
            discard_reg <= asm_update_fire && discard_sel_reg;
        end
    end

    always @(posedge clk) begin
        if (asm_update_fire) begin
            discard_ctx_reg <= asm_ctx_reg;
        end
    end

    assign o_discard_valid = discard_reg;
    assign o_discard_ctx   = discard_ctx_reg;

    // ------------------------------------------------------------------------
    // Record buffer RAM
    // ------------------------------------------------------------------------
    reg  [    BEAT_W-1:0] header_beat;
    reg  [    BEAT_W-1:0] write_beat;

    wire [RAM_ADDR_W-1:0] read_addr;
    wire [RAM_ADDR_W-1:0] ram_addr;
    wire [    BEAT_W-1:0] ram_rdata;

    always @(*) begin
        header_beat                = {BEAT_W{1'b0}};
        header_beat[`TNX_RH_SEQ]   = seq_sel_reg;
        header_beat[`TNX_RH_FCW]   = asm_fcw_reg;
        header_beat[`TNX_RH_INDEX] = asm_index_reg;
        header_beat[`TNX_RH_CTX]   = asm_ctx_reg;
        header_beat[`TNX_RH_KIND]  = asm_kind_reg;
        header_beat[`TNX_RH_STD]   = asm_std_reg;
        header_beat[`TNX_RH_FLAGS] = asm_pflags_reg;
    end

    always @(*) begin
        case (asm_beat_reg)
            2'd0:    write_beat = header_beat;
            2'd1:    write_beat = asm_beat1_reg;
            2'd2:    write_beat = asm_beat2_reg;
            default: write_beat = asm_beat3_reg;
        endcase
    end

    assign ram_addr = ram_read ? read_addr : {alloc_slot_reg, asm_beat_reg};

    // W reads take the port first, assembly writes use the idle cycles
    tnx_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(BEAT_W)
    ) u_buffer (
        .clk    (clk),
        .i_en   (ram_read || asm_write_fire),
        .i_we   (!ram_read),
        .i_addr (ram_addr),
        .i_wdata(write_beat),
        .o_rdata(ram_rdata)
    );

    // ------------------------------------------------------------------------
    // Slot records
    // ------------------------------------------------------------------------
    reg [AXI_ADDR_W-1:0] slot_addr_reg [0:SLOTS-1];
    reg [BINFO_W-1:0]    slot_info_reg [0:SLOTS-1];

    always @(posedge clk) begin
        if (asm_commit) begin
            slot_addr_reg[alloc_slot_reg] <= rec_addr_reg;
            slot_info_reg[alloc_slot_reg] <= {asm_irq_reg, asm_last_reg, asm_ctx_reg};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            alloc_slot_reg <= {SLOT_W{1'b0}};
        end else if (asm_commit) begin
            alloc_slot_reg <= alloc_slot_reg + 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Write address channel
    // ------------------------------------------------------------------------
    reg  [    USED_W-1:0] aw_wait_reg;
    reg  [    SLOT_W-1:0] aw_slot_reg;
    reg                   awvalid_reg;
    reg  [AXI_ADDR_W-1:0] awaddr_reg;

    wire                  binfo_ready;
    wire                  aw_load;
    wire                  aw_fire;

    assign aw_fire = awvalid_reg && m_axi_awready;
    assign aw_load = (aw_wait_reg != {USED_W{1'b0}}) && binfo_ready && (!awvalid_reg || m_axi_awready);

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_wait_reg <= {USED_W{1'b0}};
        end else if (asm_commit && !aw_load) begin
            aw_wait_reg <= aw_wait_reg + 1'b1;
        end else if (aw_load && !asm_commit) begin
            aw_wait_reg <= aw_wait_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_slot_reg <= {SLOT_W{1'b0}};
            awvalid_reg <= 1'b0;
        end else begin
            if (aw_load) begin
                aw_slot_reg <= aw_slot_reg + 1'b1;
                awvalid_reg <= 1'b1;
            end else if (aw_fire) begin
                awvalid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (aw_load) begin
            awaddr_reg <= slot_addr_reg[aw_slot_reg];
        end
    end

    assign m_axi_awvalid = awvalid_reg;
    assign m_axi_awid    = WRITE_ID;
    assign m_axi_awaddr  = awaddr_reg;
    assign m_axi_awlen   = AW_LEN;
    assign m_axi_awsize  = AW_SIZE;
    assign m_axi_awburst = BURST_INCR;
    assign m_axi_awcache = AW_CACHE;
    assign m_axi_awprot  = AW_PROT;

    // ------------------------------------------------------------------------
    // Write data channel
    // ------------------------------------------------------------------------
    reg  [    USED_W-1:0] w_wait_reg;
    reg  [    SLOT_W-1:0] w_slot_reg;
    reg  [BEAT_IDX_W-1:0] w_beat_reg;
    reg                   read_pending_reg;
    reg                   read_last_reg;

    wire                  record_start;
    // FIFO room and response count are read only by the bound checker
    // verilator lint_off UNUSEDSIGNAL
    wire                  wfifo_ready;
    // verilator lint_on UNUSEDSIGNAL
    wire [           1:0] wfifo_count;
    wire                  wfifo_valid;
    wire [      BEAT_W:0] wfifo_data;
    wire                  w_fire;
    wire                  w_last_fire;

    // A beat is read only while the FIFO has room for it and the one in flight
    assign ram_read     = ((w_beat_reg != {BEAT_IDX_W{1'b0}}) || (w_wait_reg != {USED_W{1'b0}}))
                        && ({1'b0, wfifo_count} + {2'b00, read_pending_reg} < WFIFO_DEPTH);
    assign record_start = ram_read && (w_beat_reg == {BEAT_IDX_W{1'b0}});
    assign slot_release = ram_read && (w_beat_reg == LAST_BEAT);
    assign read_addr = {w_slot_reg, w_beat_reg};

    always @(posedge clk) begin
        if (!rst_n) begin
            w_wait_reg <= {USED_W{1'b0}};
        end else if (aw_fire && !record_start) begin
            w_wait_reg <= w_wait_reg + 1'b1;
        end else if (record_start && !aw_fire) begin
            w_wait_reg <= w_wait_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            w_slot_reg       <= {SLOT_W{1'b0}};
            w_beat_reg       <= {BEAT_IDX_W{1'b0}};
            read_pending_reg <= 1'b0;
            read_last_reg    <= 1'b0;
        end else begin
            read_pending_reg <= ram_read;
            read_last_reg    <= slot_release;
            if (ram_read) begin
                w_beat_reg <= w_beat_reg + 1'b1;
            end
            if (slot_release) begin
                w_slot_reg <= w_slot_reg + 1'b1;
            end
        end
    end

    tnx_fifo #(
        .WIDTH(BEAT_W + 1),
        .DEPTH(WFIFO_DEPTH)
    ) u_wfifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(read_pending_reg),
        .s_ready(wfifo_ready),
        .s_data ({read_last_reg, ram_rdata}),
        .m_valid(wfifo_valid),
        .m_ready(m_axi_wready),
        .m_data (wfifo_data),
        .o_count(wfifo_count)
    );

    assign m_axi_wvalid = wfifo_valid;
    assign m_axi_wdata  = wfifo_data[BEAT_W-1:0];
    assign m_axi_wlast  = wfifo_data[BEAT_W];
    assign m_axi_wstrb  = {16{1'b1}};
    assign w_fire       = wfifo_valid && m_axi_wready;
    assign w_last_fire  = w_fire && wfifo_data[BEAT_W];

    // ------------------------------------------------------------------------
    // Pipeline credit returns
    // ------------------------------------------------------------------------
    // A last W beat and a discard can meet in one cycle, so returns queue in a
    // counter and leave one per cycle.
    reg [USED_W-1:0] return_count_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            return_count_reg <= {USED_W{1'b0}};
        end else begin
            return_count_reg <= return_count_reg
                              + {{(USED_W - 1) {1'b0}}, w_last_fire}
                              + {{(USED_W - 1) {1'b0}}, discard_reg}
                              - {{(USED_W - 1) {1'b0}}, o_credit_return};
        end
    end

    assign o_credit_return = (return_count_reg != {USED_W{1'b0}});

    // ------------------------------------------------------------------------
    // Write response channel
    // ------------------------------------------------------------------------
    wire               binfo_valid;
    wire [BINFO_W-1:0] binfo_data;
    // verilator lint_off UNUSEDSIGNAL
    wire [        2:0] binfo_count;
    // verilator lint_on UNUSEDSIGNAL
    wire               b_fire;

    tnx_fifo #(
        .WIDTH(BINFO_W),
        .DEPTH(OUTSTANDING)
    ) u_binfo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(aw_load),
        .s_ready(binfo_ready),
        .s_data (slot_info_reg[aw_slot_reg]),
        .m_valid(binfo_valid),
        .m_ready(m_axi_bvalid),
        .m_data (binfo_data),
        .o_count(binfo_count)
    );

    assign m_axi_bready = binfo_valid;
    assign b_fire       = m_axi_bvalid && binfo_valid;

    reg          done_reg;
    reg [CW-1:0] done_ctx_reg;
    reg          done_last_reg;
    reg          done_irq_reg;
    reg          done_err_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            done_reg <= 1'b0;
        end else begin
            done_reg <= b_fire;
        end
    end

    always @(posedge clk) begin
        if (b_fire) begin
            done_ctx_reg  <= binfo_data[CW-1:0];
            done_last_reg <= binfo_data[CW];
            done_irq_reg  <= binfo_data[CW+1];
            done_err_reg  <= (m_axi_bresp != `TNX_RESP_OKAY);
        end
    end

    assign o_rec_done_valid = done_reg;
    assign o_rec_done_ctx   = done_ctx_reg;
    assign o_rec_done_last  = done_last_reg;
    assign o_rec_done_irq   = done_irq_reg;
    assign o_rec_done_err   = done_err_reg;

    // ------------------------------------------------------------------------
    // Per-context sequence number, write index, head and halt
    // ------------------------------------------------------------------------
    genvar g;
    generate
        for (g = 0; g < CN; g = g + 1) begin : g_ctx
            localparam [CW-1:0] CTX = g;

            reg  [SEQ_W-1:0] seq_reg;
            reg  [   HW-1:0] write_index_reg;
            reg  [   HW-1:0] head_reg;
            reg              halted_reg;
            wire             assembled;
            wire             responded;

            assign assembled = asm_update_fire && (asm_ctx_reg == CTX);
            assign responded = done_reg && (done_ctx_reg == CTX);

            // Sequence numbers count discarded records too
            always @(posedge clk) begin
                if (!rst_n) begin
                    seq_reg <= {SEQ_W{1'b0}};
                end else if (assembled) begin
                    seq_reg <= seq_sel_reg + 1'b1;
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    write_index_reg <= {HW{1'b0}};
                end else if (i_ring_reset[g]) begin
                    write_index_reg <= {HW{1'b0}};
                end else if (assembled && !discard_sel_reg) begin
                    write_index_reg <= (index_sel_reg + 1'b1) & mask_sel_reg;
                end
            end

            // Head and halt, in response order
            always @(posedge clk) begin
                if (!rst_n) begin
                    head_reg   <= {HW{1'b0}};
                    halted_reg <= 1'b0;
                end else if (i_ring_reset[g]) begin
                    head_reg   <= {HW{1'b0}};
                    halted_reg <= 1'b0;
                end else if (responded && !halted_reg) begin
                    if (done_err_reg) begin
                        halted_reg <= 1'b1;
                    end else begin
                        head_reg <= (head_reg + 1'b1) & i_ring_mask[g*HW+:HW];
                    end
                end
            end

            assign seq_flat[g*SEQ_W+:SEQ_W]   = seq_reg;
            assign write_index_flat[g*HW+:HW] = write_index_reg;
            assign head_flat[g*HW+:HW]        = head_reg;
            assign halted_flat[g]             = halted_reg;
        end
    endgenerate

    assign o_ring_head   = head_flat;
    assign o_ring_halted = halted_flat;

endmodule
