// ============================================================================
// tnx_ctx_states_formal.sv
// State codes of the queue engine and register writes
// ============================================================================

`include "tnx_defs.vh"

module tnx_ctx_states_formal #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,

    // Free choices of the environment in every cycle after reset
    input wire                                engine_submit_valid_in,
    input wire [`TNX_CTX_W-1:0]               engine_submit_ctx_in,
    input wire [255:0]                        engine_submit_desc_in,
    input wire [`TNX_CTX_N-1:0]               engine_pop_in,
    input wire [`TNX_CTX_N-1:0]               engine_next_valid_in,
    input wire [`TNX_CTX_N-1:0]               engine_prep_wait_in,
    input wire [`TNX_CTX_N-1:0]               engine_running_in,
    input wire [`TNX_CTX_N*`TNX_FCW_W-1:0]    engine_run_fcw_in,
    input wire [`TNX_CTX_N*`TNX_DWELL_W-1:0]  engine_run_dwell_in,
    input wire                                engine_discard_valid_in,
    input wire [`TNX_CTX_W-1:0]               engine_discard_ctx_in,
    input wire                                engine_cal_job_valid_in,
    input wire [`TNX_FCW_W-1:0]               engine_cal_step_in,
    input wire [1:0]                          regs_instance_id_in,
    input wire                                regs_wr_valid_in,
    input wire [15:0]                         regs_wr_addr_in,
    input wire [31:0]                         regs_wr_data_in,
    input wire                                regs_rd_valid_in,
    input wire [15:0]                         regs_rd_addr_in,
    input wire                                regs_busy_in,
    input wire                                regs_take_any_in,
    input wire [1:0]                          regs_bank_busy_in,
    input wire [`TNX_LIM_LINES-1:0]           regs_line_busy_in,
    input wire [`TNX_CTX_N*3-1:0]             regs_queue_count_in,
    input wire [`TNX_LIM_LINES-1:0]           regs_queue_line_used_in,
    input wire [`TNX_CTX_N-1:0]               regs_running_in,
    input wire [1:0]                          regs_sweep_bank_used_in,
    input wire [`TNX_LIM_LINES-1:0]           regs_sweep_line_used_in,
    input wire [`TNX_RAMP_LOG2_MAX:0]         regs_queue_settle_below_in,
    input wire [`TNX_RAMP_LOG2_MAX:0]         regs_sweep_settle_below_in,
    input wire                                regs_submit_done_in,
    input wire [`TNX_CTX_N*`TNX_HEAD_W-1:0]   regs_ring_head_in,
    input wire [`TNX_CTX_N-1:0]               regs_ring_halted_in,
    input wire [`TNX_CTX_N-1:0]               regs_ctx_inflight_in,
    input wire                                regs_rec_done_valid_in,
    input wire [`TNX_CTX_W-1:0]               regs_rec_done_ctx_in,
    input wire                                regs_rec_done_last_in,
    input wire                                regs_rec_done_irq_in,
    input wire                                regs_rec_done_err_in,
    input wire                                regs_list_err_valid_in,
    input wire [`TNX_CTX_W-1:0]               regs_list_err_ctx_in,
    input wire [`TNX_ERR_W-1:0]               regs_list_err_code_in,
    input wire                                regs_cal_job_done_in,
    input wire [31:0]                         regs_cal_mant_in,
    input wire [5:0]                          regs_cal_shift_in,
    input wire                                regs_cal_load_done_in,
    input wire                                regs_cal_load_err_in,
    input wire                                regs_lim_load_done_in,
    input wire                                regs_lim_load_err_in,
    input wire [`TNX_CTX_N*32-1:0]            regs_points_done_in,
    input wire [`TNX_CTX_N*32-1:0]            regs_deferrals_in,
    input wire [`TNX_CTX_N*32-1:0]            regs_overflows_in,
    input wire [`TNX_CTX_N*`TNX_MARGIN_W-1:0] regs_worst_margin_in
);

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg rst_n = 1'b0;

    always @(posedge clk) begin
        rst_n <= 1'b1;
    end

    // ------------------------------------------------------------------------
    // Queue engine
    // ------------------------------------------------------------------------
    tnx_ctx_engine u_engine (
        .clk                  (clk),
        .rst_n                (rst_n),
        .i_submit_valid       (engine_submit_valid_in),
        .i_submit_ctx         (engine_submit_ctx_in),
        .i_submit_desc        (engine_submit_desc_in),
        .o_submit_done        (),
        .o_queue_count        (),
        .o_queue_line_used    (),
        .o_queue_settle_below (),
        .o_head_lim_en        (),
        .o_head_line          (),
        .o_head_settle_log2   (),
        .o_head_weight        (),
        .o_job_load           (),
        .i_pop                (engine_pop_in),
        .i_next_valid         (engine_next_valid_in),
        .i_prep_wait          (engine_prep_wait_in),
        .i_running            (engine_running_in),
        .i_run_fcw            (engine_run_fcw_in),
        .i_run_dwell          (engine_run_dwell_in),
        .i_discard_valid      (engine_discard_valid_in),
        .i_discard_ctx        (engine_discard_ctx_in),
        .o_read_now           (),
        .o_load_valid         (),
        .o_load_ctx           (),
        .o_load_desc          (),
        .o_prep_valid         (),
        .o_prep_ctx           (),
        .o_prep_inc           (),
        .o_prep_quot          (),
        .o_prep_rem           (),
        .o_prep_last_index    (),
        .o_prep_down          (),
        .o_prep_list          (),
        .i_cal_job_valid      (engine_cal_job_valid_in),
        .i_cal_step           (engine_cal_step_in),
        .o_cal_job_done       (),
        .o_cal_mant           (),
        .o_cal_shift          ()
    );

    // ------------------------------------------------------------------------
    // Register block
    // ------------------------------------------------------------------------
    tnx_ctx_regs u_regs (
        .clk                  (clk),
        .rst_n                (rst_n),
        .i_instance_id        (regs_instance_id_in),
        .i_wr_valid           (regs_wr_valid_in),
        .i_wr_addr            (regs_wr_addr_in),
        .i_wr_data            (regs_wr_data_in),
        .o_wr_done            (),
        .o_wr_resp            (),
        .i_rd_valid           (regs_rd_valid_in),
        .i_rd_addr            (regs_rd_addr_in),
        .o_rd_done            (),
        .o_rd_data            (),
        .o_rd_resp            (),
        .o_enable             (),
        .o_ramp_log2          (),
        .o_lat                (),
        .o_guard_min          (),
        .o_guard_bins         (),
        .o_guard_write        (),
        .i_busy               (regs_busy_in),
        .i_take_any           (regs_take_any_in),
        .i_bank_busy          (regs_bank_busy_in),
        .i_line_busy          (regs_line_busy_in),
        .i_queue_count        (regs_queue_count_in),
        .i_queue_line_used    (regs_queue_line_used_in),
        .i_running            (regs_running_in),
        .i_sweep_bank_used    (regs_sweep_bank_used_in),
        .i_sweep_line_used    (regs_sweep_line_used_in),
        .i_queue_settle_below (regs_queue_settle_below_in),
        .i_sweep_settle_below (regs_sweep_settle_below_in),
        .o_submit_valid       (),
        .o_submit_ctx         (),
        .o_submit_desc        (),
        .i_submit_done        (regs_submit_done_in),
        .o_abort_valid        (),
        .o_abort_ctx          (),
        .o_ring_base          (),
        .o_ring_size_log2     (),
        .o_ring_tail          (),
        .o_ring_reset         (),
        .i_ring_head          (regs_ring_head_in),
        .i_ring_halted        (regs_ring_halted_in),
        .i_ctx_inflight       (regs_ctx_inflight_in),
        .i_rec_done_valid     (regs_rec_done_valid_in),
        .i_rec_done_ctx       (regs_rec_done_ctx_in),
        .i_rec_done_last      (regs_rec_done_last_in),
        .i_rec_done_irq       (regs_rec_done_irq_in),
        .i_rec_done_err       (regs_rec_done_err_in),
        .i_list_err_valid     (regs_list_err_valid_in),
        .i_list_err_ctx       (regs_list_err_ctx_in),
        .i_list_err_code      (regs_list_err_code_in),
        .o_cal_job_valid      (),
        .o_cal_step           (),
        .i_cal_job_done       (regs_cal_job_done_in),
        .i_cal_mant           (regs_cal_mant_in),
        .i_cal_shift          (regs_cal_shift_in),
        .o_cal_load_start     (),
        .o_cal_load_bank      (),
        .o_cal_load_addr      (),
        .o_cal_load_points    (),
        .i_cal_load_done      (regs_cal_load_done_in),
        .i_cal_load_err       (regs_cal_load_err_in),
        .o_cal_f0             (),
        .o_cal_recip_mant     (),
        .o_cal_recip_shift    (),
        .o_cal_points         (),
        .o_active_bank        (),
        .o_bank_valid         (),
        .o_lim_load_start     (),
        .o_lim_load_line      (),
        .o_lim_load_addr      (),
        .i_lim_load_done      (regs_lim_load_done_in),
        .i_lim_load_err       (regs_lim_load_err_in),
        .o_clear_valid        (),
        .o_clear_ctx          (),
        .o_clear_sel          (),
        .i_points_done        (regs_points_done_in),
        .i_deferrals          (regs_deferrals_in),
        .i_overflows          (regs_overflows_in),
        .i_worst_margin       (regs_worst_margin_in),
        .o_irq                ()
    );

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            engine_state_known: assert (u_engine.state_reg <= 4'd10 && u_engine.state_reg != 4'd7);
            write_state_known: assert (u_regs.ws_reg <= 3'd5);
        end
    end

endmodule
