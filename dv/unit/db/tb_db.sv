// ============================================================================
// tb_db.sv
// Testbench of tnx_db against the NumPy reference
// ============================================================================

`timescale 1ns / 1ps
`include "tnx_defs.vh"

module tb_db;

    localparam AXI_ADDR_W = 40;
    localparam CHN        = `TNX_CHAN_N;
    localparam BFP_W      = `TNX_BFP_W;
    localparam PTW        = `TNX_PT_W;
    localparam WATCHDOG   = 2000000;
    localparam LINE_BYTES = 512;

    // ------------------------------------------------------------------------
    // Clock, reset and design
    // ------------------------------------------------------------------------
    reg clk = 1'b0;
    reg rst_n = 1'b0;

    always #1.111 clk = ~clk;

    reg                         s_vec_valid;
    wire                        s_vec_ready;
    reg  [PTW-1:0]              s_vec_point;
    reg  [CHN*BFP_W-1:0]        s_vec_num;
    reg  [CHN*BFP_W-1:0]        s_vec_den;
    reg  [CHN*8-1:0]            s_vec_chflags;
    reg  [CHN-1:0]              s_vec_limit_ch;
    reg  [`TNX_PF_W-1:0]        s_vec_pflags;
    wire                        m_db_valid;
    reg                         m_db_ready;
    wire [PTW-1:0]              m_db_point;
    wire [CHN*`TNX_CH_W-1:0]    m_db_ch;
    wire [`TNX_PF_W-1:0]        m_db_pflags;
    wire                        o_margin_valid;
    wire [`TNX_CTX_W-1:0]       o_margin_ctx;
    wire [`TNX_MARGIN_W-1:0]    o_margin_value;
    reg                         i_lim_load_start;
    reg  [3:0]                  i_lim_load_line;
    reg  [AXI_ADDR_W-1:0]       i_lim_load_addr;
    wire                        o_lim_load_done;
    wire                        o_lim_load_err;
    wire                        m_rd_req_valid;
    reg                         m_rd_req_ready;
    wire [AXI_ADDR_W-1:0]       m_rd_req_addr;
    wire [15:0]                 m_rd_req_beats;
    reg                         s_rd_valid;
    wire                        s_rd_ready;
    reg  [127:0]                s_rd_data;
    reg                         s_rd_last;
    reg                         s_rd_err;

    tnx_db #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_vec_valid      (s_vec_valid),
        .s_vec_ready      (s_vec_ready),
        .s_vec_point      (s_vec_point),
        .s_vec_num        (s_vec_num),
        .s_vec_den        (s_vec_den),
        .s_vec_chflags    (s_vec_chflags),
        .s_vec_limit_ch   (s_vec_limit_ch),
        .s_vec_pflags     (s_vec_pflags),
        .m_db_valid       (m_db_valid),
        .m_db_ready       (m_db_ready),
        .m_db_point       (m_db_point),
        .m_db_ch          (m_db_ch),
        .m_db_pflags      (m_db_pflags),
        .o_margin_valid   (o_margin_valid),
        .o_margin_ctx     (o_margin_ctx),
        .o_margin_value   (o_margin_value),
        .i_lim_load_start (i_lim_load_start),
        .i_lim_load_line  (i_lim_load_line),
        .i_lim_load_addr  (i_lim_load_addr),
        .o_lim_load_done  (o_lim_load_done),
        .o_lim_load_err   (o_lim_load_err),
        .m_rd_req_valid   (m_rd_req_valid),
        .m_rd_req_ready   (m_rd_req_ready),
        .m_rd_req_addr    (m_rd_req_addr),
        .m_rd_req_beats   (m_rd_req_beats),
        .s_rd_valid       (s_rd_valid),
        .s_rd_ready       (s_rd_ready),
        .s_rd_data        (s_rd_data),
        .s_rd_last        (s_rd_last),
        .s_rd_err         (s_rd_err)
    );

    // ------------------------------------------------------------------------
    // Files and state
    // ------------------------------------------------------------------------
    integer     stim_fd;
    integer     out_fd;
    integer     cycle = 0;
    reg  [31:0] line_memory [0:2047];
    integer     error_beat;
    reg         burst;
    integer     burst_first;
    integer     burst_last;
    integer     burst_count;
    reg [8*256-1:0] stim_path;
    reg [8*256-1:0] out_path;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $display("tb_db: watchdog after %0d cycles", cycle);
            $fdisplay(out_fd, "WATCHDOG %0d", cycle);
            $fclose(out_fd);
            $fatal(1, "watchdog");
        end
    end

    // ------------------------------------------------------------------------
    // Monitors
    // ------------------------------------------------------------------------
    integer ch;

    always @(posedge clk) begin
        if (rst_n && m_db_valid && m_db_ready) begin
            $fwrite(out_fd, "O %0x %0x %0x %0x", m_db_point[`TNX_PT_INDEX], m_db_pflags, m_db_point[`TNX_PT_CTX], m_db_point[`TNX_PT_FCW]);
            for (ch = 0; ch < CHN; ch = ch + 1) begin
                $fwrite(out_fd, " %0x %0x %0x %0x",
                        m_db_ch[ch*64+0+:20], m_db_ch[ch*64+20+:16], m_db_ch[ch*64+36+:20], m_db_ch[ch*64+56+:8]);
            end
            $fwrite(out_fd, "\n");
        end
        if (rst_n && o_margin_valid) begin
            $fdisplay(out_fd, "G %0x %0x", o_margin_ctx, o_margin_value);
        end
    end

    // Output backpressure except in the rate measurement
    // Random gaps, and now and then a long stall that fills the pipeline
    integer stall = 0;

    always @(posedge clk) begin
        if (burst) begin
            m_db_ready <= 1'b1;
            stall <= 0;
        end else if (stall > 0) begin
            m_db_ready <= 1'b0;
            stall <= stall - 1;
        end else begin
            m_db_ready <= ($urandom_range(0, 9) < 7);
            if ($urandom_range(0, 399) == 0) begin
                stall <= $urandom_range(60, 300);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Memory reads of the line load
    // ------------------------------------------------------------------------
    integer rd_addr;
    integer rd_beats;
    integer b;
    integer w;

    initial begin
        m_rd_req_ready = 1'b0;
        s_rd_valid     = 1'b0;
        s_rd_data      = 128'd0;
        s_rd_last      = 1'b0;
        s_rd_err       = 1'b0;
        forever begin
            @(negedge clk);
            if (m_rd_req_valid) begin
                repeat ($urandom_range(0, 4)) begin
                    @(negedge clk);
                end
                m_rd_req_ready = 1'b1;
                rd_addr        = m_rd_req_addr[31:0];
                rd_beats       = m_rd_req_beats;
                @(negedge clk);
                m_rd_req_ready = 1'b0;
                for (b = 0; b < rd_beats; b = b + 1) begin
                    repeat ($urandom_range(0, 2)) begin
                        @(negedge clk);
                    end
                    for (w = 0; w < 4; w = w + 1) begin
                        s_rd_data[w*32+:32] = line_memory[rd_addr/4+b*4+w];
                    end
                    s_rd_valid = 1'b1;
                    s_rd_last  = (b == rd_beats - 1) || (b % 16 == 15);
                    s_rd_err   = (b == error_beat);
                    #0.5;
                    while (!s_rd_ready) begin
                        @(negedge clk);
                        #0.5;
                    end
                    @(negedge clk);
                    s_rd_valid = 1'b0;
                    s_rd_err   = 1'b0;
                    s_rd_last  = 1'b0;
                end
            end
        end
    end

    task automatic load_line(input integer line, input integer err_beat);
        integer waited;
        begin
            error_beat       = err_beat;
            i_lim_load_start = 1'b1;
            i_lim_load_line  = line[3:0];
            i_lim_load_addr  = line * LINE_BYTES;
            @(negedge clk);
            i_lim_load_start = 1'b0;
            waited           = 0;
            while (!o_lim_load_done && !o_lim_load_err) begin
                @(negedge clk);
                waited = waited + 1;
            end
            $fdisplay(out_fd, "D %0d %0d %0d", line, o_lim_load_done, o_lim_load_err);
        end
    endtask

    // ------------------------------------------------------------------------
    // Points
    // ------------------------------------------------------------------------
    reg [47:0] fields [0:45];

    task automatic send_point;
        integer k;
        integer gap;
        begin
            for (k = 0; k < 46; k = k + 1) begin
                if ($fscanf(stim_fd, "%h", fields[k]) != 1) begin
                    $fatal(1, "stimulus field %0d unreadable", k);
                end
            end
            gap = fields[1];
            repeat (gap) begin
                @(negedge clk);
            end
            s_vec_point                   = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            s_vec_point[`TNX_PT_INDEX]    = fields[0][15:0];
            s_vec_point[`TNX_PT_CTX]      = fields[2][2:0];
            s_vec_point[`TNX_PT_FCW]      = fields[3];
            s_vec_point[`TNX_PT_LIM_EN]   = fields[4][0];
            s_vec_point[`TNX_PT_LINE]     = fields[5][3:0];
            s_vec_point[`TNX_PT_DEFERRED] = fields[6][0];
            s_vec_point[`TNX_PT_LAST]     = fields[7][0];
            s_vec_limit_ch                = fields[9][CHN-1:0];
            for (k = 0; k < CHN; k = k + 1) begin
                s_vec_chflags[k*8+:8] = fields[10+k][7:0];
            end
            s_vec_pflags = fields[15][15:0];
            for (k = 0; k < CHN; k = k + 1) begin
                s_vec_num[k*BFP_W+:BFP_W] = {fields[16+6*k+2][7:0], fields[16+6*k+1][23:0], fields[16+6*k][23:0]};
                s_vec_den[k*BFP_W+:BFP_W] = {fields[19+6*k+2][7:0], fields[19+6*k+1][23:0], fields[19+6*k][23:0]};
            end
            // Ready is sampled half a cycle after the inputs change, so
            // that it reflects them
            s_vec_valid = 1'b1;
            #0.5;
            while (!s_vec_ready) begin
                @(negedge clk);
                #0.5;
            end
            @(negedge clk);
            if (burst) begin
                if (burst_count == 0) begin
                    burst_first = cycle;
                end
                burst_last  = cycle;
                burst_count = burst_count + 1;
            end
            s_vec_valid = 1'b0;
        end
    endtask

    // ------------------------------------------------------------------------
    // Sequence
    // ------------------------------------------------------------------------
    reg [8*4-1:0] command;
    integer       index;
    reg [31:0]    word;
    integer       line_arg;
    integer       err_arg;
    integer       drain;

    initial begin
        if (!$value$plusargs("stim=%s", stim_path)) begin
            $fatal(1, "no +stim");
        end
        if (!$value$plusargs("out=%s", out_path)) begin
            $fatal(1, "no +out");
        end
        stim_fd = $fopen(stim_path, "r");
        out_fd  = $fopen(out_path, "w");
        if (stim_fd == 0 || out_fd == 0) begin
            $fatal(1, "cannot open files");
        end
        burst            = 1'b0;
        burst_count      = 0;
        error_beat       = -1;
        s_vec_valid      = 1'b0;
        s_vec_point      = {PTW{1'b0}};
        s_vec_num        = {CHN * BFP_W{1'b0}};
        s_vec_den        = {CHN * BFP_W{1'b0}};
        s_vec_chflags    = {CHN * 8{1'b0}};
        s_vec_limit_ch   = {CHN{1'b0}};
        s_vec_pflags     = {`TNX_PF_W{1'b0}};
        i_lim_load_start = 1'b0;
        i_lim_load_line  = 4'd0;
        i_lim_load_addr  = {AXI_ADDR_W{1'b0}};

        repeat (8) @(negedge clk);
        rst_n = 1'b1;

        while ($fscanf(stim_fd, "%s", command) == 1) begin
            case (command)
                "M": begin
                    void'($fscanf(stim_fd, "%d %h", index, word));
                    line_memory[index] = word;
                end
                "L": begin
                    void'($fscanf(stim_fd, "%d %d", line_arg, err_arg));
                    load_line(line_arg, err_arg);
                end
                "P": begin
                    send_point();
                end
                "B": begin
                    burst       = 1'b1;
                    burst_count = 0;
                end
                "E": begin
                    burst = 1'b0;
                    $fdisplay(out_fd, "T %0.2f", (burst_last - burst_first) * 1.0 / (burst_count - 1));
                end
                "R": begin
                    // Reset with points in flight, then offer a point in the
                    // first cycle after reset
                    repeat (3) @(negedge clk);
                    rst_n = 1'b0;
                    repeat (3) @(negedge clk);
                    rst_n = 1'b1;
                    $fdisplay(out_fd, "R %0x", s_vec_point[`TNX_PT_INDEX] + 1);
                end
                default: begin
                    $fatal(1, "unknown stimulus command");
                end
            endcase
        end

        drain = 0;
        while (drain < 400) begin
            @(negedge clk);
            drain = drain + 1;
        end
        $fdisplay(out_fd, "END");
        $fclose(out_fd);
        $finish;
    end

endmodule
