// ============================================================================
// tnx_dtf_regs.v
// Distance-to-fault registers, submit checks and results
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_regs #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    // Address bits 1:0 are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`TNX_DTF_ADDR_W-1:0] s_axil_awaddr,
    input  wire [`TNX_DTF_ADDR_W-1:0] s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [               31:0] s_axil_wdata,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,

    // Job fields, held from the start to the end of the job
    output wire                           o_job_start,
    output wire                           o_job_abort,
    output wire                           o_job_halt,
    output wire [         AXI_ADDR_W-1:0] o_job_in_addr,
    output wire [  `TNX_DTF_STRIDE_W-1:0] o_job_stride,
    output wire [    `TNX_DTF_RING_W-1:0] o_job_ring,
    output wire [   `TNX_DTF_START_W-1:0] o_job_first,
    output wire [   `TNX_DTF_COUNT_W-1:0] o_job_n,
    output wire [    `TNX_DTF_MASK_W-1:0] o_job_mask,
    output wire [  `TNX_DTF_WINDOW_W-1:0] o_job_window,
    output wire [   `TNX_DTF_CHIRP_W-1:0] o_job_a,
    output wire [   `TNX_DTF_CHIRP_W-1:0] o_job_b,
    output wire [   `TNX_DTF_CHIRP_W-1:0] o_job_g0,
    output wire [   `TNX_DTF_CHIRP_W-1:0] o_job_g1,
    output wire [   `TNX_DTF_COUNT_W-1:0] o_job_m,
    output wire [         AXI_ADDR_W-1:0] o_job_out_addr,
    output wire [    `TNX_DTF_LOSS_W-1:0] o_job_loss_start,
    output wire [    `TNX_DTF_STEP_W-1:0] o_job_loss_step,
    output wire [    `TNX_DTF_LOSS_W-1:0] o_job_threshold,
    output wire [`TNX_DTF_LOG2_LEN_W-1:0] o_job_log2_len,
    output wire [   `TNX_DTF_WSTEP_W-1:0] o_job_window_step,

    // Job end and results
    input wire                        i_job_end,
    input wire [  `TNX_DTF_END_W-1:0] i_end_code,
    input wire [ `TNX_DTF_PASS_W-1:0] i_pass,
    input wire [  `TNX_DTF_BIN_W-1:0] i_peak_bin,
    input wire [  `TNX_DTF_MAG_W-1:0] i_peak_mag,
    input wire [  `TNX_DTF_BIN_W-1:0] i_first_bin,
    input wire                        i_first_none,
    input wire [`TNX_DTF_COUNT_W-1:0] i_subst_count,
    input wire [`TNX_DTF_COUNT_W-1:0] i_clip_count,
    input wire [`TNX_DTF_COUNT_W-1:0] i_written_count,

    output wire irq
);

    // ------------------------------------------------------------------------
    // Sizes and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam ADDR_W      = `TNX_DTF_ADDR_W;
    localparam ERR_W       = `TNX_DTF_ERR_W;
    localparam END_W       = `TNX_DTF_END_W;
    localparam COUNT_W     = `TNX_DTF_COUNT_W;
    localparam IRQ_W       = 3;
    localparam NUMBER_W    = 16;

    localparam [1:0] RESP_OKAY   = 2'b00;
    localparam [1:0] RESP_SLVERR = 2'b10;

    // Interrupt bits
    localparam IRQ_DONE    = 0;
    localparam IRQ_ERROR   = 1;
    localparam IRQ_ABORTED = 2;

    // CTRL bits
    localparam CTRL_SUBMIT = 0;
    localparam CTRL_ABORT  = 1;

    // Staging register reset values
    localparam [`TNX_DTF_STRIDE_W-1:0] STRIDE_RESET = 13'd8;
    localparam [COUNT_W-1:0]           N_RESET      = 12'd2;
    localparam [COUNT_W-1:0]           M_RESET      = 12'd1;

    // Limits of the submit checks
    localparam [COUNT_W-1:0]           COUNT_MAX    = `TNX_DTF_MAX_COUNT;
    localparam [`TNX_DTF_STRIDE_W-1:0] STRIDE_MIN   = 13'd8;
    localparam [`TNX_DTF_STRIDE_W-1:0] STRIDE_MAX   = 13'd4096;
    localparam [`TNX_DTF_RING_W-1:0]   RING_MAX     = `TNX_DTF_MAX_RING;
    localparam [2:0]                   WINDOW_MAX   = 3'd3;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Write channels
    // ------------------------------------------------------------------------
    reg               aw_held_reg;
    reg  [ADDR_W-1:0] aw_addr_reg;
    reg               w_held_reg;
    reg  [      31:0] w_data_reg;
    reg               write_busy_reg;
    reg               bvalid_reg;
    reg  [       1:0] bresp_reg;

    wire              aw_fire;
    wire              w_fire;
    wire              b_fire;
    wire              write_exec;
    wire [ADDR_W-1:0] write_addr;
    wire [      31:0] write_data;
    wire              submit_accept;
    wire              submit_done;
    reg               write_ok;

    assign aw_fire    = s_axil_awvalid && s_axil_awready;
    assign w_fire     = s_axil_wvalid && s_axil_wready;
    assign b_fire     = bvalid_reg && s_axil_bready;

    // A write takes effect in the cycle its later half is accepted, so that
    // its checks see the queue and interrupt state of that cycle. A half
    // accepted earlier comes from its holding register.
    assign write_exec = (aw_held_reg || aw_fire) && (w_held_reg || w_fire) && !write_busy_reg;
    assign write_addr = aw_held_reg ? aw_addr_reg : {s_axil_awaddr[ADDR_W-1:2], 2'b00};
    assign write_data = w_held_reg ? w_data_reg : s_axil_wdata;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_held_reg    <= 1'b0;
            w_held_reg     <= 1'b0;
            write_busy_reg <= 1'b0;
            bvalid_reg     <= 1'b0;
            bresp_reg      <= RESP_OKAY;
        end else begin
            if (aw_fire) begin
                aw_held_reg <= 1'b1;
            end
            if (w_fire) begin
                w_held_reg <= 1'b1;
            end
            if (write_exec) begin
                write_busy_reg <= 1'b1;
            end

            // An accepted submit is answered once its job is queued
            if (write_exec && !submit_accept) begin
                bvalid_reg <= 1'b1;
                bresp_reg  <= write_ok ? RESP_OKAY : RESP_SLVERR;
            end else if (submit_done) begin
                bvalid_reg <= 1'b1;
                bresp_reg  <= RESP_OKAY;
            end

            if (b_fire) begin
                aw_held_reg    <= 1'b0;
                w_held_reg     <= 1'b0;
                write_busy_reg <= 1'b0;
                bvalid_reg     <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (aw_fire) begin
            aw_addr_reg <= {s_axil_awaddr[ADDR_W-1:2], 2'b00};
        end
        if (w_fire) begin
            w_data_reg <= s_axil_wdata;
        end
    end

    assign s_axil_awready = rst_n && !aw_held_reg;
    assign s_axil_wready  = rst_n && !w_held_reg;
    assign s_axil_bvalid  = bvalid_reg;
    assign s_axil_bresp   = bresp_reg;

    // ------------------------------------------------------------------------
    // Write decode
    // ------------------------------------------------------------------------
    reg  stage_write;
    wire ctrl_write;

    assign ctrl_write = write_exec && (write_addr == `TNX_DTF_REG_CTRL);

    always @(*) begin
        stage_write = 1'b0;
        write_ok    = 1'b1;
        case (write_addr)
            `TNX_DTF_REG_CTRL:       write_ok = !write_data[CTRL_SUBMIT] || submit_accept;
            `TNX_DTF_REG_IRQ_STATUS: write_ok = 1'b1;
            `TNX_DTF_REG_IRQ_ENABLE: write_ok = 1'b1;
            `TNX_DTF_REG_IN_ADDR_LO, `TNX_DTF_REG_IN_ADDR_HI, `TNX_DTF_REG_IN_STRIDE, `TNX_DTF_REG_IN_RING, `TNX_DTF_REG_IN_START, `TNX_DTF_REG_IN_COUNT,
            `TNX_DTF_REG_IN_MASK, `TNX_DTF_REG_JOB_CTRL, `TNX_DTF_REG_CHIRP_A, `TNX_DTF_REG_CHIRP_B, `TNX_DTF_REG_PHASE_G0, `TNX_DTF_REG_PHASE_G1,
            `TNX_DTF_REG_OUT_ADDR_LO, `TNX_DTF_REG_OUT_ADDR_HI, `TNX_DTF_REG_OUT_COUNT, `TNX_DTF_REG_LOSS_START, `TNX_DTF_REG_LOSS_STEP,
            `TNX_DTF_REG_THRESHOLD: begin
                stage_write = 1'b1;
            end
            default:                 write_ok = 1'b0;
        endcase
    end

    // ------------------------------------------------------------------------
    // Staging registers
    // ------------------------------------------------------------------------
    reg  [                 31:0] in_addr_lo_reg;
    reg  [                  7:0] in_addr_hi_reg;
    reg  [`TNX_DTF_STRIDE_W-1:0] in_stride_reg;
    reg  [  `TNX_DTF_RING_W-1:0] in_ring_reg;
    reg  [ `TNX_DTF_START_W-1:0] in_start_reg;
    reg  [          COUNT_W-1:0] in_count_reg;
    reg  [  `TNX_DTF_MASK_W-1:0] in_mask_reg;
    reg  [                  2:0] window_reg;
    reg                          irq_on_done_reg;
    reg  [ `TNX_DTF_CHIRP_W-1:0] chirp_a_reg;
    reg  [ `TNX_DTF_CHIRP_W-1:0] chirp_b_reg;
    reg  [ `TNX_DTF_CHIRP_W-1:0] phase_g0_reg;
    reg  [ `TNX_DTF_CHIRP_W-1:0] phase_g1_reg;
    reg  [                 31:0] out_addr_lo_reg;
    reg  [                  7:0] out_addr_hi_reg;
    reg  [          COUNT_W-1:0] out_count_reg;
    reg  [  `TNX_DTF_LOSS_W-1:0] loss_start_reg;
    reg  [  `TNX_DTF_STEP_W-1:0] loss_step_reg;
    reg  [  `TNX_DTF_LOSS_W-1:0] threshold_reg;

    wire                         stage_exec;

    assign stage_exec = write_exec && stage_write;

    always @(posedge clk) begin
        if (!rst_n) begin
            in_addr_lo_reg  <= 32'd0;
            in_addr_hi_reg  <= 8'd0;
            in_stride_reg   <= STRIDE_RESET;
            in_ring_reg     <= {`TNX_DTF_RING_W{1'b0}};
            in_start_reg    <= {`TNX_DTF_START_W{1'b0}};
            in_count_reg    <= N_RESET;
            in_mask_reg     <= {`TNX_DTF_MASK_W{1'b0}};
            window_reg      <= 3'd0;
            irq_on_done_reg <= 1'b0;
            chirp_a_reg     <= {`TNX_DTF_CHIRP_W{1'b0}};
            chirp_b_reg     <= {`TNX_DTF_CHIRP_W{1'b0}};
            phase_g0_reg    <= {`TNX_DTF_CHIRP_W{1'b0}};
            phase_g1_reg    <= {`TNX_DTF_CHIRP_W{1'b0}};
            out_addr_lo_reg <= 32'd0;
            out_addr_hi_reg <= 8'd0;
            out_count_reg   <= M_RESET;
            loss_start_reg  <= {`TNX_DTF_LOSS_W{1'b0}};
            loss_step_reg   <= {`TNX_DTF_STEP_W{1'b0}};
            threshold_reg   <= {`TNX_DTF_LOSS_W{1'b0}};
        end else if (stage_exec) begin
            case (write_addr)
                `TNX_DTF_REG_IN_ADDR_LO:  in_addr_lo_reg <= write_data;
                `TNX_DTF_REG_IN_ADDR_HI:  in_addr_hi_reg <= write_data[7:0];
                `TNX_DTF_REG_IN_STRIDE:   in_stride_reg <= write_data[`TNX_DTF_STRIDE_W-1:0];
                `TNX_DTF_REG_IN_RING:     in_ring_reg <= write_data[`TNX_DTF_RING_W-1:0];
                `TNX_DTF_REG_IN_START:    in_start_reg <= write_data[`TNX_DTF_START_W-1:0];
                `TNX_DTF_REG_IN_COUNT:    in_count_reg <= write_data[COUNT_W-1:0];
                `TNX_DTF_REG_IN_MASK:     in_mask_reg <= write_data[`TNX_DTF_MASK_W-1:0];
                `TNX_DTF_REG_JOB_CTRL: begin
                    window_reg      <= write_data[2:0];
                    irq_on_done_reg <= write_data[8];
                end
                `TNX_DTF_REG_CHIRP_A:     chirp_a_reg <= write_data;
                `TNX_DTF_REG_CHIRP_B:     chirp_b_reg <= write_data;
                `TNX_DTF_REG_PHASE_G0:    phase_g0_reg <= write_data;
                `TNX_DTF_REG_PHASE_G1:    phase_g1_reg <= write_data;
                `TNX_DTF_REG_OUT_ADDR_LO: out_addr_lo_reg <= write_data;
                `TNX_DTF_REG_OUT_ADDR_HI: out_addr_hi_reg <= write_data[7:0];
                `TNX_DTF_REG_OUT_COUNT:   out_count_reg <= write_data[COUNT_W-1:0];
                `TNX_DTF_REG_LOSS_START:  loss_start_reg <= write_data[`TNX_DTF_LOSS_W-1:0];
                `TNX_DTF_REG_LOSS_STEP:   loss_step_reg <= write_data[`TNX_DTF_STEP_W-1:0];
                `TNX_DTF_REG_THRESHOLD:   threshold_reg <= write_data[`TNX_DTF_LOSS_W-1:0];
                default:                  ;
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Submit checks, lowest code first
    // ------------------------------------------------------------------------
    reg  [ERR_W-1:0] stage_code;
    wire [ERR_W-1:0] check_code;
    wire             running;
    wire             waiting;
    wire             submit;
    wire             abort;
    wire             start_outside;

    assign submit = ctrl_write && write_data[CTRL_SUBMIT];
    assign abort = ctrl_write && write_data[CTRL_ABORT];

    // Ring sizes above 16 fail the ring check first, so the shift only matters
    // for sizes up to 16
    assign start_outside = (in_ring_reg != {`TNX_DTF_RING_W{1'b0}})
                         && ((in_start_reg >> in_ring_reg) != {`TNX_DTF_START_W{1'b0}});

    // Codes of the staged fields, which no write can change in the cycle it
    // is checked
    always @(*) begin
        if ((in_count_reg < 12'd2) || (in_count_reg > COUNT_MAX)) begin
            stage_code = `TNX_DTF_ERR_N;
        end else if ((out_count_reg == {COUNT_W{1'b0}}) || (out_count_reg > COUNT_MAX)) begin
            stage_code = `TNX_DTF_ERR_M;
        end else if (in_addr_lo_reg[2:0] != 3'd0) begin
            stage_code = `TNX_DTF_ERR_IN_ALIGN;
        end else if (out_addr_lo_reg[7:0] != 8'd0) begin
            stage_code = `TNX_DTF_ERR_OUT_ALIGN;
        end else if ((in_stride_reg < STRIDE_MIN) || (in_stride_reg > STRIDE_MAX)
                     || (in_stride_reg[2:0] != 3'd0)) begin
            stage_code = `TNX_DTF_ERR_STRIDE;
        end else if (in_ring_reg > RING_MAX) begin
            stage_code = `TNX_DTF_ERR_RING;
        end else if (start_outside) begin
            stage_code = `TNX_DTF_ERR_START;
        end else if (window_reg > WINDOW_MAX) begin
            stage_code = `TNX_DTF_ERR_WINDOW;
        end else begin
            stage_code = `TNX_DTF_ERR_NONE;
        end
    end

    // The queue registers still hold their state from before a job end in
    // this cycle, which is the state that decides the submit
    assign check_code = (running && waiting) ? `TNX_DTF_ERR_FULL :
                        write_data[CTRL_ABORT] ? `TNX_DTF_ERR_ABORT : stage_code;

    assign submit_accept = submit && (check_code == `TNX_DTF_ERR_NONE);

    // The memory sides stop requesting in the cycle the abort takes effect,
    // a cycle ahead of the registered abort to the sequencer
    assign o_job_halt = abort && running;

    // ------------------------------------------------------------------------
    // Submit code and job numbers
    // ------------------------------------------------------------------------
    reg [   ERR_W-1:0] submit_err_reg;
    reg [NUMBER_W-1:0] job_count_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            submit_err_reg <= `TNX_DTF_ERR_NONE;
            job_count_reg  <= {NUMBER_W{1'b0}};
        end else if (submit) begin
            submit_err_reg <= check_code;
            if (submit_accept) begin
                job_count_reg <= job_count_reg + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Job queue
    // ------------------------------------------------------------------------
    wire                end_now;
    wire                run_irq;
    wire [NUMBER_W-1:0] run_number;
    wire [        31:0] run_cycles;

    tnx_dtf_regs_queue #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_queue (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_stage_in_addr   ({in_addr_hi_reg, in_addr_lo_reg}),
        .i_stage_stride    (in_stride_reg),
        .i_stage_ring      (in_ring_reg),
        .i_stage_first     (in_start_reg),
        .i_stage_n         (in_count_reg),
        .i_stage_mask      (in_mask_reg),
        .i_stage_window    (window_reg[`TNX_DTF_WINDOW_W-1:0]),
        .i_stage_irq       (irq_on_done_reg),
        .i_stage_a         (chirp_a_reg),
        .i_stage_b         (chirp_b_reg),
        .i_stage_g0        (phase_g0_reg),
        .i_stage_g1        (phase_g1_reg),
        .i_stage_m         (out_count_reg),
        .i_stage_out_addr  ({out_addr_hi_reg, out_addr_lo_reg}),
        .i_stage_loss_start(loss_start_reg),
        .i_stage_loss_step (loss_step_reg),
        .i_stage_threshold (threshold_reg),
        .i_stage_number    (job_count_reg),
        .i_submit          (submit_accept),
        .o_submit_done     (submit_done),
        .i_abort           (abort),
        .o_running         (running),
        .o_waiting         (waiting),
        .o_end             (end_now),
        .o_run_irq         (run_irq),
        .o_run_number      (run_number),
        .o_run_cycles      (run_cycles),
        .o_job_start       (o_job_start),
        .o_job_abort       (o_job_abort),
        .o_job_in_addr     (o_job_in_addr),
        .o_job_stride      (o_job_stride),
        .o_job_ring        (o_job_ring),
        .o_job_first       (o_job_first),
        .o_job_n           (o_job_n),
        .o_job_mask        (o_job_mask),
        .o_job_window      (o_job_window),
        .o_job_a           (o_job_a),
        .o_job_b           (o_job_b),
        .o_job_g0          (o_job_g0),
        .o_job_g1          (o_job_g1),
        .o_job_m           (o_job_m),
        .o_job_out_addr    (o_job_out_addr),
        .o_job_loss_start  (o_job_loss_start),
        .o_job_loss_step   (o_job_loss_step),
        .o_job_threshold   (o_job_threshold),
        .o_job_log2_len    (o_job_log2_len),
        .o_job_window_step (o_job_window_step),
        .i_job_end         (i_job_end)
    );

    // ------------------------------------------------------------------------
    // Results of the last job
    // ------------------------------------------------------------------------
    reg  [         END_W-1:0] result_code_reg;
    reg  [      NUMBER_W-1:0] result_number_reg;
    reg  [`TNX_DTF_BIN_W-1:0] result_peak_reg;
    reg  [`TNX_DTF_MAG_W-1:0] result_peak_mag_reg;
    reg  [`TNX_DTF_BIN_W-1:0] result_first_reg;
    reg                       result_none_reg;
    reg  [       COUNT_W-1:0] result_subst_reg;
    reg  [       COUNT_W-1:0] result_clip_reg;
    reg  [       COUNT_W-1:0] result_written_reg;
    reg  [              31:0] result_cycles_reg;

    wire                      abort_late;
    wire [         END_W-1:0] end_code;
    wire                      end_done;

    // An abort accepted in the cycle before the end reaches the sequencer
    // only in the end cycle, where it no longer stops the job, so a job that
    // would end done is recorded as aborted here
    assign abort_late = o_job_abort && (i_end_code == `TNX_DTF_END_DONE);
    assign end_code   = abort_late ? `TNX_DTF_END_ABORTED : i_end_code;
    assign end_done   = (end_code == `TNX_DTF_END_DONE);

    always @(posedge clk) begin
        if (!rst_n) begin
            result_code_reg     <= `TNX_DTF_END_NONE;
            result_number_reg   <= {NUMBER_W{1'b0}};
            result_peak_reg     <= {`TNX_DTF_BIN_W{1'b0}};
            result_peak_mag_reg <= {`TNX_DTF_MAG_W{1'b0}};
            result_first_reg    <= {`TNX_DTF_BIN_W{1'b0}};
            result_none_reg     <= 1'b0;
            result_subst_reg    <= {COUNT_W{1'b0}};
            result_clip_reg     <= {COUNT_W{1'b0}};
            result_written_reg  <= {COUNT_W{1'b0}};
            result_cycles_reg   <= 32'd0;
        end else if (end_now) begin
            result_code_reg <= end_code;
            result_number_reg <= run_number;
            result_peak_reg <= end_done ? i_peak_bin : {`TNX_DTF_BIN_W{1'b0}};
            result_peak_mag_reg <= end_done ? i_peak_mag : {`TNX_DTF_MAG_W{1'b0}};
            result_first_reg <= (end_done && !i_first_none) ? i_first_bin : {`TNX_DTF_BIN_W{1'b0}};
            result_none_reg <= !end_done || i_first_none;
            result_subst_reg <= i_subst_count;
            result_clip_reg <= i_clip_count;
            result_written_reg <= i_written_count;
            result_cycles_reg <= run_cycles;
        end
    end

    // ------------------------------------------------------------------------
    // Interrupt
    // ------------------------------------------------------------------------
    reg  [IRQ_W-1:0] irq_status_reg;
    reg  [IRQ_W-1:0] irq_enable_reg;
    reg              irq_reg;

    reg  [IRQ_W-1:0] irq_set;
    wire [IRQ_W-1:0] irq_clear;
    wire [IRQ_W-1:0] irq_status_next;
    wire [IRQ_W-1:0] irq_enable_next;

    always @(*) begin
        irq_set = {IRQ_W{1'b0}};
        irq_set[IRQ_DONE] = end_now && end_done && run_irq;
        irq_set[IRQ_ERROR]   = end_now && ((end_code == `TNX_DTF_END_READ)
                                         || (end_code == `TNX_DTF_END_WRITE));
        irq_set[IRQ_ABORTED] = end_now && (end_code == `TNX_DTF_END_ABORTED);
    end

    // A bit set in the cycle of its clear stays set
    assign irq_clear = (write_exec && (write_addr == `TNX_DTF_REG_IRQ_STATUS)) ? write_data[IRQ_W-1:0]
                                                                   : {IRQ_W{1'b0}};
    assign irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
    assign irq_enable_next = (write_exec && (write_addr == `TNX_DTF_REG_IRQ_ENABLE)) ? write_data[IRQ_W-1:0]
                                                                         : irq_enable_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            irq_status_reg <= {IRQ_W{1'b0}};
            irq_enable_reg <= {IRQ_W{1'b0}};
            irq_reg        <= 1'b0;
        end else begin
            irq_status_reg <= irq_status_next;
            irq_enable_reg <= irq_enable_next;
            irq_reg        <= |(irq_status_next & irq_enable_next);
        end
    end

    assign irq = irq_reg;

    // ------------------------------------------------------------------------
    // Read channels
    // ------------------------------------------------------------------------
    reg         rvalid_reg;
    reg  [31:0] rdata_reg;
    reg  [ 1:0] rresp_reg;
    reg  [31:0] read_data;
    reg         read_ok;

    wire        ar_fire;
    wire        r_fire;
    wire [ 2:0] status_pass;

    assign ar_fire = s_axil_arvalid && s_axil_arready;
    assign r_fire = rvalid_reg && s_axil_rready;

    // The sequencer shows a job's pass from the cycle after its start and
    // drops it in its end cycle, so those two cycles are filled in here
    assign status_pass = !running ? `TNX_DTF_PASS_IDLE :
                         o_job_start ? `TNX_DTF_PASS_KERNEL :
                         end_now ? `TNX_DTF_PASS_ENDING : i_pass;

    // Register values of the cycle the address is accepted
    always @(*) begin
        read_data = 32'd0;
        read_ok   = 1'b1;
        case ({
            s_axil_araddr[ADDR_W-1:2], 2'b00
        })
            `TNX_DTF_REG_ID:              read_data = `TNX_DTF_ID_VALUE;
            `TNX_DTF_REG_CTRL:            read_data = 32'd0;
            `TNX_DTF_REG_STATUS:          read_data = {25'd0, status_pass, 2'd0, waiting, running};
            `TNX_DTF_REG_SUBMIT_ERR:      read_data = {28'd0, submit_err_reg};
            `TNX_DTF_REG_IRQ_STATUS:      read_data = {29'd0, irq_status_reg};
            `TNX_DTF_REG_IRQ_ENABLE:      read_data = {29'd0, irq_enable_reg};
            `TNX_DTF_REG_JOB_COUNT:       read_data = {16'd0, job_count_reg};
            `TNX_DTF_REG_IN_ADDR_LO:      read_data = in_addr_lo_reg;
            `TNX_DTF_REG_IN_ADDR_HI:      read_data = {24'd0, in_addr_hi_reg};
            `TNX_DTF_REG_IN_STRIDE:       read_data = {19'd0, in_stride_reg};
            `TNX_DTF_REG_IN_RING:         read_data = {27'd0, in_ring_reg};
            `TNX_DTF_REG_IN_START:        read_data = {16'd0, in_start_reg};
            `TNX_DTF_REG_IN_COUNT:        read_data = {20'd0, in_count_reg};
            `TNX_DTF_REG_IN_MASK:         read_data = {24'd0, in_mask_reg};
            `TNX_DTF_REG_JOB_CTRL:        read_data = {23'd0, irq_on_done_reg, 5'd0, window_reg};
            `TNX_DTF_REG_CHIRP_A:         read_data = chirp_a_reg;
            `TNX_DTF_REG_CHIRP_B:         read_data = chirp_b_reg;
            `TNX_DTF_REG_PHASE_G0:        read_data = phase_g0_reg;
            `TNX_DTF_REG_PHASE_G1:        read_data = phase_g1_reg;
            `TNX_DTF_REG_OUT_ADDR_LO:     read_data = out_addr_lo_reg;
            `TNX_DTF_REG_OUT_ADDR_HI:     read_data = {24'd0, out_addr_hi_reg};
            `TNX_DTF_REG_OUT_COUNT:       read_data = {20'd0, out_count_reg};
            `TNX_DTF_REG_LOSS_START:      read_data = {12'd0, loss_start_reg};
            `TNX_DTF_REG_LOSS_STEP:       read_data = {16'd0, loss_step_reg};
            `TNX_DTF_REG_THRESHOLD:       read_data = {12'd0, threshold_reg};
            `TNX_DTF_REG_RESULT_CODE:     read_data = {result_number_reg, 13'd0, result_code_reg};
            `TNX_DTF_REG_RESULT_PEAK:     read_data = {21'd0, result_peak_reg};
            `TNX_DTF_REG_RESULT_PEAK_MAG: read_data = {12'd0, result_peak_mag_reg};
            `TNX_DTF_REG_RESULT_FIRST:    read_data = {result_none_reg, 20'd0, result_first_reg};
            `TNX_DTF_REG_RESULT_SUBST:    read_data = {20'd0, result_subst_reg};
            `TNX_DTF_REG_RESULT_CLIP:     read_data = {20'd0, result_clip_reg};
            `TNX_DTF_REG_RESULT_WRITTEN:  read_data = {20'd0, result_written_reg};
            `TNX_DTF_REG_RESULT_CYCLES:   read_data = result_cycles_reg;
            default:                      read_ok = 1'b0;
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rvalid_reg <= 1'b0;
            rdata_reg  <= 32'd0;
            rresp_reg  <= RESP_OKAY;
        end else if (ar_fire) begin
            rvalid_reg <= 1'b1;
            rdata_reg  <= read_data;
            rresp_reg  <= read_ok ? RESP_OKAY : RESP_SLVERR;
        end else if (r_fire) begin
            rvalid_reg <= 1'b0;
        end
    end

    assign s_axil_arready = rst_n && !rvalid_reg;
    assign s_axil_rvalid  = rvalid_reg;
    assign s_axil_rdata   = rdata_reg;
    assign s_axil_rresp   = rresp_reg;

endmodule
