// ============================================================================
// tnx_tb_plant.sv
// Cable plant: FIR paths, ADC quantization and noise
// ============================================================================

`timescale 1ps / 1ps

// Bench processes keep their bookkeeping in blocking variables that start
// from declared values, and some bus fields are carried without a check.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

module tnx_tb_plant
    import tnx_tb_pkg::*;
(
    input  logic         clk,
    input  logic [55:0]  i_dac_data [MAX_INST],
    output logic [383:0] m_adc_data,
    output logic [7:0]   m_adc_ovr
);

    localparam int LANES    = 4;
    localparam int DAC_W    = 14;
    localparam int ADC_W    = 12;
    localparam longint CODE_MAX = 2047;
    localparam longint CODE_MIN = -2048;
    localparam real SCALE   = 2048.0 / 8192.0;

    int  dac_history [MAX_INST][HIST_LEN];
    real spare_noise;
    bit  spare_ready;

    initial begin
        m_adc_data  = '0;
        m_adc_ovr   = '0;
        spare_noise = 0.0;
        spare_ready = 1'b0;
        for (int i = 0; i < MAX_INST; i++)
            for (int n = 0; n < HIST_LEN; n++) dac_history[i][n] = 0;
    end

    // Gaussian pairs by Box-Muller from the fixed-seed source
    function automatic real gaussian();
        real u1;
        real u2;
        real radius;
        if (spare_ready) begin
            spare_ready = 1'b0;
            return spare_noise;
        end
        u1          = rng_unit(noise_rng);
        u2          = rng_unit(noise_rng);
        radius      = $sqrt(-2.0 * $ln(u1));
        spare_noise = radius * $sin(2.0 * 3.14159265358979323846 * u2);
        spare_ready = 1'b1;
        return radius * $cos(2.0 * 3.14159265358979323846 * u2);
    endfunction

    function automatic int hist_index(longint unsigned sample_time);
        return int'(sample_time % 64'(HIST_LEN));
    endfunction

    // Round half up, as floor(x + 0.5)
    function automatic longint round_half_up(real value);
        longint truncated;
        truncated = longint'($floor(value + 0.5));
        return truncated;
    endfunction

    // ------------------------------------------------------------------------
    // Sample process
    // ------------------------------------------------------------------------
    // At each edge the DAC words of the cycle that just ended are stored, and
    // the ADC words of the cycle that starts are driven. The path delay of at
    // least eight samples keeps every needed DAC sample in the past.
    always @(posedge clk) begin
        longint unsigned dac_cycle;
        longint unsigned adc_cycle;
        logic [383:0]    data;
        logic [7:0]      ovr;
        string           line;

        dac_cycle = cycle;
        adc_cycle = cycle + 1;

        // Store DAC
        for (int i = 0; i < MAX_INST; i++)
            for (int l = 0; l < LANES; l++)
                dac_history[i][hist_index(dac_cycle * LANES + 64'(l))] =
                    int'($signed(i_dac_data[i][l*DAC_W+:DAC_W]));

        if (trace_dac && dac_fd != 0)
            for (int i = 0; i < MAX_INST; i++)
                if (i < active_instances)
                    $fdisplay(dac_fd, "%0d %0d %0d %0d %0d %0d", dac_cycle, i,
                              dac_history[i][hist_index(dac_cycle * LANES + 0)],
                              dac_history[i][hist_index(dac_cycle * LANES + 1)],
                              dac_history[i][hist_index(dac_cycle * LANES + 2)],
                              dac_history[i][hist_index(dac_cycle * LANES + 3)]);

        // Form ADC
        for (int s = 0; s < STREAM_N; s++) begin
            bit forced;
            forced = adc_cycle >= ovr_from[s] && adc_cycle < ovr_until[s];
            ovr[s] = forced;
            for (int l = 0; l < LANES; l++) begin
                longint unsigned t;
                real             sum;
                real             value;
                longint          code;

                t   = adc_cycle * LANES + 64'(l);
                sum = 0.0;
                for (int i = 0; i < MAX_INST; i++)
                    if (path_on[i][s])
                        foreach (path_taps[i][s][k])
                            sum += path_taps[i][s][k]
                                 * real'(dac_history[i][hist_index(t - 64'(path_delay[i][s]) - 64'(k))]);

                value = SCALE * sum;
                if (noise_sigma > 0.0) value += noise_sigma * gaussian();
                code = round_half_up(value);

                if (forced) begin
                    code = (value < 0.0) ? CODE_MIN : CODE_MAX;
                end else if (code > CODE_MAX) begin
                    code   = CODE_MAX;
                    ovr[s] = 1'b1;
                end else if (code < CODE_MIN) begin
                    code   = CODE_MIN;
                    ovr[s] = 1'b1;
                end
                data[(s*LANES+l)*ADC_W+:ADC_W] = code[ADC_W-1:0];
            end
        end

        m_adc_data <= data;
        m_adc_ovr  <= ovr;

        if (trace_adc && adc_fd != 0) begin
            line = $sformatf("%0d", adc_cycle);
            for (int n = 0; n < STREAM_N * LANES; n++) begin
                logic signed [ADC_W-1:0] sample;
                sample = data[n*ADC_W+:ADC_W];
                line   = {line, $sformatf(" %0d", int'(sample))};
            end
            $fdisplay(adc_fd, "%s %02h", line, ovr);
        end
    end

endmodule
