// ============================================================================
// m91_miter.sv
// Read side against its m91 mutant
// ============================================================================

`include "tnx_dtf_defs.vh"

`define SAME(name) (gold.name == gate.name)

module tnx_m91_miter #(
    parameter AXI_ADDR_W = 40,
    parameter INFO_DEPTH = `TNX_DTF_READS_MAX
) (
    input wire clk,
    input wire rst_n_in,
    input wire i_job_start,
    input wire i_job_stop,
    input wire i_job_halt,
    input wire [AXI_ADDR_W-1:0] i_job_in_addr,
    input wire [`TNX_DTF_STRIDE_W-1:0] i_job_stride,
    input wire [`TNX_DTF_RING_W-1:0] i_job_ring,
    input wire [`TNX_DTF_START_W-1:0] i_job_first,
    input wire [`TNX_DTF_COUNT_W-1:0] i_job_n,
    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire [3:0] m_axi_rid,
    input wire m_axi_rlast,
    input wire [127:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_entry_ready
);

    // ------------------------------------------------------------------------
    // Reset in the first cycle, and at any time later
    // ------------------------------------------------------------------------
    reg  init_done = 1'b0;
    wire rst_n = rst_n_in && init_done;

    always @(posedge clk) begin
        init_done <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Register block rules: the submit checks keep the input address and the
    // stride 8-byte aligned
    // ------------------------------------------------------------------------
    always @(*) begin
        assume (i_job_in_addr[2:0] == 3'd0);
        assume (i_job_stride[2:0] == 3'd0);
    end

    // ------------------------------------------------------------------------
    // Both copies
    // ------------------------------------------------------------------------
    wire gold_m_axi_arvalid;
    wire gate_m_axi_arvalid;
    wire [3:0] gold_m_axi_arid;
    wire [3:0] gate_m_axi_arid;
    wire [AXI_ADDR_W-1:0] gold_m_axi_araddr;
    wire [AXI_ADDR_W-1:0] gate_m_axi_araddr;
    wire [7:0] gold_m_axi_arlen;
    wire [7:0] gate_m_axi_arlen;
    wire [2:0] gold_m_axi_arsize;
    wire [2:0] gate_m_axi_arsize;
    wire [1:0] gold_m_axi_arburst;
    wire [1:0] gate_m_axi_arburst;
    wire [3:0] gold_m_axi_arcache;
    wire [3:0] gate_m_axi_arcache;
    wire [2:0] gold_m_axi_arprot;
    wire [2:0] gate_m_axi_arprot;
    wire gold_m_axi_rready;
    wire gate_m_axi_rready;
    wire gold_m_entry_valid;
    wire gate_m_entry_valid;
    wire [`TNX_DTF_ENTRY_W-1:0] gold_m_entry_data;
    wire [`TNX_DTF_ENTRY_W-1:0] gate_m_entry_data;
    wire gold_o_fetch_error;
    wire gate_o_fetch_error;
    wire gold_o_fetch_idle;
    wire gate_o_fetch_idle;

    tnx_dtf_fetch #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) gold (
        .clk(clk),
        .rst_n(rst_n),
        .i_job_start(i_job_start),
        .i_job_stop(i_job_stop),
        .i_job_halt(i_job_halt),
        .i_job_in_addr(i_job_in_addr),
        .i_job_stride(i_job_stride),
        .i_job_ring(i_job_ring),
        .i_job_first(i_job_first),
        .i_job_n(i_job_n),
        .m_axi_arready(m_axi_arready),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rid(m_axi_rid),
        .m_axi_rlast(m_axi_rlast),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_entry_ready(m_entry_ready),
        .m_axi_arvalid(gold_m_axi_arvalid),
        .m_axi_arid(gold_m_axi_arid),
        .m_axi_araddr(gold_m_axi_araddr),
        .m_axi_arlen(gold_m_axi_arlen),
        .m_axi_arsize(gold_m_axi_arsize),
        .m_axi_arburst(gold_m_axi_arburst),
        .m_axi_arcache(gold_m_axi_arcache),
        .m_axi_arprot(gold_m_axi_arprot),
        .m_axi_rready(gold_m_axi_rready),
        .m_entry_valid(gold_m_entry_valid),
        .m_entry_data(gold_m_entry_data),
        .o_fetch_error(gold_o_fetch_error),
        .o_fetch_idle(gold_o_fetch_idle)
    );

    tnx_dtf_fetch_mutant #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) gate (
        .clk(clk),
        .rst_n(rst_n),
        .i_job_start(i_job_start),
        .i_job_stop(i_job_stop),
        .i_job_halt(i_job_halt),
        .i_job_in_addr(i_job_in_addr),
        .i_job_stride(i_job_stride),
        .i_job_ring(i_job_ring),
        .i_job_first(i_job_first),
        .i_job_n(i_job_n),
        .m_axi_arready(m_axi_arready),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rid(m_axi_rid),
        .m_axi_rlast(m_axi_rlast),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_entry_ready(m_entry_ready),
        .m_axi_arvalid(gate_m_axi_arvalid),
        .m_axi_arid(gate_m_axi_arid),
        .m_axi_araddr(gate_m_axi_araddr),
        .m_axi_arlen(gate_m_axi_arlen),
        .m_axi_arsize(gate_m_axi_arsize),
        .m_axi_arburst(gate_m_axi_arburst),
        .m_axi_arcache(gate_m_axi_arcache),
        .m_axi_arprot(gate_m_axi_arprot),
        .m_axi_rready(gate_m_axi_rready),
        .m_entry_valid(gate_m_entry_valid),
        .m_entry_data(gate_m_entry_data),
        .o_fetch_error(gate_o_fetch_error),
        .o_fetch_idle(gate_o_fetch_idle)
    );

    // Entries of the read information queue, live or not
    reg info_same;
    integer entry;

    always @(*) begin
        info_same = 1'b1;
        for (entry = 0; entry < INFO_DEPTH; entry = entry + 1) begin
            if (gold.u_info.mem_reg[entry] != gate.u_info.mem_reg[entry]) begin
                info_same = 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Same power-up state
    // ------------------------------------------------------------------------
    // Registers without a reset start equal in both copies, so that only the
    // mutated line can make them differ.
    always @(*) begin
        if (!init_done) begin
            assume (`SAME(active_reg));
            assume (`SAME(setup_reg));
            assume (`SAME(error_reg));
            assume (`SAME(halt_reg));
            assume (`SAME(product_reg));
            assume (`SAME(left_reg));
            assume (`SAME(ring_left_reg));
            assume (`SAME(pos_reg));
            assume (`SAME(claim_reg));
            assume (`SAME(page_cap_reg));
            assume (`SAME(limit_reg));
            assume (`SAME(size_a3_reg));
            assume (`SAME(size_fresh_reg));
            assume (`SAME(burst_entries_reg));
            assume (`SAME(burst_words_reg));
            assume (`SAME(burst_ok_reg));
            assume (`SAME(a1_valid_reg));
            assume (`SAME(a1_len_reg));
            assume (`SAME(a1_burst_reg));
            assume (`SAME(a1_skip_low_reg));
            assume (`SAME(a1_skip_high_reg));
            assume (`SAME(arvalid_reg));
            assume (`SAME(araddr_reg));
            assume (`SAME(arlen_reg));
            assume (`SAME(arburst_reg));
            assume (`SAME(ar_skip_low_reg));
            assume (`SAME(ar_skip_high_reg));
            assume (`SAME(beat_reg));
            assume (`SAME(buf_count_reg));
            assume (`SAME(buf_data_reg[0]));
            assume (`SAME(buf_data_reg[1]));
            assume (`SAME(buf_low_reg));
            assume (`SAME(buf_high_reg));
            assume (`SAME(buf_head_reg));
            assume (`SAME(buf_tail_reg));
            assume (`SAME(offset_reg));
            assume (`SAME(u_info.wr_ptr_reg));
            assume (`SAME(u_info.rd_ptr_reg));
            assume (`SAME(u_info.count_reg));
            assume (info_same);
            assume (`SAME(a1_low_reg));
        end
    end

    // ------------------------------------------------------------------------
    // Outputs and state
    // ------------------------------------------------------------------------
    // The mutant starts the entry offset one byte higher. Both copies add
    // the same multiples of eight and clear it at a ring wrap, so its offset
    // and address sum are the original's or one above a multiple of eight,
    // and the address register drops bits 2 to 0.
    wire [29:0] gold_offset = gold.offset_reg;
    wire [29:0] gate_offset = gate.offset_reg;
    wire [32:0] gold_low = gold.a1_low_reg;
    wire [32:0] gate_low = gate.a1_low_reg;

    always @(posedge clk) begin
        if (init_done) begin
            out_m_axi_arvalid: assert (gold_m_axi_arvalid == gate_m_axi_arvalid);
            out_m_axi_arid: assert (gold_m_axi_arid == gate_m_axi_arid);
            out_m_axi_araddr: assert (gold_m_axi_araddr == gate_m_axi_araddr);
            out_m_axi_arlen: assert (gold_m_axi_arlen == gate_m_axi_arlen);
            out_m_axi_arsize: assert (gold_m_axi_arsize == gate_m_axi_arsize);
            out_m_axi_arburst: assert (gold_m_axi_arburst == gate_m_axi_arburst);
            out_m_axi_arcache: assert (gold_m_axi_arcache == gate_m_axi_arcache);
            out_m_axi_arprot: assert (gold_m_axi_arprot == gate_m_axi_arprot);
            out_m_axi_rready: assert (gold_m_axi_rready == gate_m_axi_rready);
            out_m_entry_valid: assert (gold_m_entry_valid == gate_m_entry_valid);
            out_m_entry_data: assert (gold_m_entry_data == gate_m_entry_data);
            out_o_fetch_error: assert (gold_o_fetch_error == gate_o_fetch_error);
            out_o_fetch_idle: assert (gold_o_fetch_idle == gate_o_fetch_idle);
            same_active_reg: assert (`SAME(active_reg));
            same_setup_reg: assert (`SAME(setup_reg));
            same_error_reg: assert (`SAME(error_reg));
            same_halt_reg: assert (`SAME(halt_reg));
            same_product_reg: assert (`SAME(product_reg));
            same_left_reg: assert (`SAME(left_reg));
            same_ring_left_reg: assert (`SAME(ring_left_reg));
            same_pos_reg: assert (`SAME(pos_reg));
            same_claim_reg: assert (`SAME(claim_reg));
            same_page_cap_reg: assert (`SAME(page_cap_reg));
            same_limit_reg: assert (`SAME(limit_reg));
            same_size_a3_reg: assert (`SAME(size_a3_reg));
            same_size_fresh_reg: assert (`SAME(size_fresh_reg));
            same_burst_entries_reg: assert (`SAME(burst_entries_reg));
            same_burst_words_reg: assert (`SAME(burst_words_reg));
            same_burst_ok_reg: assert (`SAME(burst_ok_reg));
            same_a1_valid_reg: assert (`SAME(a1_valid_reg));
            same_a1_len_reg: assert (`SAME(a1_len_reg));
            same_a1_burst_reg: assert (`SAME(a1_burst_reg));
            same_a1_skip_low_reg: assert (`SAME(a1_skip_low_reg));
            same_a1_skip_high_reg: assert (`SAME(a1_skip_high_reg));
            same_arvalid_reg: assert (`SAME(arvalid_reg));
            same_araddr_reg: assert (`SAME(araddr_reg));
            same_arlen_reg: assert (`SAME(arlen_reg));
            same_arburst_reg: assert (`SAME(arburst_reg));
            same_ar_skip_low_reg: assert (`SAME(ar_skip_low_reg));
            same_ar_skip_high_reg: assert (`SAME(ar_skip_high_reg));
            same_beat_reg: assert (`SAME(beat_reg));
            same_buf_count_reg: assert (`SAME(buf_count_reg));
            same_buf_data_reg_0: assert (`SAME(buf_data_reg[0]));
            same_buf_data_reg_1: assert (`SAME(buf_data_reg[1]));
            same_buf_low_reg: assert (`SAME(buf_low_reg));
            same_buf_high_reg: assert (`SAME(buf_high_reg));
            same_buf_head_reg: assert (`SAME(buf_head_reg));
            same_buf_tail_reg: assert (`SAME(buf_tail_reg));
            same_info_mem: assert (info_same);
            same_u_info_wr_ptr_reg: assert (`SAME(u_info.wr_ptr_reg));
            same_u_info_rd_ptr_reg: assert (`SAME(u_info.rd_ptr_reg));
            same_u_info_count_reg: assert (`SAME(u_info.count_reg));
            offset_step: assert ((gate_offset == gold_offset)
                                 || ((gate_offset == gold_offset + 30'd1) && (gold_offset[2:0] == 3'd0)));
            low_step: assert ((gate_low == gold_low)
                              || ((gate_low == gold_low + 33'd1) && (gold_low[2:0] == 3'd0)));
        end
    end

endmodule
