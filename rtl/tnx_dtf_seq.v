// ============================================================================
// tnx_dtf_seq.v
// Pass sequencer, buffer roles and job end
// ============================================================================

`include "tnx_dtf_defs.vh"

module tnx_dtf_seq #(
    parameter ADDR_W  = `TNX_DTF_ADDR_W,
    parameter BANK_W  = `TNX_DTF_BANK_ADDR_W,
    parameter WORD_W  = `TNX_DTF_SAMPLE_W,
    parameter COUNT_W = `TNX_DTF_COUNT_W,
    parameter LOG2_W  = `TNX_DTF_LOG2_LEN_W,
    parameter EXP_W   = `TNX_DTF_EXP_W,
    parameter MAG_W   = `TNX_DTF_COMP_W - 1,
    parameter NORM_W  = 5,
    parameter SHIFT_W = 2,
    parameter ID_W    = 2,
    parameter FILL_W  = 3,
    parameter DEPTH   = 4
) (
    input wire clk,
    input wire rst_n,

    // Job
    input wire               i_job_start,
    input wire               i_job_abort,
    input wire [COUNT_W-1:0] i_job_n,
    input wire [COUNT_W-1:0] i_job_m,
    input wire [ LOG2_W-1:0] i_job_log2_len,

    // Streams in
    input  wire              s_kernel_valid,
    output wire              s_kernel_ready,
    input  wire              s_sample_valid,
    output wire              s_sample_ready,
    input  wire [WORD_W-1:0] s_sample_data,

    // Read and write sides
    input wire i_fetch_error,
    input wire i_fetch_idle,
    input wire i_wr_error,
    input wire i_wr_idle,
    input wire i_wr_done,

    // Job end
    output wire                       o_job_stop,
    output wire                       o_job_end,
    output wire [ `TNX_DTF_END_W-1:0] o_end_code,
    output wire [`TNX_DTF_PASS_W-1:0] o_pass,

    // Stage controls
    output wire               o_forward,
    output wire               o_product,
    output wire               o_stream,
    output wire [ NORM_W-1:0] o_norm,
    output wire [ NORM_W-1:0] o_norm_coef,
    output wire [SHIFT_W-1:0] o_shift,
    output wire [ BANK_W-1:0] o_span,
    output wire               o_max_clear,
    input  wire [  MAG_W-1:0] i_max,
    input  wire               i_bfly_busy,

    // Twiddle index, in the issue cycle
    output wire [ADDR_W-2:0] o_twiddle_index,
    output wire [ADDR_W-2:0] o_twiddle_mask,
    output wire [       4:0] o_twiddle_shift,

    // Butterfly reads, one cycle after issue
    output wire              o_read_valid,
    output wire [BANK_W-1:0] o_read_addr0,
    output wire [BANK_W-1:0] o_read_addr1,
    output wire [  ID_W-1:0] o_src_id,
    output wire [  ID_W-1:0] o_coef_id,
    output wire [  ID_W-1:0] o_dst_id,

    // Butterfly words, two cycles after issue
    output wire              o_data_valid,
    output wire              o_data_parity,
    output wire [BANK_W-1:0] o_data_addr,
    output wire              o_data_zero0,
    output wire              o_data_zero1,

    // Sample writes
    output wire              o_load_valid,
    output wire              o_load_bank,
    output wire [BANK_W-1:0] o_load_addr,
    output wire [WORD_W-1:0] o_load_data,

    // Output reads
    output wire              o_out_read_valid,
    output wire              o_out_read_bank,
    output wire [BANK_W-1:0] o_out_read_addr,
    output wire [  ID_W-1:0] o_out_id,
    output wire              o_out_data_valid,
    output wire              o_out_data_bank,
    output wire [ EXP_W-1:0] o_out_exp,
    input  wire [FILL_W-1:0] i_out_fill
);

    // ------------------------------------------------------------------------
    // Widths, states and constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam INDEX_W  = ADDR_W - 1;
    localparam ACC_W    = 10;
    localparam STAGE_W  = LOG2_W;

    localparam [3:0] ST_IDLE   = 4'd0;
    localparam [3:0] ST_SETUP  = 4'd1;
    localparam [3:0] ST_ISSUE  = 4'd2;
    localparam [3:0] ST_DRAIN  = 4'd3;
    localparam [3:0] ST_LOAD   = 4'd4;
    localparam [3:0] ST_OUTPUT = 4'd5;
    localparam [3:0] ST_FINISH = 4'd6;
    localparam [3:0] ST_STOP   = 4'd7;

    localparam [ID_W-1:0] BUF_A    = 2'd0;
    localparam [ID_W-1:0] BUF_B    = 2'd1;
    localparam [ID_W-1:0] BUF_C    = 2'd2;
    localparam [ID_W-1:0] BUF_NONE = 2'd3;

    // Largest ones' complement magnitude a stage may take for each block
    // shift: (2^23 - 512) x 2^shift / growth, with growth 2 sqrt 2 for a
    // forward stage and 1 + sqrt 2 for an inverse one. The 512 steps cover
    // twiddle magnitude error and rounding.
    localparam [MAG_W-1:0] FORWARD_LIMIT0 = 23'd2965639;
    localparam [MAG_W-1:0] FORWARD_LIMIT1 = 23'd5931279;
    localparam [MAG_W-1:0] INVERSE_LIMIT0 = 23'd3474463;
    localparam [MAG_W-1:0] INVERSE_LIMIT1 = 23'd6948926;

    // Exponents count the top 24 bits of a buffer component, in which both
    // inputs carry 1.0 at 2^22 and the product stage divides Y x H by 2^23.
    localparam signed [ACC_W-1:0] INPUT_EXP   = -10'sd22;
    localparam signed [ACC_W-1:0] PRODUCT_EXP = 10'sd23;

    localparam [SHIFT_W-1:0] SHIFT_SAFE = 2'd2;
    localparam [NORM_W-1:0]  NORM_NONE  = 5'd0;
    localparam [NORM_W-1:0]  NORM_TOP   = 5'd22;
    localparam [1:0]         SETUP_LAST = 2'd2;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    // Left shift that keeps a component with this magnitude in range. A
    // zero magnitude still allows up to one step of the top 24 bits in the
    // bits below them, so it takes the shift of a magnitude of 1.
    function [NORM_W-1:0] headroom;
        input [MAG_W-1:0] value;
        integer j;
        reg found;
        begin
            headroom = NORM_TOP;
            found    = 1'b0;
            for (j = MAG_W - 1; j >= 0; j = j - 1) begin
                if (!found && value[j]) begin
                    headroom = NORM_TOP - j[NORM_W-1:0];
                    found    = 1'b1;
                end
            end
        end
    endfunction

    // Ones' complement magnitude of the top 24 bits of a sample component,
    // as the butterfly measures its outputs
    /* verilator lint_off UNUSEDSIGNAL */
    function [MAG_W-1:0] magnitude;
        input [WORD_W/2-1:0] value;
        begin
            magnitude = value[WORD_W/2-2-:MAG_W] ^ {MAG_W{value[WORD_W/2-1]}};
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    function [MAG_W-1:0] larger;
        input [MAG_W-1:0] first;
        input [MAG_W-1:0] second;
        begin
            larger = (first > second) ? first : second;
        end
    endfunction

    // Butterfly index to the address of its first word: a zero goes in at
    // the span bit
    function [ADDR_W-1:0] spread;
        input [INDEX_W-1:0] index;
        input [INDEX_W-1:0] mask;
        begin
            spread = {index & ~mask, 1'b0} | {1'b0, index & mask};
        end
    endfunction

    function [ID_W-1:0] other;
        input [ID_W-1:0] id;
        input [ID_W-1:0] first;
        input [ID_W-1:0] second;
        begin
            other = (id == first) ? second : first;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Job state
    // ------------------------------------------------------------------------
    reg [3:0] state_reg;
    reg [`TNX_DTF_PASS_W-1:0] pass_reg;
    reg [STAGE_W-1:0] stage_reg;
    reg [1:0] setup_step_reg;
    reg stop_reg;
    reg [`TNX_DTF_END_W-1:0] end_code_reg;
    reg job_end_reg;

    wire [STAGE_W-1:0] stages = i_job_log2_len;
    wire last_stage = (stage_reg == stages);
    wire first_stage = (stage_reg == {{(STAGE_W - 1) {1'b0}}, 1'b1});
    wire active = (state_reg != ST_IDLE) && (state_reg != ST_STOP);

    // Abort wins over an error in the same cycle
    wire cause = active && (i_job_abort || i_fetch_error || i_wr_error);
    wire [`TNX_DTF_END_W-1:0] cause_code = i_job_abort ? `TNX_DTF_END_ABORTED :
                                           i_fetch_error ? `TNX_DTF_END_READ : `TNX_DTF_END_WRITE;

    // ------------------------------------------------------------------------
    // Sample load
    // ------------------------------------------------------------------------
    reg [COUNT_W-1:0] load_count_reg;
    reg load_done_reg;
    reg load_valid_reg;
    reg load_bank_reg;
    reg [BANK_W-1:0] load_addr_reg;
    reg [WORD_W-1:0] load_data_reg;
    reg load_mag_valid_reg;
    reg [MAG_W-1:0] load_mag_reg;
    reg load_max_valid_reg;
    reg [MAG_W-1:0] sample_max_reg;
    reg [NORM_W-1:0] sample_norm_reg;

    wire [ADDR_W-1:0] load_addr = {{(ADDR_W - COUNT_W) {1'b0}}, load_count_reg};
    wire load_more = (load_count_reg != i_job_n);
    wire load_take = s_sample_valid && s_sample_ready;

    assign s_sample_ready = active && load_more;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            load_count_reg     <= {COUNT_W{1'b0}};
            load_done_reg      <= 1'b0;
            load_valid_reg     <= 1'b0;
            load_mag_valid_reg <= 1'b0;
            load_max_valid_reg <= 1'b0;
            sample_max_reg     <= {MAG_W{1'b0}};
        end else begin
            if (load_take) begin
                load_count_reg <= load_count_reg + 1'b1;
            end
            load_valid_reg     <= load_take;
            load_mag_valid_reg <= load_valid_reg;
            load_max_valid_reg <= load_mag_valid_reg;
            if (load_mag_valid_reg) begin
                sample_max_reg <= larger(sample_max_reg, load_mag_reg);
            end
            // Done once the last word is written and its headroom is known
            load_done_reg <= !load_more && !load_valid_reg && !load_mag_valid_reg && !load_max_valid_reg;
        end
    end

    always @(posedge clk) begin
        load_bank_reg <= ^load_addr;
        load_addr_reg <= load_addr[BANK_W-1:0];
        load_data_reg <= s_sample_data;
        load_mag_reg <= larger(
            magnitude(load_data_reg[WORD_W/2-1:0]), magnitude(load_data_reg[WORD_W-1:WORD_W/2])
        );
        sample_norm_reg <= headroom(sample_max_reg);
    end

    assign o_load_valid = load_valid_reg;
    assign o_load_bank  = load_bank_reg;
    assign o_load_addr  = load_addr_reg;
    assign o_load_data  = load_data_reg;

    // ------------------------------------------------------------------------
    // Stage roles
    // ------------------------------------------------------------------------
    wire [ID_W-1:0] input_buffer = stages[0] ? BUF_B : BUF_C;
    wire [ID_W-1:0] spare_buffer = other(input_buffer, BUF_B, BUF_C);
    wire [ID_W-1:0] final_buffer = stages[0] ? spare_buffer : input_buffer;

    wire [STAGE_W-1:0] stages_left = stages - stage_reg;
    wire forward_pass = (pass_reg == `TNX_DTF_PASS_KERNEL) || (pass_reg == `TNX_DTF_PASS_INPUT);
    wire [STAGE_W-1:0] span_bit = forward_pass ? stages_left : stage_reg - 1'b1;

    reg [ID_W-1:0] stage_dst;
    reg [ID_W-1:0] stage_src;

    always @(*) begin
        case (pass_reg)
            `TNX_DTF_PASS_KERNEL: begin
                stage_dst = stages_left[0] ? BUF_B : BUF_A;
                stage_src = first_stage ? BUF_NONE : other(stage_dst, BUF_A, BUF_B);
            end
            `TNX_DTF_PASS_INPUT: begin
                stage_dst = stage_reg[0] ? BUF_B : BUF_C;
                stage_src = other(stage_dst, BUF_B, BUF_C);
            end
            default: begin
                stage_dst = stage_reg[0] ? spare_buffer : input_buffer;
                stage_src = other(stage_dst, input_buffer, spare_buffer);
            end
        endcase
    end

    // ------------------------------------------------------------------------
    // Stage registers
    // ------------------------------------------------------------------------
    reg forward_reg;
    reg product_reg;
    reg stream_reg;
    reg zero_fill_reg;
    reg [NORM_W-1:0] norm_reg;
    reg [NORM_W-1:0] norm_coef_reg;
    reg [SHIFT_W-1:0] shift_reg;
    reg [ADDR_W-1:0] span_reg;
    reg [INDEX_W-1:0] mask_reg;
    reg [4:0] twiddle_shift_reg;
    reg [ID_W-1:0] src_id_reg;
    reg [ID_W-1:0] coef_id_reg;
    reg [ID_W-1:0] dst_id_reg;
    reg [INDEX_W-1:0] index_reg;
    reg [INDEX_W-1:0] index_last_reg;
    reg [MAG_W-1:0] measure_reg;
    reg max_clear_reg;

    reg signed [ACC_W-1:0] exp_reg;
    reg signed [ACC_W-1:0] kernel_exp_reg;
    reg signed [ACC_W-1:0] input_exp_reg;
    reg [NORM_W-1:0] kernel_norm_reg;
    reg [NORM_W-1:0] input_norm_reg;
    reg [EXP_W-1:0] out_exp_reg;

    wire [MAG_W-1:0] forward_limit0 = forward_reg ? FORWARD_LIMIT0 : INVERSE_LIMIT0;
    wire [MAG_W-1:0] forward_limit1 = forward_reg ? FORWARD_LIMIT1 : INVERSE_LIMIT1;
    wire [SHIFT_W-1:0] measured_shift = (measure_reg < forward_limit0) ? 2'd0 :
                                        (measure_reg < forward_limit1) ? 2'd1 : 2'd2;
    wire safe_shift = (stream_reg || product_reg);
    wire [SHIFT_W-1:0] next_shift = safe_shift ? SHIFT_SAFE : measured_shift;

    wire signed [ACC_W-1:0] sample_norm_wide = {{(ACC_W - NORM_W) {1'b0}}, sample_norm_reg};
    wire signed [ACC_W-1:0] kernel_norm_wide = {{(ACC_W - NORM_W) {1'b0}}, kernel_norm_reg};
    wire signed [ACC_W-1:0] input_norm_wide = {{(ACC_W - NORM_W) {1'b0}}, input_norm_reg};
    wire signed [ACC_W-1:0] next_shift_wide = {{(ACC_W - SHIFT_W) {1'b0}}, next_shift};
    wire signed [ACC_W-1:0] stages_wide = {{(ACC_W - STAGE_W) {1'b0}}, stages};

    // The bin exponent always fits in eight bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [ACC_W-1:0] out_exp = exp_reg - stages_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Issue
    // ------------------------------------------------------------------------
    wire issue = (state_reg == ST_ISSUE) && (!stream_reg || s_kernel_valid);
    wire [ADDR_W-1:0] issue_addr0 = spread(index_reg, mask_reg);
    wire [ADDR_W-1:0] issue_addr1 = issue_addr0 | span_reg;
    wire issue_parity = ^issue_addr0;
    wire [ADDR_W-1:0] job_n_wide = {{(ADDR_W - COUNT_W) {1'b0}}, i_job_n};

    assign s_kernel_ready = (state_reg == ST_ISSUE) && stream_reg;

    reg              issue_valid_reg;
    reg [BANK_W-1:0] read_addr0_reg;
    reg [BANK_W-1:0] read_addr1_reg;
    reg              issue_parity_reg;
    reg [BANK_W-1:0] issue_addr_reg;
    reg              issue_zero0_reg;
    reg              issue_zero1_reg;
    reg              data_valid_reg;
    reg              data_parity_reg;
    reg [BANK_W-1:0] data_addr_reg;
    reg              data_zero0_reg;
    reg              data_zero1_reg;

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            issue_valid_reg <= 1'b0;
            data_valid_reg  <= 1'b0;
        end else begin
            issue_valid_reg <= issue;
            data_valid_reg  <= issue_valid_reg;
        end
    end

    always @(posedge clk) begin
        read_addr0_reg   <= issue_parity ? issue_addr1[BANK_W-1:0] : issue_addr0[BANK_W-1:0];
        read_addr1_reg   <= issue_parity ? issue_addr0[BANK_W-1:0] : issue_addr1[BANK_W-1:0];
        issue_parity_reg <= issue_parity;
        issue_addr_reg   <= issue_addr0[BANK_W-1:0];
        issue_zero0_reg  <= zero_fill_reg && (issue_addr0 >= job_n_wide);
        issue_zero1_reg  <= zero_fill_reg && (issue_addr1 >= job_n_wide);
        data_parity_reg  <= issue_parity_reg;
        data_addr_reg    <= issue_addr_reg;
        data_zero0_reg   <= issue_zero0_reg;
        data_zero1_reg   <= issue_zero1_reg;
    end

    // ------------------------------------------------------------------------
    // Output pass
    // ------------------------------------------------------------------------
    reg [COUNT_W-1:0] out_count_reg;
    reg out_read_valid_reg;
    reg out_read_bank_reg;
    reg [BANK_W-1:0] out_read_addr_reg;
    reg out_data_valid_reg;
    reg out_data_bank_reg;

    wire [ADDR_W-1:0] out_addr = {{(ADDR_W - COUNT_W) {1'b0}}, out_count_reg};
    wire [FILL_W-1:0] out_pending = i_out_fill + {{(FILL_W - 1) {1'b0}}, out_read_valid_reg} +
                                    {{(FILL_W - 1) {1'b0}}, out_data_valid_reg};
    wire out_more = (out_count_reg != i_job_m);
    wire out_issue = (state_reg == ST_OUTPUT) && out_more && (out_pending < DEPTH[FILL_W-1:0]);
    wire               out_empty = !out_more && !out_read_valid_reg && !out_data_valid_reg &&
                                   (i_out_fill == {FILL_W{1'b0}});

    always @(posedge clk) begin
        if (!rst_n || i_job_start) begin
            out_count_reg      <= {COUNT_W{1'b0}};
            out_read_valid_reg <= 1'b0;
            out_data_valid_reg <= 1'b0;
        end else begin
            if (out_issue) begin
                out_count_reg <= out_count_reg + 1'b1;
            end
            out_read_valid_reg <= out_issue;
            out_data_valid_reg <= out_read_valid_reg;
        end
    end

    always @(posedge clk) begin
        out_read_bank_reg <= ^out_addr;
        out_read_addr_reg <= out_addr[BANK_W-1:0];
        out_data_bank_reg <= out_read_bank_reg;
    end

    // ------------------------------------------------------------------------
    // Pass and stage control
    // ------------------------------------------------------------------------
    wire pipeline_empty = !issue_valid_reg && !data_valid_reg && !i_bfly_busy;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= ST_IDLE;
            pass_reg       <= `TNX_DTF_PASS_IDLE;
            stage_reg      <= {STAGE_W{1'b0}};
            setup_step_reg <= 2'd0;
            stop_reg       <= 1'b0;
            end_code_reg   <= `TNX_DTF_END_NONE;
            job_end_reg    <= 1'b0;
            index_reg      <= {INDEX_W{1'b0}};
            max_clear_reg  <= 1'b0;
        end else if (i_job_start) begin
            state_reg      <= ST_SETUP;
            pass_reg       <= `TNX_DTF_PASS_KERNEL;
            stage_reg      <= {{(STAGE_W - 1) {1'b0}}, 1'b1};
            setup_step_reg <= 2'd0;
            stop_reg       <= 1'b0;
            end_code_reg   <= `TNX_DTF_END_NONE;
            job_end_reg    <= 1'b0;
            index_reg      <= {INDEX_W{1'b0}};
            max_clear_reg  <= 1'b0;
        end else begin
            job_end_reg   <= 1'b0;
            max_clear_reg <= 1'b0;
            if (cause) begin
                state_reg    <= ST_STOP;
                pass_reg     <= `TNX_DTF_PASS_ENDING;
                stop_reg     <= 1'b1;
                end_code_reg <= cause_code;
            end else begin
                case (state_reg)
                    ST_SETUP: begin
                        setup_step_reg <= setup_step_reg + 1'b1;
                        if (setup_step_reg == SETUP_LAST) begin
                            setup_step_reg <= 2'd0;
                            max_clear_reg  <= 1'b1;
                            index_reg      <= {INDEX_W{1'b0}};
                            state_reg      <= ST_ISSUE;
                        end
                    end

                    ST_ISSUE: begin
                        if (issue) begin
                            index_reg <= index_reg + 1'b1;
                            if (index_reg == index_last_reg) begin
                                state_reg <= ST_DRAIN;
                            end
                        end
                    end

                    ST_DRAIN: begin
                        if (pipeline_empty) begin
                            if (!last_stage) begin
                                stage_reg <= stage_reg + 1'b1;
                                state_reg <= ST_SETUP;
                            end else if (pass_reg == `TNX_DTF_PASS_KERNEL) begin
                                state_reg <= ST_LOAD;
                            end else if (pass_reg == `TNX_DTF_PASS_INPUT) begin
                                pass_reg  <= `TNX_DTF_PASS_INVERSE;
                                stage_reg <= {{(STAGE_W - 1) {1'b0}}, 1'b1};
                                state_reg <= ST_SETUP;
                            end else begin
                                pass_reg  <= `TNX_DTF_PASS_OUTPUT;
                                state_reg <= ST_OUTPUT;
                            end
                        end
                    end

                    ST_LOAD: begin
                        if (load_done_reg) begin
                            pass_reg  <= `TNX_DTF_PASS_INPUT;
                            stage_reg <= {{(STAGE_W - 1) {1'b0}}, 1'b1};
                            state_reg <= ST_SETUP;
                        end
                    end

                    ST_OUTPUT: begin
                        if (out_empty) begin
                            pass_reg  <= `TNX_DTF_PASS_ENDING;
                            state_reg <= ST_FINISH;
                        end
                    end

                    ST_FINISH: begin
                        if (i_wr_done) begin
                            end_code_reg <= `TNX_DTF_END_DONE;
                            job_end_reg  <= 1'b1;
                            pass_reg     <= `TNX_DTF_PASS_IDLE;
                            state_reg    <= ST_IDLE;
                        end
                    end

                    ST_STOP: begin
                        if (i_fetch_idle && i_wr_idle) begin
                            job_end_reg <= 1'b1;
                            pass_reg    <= `TNX_DTF_PASS_IDLE;
                            state_reg   <= ST_IDLE;
                        end
                    end

                    default: begin
                    end
                endcase
            end
        end
    end

    // ------------------------------------------------------------------------
    // Stage setup and exponents
    // ------------------------------------------------------------------------
    // Step 0 takes the roles and the measured magnitude, step 1 normalizes
    // it, step 2 picks the block shift and adds it to the exponent.
    wire setup_roles = (state_reg == ST_SETUP) && (setup_step_reg == 2'd0);
    wire setup_norm = (state_reg == ST_SETUP) && (setup_step_reg == 2'd1);
    wire setup_shift = (state_reg == ST_SETUP) && (setup_step_reg == SETUP_LAST);
    wire pass_done = (state_reg == ST_DRAIN) && pipeline_empty && last_stage;

    always @(posedge clk) begin
        if (!rst_n) begin
            forward_reg       <= 1'b0;
            product_reg       <= 1'b0;
            stream_reg        <= 1'b0;
            zero_fill_reg     <= 1'b0;
            norm_reg          <= NORM_NONE;
            norm_coef_reg     <= NORM_NONE;
            shift_reg         <= SHIFT_SAFE;
            span_reg          <= {ADDR_W{1'b0}};
            mask_reg          <= {INDEX_W{1'b0}};
            twiddle_shift_reg <= 5'd0;
            index_last_reg    <= {INDEX_W{1'b0}};
            src_id_reg        <= BUF_NONE;
            dst_id_reg        <= BUF_NONE;
            coef_id_reg       <= BUF_NONE;
            measure_reg       <= {MAG_W{1'b0}};
            exp_reg           <= {ACC_W{1'b0}};
            kernel_exp_reg    <= {ACC_W{1'b0}};
            input_exp_reg     <= {ACC_W{1'b0}};
            kernel_norm_reg   <= NORM_NONE;
            input_norm_reg    <= NORM_NONE;
            out_exp_reg       <= {EXP_W{1'b0}};
        end else begin
            if (setup_roles) begin
                forward_reg <= forward_pass;
                product_reg <= (pass_reg == `TNX_DTF_PASS_INVERSE) && first_stage;
                stream_reg <= (pass_reg == `TNX_DTF_PASS_KERNEL) && first_stage;
                zero_fill_reg <= (pass_reg == `TNX_DTF_PASS_INPUT) && first_stage;
                span_reg <= {{(ADDR_W - 1) {1'b0}}, 1'b1} << span_bit;
                mask_reg <= ({{(INDEX_W - 1) {1'b0}}, 1'b1} << span_bit) - 1'b1;
                twiddle_shift_reg <= 5'd23 - {1'b0, span_bit};
                index_last_reg <= ({{(INDEX_W - 1) {1'b0}}, 1'b1} << (stages - 1'b1)) - 1'b1;
                src_id_reg <= stage_src;
                dst_id_reg <= stage_dst;
                coef_id_reg <= ((pass_reg == `TNX_DTF_PASS_INVERSE) && first_stage) ? BUF_A : BUF_NONE;
                if ((pass_reg == `TNX_DTF_PASS_INPUT) && first_stage) begin
                    norm_reg      <= sample_norm_reg;
                    norm_coef_reg <= NORM_NONE;
                    measure_reg   <= sample_max_reg;
                    exp_reg       <= INPUT_EXP - sample_norm_wide;
                end else if ((pass_reg == `TNX_DTF_PASS_INVERSE) && first_stage) begin
                    norm_reg <= input_norm_reg;
                    norm_coef_reg <= kernel_norm_reg;
                    measure_reg <= i_max;
                    exp_reg       <= input_exp_reg - input_norm_wide + kernel_exp_reg - kernel_norm_wide + PRODUCT_EXP;
                end else begin
                    norm_reg      <= NORM_NONE;
                    norm_coef_reg <= NORM_NONE;
                    measure_reg   <= i_max;
                    if ((pass_reg == `TNX_DTF_PASS_KERNEL) && first_stage) begin
                        exp_reg <= INPUT_EXP;
                    end
                end
            end

            // The bits below the top 24 rise into the measured bits, so the
            // shifted measure is filled with ones below the old LSB to stay
            // an upper bound.
            if (setup_norm) begin
                measure_reg <= (measure_reg << norm_reg) | ~({MAG_W{1'b1}} << norm_reg);
            end

            if (setup_shift) begin
                shift_reg <= next_shift;
                exp_reg   <= exp_reg + next_shift_wide;
            end

            if (pass_done && (pass_reg == `TNX_DTF_PASS_KERNEL)) begin
                kernel_exp_reg  <= exp_reg;
                kernel_norm_reg <= headroom(i_max);
            end

            if (pass_done && (pass_reg == `TNX_DTF_PASS_INPUT)) begin
                input_exp_reg  <= exp_reg;
                input_norm_reg <= headroom(i_max);
            end

            if (pass_done && (pass_reg == `TNX_DTF_PASS_INVERSE)) begin
                out_exp_reg <= out_exp[EXP_W-1:0];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign o_job_stop       = stop_reg;
    assign o_job_end        = job_end_reg;
    assign o_end_code       = end_code_reg;
    assign o_pass           = pass_reg;

    assign o_forward        = forward_reg;
    assign o_product        = product_reg;
    assign o_stream         = stream_reg;
    assign o_norm           = norm_reg;
    assign o_norm_coef      = norm_coef_reg;
    assign o_shift          = shift_reg;
    assign o_span           = span_reg[BANK_W-1:0];
    assign o_max_clear      = max_clear_reg;

    assign o_twiddle_index  = index_reg;
    assign o_twiddle_mask   = mask_reg;
    assign o_twiddle_shift  = twiddle_shift_reg;

    assign o_read_valid     = issue_valid_reg && !stream_reg;
    assign o_read_addr0     = read_addr0_reg;
    assign o_read_addr1     = read_addr1_reg;
    assign o_src_id         = src_id_reg;
    assign o_coef_id        = coef_id_reg;
    assign o_dst_id         = dst_id_reg;

    assign o_data_valid     = data_valid_reg;
    assign o_data_parity    = data_parity_reg;
    assign o_data_addr      = data_addr_reg;
    assign o_data_zero0     = data_zero0_reg;
    assign o_data_zero1     = data_zero1_reg;

    assign o_out_read_valid = out_read_valid_reg;
    assign o_out_read_bank  = out_read_bank_reg;
    assign o_out_read_addr  = out_read_addr_reg;
    assign o_out_id         = final_buffer;
    assign o_out_data_valid = out_data_valid_reg;
    assign o_out_data_bank  = out_data_bank_reg;
    assign o_out_exp        = out_exp_reg;

endmodule
