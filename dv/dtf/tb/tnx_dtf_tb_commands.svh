// ============================================================================
// tnx_dtf_tb_commands.svh
// Distance-to-fault case parser and commands
// ============================================================================

// ----------------------------------------------------------------------------
// Registers used by the bench
// ----------------------------------------------------------------------------
localparam bit [15:0] REG_STATUS      = 16'h008;
localparam bit [15:0] REG_IRQ_STATUS  = 16'h010;
localparam bit [15:0] REG_RESULT_CODE = 16'h0C0;
localparam bit [15:0] REG_RESULT_LAST = 16'h0DC;
localparam bit [15:0] REG_SPACE       = 16'h1000;

// ----------------------------------------------------------------------------
// Case state
// ----------------------------------------------------------------------------
typedef struct {
    int    number;
    int    partner;
    string words [$];
} case_line_t;

case_line_t case_lines [$];
string      case_path = "";
string      out_dir   = ".";
string      loop_note = "";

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
    for (int n = 0; n < text.len(); n++) begin
        if (text[n] < "0" || text[n] > "9") return 1'b0;
        value = value * 10 + 64'(text[n] - "0");
    end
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

// A lead of the pair command may be negative
function automatic bit parse_signed(string text, output longint value);
    longint unsigned magnitude;
    bit              good;
    if (text.len() > 1 && text[0] == "-") begin
        good  = parse_number(text.substr(1, text.len() - 1), magnitude);
        value = -longint'(magnitude);
    end else begin
        good  = parse_number(text, magnitude);
        value = longint'(magnitude);
    end
    return good;
endfunction

// Response IDs: the request's (echo), fixed, or random from 1 to 15
function automatic int id_mode(string text);
    longint unsigned value;
    if (text == "echo") return ID_ECHO;
    if (text == "random") return ID_RANDOM;
    void'(parse_number(text, value));
    return int'(value);
endfunction

// Register bus fields: the host's, fixed, or drawn at every transfer (16)
function automatic int field_mode(string text);
    longint unsigned value;
    if (text == "host") return -1;
    if (text == "random") return 16;
    void'(parse_number(text, value));
    return int'(value);
endfunction

function automatic string resp_text(bit [1:0] resp);
    return (resp == RESP_OKAY) ? "okay" : (resp == RESP_SLVERR) ? "slverr" : $sformatf("resp %0d", resp);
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
    trace_fd = $fopen({out_dir, "/trace.log"}, "w");
    if (trace_fd == 0) tb_error($sformatf("cannot open the trace in %s", out_dir));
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
        entry.number  = number;
        entry.partner = -1;
        split_line(text, entry.words);
        if (entry.words.size() > 0) begin
            if (!check_syntax(entry)) finish_run();
            case_lines.push_back(entry);
        end
    end
    $fclose(fd);
    if (!pair_loops()) finish_run();
endfunction

// Each repeat and its endrepeat hold the other's index. The case end must
// lie outside every loop.
function automatic bit pair_loops();
    int open_loops [$];
    int opener;
    foreach (case_lines[n]) begin
        case (case_lines[n].words[0])
            "repeat": open_loops.push_back(n);
            "endrepeat": begin
                if (open_loops.size() == 0) begin
                    tb_error($sformatf("%s:%0d: endrepeat without repeat", case_path,
                                       case_lines[n].number));
                    return 1'b0;
                end
                opener                     = open_loops.pop_back();
                case_lines[opener].partner = n;
                case_lines[n].partner      = opener;
            end
            "end": break;
            default: ;
        endcase
    end
    if (open_loops.size() != 0) begin
        tb_error($sformatf("%s:%0d: repeat without endrepeat", case_path,
                           case_lines[open_loops[$]].number));
        return 1'b0;
    end
    return 1'b1;
endfunction

// Arity and number formats, checked before the run starts
function automatic bit check_syntax(case_line_t entry);
    string           name;
    int              count;
    bit              good;
    longint unsigned number;
    longint          signed_value;
    bit [127:0]      wide;

    name  = entry.words[0];
    count = entry.words.size() - 1;
    good  = 1'b1;

    case (name)
        "seed", "timeout", "wait", "rdlog", "waitirq", "irq", "addrw", "repeat":
            good = count == 1;
        "reset":
            good = count <= 1;
        "wr":
            good = count == 2 || count == 3;
        "resetwr":
            good = count == 3 || count == 4;
        "resetrd":
            good = count == 3 || count == 4;
        "resetcut":
            good = count == 5;
        "rd":
            good = count >= 2 && count <= 4;
        "poll":
            good = count == 4;
        "mem", "axibp", "waitend", "waitpass", "dump", "axirespid", "trigger":
            good = count == 2;
        "axilat":
            good = count == 2 || count == 3;
        "litestrb", "liteprot":
            good = count == 1;
        "pair":
            good = count == 3 || count == 4;
        "mem64":
            good = count >= 2 && count <= 9;
        "waitidle":
            good = count == 1;
        "axierr":
            good = count == 1 || count == 3;
        "axierrresp":
            good = count == 1;
        "expect":
            good = count >= 1;
        "end", "endrepeat":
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
    if (name == "expect") return 1'b1;
    for (int n = 1; n <= count; n++) begin
        string word;
        bit    word_good;
        word      = entry.words[n];
        word_good = parse_number(word, number);
        if (is_resp(word) && (name == "wr" || name == "rd" || name == "resetwr")) word_good = 1'b1;
        if (word == "any" && name == "wr" && n == 3) word_good = 1'b1;
        if (name == "mem" && n == 2) word_good = parse_wide_hex(word, 32, wide);
        if (name == "mem64" && n >= 2) word_good = parse_wide_hex(word, 16, wide);
        if (name == "axibp" && n == 1) word_good = word inside {"aw", "w", "b", "ar", "r"};
        if (name == "axierr" && n == 1) word_good = word inside {"wr", "rd", "rdbeat", "off"};
        if (name == "axilat" && n == 1 && count == 3) word_good = word inside {"rd", "wr"};
        if (name == "axirespid") word_good = word_good || word inside {"echo", "random"};
        if (name == "litestrb" || name == "liteprot")
            word_good = word_good || word inside {"host", "random"};
        if (name == "pair" && n == 4) word_good = parse_signed(word, signed_value);
        if (name == "resetcut" && n == 2) word_good = word inside {"write", "aw", "w", "read", "both"};
        if (name == "trigger" && n == 1)
            word_good = word inside {"readwait", "rburst", "wburst", "bwait"};
        if (name == "axierrresp") word_good = word inside {"slverr", "decerr"};
        if (!word_good) begin
            tb_error($sformatf("%s:%0d: cannot parse '%s'", case_path, entry.number, word));
            return 1'b0;
        end
    end
    if (name == "axierr" && (entry.words[1] == "off") != (count == 1)) begin
        tb_error($sformatf("%s:%0d: malformed axierr", case_path, entry.number));
        return 1'b0;
    end
    if (name == "axirespid" && (number_at(entry, 1) > 15 || number_at(entry, 2) > 15)) begin
        tb_error($sformatf("%s:%0d: response ID above 15", case_path, entry.number));
        return 1'b0;
    end
    if ((name == "litestrb" && number_at(entry, 1) > 15) || (name == "liteprot" && number_at(entry, 1) > 7)) begin
        tb_error($sformatf("%s:%0d: %s value out of range", case_path, entry.number, name));
        return 1'b0;
    end
    if (name == "pair" && (number_at(entry, 1) >= 64'(REG_SPACE) || number_at(entry, 3) >= 64'(REG_SPACE))) begin
        tb_error($sformatf("%s:%0d: register address above 12 bits", case_path, entry.number));
        return 1'b0;
    end
    if ((name == "wr" || name == "rd" || name == "rdlog" || name == "poll")
        && parse_number(entry.words[1], number) && number >= 64'(REG_SPACE)) begin
        tb_error($sformatf("%s:%0d: register address above 12 bits", case_path, entry.number));
        return 1'b0;
    end
    if ((name == "resetcut")
        && (number_at(entry, 3) >= 64'(REG_SPACE) || number_at(entry, 4) >= 64'(REG_SPACE))) begin
        tb_error($sformatf("%s:%0d: register address above 12 bits", case_path, entry.number));
        return 1'b0;
    end
    if ((name == "resetwr" || name == "resetrd")
        && parse_number(entry.words[2], number) && number >= 64'(REG_SPACE)) begin
        tb_error($sformatf("%s:%0d: register address above 12 bits", case_path, entry.number));
        return 1'b0;
    end
    return 1'b1;
endfunction

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------
// rst_n falls and rises on clock edges, so the access that follows a reset
// command is presented in the first cycle after rst_n rises.
task automatic apply_reset(int cycles);
    if (cycles < 1) cycles = 1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
endtask

// ----------------------------------------------------------------------------
// Commands
// ----------------------------------------------------------------------------
function automatic longint unsigned number_at(case_line_t entry, int n);
    longint unsigned value;
    void'(parse_number(entry.words[n], value));
    return value;
endfunction

// Loops run from their own lines, so a long case is not expanded in memory
task automatic run_case();
    int              n;
    int              loop_first [$];
    longint unsigned loop_count [$];
    longint unsigned loop_pass  [$];

    n = 0;
    while (n < case_lines.size()) begin
        case (case_lines[n].words[0])
            "end": break;
            "repeat": begin
                if (number_at(case_lines[n], 1) == 0) begin
                    n = case_lines[n].partner + 1;
                end else begin
                    loop_first.push_back(n + 1);
                    loop_count.push_back(number_at(case_lines[n], 1));
                    loop_pass.push_back(1);
                    n++;
                end
            end
            "endrepeat": begin
                if (loop_pass[$] < loop_count[$]) begin
                    loop_pass[$] += 1;
                    n = loop_first[$];
                end else begin
                    void'(loop_first.pop_back());
                    void'(loop_count.pop_back());
                    void'(loop_pass.pop_back());
                    n++;
                end
            end
            default: begin
                loop_note = "";
                foreach (loop_pass[depth])
                    loop_note = {loop_note, $sformatf(" pass %0d/%0d", loop_pass[depth],
                                                      loop_count[depth])};
                run_command(case_lines[n]);
                n++;
            end
        endcase
    end
endtask

task automatic check_write(string where, bit [15:0] address, bit [31:0] data, bit no_skew,
                           bit [1:0] exp_resp);
    bit [1:0] resp;
    u_host.write_raw(address, data, no_skew, resp);
    if (resp != exp_resp)
        tb_error($sformatf("%s: write %03h = %08h answered %s, expected %s", where, address, data,
                           resp_text(resp), resp_text(exp_resp)));
endtask

task automatic check_read(string where, bit [15:0] address, bit [31:0] expected, bit [31:0] mask,
                          bit [1:0] exp_resp);
    bit [31:0] data;
    bit [1:0]  resp;
    u_host.read_raw(address, data, resp);
    if (resp != exp_resp || (data & mask) != (expected & mask))
        tb_error($sformatf("%s: read %03h gave %08h %s, expected %08h mask %08h %s", where,
                           address, data, resp_text(resp), expected, mask, resp_text(exp_resp)));
endtask

task automatic poll_register(string where, bit [15:0] address, bit [31:0] expected,
                             bit [31:0] mask, longint unsigned limit, output bit found);
    bit [31:0]       data;
    bit [1:0]        resp;
    longint unsigned start;
    start = cycle;
    found = 1'b0;
    forever begin
        u_host.read_raw(address, data, resp);
        if (resp == RESP_OKAY && (data & mask) == (expected & mask)) begin
            found = 1'b1;
            break;
        end
        if (cycle - start >= limit) begin
            tb_error($sformatf("%s: poll %03h for %08h mask %08h timed out after %0d cycles, last %08h %s",
                               where, address, expected, mask, limit, data, resp_text(resp)));
            break;
        end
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
    bit              found;

    name  = entry.words[0];
    count = entry.words.size() - 1;
    where = $sformatf("%s:%0d%s", case_path, entry.number, loop_note);

    case (name)

        // Setup
        "seed": begin
            reseed(number_at(entry, 1));
            u_lite.seed_fields(number_at(entry, 1));
        end
        "addrw": begin
            if (number_at(entry, 1) != 64'(AXI_ADDR_W)) begin
                tb_error($sformatf("%s: case needs a %0d-bit address, bench built with %0d", where,
                                   number_at(entry, 1), AXI_ADDR_W));
                finish_run();
            end
        end
        "timeout": watchdog_limit = number_at(entry, 1);
        "expect":  ;

        // Reset
        "reset": apply_reset((count == 1) ? int'(number_at(entry, 1)) : RESET_CYCLES);
        "resetwr": begin
            exp_resp = RESP_OKAY;
            if (count == 4) void'(parse_resp(entry.words[4], exp_resp));
            apply_reset(int'(number_at(entry, 1)));
            check_write(where, 16'(number_at(entry, 2)), 32'(number_at(entry, 3)), 1'b1, exp_resp);
        end
        "resetrd": begin
            mask = (count == 4) ? 32'(number_at(entry, 4)) : 32'hFFFF_FFFF;
            apply_reset(int'(number_at(entry, 1)));
            check_read(where, 16'(number_at(entry, 2)), 32'(number_at(entry, 3)), mask, RESP_OKAY);
        end

        "resetcut": begin
            string mode;
            string accepts;
            mode  = entry.words[2];
            start = cycle;
            u_lite.start_cut(mode inside {"write", "aw", "both"}, mode inside {"write", "w", "both"},
                             mode inside {"read", "both"}, 16'(number_at(entry, 3)), 32'h5A5A_5A5A);
            accepts = "";
            while (accepts == "" && cycle - start < 1000) begin
                @(posedge clk);
                accepts = u_lite.cut_accepts();
            end
            if (accepts == "") tb_error($sformatf("%s: no %s accepted for the reset to cut", where, mode));
            $display("%s: reset cuts%s accepted at cycle %0d", where, accepts, cycle);

            // The valids stay up until the first edge of the reset
            rst_n <= 1'b0;
            @(posedge clk);
            u_lite.stop_cut();
            repeat (int'(number_at(entry, 1)) - 1) @(posedge clk);
            rst_n <= 1'b1;
            u_lite.release_port();
            check_read(where, 16'(number_at(entry, 4)), 32'(number_at(entry, 5)), 32'hFFFF_FFFF,
                       RESP_OKAY);
        end

        // Registers
        "wr": begin
            exp_resp = RESP_OKAY;
            if (count == 3 && entry.words[3] == "any")
                u_host.write_raw(16'(number_at(entry, 1)), 32'(number_at(entry, 2)), 1'b0, resp);
            else if (count == 3 && !parse_resp(entry.words[3], exp_resp))
                tb_error($sformatf("%s: response must be okay, slverr or any", where));
            else
                check_write(where, 16'(number_at(entry, 1)), 32'(number_at(entry, 2)), 1'b0, exp_resp);
        end
        "rd": begin
            mask     = 32'hFFFF_FFFF;
            exp_resp = RESP_OKAY;
            for (int n = 3; n <= count; n++) begin
                if (is_resp(entry.words[n])) void'(parse_resp(entry.words[n], exp_resp));
                else mask = 32'(number_at(entry, n));
            end
            check_read(where, 16'(number_at(entry, 1)), 32'(number_at(entry, 2)), mask, exp_resp);
        end
        "rdlog": u_host.read_raw(16'(number_at(entry, 1)), data, resp);
        "pair": begin
            longint          lead;
            bit [1:0]        read_resp;
            longint unsigned write_accept;
            longint unsigned read_accept;
            lead = 0;
            if (count == 4) void'(parse_signed(entry.words[4], lead));
            u_lite.pair(16'(number_at(entry, 1)), 32'(number_at(entry, 2)), 16'(number_at(entry, 3)),
                        int'(lead), resp, data, read_resp, write_accept, read_accept);
            read_count++;
        end
        "poll": poll_register(where, 16'(number_at(entry, 1)), 32'(number_at(entry, 2)),
                              32'(number_at(entry, 3)), number_at(entry, 4), found);
        "wait": begin
            for (longint unsigned n = 0; n < number_at(entry, 1); n++) @(posedge clk);
        end

        // Job progress
        "waitend": begin
            limit = number_at(entry, 2);
            start = cycle;
            found = 1'b0;
            while (!found) begin
                u_host.read_raw(REG_RESULT_CODE, data, resp);
                found = data[31:16] == 16'(number_at(entry, 1)) && data[2:0] != 3'd0;
                if (!found && cycle - start >= limit) begin
                    tb_error($sformatf("%s: job %0d did not end in %0d cycles, RESULT_CODE %08h",
                                       where, number_at(entry, 1), limit, data));
                    break;
                end
            end
            if (found) begin
                $fdisplay(trace_fd, "E %0d %0d", cycle, number_at(entry, 1));
                for (bit [15:0] offset = REG_RESULT_CODE; offset <= REG_RESULT_LAST; offset += 4)
                    u_host.read_raw(offset, data, resp);
                u_host.read_raw(REG_IRQ_STATUS, data, resp);
            end
        end
        "waitpass": begin
            expected = 32'(number_at(entry, 1)) << 4;
            poll_register(where, REG_STATUS, expected, 32'h0000_0070, number_at(entry, 2), found);
        end
        "waitidle": poll_register(where, REG_STATUS, 32'h0, 32'h0000_0073, number_at(entry, 1), found);
        "waitirq": begin
            limit = number_at(entry, 1);
            start = cycle;
            while (!irq) begin
                if (cycle - start >= limit) begin
                    tb_error($sformatf("%s: no interrupt in %0d cycles", where, limit));
                    break;
                end
                @(posedge clk);
            end
        end
        // The traffic counters move at the edge, so they are read 1 ps after it
        "trigger": begin
            limit = number_at(entry, 2);
            start = cycle;
            found = 1'b0;
            while (!found) begin
                @(posedge clk);
                #1;
                case (entry.words[1])
                    "readwait": found = read_beats_open > 0;
                    "rburst":   found = read_burst_split;
                    "wburst":   found = write_burst_split;
                    default:    found = write_bursts_open > 0;
                endcase
                if (!found && cycle - start >= limit) begin
                    tb_error($sformatf("%s: no %s in %0d cycles", where, entry.words[1], limit));
                    break;
                end
            end
        end
        "irq": begin
            if (irq != 1'(number_at(entry, 1)))
                tb_error($sformatf("%s: irq is %0d, expected %0d", where, irq, number_at(entry, 1)));
        end

        // Memory
        "mem": begin
            bit [127:0] line;
            void'(parse_wide_hex(entry.words[2], 32, line));
            if (number_at(entry, 1) % 16 != 0) begin
                tb_error($sformatf("%s: mem address is not 16-byte aligned", where));
            end else begin
                memory_lines[number_at(entry, 1) >> 4] = line;
                $fdisplay(trace_fd, "M %0d %0h %016h", cycle, number_at(entry, 1), line[63:0]);
                $fdisplay(trace_fd, "M %0d %0h %016h", cycle, number_at(entry, 1) + 8, line[127:64]);
            end
        end
        "mem64": begin
            bit [127:0]      half;
            bit [15:0]       strobe;
            longint unsigned address;
            if (number_at(entry, 1) % 8 != 0)
                tb_error($sformatf("%s: mem64 address is not 8-byte aligned", where));
            for (int n = 2; n <= count && number_at(entry, 1) % 8 == 0; n++) begin
                void'(parse_wide_hex(entry.words[n], 16, half));
                address = number_at(entry, 1) + 64'(8 * (n - 2));
                $fdisplay(trace_fd, "M %0d %0h %016h", cycle, address, half[63:0]);
                strobe = address % 16 == 0 ? 16'h00FF : 16'hFF00;
                if (strobe[8]) half = half << 64;
                memory_write(address >> 4, half, strobe);
            end
        end
        "dump": begin
            longint unsigned first;
            longint unsigned lines;
            first = number_at(entry, 1) >> 4;
            lines = (number_at(entry, 2) + 15) >> 4;
            for (longint unsigned n = 0; n < lines; n++)
                $fdisplay(trace_fd, "D %0d %0h %032h", cycle, (first + n) << 4,
                          memory_read(first + n));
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
            int low;
            int high;
            low  = int'(number_at(entry, count - 1));
            high = int'(number_at(entry, count));
            if (high < low) tb_error($sformatf("%s: latency range reversed", where));
            if (count == 2 || entry.words[1] == "rd") begin
                read_latency_min = low;
                read_latency_max = high;
            end
            if (count == 2 || entry.words[1] == "wr") begin
                write_latency_min = low;
                write_latency_max = high;
            end
        end
        "axirespid": begin
            bid_mode = id_mode(entry.words[1]);
            rid_mode = id_mode(entry.words[2]);
        end
        "litestrb": u_lite.set_strobe(field_mode(entry.words[1]));
        "liteprot": u_lite.set_prot(field_mode(entry.words[1]));
        "axierrresp": error_resp = (entry.words[1] == "decerr") ? RESP_DECERR : RESP_SLVERR;
        "axierr": begin
            case (entry.words[1])
                "off": begin
                    write_error_on = 1'b0;
                    read_error_on  = 1'b0;
                end
                "wr": begin
                    write_error_on   = 1'b1;
                    write_error_low  = number_at(entry, 2);
                    write_error_high = number_at(entry, 3);
                end
                default: begin
                    read_error_on    = 1'b1;
                    read_error_low   = number_at(entry, 2);
                    read_error_high  = number_at(entry, 3);
                    read_error_beats = entry.words[1] == "rdbeat";
                end
            endcase
        end

        default: tb_error($sformatf("%s: unknown command '%s'", where, name));
    endcase
endtask
