// ============================================================================
// tb_sincos.sv
// Exhaustive phase sweep of tnx_sincos
// ============================================================================

`include "tnx_defs.vh"

module tb_sincos;

    localparam PHASE_W = `TNX_SC_PHASE_W;
    localparam AMP_W = `TNX_SC_AMP_W;
    localparam LAT = `TNX_SC_LAT;
    localparam TOTAL = 1 << PHASE_W;

    reg                       clk = 1'b0;
    reg         [PHASE_W-1:0] phase;
    wire signed [  AMP_W-1:0] cos_value;
    wire signed [  AMP_W-1:0] sin_value;

    tnx_sincos dut (
        .clk    (clk),
        .i_phase(phase),
        .o_cos  (cos_value),
        .o_sin  (sin_value)
    );

    always #1 clk = ~clk;

    // ------------------------------------------------------------------------
    // Watchdog
    // ------------------------------------------------------------------------
    initial begin
        repeat (TOTAL + 1000) @(posedge clk);
        $display("FAIL watchdog");
        $fatal(1, "watchdog");
    end

    // ------------------------------------------------------------------------
    // Sweep and dump
    // ------------------------------------------------------------------------
    // Each output is written as one 64-bit word {phase, cos, sin} so the
    // checker pairs it with the phase that went in LAT cycles before.
    string                path;
    integer               fd;
    integer               cycle;
    reg     [       63:0] word;
    reg     [PHASE_W-1:0] phase_pipe[0:LAT-1];

    initial begin
        if (!$value$plusargs("dump=%s", path)) path = "build/dds/sincos.bin";
        fd = $fopen(path, "wb");
        if (fd == 0) $fatal(1, "cannot open %s", path);
        phase = '0;
        for (cycle = 0; cycle < TOTAL + LAT; cycle = cycle + 1) begin
            @(negedge clk);
            if (cycle >= LAT) begin
                word = {4'd0, phase_pipe[LAT-1], cos_value, sin_value};
                $fwrite(fd, "%u", word);
            end
            for (int i = LAT - 1; i > 0; i--) phase_pipe[i] = phase_pipe[i-1];
            phase_pipe[0] = phase;
            phase         = phase + 1'b1;
        end
        $fclose(fd);
        $display("DONE %0d", TOTAL);
        $finish;
    end

endmodule
