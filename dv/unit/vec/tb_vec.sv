// ============================================================================
// tb_vec.sv
// Testbench of tnx_vec followed by tnx_db
// ============================================================================

`timescale 1ns / 1ps
`include "tnx_defs.vh"

module tb_vec;

    localparam AXI_ADDR_W = 40;
    localparam CHN        = `TNX_CHAN_N;
    localparam ACC_W      = `TNX_ACC_W;
    localparam BFP_W      = `TNX_BFP_W;
    localparam PTW        = `TNX_PT_W;
    localparam WATCHDOG   = 2000000;

    // ------------------------------------------------------------------------
    // Clock, reset and design
    // ------------------------------------------------------------------------
    reg clk = 1'b0;
    reg rst_n = 1'b0;

    always #1.111 clk = ~clk;

    reg  [1:0]                  instance_id;
    reg                         res_valid;
    wire                        res_ready;
    reg  [PTW-1:0]              res_point;
    reg                         res_aborted;
    reg  [CHN-1:0]              res_ovr;
    reg  [CHN*ACC_W-1:0]        res_i;
    reg  [CHN*ACC_W-1:0]        res_q;
    wire                        vec_valid;
    wire                        vec_ready;
    wire [PTW-1:0]              vec_point;
    wire [CHN*BFP_W-1:0]        vec_num;
    wire [CHN*BFP_W-1:0]        vec_den;
    wire [CHN*8-1:0]            vec_chflags;
    wire [CHN-1:0]              vec_limit_ch;
    wire [`TNX_PF_W-1:0]        vec_pflags;
    wire                        db_valid;
    reg                         db_ready;
    wire [PTW-1:0]              db_point;
    wire [CHN*`TNX_CH_W-1:0]    db_ch;
    wire [`TNX_PF_W-1:0]        db_pflags;
    wire                        margin_valid;
    wire [`TNX_CTX_W-1:0]       margin_ctx;
    wire [`TNX_MARGIN_W-1:0]    margin_value;
    reg                         cal_load_start;
    reg                         cal_load_bank;
    reg  [AXI_ADDR_W-1:0]       cal_load_addr;
    reg  [`TNX_CAL_POINTS_W-1:0] cal_load_points;
    wire                        cal_load_done;
    wire                        cal_load_err;
    reg  [2*`TNX_FCW_W-1:0]     cal_f0;
    reg  [63:0]                 cal_mant;
    reg  [11:0]                 cal_shift;
    reg  [2*`TNX_CAL_POINTS_W-1:0] cal_points;
    wire                        cal_rd_req_valid;
    reg                         cal_rd_req_ready;
    wire [AXI_ADDR_W-1:0]       cal_rd_req_addr;
    wire [15:0]                 cal_rd_req_beats;
    reg                         cal_rd_valid;
    wire                        cal_rd_ready;
    reg  [127:0]                cal_rd_data;
    reg                         cal_rd_last;
    reg                         cal_rd_err;
    wire                        lim_load_done;
    wire                        lim_load_err;
    wire                        lim_rd_req_valid;
    wire [AXI_ADDR_W-1:0]       lim_rd_req_addr;
    wire [15:0]                 lim_rd_req_beats;
    wire                        lim_rd_ready;

    tnx_vec #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) dut_vec (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_instance_id     (instance_id),
        .s_res_valid       (res_valid),
        .s_res_ready       (res_ready),
        .s_res_point       (res_point),
        .s_res_aborted     (res_aborted),
        .s_res_ovr         (res_ovr),
        .s_res_i           (res_i),
        .s_res_q           (res_q),
        .m_vec_valid       (vec_valid),
        .m_vec_ready       (vec_ready),
        .m_vec_point       (vec_point),
        .m_vec_num         (vec_num),
        .m_vec_den         (vec_den),
        .m_vec_chflags     (vec_chflags),
        .m_vec_limit_ch    (vec_limit_ch),
        .m_vec_pflags      (vec_pflags),
        .i_cal_load_start  (cal_load_start),
        .i_cal_load_bank   (cal_load_bank),
        .i_cal_load_addr   (cal_load_addr),
        .i_cal_load_points (cal_load_points),
        .o_cal_load_done   (cal_load_done),
        .o_cal_load_err    (cal_load_err),
        .i_cal_f0          (cal_f0),
        .i_cal_recip_mant  (cal_mant),
        .i_cal_recip_shift (cal_shift),
        .i_cal_points      (cal_points),
        .m_rd_req_valid    (cal_rd_req_valid),
        .m_rd_req_ready    (cal_rd_req_ready),
        .m_rd_req_addr     (cal_rd_req_addr),
        .m_rd_req_beats    (cal_rd_req_beats),
        .s_rd_valid        (cal_rd_valid),
        .s_rd_ready        (cal_rd_ready),
        .s_rd_data         (cal_rd_data),
        .s_rd_last         (cal_rd_last),
        .s_rd_err          (cal_rd_err)
    );

    tnx_db #(
        .AXI_ADDR_W (AXI_ADDR_W)
    ) dut_db (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_vec_valid      (vec_valid),
        .s_vec_ready      (vec_ready),
        .s_vec_point      (vec_point),
        .s_vec_num        (vec_num),
        .s_vec_den        (vec_den),
        .s_vec_chflags    (vec_chflags),
        .s_vec_limit_ch   (vec_limit_ch),
        .s_vec_pflags     (vec_pflags),
        .m_db_valid       (db_valid),
        .m_db_ready       (db_ready),
        .m_db_point       (db_point),
        .m_db_ch          (db_ch),
        .m_db_pflags      (db_pflags),
        .o_margin_valid   (margin_valid),
        .o_margin_ctx     (margin_ctx),
        .o_margin_value   (margin_value),
        .i_lim_load_start (1'b0),
        .i_lim_load_line  (4'd0),
        .i_lim_load_addr  ({AXI_ADDR_W{1'b0}}),
        .o_lim_load_done  (lim_load_done),
        .o_lim_load_err   (lim_load_err),
        .m_rd_req_valid   (lim_rd_req_valid),
        .m_rd_req_ready   (1'b0),
        .m_rd_req_addr    (lim_rd_req_addr),
        .m_rd_req_beats   (lim_rd_req_beats),
        .s_rd_valid       (1'b0),
        .s_rd_ready       (lim_rd_ready),
        .s_rd_data        (128'd0),
        .s_rd_last        (1'b0),
        .s_rd_err         (1'b0)
    );

    // ------------------------------------------------------------------------
    // Files and state
    // ------------------------------------------------------------------------
    integer     stim_fd;
    integer     out_fd;
    integer     cycle = 0;
    integer     sent = 0;
    integer     received = 0;
    integer     load_events = 0;
    integer     loads_started = 0;
    integer     load_stalls = 0;
    reg         burst;
    integer     burst_first;
    integer     burst_last;
    integer     burst_count;
    reg [8*256-1:0] stim_path;
    reg [8*256-1:0] out_path;
    reg [8*256-1:0] mem_path;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $display("tb_vec: watchdog after %0d cycles, %0d points sent, %0d out, %0d load results",
                     cycle, sent, received, load_events);
            $display("tb_vec: slots busy %b items %b terms %b taken %b complete %b, sequencer state %0d",
                     dut_vec.slot_busy_reg, dut_vec.slot_items_reg, dut_vec.slot_terms_reg,
                     dut_vec.slot_taken_reg, dut_vec.slot_complete_reg, dut_vec.u_correct.state_reg);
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
        if (rst_n && vec_valid && vec_ready) begin
            $fwrite(out_fd, "V %0x %0x %0x", vec_point[`TNX_PT_INDEX], vec_pflags, vec_limit_ch);
            for (ch = 0; ch < CHN; ch = ch + 1) begin
                $fwrite(out_fd, " %0x %0x %0x %0x %0x %0x %0x",
                        vec_num[ch*BFP_W+:24], vec_num[ch*BFP_W+24+:24], vec_num[ch*BFP_W+48+:8],
                        vec_den[ch*BFP_W+:24], vec_den[ch*BFP_W+24+:24], vec_den[ch*BFP_W+48+:8],
                        vec_chflags[ch*8+:8]);
            end
            $fwrite(out_fd, "\n");
        end
        if (rst_n && db_valid && db_ready) begin
            $fwrite(out_fd, "O %0x %0x", db_point[`TNX_PT_INDEX], db_pflags);
            for (ch = 0; ch < CHN; ch = ch + 1) begin
                $fwrite(out_fd, " %0x %0x %0x", db_ch[ch*64+0+:20], db_ch[ch*64+20+:16], db_ch[ch*64+56+:8]);
            end
            $fwrite(out_fd, "\n");
        end
    end

    // Random gaps, and now and then a long stall that fills the pipeline
    integer stall = 0;

    always @(posedge clk) begin
        if (burst) begin
            db_ready <= 1'b1;
            stall <= 0;
        end else if (stall > 0) begin
            db_ready <= 1'b0;
            stall <= stall - 1;
        end else begin
            db_ready <= ($urandom_range(0, 9) < 8);
            if ($urandom_range(0, 399) == 0) begin
                stall <= $urandom_range(60, 300);
            end
        end
    end


    // ------------------------------------------------------------------------
    // Table memory and read client of tnx_dma
    // ------------------------------------------------------------------------
    localparam MEM_BEATS = 32768;

    reg [127:0] mem [0:MEM_BEATS-1];
    reg         serving;
    integer     serve_base;
    integer     serve_total;
    integer     serve_next;
    integer     error_beat;
    integer     gap_percent;
    integer     request_percent;
    reg         fire;
    reg         pending;

    always @(posedge clk) begin
        if (!rst_n) begin
            serving          <= 1'b0;
            cal_rd_valid     <= 1'b0;
            cal_rd_req_ready <= 1'b0;
        end else begin
            fire    = cal_rd_valid && cal_rd_ready;
            pending = cal_rd_valid && !fire;
            if (!pending) begin
                if (serving && serve_next < serve_total && $urandom_range(0, 99) >= gap_percent) begin
                    cal_rd_valid <= 1'b1;
                    cal_rd_data  <= mem[serve_base+serve_next];
                    cal_rd_err   <= (serve_next == error_beat);
                    cal_rd_last  <= (serve_next == serve_total - 1);
                    serve_next   <= serve_next + 1;
                end else begin
                    cal_rd_valid <= 1'b0;
                end
            end
            if (serving && fire && cal_rd_last) begin
                serving <= 1'b0;
            end
            if (!serving && cal_rd_req_valid && cal_rd_req_ready) begin
                serving     <= 1'b1;
                serve_base  <= cal_rd_req_addr[AXI_ADDR_W-1:4];
                serve_total <= cal_rd_req_beats;
                serve_next  <= 0;
            end
            cal_rd_req_ready <= !serving && !(cal_rd_req_valid && cal_rd_req_ready) && ($urandom_range(0, 99) < request_percent);
        end
    end

    // Load results and beats held back by point reads

    always @(posedge clk) begin
        if (rst_n && cal_rd_valid && !cal_rd_ready) begin
            load_stalls <= load_stalls + 1;
        end
        if (rst_n && (cal_load_done || cal_load_err)) begin
            $fdisplay(out_fd, "D %0d %0d %0d", cal_load_done, cal_load_err, load_stalls);
            load_events <= load_events + 1;
            load_stalls <= 0;
        end
    end


    always @(posedge clk) begin
        if (rst_n && db_valid && db_ready) begin
            received <= received + 1;
        end
    end

    // ------------------------------------------------------------------------
    // Points
    // ------------------------------------------------------------------------
    localparam FIELDS = 24;

    reg [55:0] fields [0:FIELDS-1];

    task automatic send_point;
        integer k;
        integer gap;
        begin
            for (k = 0; k < FIELDS; k = k + 1) begin
                if ($fscanf(stim_fd, "%h", fields[k]) != 1) begin
                    $fatal(1, "stimulus field %0d unreadable", k);
                end
            end
            gap = fields[1][15:0];
            repeat (gap) begin
                @(negedge clk);
            end
            instance_id                     = fields[2][1:0];
            res_point                       = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom[11:0]};
            res_point[`TNX_PT_INDEX]        = fields[0][15:0];
            res_point[`TNX_PT_KIND]         = fields[3][1:0];
            res_point[`TNX_PT_STD]          = fields[4][2:0];
            res_point[`TNX_PT_MASK]         = fields[5][3:0];
            res_point[`TNX_PT_DWELL]        = fields[6][20:0];
            res_point[`TNX_PT_DEFERRED]     = fields[7][0];
            res_point[`TNX_PT_LAST]         = fields[8][0];
            res_aborted                     = fields[9][0];
            res_ovr                         = fields[10][CHN-1:0];
            res_point[`TNX_PT_FCW]          = fields[21][47:0];
            res_point[`TNX_PT_BANK]         = fields[22][0];
            res_point[`TNX_PT_BANK_VALID]   = fields[23][0];
            for (k = 0; k < CHN; k = k + 1) begin
                res_i[k*ACC_W+:ACC_W] = fields[11+2*k];
                res_q[k*ACC_W+:ACC_W] = fields[12+2*k];
            end
            // Ready is sampled half a cycle after the inputs change, so
            // that it reflects them
            res_valid = 1'b1;
            #0.5;
            while (!res_ready) begin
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
            res_valid = 1'b0;
            sent = sent + 1;
        end
    endtask

    // ------------------------------------------------------------------------
    // Calibration commands
    // ------------------------------------------------------------------------
    reg [55:0] args [0:4];

    task automatic read_args;
        input integer count;
        integer k;
        begin
            for (k = 0; k < count; k = k + 1) begin
                if ($fscanf(stim_fd, "%h", args[k]) != 1) begin
                    $fatal(1, "command argument %0d unreadable", k);
                end
            end
        end
    endtask

    // Grid of a bank, as tnx_ctx presents it
    task automatic set_grid;
        begin
            read_args(5);
            cal_f0[args[0][0]*`TNX_FCW_W+:`TNX_FCW_W]                  = args[1][47:0];
            cal_mant[args[0][0]*32+:32]                                = args[2][31:0];
            cal_shift[args[0][0]*6+:6]                                 = args[3][5:0];
            cal_points[args[0][0]*`TNX_CAL_POINTS_W+:`TNX_CAL_POINTS_W] = args[4][`TNX_CAL_POINTS_W-1:0];
        end
    endtask

    task automatic start_load;
        begin
            read_args(4);
            error_beat      = (args[3] == 56'hFFFF) ? -1 : args[3];
            cal_load_bank   = args[0][0];
            cal_load_addr   = args[1][AXI_ADDR_W-1:0];
            cal_load_points = args[2][`TNX_CAL_POINTS_W-1:0];
            cal_load_start  = 1'b1;
            @(negedge clk);
            cal_load_start  = 1'b0;
            loads_started   = loads_started + 1;
        end
    endtask

    // A load that ran beside points may have ended already
    task automatic wait_load;
        begin
            while (load_events < loads_started) begin
                @(negedge clk);
            end
        end
    endtask

    task automatic wait_idle;
        begin
            while (received != sent) begin
                @(negedge clk);
            end
        end
    endtask

    // ------------------------------------------------------------------------
    // Sequence
    // ------------------------------------------------------------------------
    reg [8*4-1:0] command;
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
        burst       = 1'b0;
        burst_count = 0;
        instance_id = 2'd0;
        res_valid   = 1'b0;
        res_point   = {PTW{1'b0}};
        res_aborted = 1'b0;
        res_ovr     = {CHN{1'b0}};
        res_i       = {CHN * ACC_W{1'b0}};
        res_q       = {CHN * ACC_W{1'b0}};
        cal_load_start  = 1'b0;
        cal_load_bank   = 1'b0;
        cal_load_addr   = {AXI_ADDR_W{1'b0}};
        cal_load_points = {`TNX_CAL_POINTS_W{1'b0}};
        cal_f0          = {2 * `TNX_FCW_W{1'b0}};
        cal_mant        = 64'd0;
        cal_shift       = 12'd0;
        cal_points      = {2 * `TNX_CAL_POINTS_W{1'b0}};
        error_beat      = -1;
        if (!$value$plusargs("gap=%d", gap_percent)) begin
            gap_percent = 30;
        end
        if (!$value$plusargs("request=%d", request_percent)) begin
            request_percent = 25;
        end
        if ($value$plusargs("mem=%s", mem_path)) begin
            $readmemh(mem_path, mem);
        end

        repeat (8) @(negedge clk);
        rst_n = 1'b1;

        while ($fscanf(stim_fd, "%s", command) == 1) begin
            case (command)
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
                "G": begin
                    set_grid();
                end
                "L": begin
                    start_load();
                end
                "W": begin
                    wait_load();
                end
                "Q": begin
                    wait_idle();
                end
                default: begin
                    $fatal(1, "unknown stimulus command");
                end
            endcase
        end

        wait_idle();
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
