// ============================================================================
// tb_demod.sv
// Demodulator unit testbench driven from stimulus files
// ============================================================================

`include "tnx_defs.vh"

module tb_demod;

    // verilog_format: off
    localparam PTW      = `TNX_PT_W;
    localparam CHANNELS = `TNX_CHAN_N;
    localparam ACC_W    = `TNX_ACC_W;
    localparam RESET_N  = 10;
    localparam DRAIN_N  = 400;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Clock, reset and DUT
    // ------------------------------------------------------------------------
    logic                      clk;
    logic                      rst_n = 1'b0;
    logic [               1:0] instance_id = 2'd0;
    logic [    `TNX_LAT_W-1:0] lat = '0;
    logic [`TNX_ADC_BUS_W-1:0] adc_data = '0;
    logic [  `TNX_STREAMS-1:0] adc_ovr = '0;
    logic                      start_valid = 1'b0;
    logic [           PTW-1:0] start_point = '0;
    logic                      cut_valid = 1'b0;
    logic [   `TNX_SLOT_W-1:0] cut_slot = '0;
    logic                      res_valid;
    logic                      res_ready = 1'b0;
    logic [           PTW-1:0] res_point;
    logic                      res_aborted;
    logic [      CHANNELS-1:0] res_ovr;
    logic [CHANNELS*ACC_W-1:0] res_i;
    logic [CHANNELS*ACC_W-1:0] res_q;

    initial clk = 1'b0;
    always #1.111 clk = ~clk;

    tnx_demod dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .i_instance_id    (instance_id),
        .i_lat            (lat),
        .s_adc_data       (adc_data),
        .s_adc_ovr        (adc_ovr),
        .i_cap_start_valid(start_valid),
        .i_cap_start_point(start_point),
        .i_cap_cut_valid  (cut_valid),
        .i_cap_cut_slot   (cut_slot),
        .m_res_valid      (res_valid),
        .m_res_ready      (res_ready),
        .m_res_point      (res_point),
        .m_res_aborted    (res_aborted),
        .m_res_ovr        (res_ovr),
        .m_res_i          (res_i),
        .m_res_q          (res_q)
    );

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------
    string                            stimulus_path;
    string                            events_path;
    string                            results_path;
    int unsigned                      max_cycles;
    int unsigned                      expected_results;
    int unsigned                      min_cycles;
    int unsigned                      ready_percent;
    int unsigned                      seed;
    int unsigned                      id_value;

    int                               stimulus_file;
    int                               events_file;
    int                               results_file;

    // ------------------------------------------------------------------------
    // Stimulus: run-length lines of "count data ovr"
    // ------------------------------------------------------------------------
    int unsigned                      run_left = 0;
    logic        [`TNX_ADC_BUS_W-1:0] run_data = '0;
    logic        [  `TNX_STREAMS-1:0] run_ovr = '0;

    task automatic next_samples();
        int count;
        if (run_left == 0) begin
            if (stimulus_file != 0 && !$feof(
                    stimulus_file
                ) && $fscanf(
                    stimulus_file, "%d %h %h\n", count, run_data, run_ovr
                ) == 3) begin
                run_left = count;
            end else begin
                run_data = '0;
                run_ovr  = '0;
                run_left = 1;
            end
        end
        adc_data <= run_data;
        adc_ovr  <= run_ovr;
        run_left = run_left - 1;
    endtask

    // ------------------------------------------------------------------------
    // Events: "cycle S point", "cycle C slot", "cycle L lat", "cycle X length"
    // ------------------------------------------------------------------------
    logic                  event_ready = 1'b0;
    int unsigned           event_cycle;
    string                 event_kind;
    logic        [PTW-1:0] event_value;

    task automatic read_event();
        event_ready = 1'b0;
        if (events_file != 0 && !$feof(
                events_file
            ) && $fscanf(
                events_file, "%d %s %h\n", event_cycle, event_kind, event_value
            ) == 3) begin
            event_ready = 1'b1;
        end
    endtask

    int unsigned reset_left = 0;

    task automatic apply_events(input int unsigned cycle);
        start_valid <= 1'b0;
        cut_valid   <= 1'b0;
        if (reset_left != 0) begin
            reset_left--;
            if (reset_left == 0) rst_n <= 1'b1;
        end
        while (event_ready && event_cycle == cycle) begin
            case (event_kind)
                "S": begin
                    start_valid <= 1'b1;
                    start_point <= event_value;
                end
                "C": begin
                    cut_valid <= 1'b1;
                    cut_slot  <= event_value[`TNX_SLOT_W-1:0];
                end
                "L": lat <= event_value[`TNX_LAT_W-1:0];
                "X": begin
                    rst_n <= 1'b0;
                    reset_left = event_value[31:0];
                end
                default: begin
                    $fdisplay(results_file, "ERROR unknown event %s", event_kind);
                end
            endcase
            read_event();
        end
        if (event_ready && event_cycle < cycle) begin
            $fdisplay(results_file, "ERROR event for cycle %0d out of order", event_cycle);
            read_event();
        end
    endtask

    // ------------------------------------------------------------------------
    // Result monitor
    // ------------------------------------------------------------------------
    int unsigned result_count = 0;

    task automatic record_result(input int unsigned cycle);
        logic signed [ACC_W-1:0] value;
        $fwrite(results_file, "R %0d %0d %0h %0h", cycle, res_aborted, res_ovr, res_point);
        for (int c = 0; c < CHANNELS; c++) begin
            value = res_i[c*ACC_W+:ACC_W];
            $fwrite(results_file, " %0d", value);
        end
        for (int c = 0; c < CHANNELS; c++) begin
            value = res_q[c*ACC_W+:ACC_W];
            $fwrite(results_file, " %0d", value);
        end
        $fwrite(results_file, "\n");
        result_count++;
    endtask

    // ------------------------------------------------------------------------
    // Main loop
    // ------------------------------------------------------------------------
    initial begin
        int unsigned cycle;
        int unsigned drain;

        if (!$value$plusargs("stimulus=%s", stimulus_path)) stimulus_path = "";
        if (!$value$plusargs("events=%s", events_path)) events_path = "";
        if (!$value$plusargs("results=%s", results_path)) results_path = "results.txt";
        if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100000;
        if (!$value$plusargs("expected=%d", expected_results)) expected_results = 0;
        if (!$value$plusargs("min_cycles=%d", min_cycles)) min_cycles = 0;
        if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        if (!$value$plusargs("id=%d", id_value)) id_value = 0;
        if (!$value$plusargs("lat=%d", lat)) lat = '0;

        instance_id   = id_value[1:0];
        results_file  = $fopen(results_path, "w");
        stimulus_file = $fopen(stimulus_path, "r");
        events_file   = $fopen(events_path, "r");
        if (results_file == 0 || stimulus_file == 0 || events_file == 0) begin
            $display("tb_demod: cannot open an input or output file");
            $fatal(1);
        end
        void'($urandom(seed));
        read_event();

        repeat (RESET_N) @(posedge clk);
        rst_n <= 1'b1;

        cycle = 0;
        drain = 0;
        forever begin
            next_samples();
            apply_events(cycle);
            res_ready <= ($urandom_range(99) < ready_percent);
            @(posedge clk);
            if (res_valid && res_ready) begin
                record_result(cycle);
            end
            cycle++;
            if (result_count >= expected_results && !event_ready && cycle >= min_cycles) begin
                drain++;
            end
            if (drain == DRAIN_N) begin
                $fdisplay(results_file, "DONE %0d %0d", cycle, result_count);
                break;
            end
            if (cycle >= max_cycles) begin
                $fdisplay(results_file, "TIMEOUT %0d %0d", cycle, result_count);
                break;
            end
        end
        $fclose(results_file);
        $finish;
    end

endmodule
