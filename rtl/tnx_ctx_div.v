// ============================================================================
// tnx_ctx_div.v
// Shared radix-2 restoring divider
// ============================================================================

module tnx_ctx_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        i_clear,
    input  wire        i_start,
    input  wire        i_wide,
    input  wire [47:0] i_divisor,
    input  wire [47:0] i_rem_init,
    input  wire [47:0] i_dividend,
    input  wire [ 5:0] i_count,
    output wire        o_done,
    output wire [47:0] o_quotient,
    output wire [47:0] o_remainder
);

    localparam HALF_W = 24;

    // ------------------------------------------------------------------------
    // State
    // ------------------------------------------------------------------------
    reg busy_reg;
    reg done_reg;
    reg wide_reg;
    reg phase_reg;
    reg [5:0] count_reg;
    reg [47:0] divisor_reg;
    reg [47:0] rem_reg;
    reg [47:0] num_reg;
    reg [47:0] quot_reg;
    reg [48:0] trial_reg;
    reg [HALF_W-1:0] low_reg;
    reg borrow_reg;

    // ------------------------------------------------------------------------
    // One narrow step per cycle
    // ------------------------------------------------------------------------
    // Narrow jobs keep divisor and remainder below 2^24, so one 25-bit
    // subtract decides each quotient bit.
    wire [HALF_W:0] narrow_trial = {rem_reg[HALF_W-1:0], num_reg[47]};
    wire [HALF_W+1:0] narrow_diff = {1'b0, narrow_trial} - {2'b00, divisor_reg[HALF_W-1:0]};
    wire narrow_fits = !narrow_diff[HALF_W+1];

    // ------------------------------------------------------------------------
    // Wide step over two cycles
    // ------------------------------------------------------------------------
    wire [48:0] wide_trial = {rem_reg, num_reg[47]};
    wire [HALF_W:0] wide_low = {1'b0, wide_trial[HALF_W-1:0]} - {1'b0, divisor_reg[HALF_W-1:0]};
    wire [HALF_W+1:0]  wide_high = {1'b0, trial_reg[48:HALF_W]}
                                   - {2'b00, divisor_reg[47:HALF_W]}
                                   - {{HALF_W+1{1'b0}}, borrow_reg};
    wire wide_fits = !wide_high[HALF_W+1];

    wire step_end = busy_reg && (!wide_reg || phase_reg);
    wire step_fits = wide_reg ? wide_fits : narrow_fits;
    wire last_step = step_end && (count_reg == 6'd1);

    always @(posedge clk) begin
        if (!rst_n || i_clear) begin
            busy_reg   <= 1'b0;
            done_reg   <= 1'b0;
            wide_reg   <= 1'b0;
            phase_reg  <= 1'b0;
            count_reg  <= 6'd0;
            borrow_reg <= 1'b0;
        end else begin
            done_reg <= last_step;

            if (i_start && !busy_reg) begin
                busy_reg    <= 1'b1;
                wide_reg    <= i_wide;
                phase_reg   <= 1'b0;
                count_reg   <= i_count;
                divisor_reg <= i_divisor;
                rem_reg     <= i_rem_init;
                num_reg     <= i_dividend;
                quot_reg    <= 48'd0;
            end else if (busy_reg) begin
                if (wide_reg && !phase_reg) begin
                    trial_reg  <= wide_trial;
                    low_reg    <= wide_low[HALF_W-1:0];
                    borrow_reg <= wide_low[HALF_W];
                    phase_reg  <= 1'b1;
                end else begin
                    phase_reg <= 1'b0;
                    num_reg   <= {num_reg[46:0], 1'b0};
                    quot_reg  <= {quot_reg[46:0], step_fits};
                    count_reg <= count_reg - 6'd1;

                    if (wide_reg) begin
                        rem_reg <= wide_fits ? {wide_high[HALF_W-1:0], low_reg} : trial_reg[47:0];
                    end else begin
                        rem_reg <= {
                            {48 - HALF_W{1'b0}},
                            narrow_fits ? narrow_diff[HALF_W-1:0] : narrow_trial[HALF_W-1:0]
                        };
                    end

                    if (last_step) busy_reg <= 1'b0;
                end
            end
        end
    end

    assign o_done      = done_reg;
    assign o_quotient  = quot_reg;
    assign o_remainder = rem_reg;

endmodule
