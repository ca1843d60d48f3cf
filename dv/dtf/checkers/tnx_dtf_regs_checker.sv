// ============================================================================
// tnx_dtf_regs_checker.sv
// Job queue and register port assertions
// ============================================================================

`include "tnx_dtf_defs.vh"

// Every rule is written twice: as concurrent SVA for simulation, and as an
// immediate assertion on registered history that SymbiYosys can prove.

module tnx_dtf_queue_checker #(
    parameter JOB_W = 64
) (
    input wire             clk,
    input wire             rst_n,
    input wire             i_submit,
    input wire             i_abort,
    input wire             i_job_end,
    input wire [     15:0] i_stage_number,
    input wire             div_done,
    input wire             o_submit_done,
    input wire             run_valid_reg,
    input wire             wait_valid_reg,
    input wire             o_job_start,
    input wire             o_job_abort,
    input wire             end_now,
    input wire [     15:0] o_run_number,
    input wire [JOB_W-1:0] run_job_reg
);

    localparam START_BOUND = 64;

    // ------------------------------------------------------------------------
    // History and shadow state
    // ------------------------------------------------------------------------
    reg              past_reg;
    reg              pend_reg;
    reg  [      6:0] pend_age_reg;
    reg              prev_running_reg;
    reg              prev_waiting_reg;
    reg              prev_end_reg;
    reg              prev_abort_reg;
    reg              prev_start_reg;
    reg              prev_div_done_reg;
    reg  [JOB_W-1:0] prev_job_reg;
    reg  [     15:0] submit_number_reg;
    reg  [     15:0] head_number_reg;

    wire             discard;

    // The waiting job leaves the queue without starting
    assign discard = i_abort && wait_valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            past_reg          <= 1'b0;
            pend_reg          <= 1'b0;
            pend_age_reg      <= 7'd0;
            prev_running_reg  <= 1'b0;
            prev_waiting_reg  <= 1'b0;
            prev_end_reg      <= 1'b0;
            prev_abort_reg    <= 1'b0;
            prev_start_reg    <= 1'b0;
            prev_div_done_reg <= 1'b0;
            submit_number_reg <= 16'd0;
            head_number_reg   <= 16'd0;
        end else begin
            past_reg          <= 1'b1;
            prev_running_reg  <= run_valid_reg;
            prev_waiting_reg  <= wait_valid_reg;
            prev_end_reg      <= end_now;
            prev_abort_reg    <= i_abort && run_valid_reg && !end_now;
            prev_start_reg    <= o_job_start;
            prev_div_done_reg <= div_done;

            if (i_submit) begin
                pend_reg          <= 1'b1;
                pend_age_reg      <= 7'd0;
                submit_number_reg <= submit_number_reg + 1'b1;
            end else if (div_done) begin
                pend_reg <= 1'b0;
            end else if (pend_reg && (pend_age_reg != 7'h7F)) begin
                pend_age_reg <= pend_age_reg + 1'b1;
            end

            head_number_reg <= head_number_reg + {15'd0, o_job_start} + {15'd0, discard};
        end
    end

    always @(posedge clk) begin
        prev_job_reg <= run_job_reg;
    end

    // ------------------------------------------------------------------------
    // Concurrent rules
    // ------------------------------------------------------------------------
`ifndef FORMAL
    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // One running and one waiting at most, counting the job being divided
    a_queue_bound :
    assert property (32'(run_valid_reg) + 32'(wait_valid_reg) + 32'(pend_reg) <= 2);

    a_wait_behind_run :
    assert property (wait_valid_reg |-> run_valid_reg);

    a_pend_alone :
    assert property (pend_reg |-> !wait_valid_reg);

    a_submit_room :
    assert property (i_submit |-> !(run_valid_reg && wait_valid_reg) && !pend_reg);

    a_submit_number :
    assert property (i_submit |-> i_stage_number == submit_number_reg);

    // A start only from idle or in the cycle after an end
    a_start_after_end :
    assert property (o_job_start |-> run_valid_reg);

    a_start_from_idle :
    assert property (o_job_start |-> $past(!run_valid_reg || end_now) || !past_reg);

    a_start_pulse :
    assert property (o_job_start |=> !o_job_start);

    a_start_number :
    assert property (o_job_start |-> o_run_number == head_number_reg);

    a_start_bound :
    assert property (pend_reg |-> pend_age_reg < START_BOUND);

    a_end_running :
    assert property (i_job_end |-> run_valid_reg);

    // Abort
    a_abort_discards :
    assert property (i_abort |=> !wait_valid_reg);

    a_abort_pulse :
    assert property (i_abort && run_valid_reg && !end_now |=> o_job_abort);

    a_abort_only_running :
    assert property (o_job_abort |-> $past(i_abort && run_valid_reg && !end_now));

    a_abort_not_divided :
    assert property (i_abort |-> !pend_reg);

    // Job fields held while the job runs
    a_job_held :
    assert property (run_valid_reg && !o_job_start |-> $stable(run_job_reg) || !past_reg);

    a_done_follows :
    assert property (div_done |=> o_submit_done);
`endif

    // ------------------------------------------------------------------------
    // Immediate forms for proofs
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            f_queue_bound :
            assert ({1'b0, run_valid_reg} + {1'b0, wait_valid_reg} + {1'b0, pend_reg} <= 2'd2);
            f_wait_behind_run : assert (!wait_valid_reg || run_valid_reg);
            f_pend_alone : assert (!pend_reg || !wait_valid_reg);
            f_submit_room : assert (!i_submit || (!(run_valid_reg && wait_valid_reg) && !pend_reg));
            f_submit_number : assert (!i_submit || (i_stage_number == submit_number_reg));
            f_start_running : assert (!o_job_start || run_valid_reg);
            f_start_number : assert (!o_job_start || (o_run_number == head_number_reg));
            f_start_bound : assert (!pend_reg || (pend_age_reg < START_BOUND));
            f_end_running : assert (!i_job_end || run_valid_reg);
            f_abort_not_divided : assert (!i_abort || !pend_reg);
        end
        if (rst_n && past_reg) begin
            f_start_from_idle : assert (!o_job_start || !prev_running_reg || prev_end_reg);
            f_start_pulse : assert (!o_job_start || !prev_start_reg);
            f_abort_discards : assert (!prev_abort_reg || !wait_valid_reg);
            f_abort_pulse : assert (o_job_abort == prev_abort_reg);
            f_job_held : assert (!run_valid_reg || o_job_start || (run_job_reg == prev_job_reg));
            f_done_follows : assert (o_submit_done == prev_div_done_reg);
            f_wait_kept :
            assert (!prev_waiting_reg || wait_valid_reg || prev_end_reg || prev_abort_reg
                                 || !prev_running_reg);
        end
    end

endmodule

// ----------------------------------------------------------------------------
// Register port
// ----------------------------------------------------------------------------
module tnx_dtf_regs_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        write_exec,
    input wire        aw_held_reg,
    input wire        w_held_reg,
    input wire        submit_accept,
    input wire        running,
    input wire        waiting,
    input wire        irq,
    input wire [ 2:0] irq_status_reg,
    input wire [ 2:0] irq_enable_reg,
    input wire [ 2:0] irq_set,
    input wire [ 2:0] status_pass,
    input wire        end_now,
    input wire        o_job_abort,
    input wire [ 2:0] result_code_reg
);

    reg        past_reg;
    reg        prev_b_wait_reg;
    reg [ 1:0] prev_bresp_reg;
    reg        prev_r_wait_reg;
    reg [31:0] prev_rdata_reg;
    reg [ 1:0] prev_rresp_reg;
    reg [ 4:0] writes_open_reg;
    reg [ 2:0] prev_irq_set_reg;
    reg        prev_abort_end_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            past_reg        <= 1'b0;
            prev_b_wait_reg <= 1'b0;
            prev_r_wait_reg <= 1'b0;
            writes_open_reg <= 5'd0;
        end else begin
            past_reg        <= 1'b1;
            prev_b_wait_reg <= s_axil_bvalid && !s_axil_bready;
            prev_r_wait_reg <= s_axil_rvalid && !s_axil_rready;
            if (write_exec && !(s_axil_bvalid && s_axil_bready)) begin
                writes_open_reg <= writes_open_reg + 1'b1;
            end else if (!write_exec && s_axil_bvalid && s_axil_bready) begin
                writes_open_reg <= writes_open_reg - 1'b1;
            end
        end
        prev_bresp_reg <= s_axil_bresp;
        prev_rdata_reg <= s_axil_rdata;
        prev_rresp_reg <= s_axil_rresp;
        prev_irq_set_reg <= irq_set;
        prev_abort_end_reg <= o_job_abort && end_now;
    end

`ifndef FORMAL
    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n); a_reset_quiet :
    assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

    a_reset_outputs :
    assert property (disable iff (1'b0) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid && !irq);

    a_b_hold :
    assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

    a_r_hold :
    assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    ));

    // One write and one read at a time
    a_one_write :
    assert property (writes_open_reg <= 1);

    a_aw_held :
    assert property (aw_held_reg |-> !s_axil_awready);

    a_w_held :
    assert property (w_held_reg |-> !s_axil_wready);

    a_one_read :
    assert property (s_axil_rvalid |-> !s_axil_arready);

    a_submit_room :
    assert property (submit_accept |-> !(running && waiting));

    a_irq_level :
    assert property (irq == |(irq_status_reg & irq_enable_reg));

    // A bit set in the cycle of a clear stays set
    a_irq_set_kept :
    assert property (|irq_set |=> (irq_status_reg & $past(irq_set)) == $past(irq_set));

    // STATUS shows a pass exactly while a job runs
    a_status_pass :
    assert property (running == (status_pass != `TNX_DTF_PASS_IDLE));

    // An abort accepted before the end never leaves a done result
    a_abort_not_done :
    assert property (o_job_abort && end_now |=> result_code_reg != `TNX_DTF_END_DONE);
`endif

    always @(posedge clk) begin
        if (rst_n) begin
            f_one_write : assert (writes_open_reg <= 5'd1);
            f_aw_held : assert (!aw_held_reg || !s_axil_awready);
            f_w_held : assert (!w_held_reg || !s_axil_wready);
            f_one_read : assert (!s_axil_rvalid || !s_axil_arready);
            f_submit_room : assert (!submit_accept || !(running && waiting));
            f_irq_level : assert (irq == |(irq_status_reg & irq_enable_reg));
            f_status_pass : assert (running == (status_pass != `TNX_DTF_PASS_IDLE));
        end
        if (rst_n && past_reg) begin
            f_irq_set_kept : assert ((irq_status_reg & prev_irq_set_reg) == prev_irq_set_reg);
            f_abort_not_done :
            assert (!prev_abort_end_reg || (result_code_reg != `TNX_DTF_END_DONE));
            f_b_hold :
            assert (!prev_b_wait_reg || (s_axil_bvalid && (s_axil_bresp == prev_bresp_reg)));
            f_r_hold :
            assert (!prev_r_wait_reg || (s_axil_rvalid && (s_axil_rdata == prev_rdata_reg)
                                                   && (s_axil_rresp == prev_rresp_reg)));
        end
    end

endmodule

bind tnx_dtf_regs_queue tnx_dtf_queue_checker #(
    .JOB_W(JOB_W)
) u_queue_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_submit      (i_submit),
    .i_abort       (i_abort),
    .i_job_end     (i_job_end),
    .i_stage_number(i_stage_number),
    .div_done      (div_done),
    .o_submit_done (o_submit_done),
    .run_valid_reg (run_valid_reg),
    .wait_valid_reg(wait_valid_reg),
    .o_job_start   (o_job_start),
    .o_job_abort   (o_job_abort),
    .end_now       (end_now),
    .o_run_number  (o_run_number),
    .run_job_reg   (run_job_reg)
);

bind tnx_dtf_regs tnx_dtf_regs_checker u_regs_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .write_exec     (write_exec),
    .aw_held_reg    (aw_held_reg),
    .w_held_reg     (w_held_reg),
    .submit_accept  (submit_accept),
    .running        (running),
    .waiting        (waiting),
    .irq            (irq),
    .irq_status_reg (irq_status_reg),
    .irq_enable_reg (irq_enable_reg),
    .irq_set        (irq_set),
    .status_pass    (status_pass),
    .end_now        (end_now),
    .o_job_abort    (o_job_abort),
    .result_code_reg(result_code_reg)
);
