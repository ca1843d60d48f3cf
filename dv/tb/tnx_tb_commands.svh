// ============================================================================
// tnx_tb_commands.svh
// Case file parser and command execution
// ============================================================================

// ----------------------------------------------------------------------------
// Register map used by the bench
// ----------------------------------------------------------------------------
localparam bit [15:0] CTX_BASE       = 16'h1000;
localparam bit [15:0] CTX_STRIDE     = 16'h0100;
localparam bit [7:0]  CR_RING_BASE_LO = 8'h20;
localparam bit [7:0]  CR_RING_BASE_HI = 8'h24;
localparam bit [7:0]  CR_RING_SIZE    = 8'h28;
localparam bit [7:0]  CR_DESC7        = 8'h1C;
localparam bit [7:0]  CR_STATUS       = 8'h38;
localparam bit [15:0] GR_RAMP         = 16'h000C;
localparam bit [15:0] GR_IRQ_STATUS   = 16'h0020;
localparam bit [15:0] GR_IRQ_ENABLE   = 16'h0024;
localparam bit [15:0] GR_CAL_ADDR_LO  = 16'h0040;
localparam bit [15:0] GR_CAL_ADDR_HI  = 16'h0044;
localparam bit [15:0] GR_CAL_POINTS   = 16'h0058;
localparam bit [15:0] GR_CAL_CTRL     = 16'h005C;
localparam bit [15:0] GR_LIM_ADDR_LO  = 16'h0080;
localparam bit [15:0] GR_LIM_ADDR_HI  = 16'h0084;
localparam bit [15:0] GR_LIM_CTRL     = 16'h0088;
localparam int        DESC_WORDS      = 8;
localparam int        DESC_LIST_BIT   = 12;
localparam int        CAL_POINT_BYTES = 64;
localparam int        LIMIT_BYTES     = 512;
localparam int        LIST_ENTRY_BYTES = 8;
localparam int        RING_SIZE_RESET = 4;
localparam int        TAP_MAX         = 256;
localparam int        QUEUE_DEPTH     = 4;
localparam int        RAMP_RESET      = 4;

// Point start search of waitdac, as the record checker places points
localparam int        MATCH_STEADY    = 48;
localparam real       MATCH_LSB       = 3.0;
localparam real       DAC_FULL        = 8190.0;
localparam real       PI              = 3.14159265358979323846;
localparam real       FCW_SCALE       = 281474976710656.0;
localparam longint unsigned FCW_MASK  = 64'h0000_FFFF_FFFF_FFFF;
localparam int        TIMED_OFFSET_MAX = 16;

// ----------------------------------------------------------------------------
// Case state
// ----------------------------------------------------------------------------
typedef struct {
    int    number;
    string words [$];
} case_line_t;

case_line_t case_lines [$];
string      case_path   = "";
string      out_dir     = ".";
int         current_inst = 0;
bit [31:0]  shadow_base_lo [MAX_INST][CTX_N];
bit [31:0]  shadow_base_hi [MAX_INST][CTX_N];
bit [31:0]  shadow_size    [MAX_INST][CTX_N];
bit [31:0]  shadow_desc    [MAX_INST][CTX_N][DESC_WORDS];
bit [31:0]  shadow_cal_lo  [MAX_INST];
bit [31:0]  shadow_cal_hi  [MAX_INST];
bit [31:0]  shadow_cal_points [MAX_INST];
bit [31:0]  shadow_lim_lo  [MAX_INST];
bit [31:0]  shadow_lim_hi  [MAX_INST];
bit [31:0]  shadow_irq_enable [MAX_INST];
bit [31:0]  shadow_ramp    [MAX_INST];
longint unsigned irq_due [MAX_INST];
int         overlap_commands = 0;
int         overlap_same_cycle = 0;

function automatic void reset_shadows();
    for (int i = 0; i < MAX_INST; i++) begin
        for (int c = 0; c < CTX_N; c++) begin
            shadow_base_lo[i][c] = '0;
            shadow_base_hi[i][c] = '0;
            shadow_size[i][c]    = RING_SIZE_RESET;
            for (int w = 0; w < DESC_WORDS; w++) shadow_desc[i][c][w] = '0;
        end
        shadow_cal_lo[i]     = '0;
        shadow_cal_hi[i]     = '0;
        shadow_cal_points[i] = '0;
        shadow_lim_lo[i]     = '0;
        shadow_lim_hi[i]     = '0;
        shadow_irq_enable[i] = '0;
        shadow_ramp[i]       = RAMP_RESET;
        irq_due[i]           = 0;
    end
    read_windows_clear();
endfunction

// ----------------------------------------------------------------------------
// Text helpers
// ----------------------------------------------------------------------------
function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - int'("0");
    if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
    if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
    return -1;
endfunction

function automatic bit parse_number(string text, output longint unsigned value);
    int start;
    int digit;
    value = 0;
    if (text.len() == 0) return 1'b0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) begin
        for (int n = 2; n < text.len(); n++) begin
            if (text[n] == "_") continue;
            digit = hex_digit(text[n]);
            if (digit < 0) return 1'b0;
            value = (value << 4) | 64'(digit);
        end
        return 1'b1;
    end
    start = 0;
    for (int n = start; n < text.len(); n++) begin
        if (text[n] < "0" || text[n] > "9") return 1'b0;
        value = value * 10 + 64'(text[n] - "0");
    end
    return 1'b1;
endfunction

function automatic bit parse_offset(string text, output int value);
    longint unsigned magnitude;
    bit              negative;
    value    = 0;
    negative = text.len() > 1 && text[0] == "-";
    if (!parse_number(negative ? text.substr(1, text.len() - 1) : text, magnitude)) return 1'b0;
    if (magnitude > 64'd1000000) return 1'b0;
    value = negative ? -int'(magnitude) : int'(magnitude);
    return 1'b1;
endfunction

function automatic bit parse_wide_hex(string text, int digits, output bit [127:0] value);
    int start;
    int digit;
    value = '0;
    start = (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) ? 2 : 0;
    if (text.len() - start == 0 || text.len() - start > digits) return 1'b0;
    for (int n = start; n < text.len(); n++) begin
        digit = hex_digit(text[n]);
        if (digit < 0) return 1'b0;
        value = (value << 4) | 128'(digit);
    end
    return 1'b1;
endfunction

function automatic bit parse_real(string text, output real value);
    value = 0.0;
    if (text.len() == 0) return 1'b0;
    for (int n = 0; n < text.len(); n++)
        if (!((text[n] >= "0" && text[n] <= "9") || text[n] == "." || text[n] == "-"
              || text[n] == "+" || text[n] == "e" || text[n] == "E"))
            return 1'b0;
    return $sscanf(text, "%f", value) == 1;
endfunction

function automatic bit parse_resp(string text, output bit [1:0] resp);
    resp = RESP_OKAY;
    if (text == "okay") return 1'b1;
    if (text == "slverr") begin
        resp = RESP_SLVERR;
        return 1'b1;
    end
    return 1'b0;
endfunction

function automatic bit is_resp(string text);
    return text == "okay" || text == "slverr";
endfunction

function automatic void split_line(string text, ref string words [$]);
    string word;
    word = "";
    words.delete();
    for (int n = 0; n < text.len(); n++) begin
        if (text[n] == "#") break;
        if (text[n] == " " || text[n] == "\t" || text[n] == "\r" || text[n] == "\n") begin
            if (word.len() > 0) words.push_back(word);
            word = "";
        end else begin
            word = {word, string'(text[n])};
        end
    end
    if (word.len() > 0) words.push_back(word);
endfunction

// ----------------------------------------------------------------------------
// Case file
// ----------------------------------------------------------------------------
function automatic void open_logs();
    void'($value$plusargs("out=%s", out_dir));
    records_fd = $fopen({out_dir, "/records.log"}, "w");
    regs_fd    = $fopen({out_dir, "/regs.log"}, "w");
    errors_fd  = $fopen({out_dir, "/errors.log"}, "w");
    if (records_fd == 0 || regs_fd == 0 || errors_fd == 0)
        tb_error($sformatf("cannot open logs in %s", out_dir));
endfunction

function automatic void read_case();
    int         fd;
    int         number;
    string      text;
    case_line_t entry;

    if (!$value$plusargs("cmd=%s", case_path)) begin
        tb_error("no case file given (+cmd=FILE)");
        finish_run();
    end
    fd = $fopen(case_path, "r");
    if (fd == 0) begin
        tb_error($sformatf("cannot open case file %s", case_path));
        finish_run();
    end

    number = 0;
    while (!$feof(fd)) begin
        text = "";
        if ($fgets(text, fd) == 0) break;
        number++;
        entry.number = number;
        split_line(text, entry.words);
        if (entry.words.size() > 0) begin
            if (!check_syntax(entry)) finish_run();
            case_lines.push_back(entry);
        end
    end
    $fclose(fd);
endfunction

// Arity and number formats, checked before the run starts
function automatic bit check_syntax(case_line_t entry);
    string           name;
    int              count;
    bit              good;
    longint unsigned number;
    bit [127:0]      wide;
    real             tap;
    int              offset;

    name  = entry.words[0];
    count = entry.words.size() - 1;
    good  = 1'b1;

    case (name)
        "ninst", "seed", "timeout", "inst", "wait", "noise", "awstall", "rdlog":
            good = count == 1;
        "reset":
            good = count <= 1;
        "resetwr", "wr":
            good = (name == "wr") ? (count == 2 || count == 3) : (count == 3 || count == 4);
        "resetrd":
            good = count == 3 || count == 4;
        "rd":
            good = count >= 2 && count <= 4;
        "poll", "waitrec":
            good = count == 4;
        "waitdac":
            good = count == 5;
        "topup":
            good = count == 2;
        "rdwr":
            good = count == 5 || count == 6;
        "bwr":
            good = count == 4 || count == 5;
        "dacwr":
            good = count == 3 || count == 4;
        "dacrd":
            good = count == 2;
        "wrrd":
            good = count == 4;
        "mem", "mem64", "ovr", "axibp", "axilat", "waitirq", "trace", "axierrcount":
            good = count == 2;
        "axierrresp", "axireorder":
            good = count == 1;
        "fir":
            good = count >= 4 && count <= 3 + TAP_MAX;
        "axierr":
            good = count == 1 || count == 3;
        "end":
            good = count == 0;
        default: begin
            tb_error($sformatf("%s:%0d: unknown command '%s'", case_path, entry.number, name));
            return 1'b0;
        end
    endcase
    if (!good) begin
        tb_error($sformatf("%s:%0d: wrong number of arguments to '%s'", case_path, entry.number, name));
        return 1'b0;
    end

    // Every argument must be a number unless the command names it
    for (int n = 1; n <= count; n++) begin
        string word;
        bit    word_good;
        word      = entry.words[n];
        word_good = parse_number(word, number);
        if (is_resp(word) && (name == "wr" || name == "rd" || name == "resetwr")) word_good = 1'b1;
        if (is_resp(word) && ((name == "bwr" && n == 5) || (name == "dacwr" && n == 4))) word_good = 1'b1;
        if ((name == "bwr" && n == 2) || (name == "wrrd" && n == 1)) word_good = parse_offset(word, offset);
        if (name == "mem" && n == 2) word_good = parse_wide_hex(word, 32, wide);
        if (name == "mem64" && n == 2) word_good = parse_wide_hex(word, 16, wide);
        if ((name == "fir" && n >= 4) || name == "noise") word_good = parse_real(word, tap);
        if (name == "axibp" && n == 1) word_good = word inside {"aw", "w", "b", "ar", "r"};
        if (name == "axierr" && n == 1) word_good = word inside {"wr", "rd", "rdbeat", "off"};
        if (name == "axierrcount" && n == 1) word_good = word inside {"wr", "rd"};
        if (name == "axierrresp") word_good = word inside {"slverr", "decerr"};
        if (name == "axireorder") word_good = word inside {"keep", "burst", "beat"};
        if (name == "trace" && n == 1) word_good = word inside {"dac", "adc", "sideband"};
        if (name == "trace" && n == 2) word_good = word inside {"on", "off"};
        if (!word_good) begin
            tb_error($sformatf("%s:%0d: cannot parse '%s'", case_path, entry.number, word));
            return 1'b0;
        end
    end
    if (name == "topup") begin
        void'(parse_number(entry.words[2], number));
        if (number == 0 || number > 64'(QUEUE_DEPTH)) begin
            tb_error($sformatf("%s:%0d: topup needs a queue level of 1 to %0d", case_path, entry.number,
                               QUEUE_DEPTH));
            return 1'b0;
        end
    end
    if ((name == "bwr" || name == "wrrd") && (offset < -TIMED_OFFSET_MAX || offset > TIMED_OFFSET_MAX)) begin
        tb_error($sformatf("%s:%0d: offset outside -%0d to %0d", case_path, entry.number,
                           TIMED_OFFSET_MAX, TIMED_OFFSET_MAX));
        return 1'b0;
    end
    if ((name == "dacwr" || name == "dacrd") && parse_number(entry.words[1], number) && number < 1) begin
        tb_error($sformatf("%s:%0d: offset from the first DAC word must be at least 1", case_path,
                           entry.number));
        return 1'b0;
    end
    if (name == "axierr" && (entry.words[1] == "off") != (count == 1)) begin
        tb_error($sformatf("%s:%0d: malformed axierr", case_path, entry.number));
        return 1'b0;
    end
    return 1'b1;
endfunction

// ----------------------------------------------------------------------------
// Host access by instance
// ----------------------------------------------------------------------------
task automatic host_write(int inst, bit [15:0] address, bit [31:0] data, bit no_skew,
                          output bit [1:0] resp);
    note_read_start(inst, address, data);
    case (inst)
        0:       slot[0].u_host.write_raw(address, data, no_skew, resp);
        1:       slot[1].u_host.write_raw(address, data, no_skew, resp);
        2:       slot[2].u_host.write_raw(address, data, no_skew, resp);
        default: slot[3].u_host.write_raw(address, data, no_skew, resp);
    endcase
    if (resp == RESP_OKAY) note_register_write(inst, address, data);
endtask

// Memory address of a LO/HI register pair, as far as the master drives it
function automatic longint unsigned table_address(bit [31:0] low, bit [31:0] high);
    return 64'({high[ADDR_W-33:0], low[31:4], 4'b0});
endfunction

// Writes that start reads open the read window of their client
function automatic void note_read_start(int inst, bit [15:0] address, bit [31:0] data);
    int              ctx;
    longint unsigned low;
    longint unsigned entries;

    address[1:0] = 2'b00;
    if (address == GR_CAL_CTRL && data[0]) begin
        low = table_address(shadow_cal_lo[inst], shadow_cal_hi[inst]);
        read_window_add(inst, CAL_ID, low, low + 64'(shadow_cal_points[inst][10:0]) * CAL_POINT_BYTES);
    end
    if (address == GR_LIM_CTRL && data[8]) begin
        low = table_address(shadow_lim_lo[inst], shadow_lim_hi[inst]);
        read_window_add(inst, LIMIT_ID, low, low + 64'(LIMIT_BYTES));
    end
    if (address < CTX_BASE || address >= CTX_BASE + 16'(CTX_N) * CTX_STRIDE) return;
    ctx = int'(address[10:8]);
    if (address[7:0] != CR_DESC7 || !shadow_desc[inst][ctx][0][DESC_LIST_BIT]) return;

    // List entries are read as whole 16-byte beats
    low     = 64'({shadow_desc[inst][ctx][3][ADDR_W-33:0], shadow_desc[inst][ctx][2]});
    entries = 64'(shadow_desc[inst][ctx][1][31:16]);
    read_window_add(inst, LIST_ID, low & ~64'hF,
                    (low + entries * LIST_ENTRY_BYTES + 64'hF) & ~64'hF);
endfunction

task automatic host_overlap(int inst, bit [15:0] write_address, bit [31:0] write_data,
                            bit [15:0] read_address, output bit [1:0] write_resp,
                            output bit [31:0] read_data, output bit [1:0] read_resp,
                            output longint unsigned write_taken,
                            output longint unsigned read_taken,
                            output longint unsigned response_rise);
    note_read_start(inst, write_address, write_data);
    case (inst)
        0: slot[0].u_host.overlap_raw(write_address, write_data, read_address, write_resp,
                                      read_data, read_resp, write_taken, read_taken, response_rise);
        1: slot[1].u_host.overlap_raw(write_address, write_data, read_address, write_resp,
                                      read_data, read_resp, write_taken, read_taken, response_rise);
        2: slot[2].u_host.overlap_raw(write_address, write_data, read_address, write_resp,
                                      read_data, read_resp, write_taken, read_taken, response_rise);
        default: slot[3].u_host.overlap_raw(write_address, write_data, read_address, write_resp,
                                            read_data, read_resp, write_taken, read_taken,
                                            response_rise);
    endcase
    if (write_resp == RESP_OKAY) note_register_write(inst, write_address, write_data);
endtask

task automatic host_write_timed(int inst, bit [15:0] address, bit [31:0] data,
                                output bit [1:0] resp, output longint unsigned taken,
                                output longint unsigned rise);
    note_read_start(inst, address, data);
    case (inst)
        0:       slot[0].u_host.write_timed(address, data, resp, taken, rise);
        1:       slot[1].u_host.write_timed(address, data, resp, taken, rise);
        2:       slot[2].u_host.write_timed(address, data, resp, taken, rise);
        default: slot[3].u_host.write_timed(address, data, resp, taken, rise);
    endcase
    if (resp == RESP_OKAY) note_register_write(inst, address, data);
endtask

task automatic host_read_timed(int inst, bit [15:0] address, output bit [31:0] data,
                               output bit [1:0] resp, output longint unsigned taken,
                               output longint unsigned rise);
    case (inst)
        0:       slot[0].u_host.read_timed(address, data, resp, taken, rise);
        1:       slot[1].u_host.read_timed(address, data, resp, taken, rise);
        2:       slot[2].u_host.read_timed(address, data, resp, taken, rise);
        default: slot[3].u_host.read_timed(address, data, resp, taken, rise);
    endcase
endtask

task automatic host_read(int inst, bit [15:0] address, output bit [31:0] data,
                         output bit [1:0] resp);
    case (inst)
        0:       slot[0].u_host.read_raw(address, data, resp);
        1:       slot[1].u_host.read_raw(address, data, resp);
        2:       slot[2].u_host.read_raw(address, data, resp);
        default: slot[3].u_host.read_raw(address, data, resp);
    endcase

    // A bit set in both IRQ_STATUS and IRQ_ENABLE holds the interrupt up
    // until a later write clears it, so it is checked in the next cycle
    if ({address[15:2], 2'b00} == GR_IRQ_STATUS && resp == RESP_OKAY
        && (data & shadow_irq_enable[inst]) != '0)
        irq_due[inst] = cycle + 1;
endtask

// Accepted writes move the bench's view of the rings and staging registers
function automatic void note_register_write(int inst, bit [15:0] address, bit [31:0] data);
    int              ctx;
    bit [7:0]        offset;
    longint unsigned base;

    address[1:0] = 2'b00;
    case (address)
        GR_CAL_ADDR_LO: shadow_cal_lo[inst] = data;
        GR_CAL_ADDR_HI: shadow_cal_hi[inst] = data;
        GR_CAL_POINTS:  shadow_cal_points[inst] = data;
        GR_LIM_ADDR_LO: shadow_lim_lo[inst] = data;
        GR_LIM_ADDR_HI: shadow_lim_hi[inst] = data;
        GR_IRQ_ENABLE:  shadow_irq_enable[inst] = data;
        GR_RAMP:        shadow_ramp[inst] = data;
        default:        ;
    endcase
    if (address < CTX_BASE || address >= CTX_BASE + 16'(CTX_N) * CTX_STRIDE) return;
    ctx    = int'(address[10:8]);
    offset = address[7:0];
    if (offset <= CR_DESC7) shadow_desc[inst][ctx][offset[4:2]] = data;
    case (offset)
        CR_RING_BASE_LO: shadow_base_lo[inst][ctx] = data;
        CR_RING_BASE_HI: shadow_base_hi[inst][ctx] = data;
        CR_RING_SIZE:    shadow_size[inst][ctx] = data;
        default:         return;
    endcase
    base = 64'({shadow_base_hi[inst][ctx][ADDR_W-33:0], shadow_base_lo[inst][ctx][31:6], 6'b0});
    ring_reprogram(inst, ctx, base, int'(shadow_size[inst][ctx][4:0]));
endfunction

function automatic string resp_text(bit [1:0] resp);
    return (resp == RESP_OKAY) ? "okay" : (resp == RESP_SLVERR) ? "slverr" : $sformatf("resp %0d", resp);
endfunction

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------
// The marker and the bench's ring state change one edge into the reset, so
// that a burst completing at the asserting edge is still logged before it.
task automatic apply_reset(int cycles);
    if (cycles < 1) cycles = 1;
    rst_n <= 1'b0;
    @(posedge clk);
    if (records_fd != 0) $fdisplay(records_fd, "X %0d reset", cycle);
    rings_reset_all();
    reset_shadows();
    repeat (cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
endtask

// ----------------------------------------------------------------------------
// Point start on the DAC
// ----------------------------------------------------------------------------
int  points_fd = 0;
real dac_template [];

// First R + 48 samples of a point by the stimulus formula, without dither
function automatic void dac_template_build(longint unsigned fcw, longint unsigned start_phase, int ramp);
    dac_template = new [ramp + MATCH_STEADY];
    foreach (dac_template[n]) begin
        longint unsigned phase;
        real             gain;
        phase = ((start_phase << 32) + 64'(n) * fcw) & FCW_MASK;
        gain  = (n < ramp) ? 0.5 - 0.5 * $cos(PI * (real'(n) + 0.5) / real'(ramp)) : 1.0;
        dac_template[n] = DAC_FULL * gain * $cos(2.0 * PI * real'(phase) / FCW_SCALE);
    end
endfunction

function automatic bit dac_fits(int inst, longint unsigned start_cycle);
    foreach (dac_template[n]) begin
        real error;
        error = real'(u_plant.dac_history[inst][int'((start_cycle * 4 + 64'(n)) % 64'(HIST_LEN))])
              - dac_template[n];
        if (error > MATCH_LSB || error < -MATCH_LSB) return 1'b0;
    end
    return 1'b1;
endfunction
// Accesses in a chosen cycle
// ----------------------------------------------------------------------------
// The access is presented in the planned cycle and must be taken there, so a
// case names its offsets exactly. Each access is logged in timed.log with
// its reference cycle, the cycle in which it was taken and the cycle in
// which its response rose.
task automatic timed_access(int inst, bit is_write, bit [15:0] address, bit [31:0] data,
                            bit [1:0] exp_resp, longint unsigned planned, string where,
                            output longint unsigned taken, output longint unsigned rise,
                            output bit [31:0] read_data, output bit [1:0] resp);
    if (cycle + 1 > planned)
        tb_error($sformatf("%s: planned cycle %0d already passed", where, planned));
    while (cycle + 1 < planned) @(posedge clk);
    if (is_write) begin
        host_write_timed(inst, address, data, resp, taken, rise);
        read_data = data;
        if (resp != exp_resp)
            tb_error($sformatf("%s: write %04h = %08h answered %s, expected %s", where, address, data,
                               resp_text(resp), resp_text(exp_resp)));
    end else begin
        host_read_timed(inst, address, read_data, resp, taken, rise);
    end
    if (taken != planned)
        tb_error($sformatf("%s: access at %04h taken in cycle %0d, planned for %0d", where, address,
                           taken, planned));
endtask

function automatic void timed_log(string kind, int inst, longint unsigned reference,
                                  longint unsigned taken, longint unsigned rise,
                                  bit [15:0] address, bit [31:0] data, bit [1:0] resp);
    if (timed_fd == 0) timed_fd = $fopen({out_dir, "/timed.log"}, "w");
    if (timed_fd != 0)
        $fdisplay(timed_fd, "%s %0d %0d %0d %0d %04h %08h %0d", kind, inst, reference, taken, rise,
                  address, data, resp);
    $display("%s inst %0d: reference cycle %0d, access %04h taken in %0d (offset %0d), response up in %0d, data %08h",
             kind, inst, reference, address, taken, longint'(taken) - longint'(reference), rise, data);
endfunction

// The next record response of the context is held at the memory port until
// both cycles are planned, then goes out in its own planned cycle.
task automatic near_response(int inst, int ctx, int offset, bit [15:0] address, bit [31:0] data,
                             bit [1:0] exp_resp, string where);
    longint unsigned response_plan;
    longint unsigned access_plan;
    int              ahead;
    longint unsigned taken;
    longint unsigned rise;
    bit [31:0]       read_data;
    bit [1:0]        resp;

    if (inst >= NINST || ctx >= CTX_N) begin
        tb_error($sformatf("%s: no context %0d in instance %0d", where, ctx, inst));
        return;
    end
    hold_ctx[inst]   = ctx;
    hold_state[inst] = HOLD_ARMED;
    while (hold_state[inst] != HOLD_WAITING) @(posedge clk);

    ahead               = (offset < 0) ? -offset : 0;
    response_plan       = cycle + 3 + 64'(ahead);
    access_plan         = response_plan + 64'(longint'(offset));
    hold_release[inst]  = response_plan;
    hold_state[inst]    = HOLD_RELEASED;
    timed_access(inst, 1'b1, address, data, exp_resp, access_plan, where, taken, rise, read_data,
                 resp);
    while (hold_state[inst] != HOLD_TAKEN) @(posedge clk);
    hold_state[inst] = HOLD_OFF;
    if (hold_taken[inst] != response_plan)
        tb_error($sformatf("%s: record response taken in cycle %0d, planned for %0d", where,
                           hold_taken[inst], response_plan));
    timed_log("BW", inst, hold_taken[inst], taken, rise, address, data, resp);
endtask

// The first nonzero DAC word after the command starts is the reference
task automatic after_dac(int inst, int offset, bit is_write, bit [15:0] address,
                         bit [31:0] data, bit [1:0] exp_resp, string where);
    longint unsigned first;
    longint unsigned taken;
    longint unsigned rise;
    bit [31:0]       read_data;
    bit [1:0]        resp;

    if (inst >= NINST) begin
        tb_error($sformatf("%s: instance %0d is not built", where, inst));
        return;
    end
    @(posedge clk);
    while (dac_data[inst] == '0) @(posedge clk);
    first = cycle;
    timed_access(inst, is_write, address, data, exp_resp, first + 64'(offset), where, taken, rise,
                 read_data, resp);
    timed_log(is_write ? "DW" : "DR", inst, first, taken, rise, address, read_data, resp);
endtask

// A write and a read whose AR is taken LEAD cycles after the write. The
// read is logged against the cycle in which the write response rose.
task automatic write_then_read(int inst, int lead, bit [15:0] write_address, bit [31:0] write_data,
                               bit [15:0] read_address, string where);
    longint unsigned write_plan;
    longint unsigned read_plan;
    int              ahead;
    longint unsigned write_taken;
    longint unsigned write_rise;
    longint unsigned read_taken;
    longint unsigned read_rise;
    bit [31:0]       read_data;
    bit [31:0]       unused;
    bit [1:0]        write_resp;
    bit [1:0]        read_resp;

    if (inst >= NINST) begin
        tb_error($sformatf("%s: instance %0d is not built", where, inst));
        return;
    end
    ahead      = (lead < 0) ? -lead : 0;
    write_plan = cycle + 2 + 64'(ahead);
    read_plan  = write_plan + 64'(longint'(lead));
    fork
        timed_access(inst, 1'b1, write_address, write_data, RESP_OKAY, write_plan, where,
                     write_taken, write_rise, unused, write_resp);
        timed_access(inst, 1'b0, read_address, '0, RESP_OKAY, read_plan, where, read_taken,
                     read_rise, read_data, read_resp);
    join
    timed_log("PR", inst, write_rise, read_taken, read_rise, read_address, read_data, read_resp);
endtask

// ----------------------------------------------------------------------------
// Commands
// ----------------------------------------------------------------------------
function automatic longint unsigned number_at(case_line_t entry, int n);
    longint unsigned value;
    void'(parse_number(entry.words[n], value));
    return value;
endfunction

task automatic run_case();
    foreach (case_lines[n]) begin
        if (case_lines[n].words[0] == "end") break;
        run_command(case_lines[n]);
    end
endtask

task automatic run_command(case_line_t entry);
    string           name;
    string           where;
    int              count;
    bit [1:0]        resp;
    bit [1:0]        exp_resp;
    bit [31:0]       data;
    bit [31:0]       expected;
    bit [31:0]       mask;
    bit [15:0]       address;
    longint unsigned start;
    longint unsigned limit;
    int              inst;
    int              ctx;

    name  = entry.words[0];
    count = entry.words.size() - 1;
    where = $sformatf("%s:%0d", case_path, entry.number);

    case (name)

        // Setup
        "ninst": begin
            if (number_at(entry, 1) != 64'(NINST)) begin
                tb_error($sformatf("%s: case needs %0d instances, bench built with %0d", where,
                                   number_at(entry, 1), NINST));
                finish_run();
            end
        end
        "seed":    reseed(number_at(entry, 1));
        "timeout": watchdog_limit = number_at(entry, 1);
        "inst": begin
            if (number_at(entry, 1) >= 64'(NINST))
                tb_error($sformatf("%s: instance %0d is not built", where, number_at(entry, 1)));
            else current_inst = int'(number_at(entry, 1));
        end

        // Reset
        "reset": apply_reset((count == 1) ? int'(number_at(entry, 1)) : RESET_CYCLES);
        "resetwr": begin
            exp_resp = RESP_OKAY;
            if (count == 4) void'(parse_resp(entry.words[4], exp_resp));
            address = 16'(number_at(entry, 2));
            data    = 32'(number_at(entry, 3));
            apply_reset(int'(number_at(entry, 1)));
            host_write(current_inst, address, data, 1'b1, resp);
            if (resp != exp_resp)
                tb_error($sformatf("%s: write %04h = %08h answered %s, expected %s", where,
                                   address, data, resp_text(resp), resp_text(exp_resp)));
        end
        "resetrd": begin
            address  = 16'(number_at(entry, 2));
            expected = 32'(number_at(entry, 3));
            mask     = (count == 4) ? 32'(number_at(entry, 4)) : 32'hFFFF_FFFF;
            apply_reset(int'(number_at(entry, 1)));
            host_read(current_inst, address, data, resp);
            if (resp != RESP_OKAY || (data & mask) != (expected & mask))
                tb_error($sformatf("%s: read %04h gave %08h %s, expected %08h mask %08h okay", where,
                                   address, data, resp_text(resp), expected, mask));
        end

        // Registers
        "wr": begin
            exp_resp = RESP_OKAY;
            if (count == 3 && !parse_resp(entry.words[3], exp_resp))
                tb_error($sformatf("%s: response must be okay or slverr", where));
            address = 16'(number_at(entry, 1));
            data    = 32'(number_at(entry, 2));
            host_write(current_inst, address, data, 1'b0, resp);
            if (resp != exp_resp)
                tb_error($sformatf("%s: write %04h = %08h answered %s, expected %s", where,
                                   address, data, resp_text(resp), resp_text(exp_resp)));
        end
        "rd": begin
            address  = 16'(number_at(entry, 1));
            expected = 32'(number_at(entry, 2));
            mask     = 32'hFFFF_FFFF;
            exp_resp = RESP_OKAY;
            for (int n = 3; n <= count; n++) begin
                if (is_resp(entry.words[n])) void'(parse_resp(entry.words[n], exp_resp));
                else mask = 32'(number_at(entry, n));
            end
            host_read(current_inst, address, data, resp);
            if (resp != exp_resp || (data & mask) != (expected & mask))
                tb_error($sformatf("%s: read %04h gave %08h %s, expected %08h mask %08h %s", where,
                                   address, data, resp_text(resp), expected, mask,
                                   resp_text(exp_resp)));
        end
        "rdlog": host_read(current_inst, 16'(number_at(entry, 1)), data, resp);

        // A read taken no later than the write is accepted returns the old
        // value, and one taken once the write response is up the new value.
        // In between either is allowed.
        "rdwr": begin
            bit [1:0]        read_resp;
            bit [31:0]       old_value;
            bit [31:0]       new_value;
            longint unsigned write_taken;
            longint unsigned read_taken;
            longint unsigned response_rise;
            bit              old_seen;
            bit              new_seen;
            address   = 16'(number_at(entry, 1));
            old_value = 32'(number_at(entry, 4));
            new_value = 32'(number_at(entry, 5));
            mask      = (count == 6) ? 32'(number_at(entry, 6)) : 32'hFFFF_FFFF;
            host_overlap(current_inst, address, 32'(number_at(entry, 2)),
                         16'(number_at(entry, 3)), resp, data, read_resp, write_taken, read_taken,
                         response_rise);
            overlap_commands++;
            if (read_taken == write_taken) overlap_same_cycle++;
            $display("rdwr %s: write taken %0d, read taken %0d, write response up %0d, read %08h",
                     where, write_taken, read_taken, response_rise, data);
            old_seen = (data & mask) == (old_value & mask);
            new_seen = (data & mask) == (new_value & mask);
            if (resp != RESP_OKAY || read_resp != RESP_OKAY)
                tb_error($sformatf("%s: overlapped write answered %s and read %s, expected okay",
                                   where, resp_text(resp), resp_text(read_resp)));
            else if (read_taken <= write_taken ? !old_seen
                     : read_taken >= response_rise ? !new_seen : !(old_seen || new_seen))
                tb_error({$sformatf("%s: read %04h taken in cycle %0d gave %08h, ", where,
                                    16'(number_at(entry, 3)), read_taken, data),
                          $sformatf("write %04h taken in %0d, response up in %0d, ", address,
                                    write_taken, response_rise),
                          $sformatf("old %08h new %08h mask %08h", old_value, new_value, mask)});
        end
        "bwr": begin
            int offset;
            void'(parse_offset(entry.words[2], offset));
            exp_resp = RESP_OKAY;
            if (count == 5) void'(parse_resp(entry.words[5], exp_resp));
            near_response(current_inst, int'(number_at(entry, 1)), offset, 16'(number_at(entry, 3)),
                          32'(number_at(entry, 4)), exp_resp, where);
        end
        "wrrd": begin
            int lead;
            void'(parse_offset(entry.words[1], lead));
            write_then_read(current_inst, lead, 16'(number_at(entry, 2)), 32'(number_at(entry, 3)),
                            16'(number_at(entry, 4)), where);
        end
        "dacwr", "dacrd": begin
            exp_resp = RESP_OKAY;
            if (count == 4) void'(parse_resp(entry.words[4], exp_resp));
            after_dac(current_inst, int'(number_at(entry, 1)), name == "dacwr",
                      16'(number_at(entry, 2)), (name == "dacwr") ? 32'(number_at(entry, 3)) : '0,
                      exp_resp, where);
        end
        "poll": begin
            address  = 16'(number_at(entry, 1));
            expected = 32'(number_at(entry, 2));
            mask     = 32'(number_at(entry, 3));
            limit    = number_at(entry, 4);
            start    = cycle;
            forever begin
                host_read(current_inst, address, data, resp);
                if (resp == RESP_OKAY && (data & mask) == (expected & mask)) break;
                if (cycle - start >= limit) begin
                    tb_error($sformatf("%s: poll %04h for %08h mask %08h timed out, last %08h %s",
                                       where, address, expected, mask, data, resp_text(resp)));
                    break;
                end
            end
        end
        "wait": begin
            for (longint unsigned n = 0; n < number_at(entry, 1); n++) @(posedge clk);
        end

        // Memory
        "mem": begin
            bit [127:0] line;
            void'(parse_wide_hex(entry.words[2], 32, line));
            if (number_at(entry, 1) % 16 != 0)
                tb_error($sformatf("%s: mem address is not 16-byte aligned", where));
            else memory_lines[number_at(entry, 1) >> 4] = line;
        end
        "mem64": begin
            bit [127:0] half;
            bit [15:0]  strobe;
            void'(parse_wide_hex(entry.words[2], 16, half));
            if (number_at(entry, 1) % 8 != 0) begin
                tb_error($sformatf("%s: mem64 address is not 8-byte aligned", where));
            end else begin
                strobe = number_at(entry, 1) % 16 == 0 ? 16'h00FF : 16'hFF00;
                if (strobe[8]) half = half << 64;
                memory_write(number_at(entry, 1) >> 4, half, strobe);
            end
        end

        // Plant
        "fir": begin
            int  pair;
            int  stream;
            int  delay;
            real tap;
            pair   = int'(number_at(entry, 1));
            stream = int'(number_at(entry, 2));
            delay  = int'(number_at(entry, 3));
            if (pair >= MAX_INST || stream >= STREAM_N || delay < 8
                || delay + count - 3 > HIST_LEN - 16) begin
                tb_error($sformatf("%s: fir path out of range", where));
            end else begin
                path_taps[pair][stream] = {};
                for (int n = 4; n <= count; n++) begin
                    void'(parse_real(entry.words[n], tap));
                    path_taps[pair][stream].push_back(tap);
                end
                path_delay[pair][stream] = delay;
                path_on[pair][stream]    = 1'b1;
            end
        end
        "noise": void'(parse_real(entry.words[1], noise_sigma));
        "ovr": begin
            int stream;
            stream = int'(number_at(entry, 1));
            if (stream >= STREAM_N) begin
                tb_error($sformatf("%s: stream %0d out of range", where, stream));
            end else begin
                ovr_from[stream]  = cycle + 2;
                ovr_until[stream] = cycle + 2 + number_at(entry, 2);
            end
        end

        // Memory port behaviour
        "axibp": begin
            int percent;
            percent = int'(number_at(entry, 2));
            if (percent > 100) tb_error($sformatf("%s: percentage above 100", where));
            case (entry.words[1])
                "aw":    backpressure[CHAN_AW] = percent;
                "w":     backpressure[CHAN_W]  = percent;
                "b":     backpressure[CHAN_B]  = percent;
                "ar":    backpressure[CHAN_AR] = percent;
                default: backpressure[CHAN_R]  = percent;
            endcase
        end
        "axilat": begin
            latency_min = int'(number_at(entry, 1));
            latency_max = int'(number_at(entry, 2));
            if (latency_max < latency_min) tb_error($sformatf("%s: latency range reversed", where));
        end
        "axierr": begin
            case (entry.words[1])
                "off": begin
                    write_error_on = 1'b0;
                    read_error_on  = 1'b0;
                    for (int i = 0; i < MAX_INST; i++) begin
                        write_error_count[i] = 0;
                        read_error_count[i]  = 0;
                    end
                end
                "wr": begin
                    write_error_on   = 1'b1;
                    write_error_low  = number_at(entry, 2);
                    write_error_high = number_at(entry, 3);
                end
                default: begin
                    read_error_on    = 1'b1;
                    read_error_beats = entry.words[1] == "rdbeat";
                    read_error_low   = number_at(entry, 2);
                    read_error_high  = number_at(entry, 3);
                end
            endcase
        end
        "axierrcount": begin
            if (number_at(entry, 2) == 0)
                tb_error($sformatf("%s: axierrcount needs a count of at least 1", where));
            else if (entry.words[1] == "wr")
                write_error_count[current_inst] = int'(number_at(entry, 2));
            else
                read_error_count[current_inst] = int'(number_at(entry, 2));
        end
        "axierrresp": error_resp = (entry.words[1] == "decerr") ? RESP_DECERR : RESP_SLVERR;
        "axireorder": begin
            case (entry.words[1])
                "keep":  read_order = ORDER_KEEP;
                "burst": read_order = ORDER_BURST;
                default: read_order = ORDER_BEAT;
            endcase
            if (read_order > read_order_peak) read_order_peak = read_order;
        end
        "awstall": begin
            awstall_from  = cycle + 2;
            awstall_until = cycle + 2 + number_at(entry, 1);
        end

        // Waits on results
        "waitrec": begin
            inst  = int'(number_at(entry, 1));
            ctx   = int'(number_at(entry, 2));
            limit = number_at(entry, 4);
            start = cycle;
            if (inst >= NINST || ctx >= CTX_N) begin
                tb_error($sformatf("%s: no context %0d in instance %0d", where, ctx, inst));
            end else begin
                while (rings[inst][ctx].okay_records < number_at(entry, 3)) begin
                    if (cycle - start >= limit) begin
                        tb_error($sformatf("%s: %0d of %0d records from inst %0d ctx %0d in %0d cycles",
                                           where, rings[inst][ctx].okay_records, number_at(entry, 3),
                                           inst, ctx, limit));
                        break;
                    end
                    @(posedge clk);
                end
            end
        end

        // Start cycles are tried from the cycle of the command on, each once
        // its samples lie two cycles back, clear of the plant's update at
        // the same edge
        "waitdac": begin
            longint unsigned fcw;
            longint unsigned start_phase;
            longint unsigned delay;
            longint unsigned candidate;
            bit              hit;
            inst        = int'(number_at(entry, 1));
            fcw         = number_at(entry, 2) & FCW_MASK;
            start_phase = number_at(entry, 3) & 64'hFFFF;
            delay       = number_at(entry, 4);
            limit       = number_at(entry, 5);
            start       = cycle;
            candidate   = cycle;
            hit         = 1'b0;
            if (inst >= NINST) begin
                tb_error($sformatf("%s: instance %0d is not built", where, inst));
            end else begin
                dac_template_build(fcw, start_phase, 1 << shadow_ramp[inst][3:0]);
                forever begin
                    while (!hit && 4 * candidate + 64'(dac_template.size()) <= 4 * (cycle - 1)) begin
                        if (dac_fits(inst, candidate)) hit = 1'b1;
                        else candidate++;
                    end
                    if (hit) break;
                    if (cycle - start >= limit) begin
                        tb_error($sformatf("%s: no point of F %012h P %04h on the DAC of inst %0d in %0d cycles",
                                           where, fcw, start_phase, inst, limit));
                        break;
                    end
                    @(posedge clk);
                end
                if (hit) begin
                    while (cycle < candidate + delay) @(posedge clk);
                    if (points_fd == 0) points_fd = $fopen({out_dir, "/points.log"}, "w");
                    $fdisplay(points_fd, "P %0d %0d %0d %012h %04h", inst, candidate, cycle, fcw,
                              start_phase);
                end
            end
        end

        // Only the host submits, so a queue seen below the level can only
        // drain before the submit and the submit is accepted
        "topup": begin
            bit [7:0] contexts;
            contexts = 8'(number_at(entry, 1));
            for (int c = 0; c < CTX_N; c++) begin
                if (!contexts[c]) continue;
                address = CTX_BASE + CTX_STRIDE * 16'(c) + 16'(CR_STATUS);
                host_read(current_inst, address, data, resp);
                if (resp != RESP_OKAY) begin
                    tb_error($sformatf("%s: read %04h answered %s", where, address, resp_text(resp)));
                    continue;
                end
                if (data[4] || 64'(data[3:1]) >= number_at(entry, 2)) continue;
                address = CTX_BASE + CTX_STRIDE * 16'(c) + 16'(CR_DESC7);
                host_write(current_inst, address, shadow_desc[current_inst][c][DESC_WORDS-1], 1'b0, resp);
                if (resp != RESP_OKAY)
                    tb_error($sformatf("%s: submit to ctx %0d after STATUS %08h answered %s", where, c,
                                       data, resp_text(resp)));
            end
        end

        "waitirq": begin
            inst  = int'(number_at(entry, 1));
            limit = number_at(entry, 2);
            start = cycle;
            if (inst >= NINST) begin
                tb_error($sformatf("%s: instance %0d is not built", where, inst));
            end else begin
                while (!irq_bus[inst]) begin
                    if (cycle - start >= limit) begin
                        tb_error($sformatf("%s: no interrupt from inst %0d in %0d cycles", where,
                                           inst, limit));
                        break;
                    end
                    @(posedge clk);
                end
            end
        end

        // Traces
        "trace": begin
            bit on;
            on = entry.words[2] == "on";
            if (entry.words[1] == "dac") begin
                if (on && dac_fd == 0) dac_fd = $fopen({out_dir, "/dac.log"}, "w");
                trace_dac = on;
            end else if (entry.words[1] == "adc") begin
                if (on && adc_fd == 0) adc_fd = $fopen({out_dir, "/adc.log"}, "w");
                trace_adc = on;
            end else begin
                if (on && sideband_fd == 0) sideband_fd = $fopen({out_dir, "/sideband.log"}, "w");
                sideband_fresh = on && !trace_sideband;
                trace_sideband = on;
            end
        end

        default: tb_error($sformatf("%s: unknown command '%s'", where, name));
    endcase
endtask
