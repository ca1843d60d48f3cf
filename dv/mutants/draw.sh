#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Draws mutant lines and faults into the table
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."

TABLE=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
COUNT=${1:-30}
SEED=${MUTANT_SEED:-tnx}

# ----------------------------------------------------------------------------
# Fault operators
# ----------------------------------------------------------------------------
# mode=list prints every candidate line with its class and operators.
# mode=apply prints the line with operator OP applied.
read -r -d '' OPERATORS <<'AWK' || true
function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }

function depth(s, pos, open, shut,    i, d, ch) {
    d = 0
    for (i = 1; i < pos; i++) {
        ch = substr(s, i, 1)
        if (ch == open) d++
        else if (ch == shut) d--
    }
    return d
}

function close_paren(s, open,    i, d, ch) {
    d = 0
    for (i = open; i <= length(s); i++) {
        ch = substr(s, i, 1)
        if (ch == "(") d++
        else if (ch == ")" && --d == 0) return i
    }
    return 0
}

function in_count(s, pos,    i, d, q) {
    d = 0
    for (i = pos - 1; i >= 1; i--) {
        if (substr(s, i, 1) == ")") d++
        else if (substr(s, i, 1) == "(" && d-- == 0) {
            q = close_paren(s, i)
            return q && substr(s, q + 1) ~ /^ ?\{/
        }
    }
    return 0
}

function swap_text(s, from, to,    p) {
    p = index(s, from)
    return p ? substr(s, 1, p - 1) to substr(s, p + length(from)) : ""
}

function negate_condition(c,    p, q) {
    p = index(c, "if (")
    if (!p) return ""
    q = close_paren(c, p + 3)
    if (!q) return ""
    return substr(c, 1, p - 1) "if (!(" substr(c, p + 4, q - p - 4) "))" substr(c, q + 1)
}

function le_to_lt(c,    p, q, start, span) {
    start = index(c, "if (")
    if (start) {
        q = close_paren(c, start + 3)
        span = substr(c, start, q - start)
    } else {
        start = index(c, " = ")
        span = substr(c, start)
    }
    if (!start) return ""
    p = index(span, " <= ")
    if (!p) return ""
    p += start - 1
    return substr(c, 1, p - 1) " < " substr(c, p + 4)
}

function literal_value(lit,    parts, base, digits, v, i) {
    split(lit, parts, "'")
    base = tolower(substr(parts[2], 1, 1))
    digits = tolower(substr(parts[2], 2))
    gsub(/_/, "", digits)
    if (base == "d") return digits + 0
    if (base == "h") return strtonum("0x" digits)
    v = 0
    for (i = 1; i <= length(digits); i++) v = v * 2 + substr(digits, i, 1)
    return v
}

function literal_text(width, base, v,    s, n) {
    if (base == "d") return width "'d" v
    if (base == "h") {
        n = int((width + 3) / 4)
        return width "'h" sprintf("%0" n "x", v)
    }
    s = ""
    for (n = 0; n < width; n++) { s = (v % 2) s; v = int(v / 2) }
    return width "'b" s
}

function const_off_by_one(c,    rest, off, lit, width, base, v, top, ch, prev) {
    rest = c
    off = 0
    while (match(rest, /[0-9]+'[bdhBDH][0-9a-fA-F_]+/)) {
        lit = substr(rest, RSTART, RLENGTH)
        prev = (off + RSTART > 3) ? substr(c, off + RSTART - 3, 3) : ""
        if (depth(c, off + RSTART, "[", "]") == 0 && prev !~ /[A-Za-z0-9_)] ?\{$/) {
            width = substr(lit, 1, index(lit, "'") - 1) + 0
            base = tolower(substr(lit, index(lit, "'") + 1, 1))
            v = literal_value(lit)
            top = 2 ^ width - 1
            v = (v < top) ? v + 1 : v - 1
            return substr(c, 1, off + RSTART - 1) literal_text(width, base, v) \
                   substr(c, off + RSTART + RLENGTH)
        }
        off += RSTART + RLENGTH - 1
        rest = substr(rest, RSTART + RLENGTH)
    }
    rest = c
    off = 0
    while (match(rest, /[0-9]+/)) {
        prev = (off + RSTART > 1) ? substr(c, off + RSTART - 1, 1) : " "
        ch = substr(c, off + RSTART + RLENGTH, 1)
        if (prev !~ /[A-Za-z0-9_'`$]/ && ch !~ /[A-Za-z0-9_'{]/ &&
            depth(c, off + RSTART, "[", "]") == 0 && depth(c, off + RSTART, "{", "}") == 0)
            return substr(c, 1, off + RSTART - 1) (substr(rest, RSTART, RLENGTH) + 1) \
                   substr(c, off + RSTART + RLENGTH)
        off += RSTART + RLENGTH - 1
        rest = substr(rest, RSTART + RLENGTH)
    }
    return ""
}

function wrong_index(c,    k) {
    if (!match(c, /\[[0-9]+\]/)) return ""
    k = substr(c, RSTART + 1, RLENGTH - 2) + 0
    return substr(c, 1, RSTART) xor(k, 1) substr(c, RSTART + RLENGTH - 1)
}

function drop_term(c,    rest, off, ch) {
    rest = c
    off = 0
    while (match(rest, / (\+|-|\||&|\^|&&|\|\|) [!~]?([A-Za-z_`][A-Za-z0-9_]*(\[[^]]*\])?|[0-9]+'[bdh][0-9a-fA-F_]+)/)) {
        ch = substr(rest, RSTART + RLENGTH, 1)
        if (ch ~ /[;), }]/ && depth(c, off + RSTART, "[", "]") == 0 && !in_count(c, off + RSTART))
            return substr(c, 1, off + RSTART - 1) substr(c, off + RSTART + RLENGTH)
        off += RSTART + RLENGTH - 1
        rest = substr(rest, RSTART + RLENGTH)
    }
    return ""
}

function drop_negation(c) {
    if (!match(c, /[!~][A-Za-z_(`]/)) return ""
    return substr(c, 1, RSTART - 1) substr(c, RSTART + 1)
}

function swap_sub(c,    rest, off, m, p, prev) {
    rest = c
    off = 0
    while (match(rest, /[A-Za-z_`][A-Za-z0-9_]*(\[[^]]*\])? - [A-Za-z_`][A-Za-z0-9_]*(\[[^]]*\])?/)) {
        m = substr(rest, RSTART, RLENGTH)
        prev = (off + RSTART > 1) ? substr(c, off + RSTART - 1, 1) : " "
        if (prev !~ /[A-Za-z0-9_'`]/ && substr(rest, RSTART + RLENGTH, 1) !~ /[A-Za-z0-9_([]/ &&
            depth(c, off + RSTART, "[", "]") == 0 && !in_count(c, off + RSTART)) {
            p = index(m, " - ")
            return substr(c, 1, off + RSTART - 1) substr(m, p + 3) " - " substr(m, 1, p - 1) \
                   substr(c, off + RSTART + RLENGTH)
        }
        off += RSTART + RLENGTH - 1
        rest = substr(rest, RSTART + RLENGTH)
    }
    return ""
}

function target(c,    s) {
    s = c
    sub(/^assign /, "", s)
    sub(/^wire (signed )?(\[[^]]*\] *)?/, "", s)
    if (match(s, /^[A-Za-z_][A-Za-z0-9_]*/)) return substr(s, 1, RLENGTH)
    return ""
}

function stuck_at_one(c,    name, p) {
    name = target(c)
    if (name !~ ENABLE) return ""
    p = index(c, " <= ")
    if (!p || index(c, " = ") && index(c, " = ") < p) p = index(c, " = ")
    if (!p || substr(c, length(c)) != ";") return ""
    if (substr(c, p) ~ /^ <?= *[0-9]+'[bdh][0-9a-fA-F_]+;$/) return ""
    return substr(c, 1, p) (substr(c, p + 1, 1) == "<" ? "<= " : "= ") "1'b1;"
}

function mutate(c, op) {
    if (op == "negate-condition")  return negate_condition(c)
    if (op == "and-to-or")         return swap_text(c, "&&", "||")
    if (op == "or-to-and")         return swap_text(c, "||", "&&")
    if (op == "eq-to-ne")          return swap_text(c, " == ", " != ")
    if (op == "ne-to-eq")          return swap_text(c, " != ", " == ")
    if (op == "lt-to-le")          return swap_text(c, " < ", " <= ")
    if (op == "le-to-lt")          return le_to_lt(c)
    if (op == "gt-to-ge")          return swap_text(c, " > ", " >= ")
    if (op == "ge-to-gt")          return swap_text(c, " >= ", " > ")
    if (op == "const-off-by-one")  return const_off_by_one(c)
    if (op == "wrong-index")       return wrong_index(c)
    if (op == "drop-term")         return drop_term(c)
    if (op == "drop-negation")     return drop_negation(c)
    if (op == "swap-sub-operands") return swap_sub(c)
    if (op == "stuck-at-one")      return stuck_at_one(c)
    return ""
}

function excluded(t) {
    if (t == "" || t ~ /^(\/\/|\/\*|\*)/) return 1
    if (t ~ /^(input|output|inout|module|endmodule|parameter|localparam|genvar|integer|reg |for \(|`|\.|\))/) return 1
    if (t ~ /^wire / && index(t, " = ") == 0) return 1
    return 0
}

BEGIN {
    OPS = "negate-condition and-to-or or-to-and eq-to-ne ne-to-eq lt-to-le le-to-lt gt-to-ge " \
          "ge-to-gt const-off-by-one wrong-index drop-term drop-negation swap-sub-operands stuck-at-one"
    ENABLE = "(^|_)(en|enable|valid|ready|take|start|load|inc|push|pop|req|ack|clear|clr|fire|issue|grant|we|wr|rd|step|hit|cut|abort|done|arm|shift)(_reg|_next)?$"
    CONTROL = "(state|valid|ready|fire|credit|ptr|count|cnt|_en$|enable|active|busy|take|abort|start|done|pend|full|empty|head|tail|claim|urgent|defer|req|ack|last|first|timer|age|issue|grant|withdraw|cut|arm|retire|push|pop|halt|err|slot|sel|wr_|rd_|_we|hit|lock|bound|wait|beat|burst|outstanding|inflight|mode|cycle|deficit|winner|candidate|decide|eligible|backlog|skip|play|fail|ok$|commit|found|flag|sticky|end_|_end|irq|ovf|idle|run|stall|kick|used|free)"
    n_ops = split(OPS, op_list, " ")
}

mode == "list" {
    t = trim($0)
    if (excluded(t)) next
    p = index(t, "//")
    c = trim(p ? substr(t, 1, p - 1) : t)
    ops = ""
    for (i = 1; i <= n_ops; i++) {
        m = mutate(c, op_list[i])
        if (m != "" && m != c) ops = ops (ops == "" ? "" : ",") op_list[i]
    }
    if (ops == "") next
    name = target(c)
    class = "datapath"
    if (c ~ /(^|[^A-Za-z_])(if|case) \(/ || name ~ CONTROL) class = "control"
    if (name == "" && c ~ CONTROL) class = "control"
    if (c ~ /&&|\|\||==|!=| < | > | >= |= 1'b[01];$/) class = "control"
    printf "%s\t%d\t%s\t%s\t%s\n", FILENAME, FNR, class, ops, t
}

mode == "apply" {
    p = index($0, "//")
    c = trim(p ? substr($0, 1, p - 1) : $0)
    print mutate(c, op) (p ? " " substr($0, p) : "")
}
AWK

# ----------------------------------------------------------------------------
# Random source
# ----------------------------------------------------------------------------
# AES-256 in counter mode keyed from the seed gives every draw its own
# uniform byte stream, so one seed always gives one draw.
random_bytes() {
    openssl enc -aes-256-ctr -md sha256 -pass pass:"$1" -nosalt < /dev/zero 2>/dev/null
}

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
# MUTANT_BLOCK=dtf draws on the distance-to-fault engine's files instead,
# with quotas by its units and their candidate lines. The engine's draw is
# unchanged when it is not set.
BLOCK=${MUTANT_BLOCK:-}
case $BLOCK in
"")  patterns=(rtl/tnx_{ctx,sched,dds,demod,vec,db,dma}*.v rtl/tnx_sincos.v) ;;
dtf) patterns=(rtl/tnx_dtf*.v) ;;
*)   echo "unknown MUTANT_BLOCK $BLOCK" >&2; exit 2 ;;
esac

sources=()
for file in "${patterns[@]}"; do
    head -n 4 "$file" | grep -qi 'generated' || sources+=("$file")
done

# Units of the distance-to-fault engine by file
declare -A dtf_unit=(
    [tnx_dtf]=top [tnx_dtf_regs]=regs [tnx_dtf_regs_queue]=regs [tnx_dtf_fetch]=fetch
    [tnx_dtf_prep]=prep [tnx_dtf_window]=prep [tnx_dtf_window_log]=prep [tnx_dtf_kernel]=prep
    [tnx_dtf_fft]=fft [tnx_dtf_seq]=fft [tnx_dtf_buffer]=fft [tnx_dtf_bfly]=fft
    [tnx_dtf_cmul]=fft [tnx_dtf_twiddle_mul]=fft [tnx_dtf_product_mul]=fft [tnx_dtf_twiddle]=fft [tnx_dtf_post]=post [tnx_dtf_wr]=wr
)

unit_of() {
    local unit
    unit=$(basename "$1" .v)
    if [ "$BLOCK" = dtf ]; then
        echo "${dtf_unit[$unit]:?no unit for $1 in draw.sh}"
        return
    fi
    unit=${unit#tnx_}
    unit=${unit%%_*}
    [ "$unit" = sincos ] && unit=dds
    echo "$unit"
}

candidates=$(gawk -v mode=list "$OPERATORS" "${sources[@]}" \
    | shuf --random-source=<(random_bytes "$SEED"))

# ----------------------------------------------------------------------------
# Quotas
# ----------------------------------------------------------------------------
# Each unit's share follows its hand-written line count, rounded by largest
# remainder. Half the rows are control. A unit with an odd share gives its
# spare row to control or datapath in a seeded order, so the halves come out
# exactly.
# A block's units are weighed by their candidate lines, the lines of logic
# that the operators can change.
declare -A unit_lines=()
for file in "${sources[@]}"; do
    unit=$(unit_of "$file")
    if [ -n "$BLOCK" ]; then
        lines=$(gawk -v mode=list "$OPERATORS" "$file" | wc -l)
    else
        lines=$(wc -l < "$file")
    fi
    unit_lines[$unit]=$(( ${unit_lines[$unit]:-0} + lines ))
done

declare -A quota=()
while read -r unit share; do
    quota[$unit]=$share
done < <(for unit in "${!unit_lines[@]}"; do echo "$unit ${unit_lines[$unit]}"; done | sort \
    | awk -v count="$COUNT" '
        { unit[NR] = $1; lines[NR] = $2; total += $2 }
        END {
            for (i = 1; i <= NR; i++) {
                exact = count * lines[i] / total
                share[i] = int(exact)
                rest[i] = exact - share[i]
                left += share[i]
            }
            for (left = count - left; left > 0; left--) {
                best = 0
                for (i = 1; i <= NR; i++) if (!best || rest[i] > rest[best]) best = i
                share[best]++
                rest[best] = -1
            }
            for (i = 1; i <= NR; i++) print unit[i], share[i]
        }')

declare -A want=()
odd=()
control_left=$((COUNT / 2))
for unit in $(printf '%s\n' "${!quota[@]}" | sort); do
    want[$unit,control]=$(( quota[$unit] / 2 ))
    want[$unit,datapath]=$(( quota[$unit] / 2 ))
    control_left=$(( control_left - quota[$unit] / 2 ))
    [ $(( quota[$unit] % 2 )) -eq 1 ] && odd+=("$unit")
done
for unit in $(printf '%s\n' "${odd[@]}" | shuf --random-source=<(random_bytes "$SEED-odd")); do
    if [ "$control_left" -gt 0 ]; then
        want[$unit,control]=$(( want[$unit,control] + 1 ))
        control_left=$((control_left - 1))
    else
        want[$unit,datapath]=$(( want[$unit,datapath] + 1 ))
    fi
done

for unit in $(printf '%s\n' "${!quota[@]}" | sort); do
    printf '%-6s %5d lines  %2d control  %2d datapath\n' \
        "$unit" "${unit_lines[$unit]}" "${want[$unit,control]}" "${want[$unit,datapath]}"
done

# ----------------------------------------------------------------------------
# Table header
# ----------------------------------------------------------------------------
if [ ! -f "$TABLE" ]; then
    cat > "$TABLE" <<'EOF'
# ============================================================================
# mutants.tsv
# Deliberate test bugs for mutation runs
# ============================================================================
# Every row is a deliberate test bug. It is applied by dv/mutants/run.sh to a
# copy of the repository under build/mutants/ and never to the product RTL.
# A row leaves the table only if it does not build or its line is gone, and
# later draws only add rows. A survivor that is proved equivalent names its
# eqy script in the result, and a waived survivor gives its reason there.
id	unit	file	line	class	operator	old	new	test	result
EOF
fi

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
declare -A default_test=(
    [ctx]=test-ctx-linear
    [sched]=test-sched-random
    [dds]=test-dds-random
    [demod]=test-demod-random
    [vec]=test-vec
    [db]=test-db
    [dma]=test-dma_random
    [top]=test-dtf-single_on_bin
    [regs]=test-dtf-regs-queue
    [fetch]=test-dtf-strides
    [prep]=test-dtf-prep-random
    [fft]=test-dtf-fft-random
    [post]=test-dtf-post-random
    [wr]=test-dtf-write_error
)

last=$(grep -v '^#' "$TABLE" | awk -F'\t' 'NR > 1 { sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0 } END { print n + 0 }')
left=$COUNT
id=$last

while IFS=$'\t' read -r file line class ops text; do
    unit=$(unit_of "$file")
    [ "${want[$unit,$class]:-0}" -eq 0 ] && continue
    if awk -F'\t' -v f="$file" -v t="$text" '$3 == f && $7 == t { found = 1 } END { exit !found }' "$TABLE"; then
        continue
    fi

    id=$((id + 1))
    name=$(printf 'm%02d' "$id")
    operator=$(tr ',' '\n' <<<"$ops" | shuf -n 1 --random-source=<(random_bytes "$SEED-$name"))
    new=$(printf '%s\n' "$text" | gawk -v mode=apply -v op="$operator" "$OPERATORS")

    # A block's rows carry the block as their unit, which names its file list
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
        "$name" "${BLOCK:-$unit}" "$file" "$line" "$class" "$operator" "$text" "$new" \
        "${default_test[$unit]}" "not run" >> "$TABLE"

    want[$unit,$class]=$(( want[$unit,$class] - 1 ))
    left=$((left - 1))
    [ "$left" -eq 0 ] && break
done <<<"$candidates"

echo "drew $((id - last)) rows into $TABLE with seed $SEED"
[ "$left" -eq 0 ] || { echo "$left rows short of the quotas" >&2; exit 1; }
