#!/usr/bin/env bash
# ============================================================================
# run.sh
# Applies mutants to copies and runs their tests
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/../.."

TABLE=dv/mutants/mutants.tsv
WORK=${MUTANT_WORK:-build/mutants}
LIMIT=${MUTANT_TIMEOUT:-1150}
PROOF_LIMIT=${MUTANT_PROOF_TIMEOUT:-600}
VERILATOR=${VERILATOR:-verilator}
TIMEOUT=$(command -v timeout)
JOBS=${MUTANT_JOBS:-1}
# Each bench builds with the flags of its own make file, as in make test, so
# that the compiler cache of the build folder serves the unchanged files.
read -r -a MAKE_ARGS <<<"${MUTANT_MAKE_ARGS-}"

if [ $# -eq 0 ]; then
    echo "usage: $0 base TEST... | ID... | all" >&2
    exit 2
fi

rows() {
    grep -v '^#' "$TABLE" | awk -F'\t' 'NR > 1'
}

field() {
    rows | awk -F'\t' -v id="$1" -v n="$2" '$1 == id { print $n }'
}

# Baseline and mutants run on one snapshot, because the tree can change
# between the runs.
snapshot() {
    rm -rf "$WORK/source"
    mkdir -p "$WORK/source"
    cp -a rtl dv Makefile "$WORK/source"/
}

# The copy gets a timeout wrapper that leaves a mark when a bench's own
# wall-clock limit expires, so that such a failure is not taken for a kill.
copy_tree() {
    [ -d "$WORK/source" ] || snapshot
    rm -rf "$1"
    mkdir -p "$1/bin"
    cp -a "$WORK/source"/. "$1"/
    printf '#!/bin/sh\n%s "$@"\nstatus=$?\n[ $status -eq 124 ] && touch "%s/timed-out"\nexit $status\n' \
        "$TIMEOUT" "$(realpath "$1")" > "$1/bin/timeout"
    chmod +x "$1/bin/timeout"
}

# Unit sources with the common cells they use
lint_unit() {
    local tree=$1 unit=$2 files
    files=$(cd "$tree" && { printf '%s\n' rtl/tnx_fifo.v rtl/tnx_ram_sp.v rtl/tnx_sincos_rom.v rtl/tnx_sincos.v
                            grep -v '^+' "rtl/tnx_$unit.f"; } | awk '!seen[$0]++')
    (cd "$tree" && $VERILATOR --lint-only -Wno-fatal -Irtl $files --top-module "tnx_$unit") \
        > "$tree/lint.log" 2>&1
}

# ----------------------------------------------------------------------------
# Baseline: the named tests on an unmutated copy
# ----------------------------------------------------------------------------
if [ "$1" = base ]; then
    shift
    snapshot
    copy_tree "$WORK/base"
    "$TIMEOUT" $((LIMIT * $#)) make -C "$WORK/base" --no-print-directory -k -j"$JOBS" BUILD=build \
        "${MAKE_ARGS[@]}" "$@" > "$WORK/base/make.log" 2>&1
    status=0
    for test in "$@"; do
        verdict=$(head -n 1 "$WORK/base/build/results/${test#test-}.txt" 2>/dev/null)
        echo "base $test ${verdict:-no result}"
        [ "$verdict" = PASS ] || status=1
    done
    exit $status
fi

# ----------------------------------------------------------------------------
# Summary: fails on a survivor and on any row without an outcome
# ----------------------------------------------------------------------------
if [ "$1" = summary ]; then
    shift
    waivers=$(rows | awk -F'\t' '$10 ~ /^waived: ./' | wc -l)
    for id in "$@"; do
        # An empty outcome file, as a full disk leaves it, is no outcome
        outcome=$(cat "$WORK/$id/outcome" 2>/dev/null)
        [ -n "$outcome" ] || outcome=$(printf '%s\tnot run\t-\t-' "$id")
        printf '%s\t%s\n' "$outcome" "$(field "$id" 10)"
    done | awk -F'\t' -v waivers="$waivers" '
        $2 == "killed"                        { killed++; next }
        $2 == "equivalent"                    { proved++; next }
        $2 == "survived" && $5 ~ /^waived: ./ { waived++; next }
        $2 == "survived"                      { survived++; bad++; print "survived: " $1 " " $3 " " $4; next }
                                              { other++; bad++; print "unresolved: " $1 " " $2 " (" $3 ") " $4 }
        END {
            if (waivers > 2) { print "more than two rows are waived"; bad++ }
            printf "%d killed, %d proved equivalent, %d waived, %d survived", killed, proved, waived, survived
            if (other) printf ", %d without an outcome", other
            printf "\n"
            exit bad > 0
        }'
    exit
fi

[ "$1" = all ] && set -- $(rows | cut -f1)

# ----------------------------------------------------------------------------
# Mutant rows
# ----------------------------------------------------------------------------
for id in "$@"; do
    unit=$(field "$id" 2)
    file=$(field "$id" 3)
    line=$(field "$id" 4)
    test=$(field "$id" 9)
    dir=$WORK/$id
    result=$dir/build/results/${test#test-}.txt

    if [ -z "$file" ]; then
        echo "$id: no such row" >&2
        exit 2
    fi

    copy_tree "$dir"
    mkdir -p "$dir/gold/rtl"
    cp "$dir/$file" "$dir/gold/$file"

    # A line that has moved is taken at the nearest copy of the old text, and
    # spacing is ignored because reformatting realigns columns.
    at=$(OLD="$(field "$id" 7)" LINE="$line" awk '
        function squeeze(s) { gsub(/[ \t]+/, " ", s); sub(/^ /, "", s); sub(/ $/, "", s); return s }
        BEGIN { old = squeeze(ENVIRON["OLD"]) }
        squeeze($0) == old {
            d = FNR - ENVIRON["LINE"]; d = d < 0 ? -d : d
            if (!n++ || d < best) { best = d; hit = FNR; tie = 0 } else if (d == best) tie = 1
        }
        END { print (n && !tie) ? hit : 0 }' "$dir/$file")

    outcome=""
    baseline=$(head -n 1 "$WORK/base/build/results/${test#test-}.txt" 2>/dev/null)
    if [ "$baseline" != PASS ]; then
        outcome="no-baseline"
        reason="$test does not pass on the unmutated copy, run.sh base $test"
    elif [ "$at" = 0 ]; then
        outcome="stale"
        reason="line $line of $file no longer holds the old text"
    else
        NEW="$(field "$id" 8)" AT="$at" awk '
            FNR == ENVIRON["AT"] { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
            { print }' "$dir/$file" > "$dir/mutant.v" && mv "$dir/mutant.v" "$dir/$file"
        diff <(sed -n "${at}p" "$dir/gold/$file") <(sed -n "${at}p" "$dir/$file") > "$dir/mutant.diff"

        if ! lint_unit "$dir" "$unit"; then
            outcome="no-build"
            reason=$(grep -m1 '%Error' "$dir/lint.log")
        fi
    fi

    # A time-out or a missing verdict is never a kill
    if [ -z "$outcome" ]; then
        start=$(date +%s)
        PATH="$dir/bin:$PATH" "$TIMEOUT" "$LIMIT" make -C "$dir" --no-print-directory BUILD=build "${MAKE_ARGS[@]}" "$test" \
            > "$dir/make.log" 2>&1
        status=$?
        seconds=$(( $(date +%s) - start ))
        verdict=$(head -n 1 "$result" 2>/dev/null)
        reason=""
        if [ "$verdict" = FAIL ]; then
            reason=$(grep -rhm1 -E '%Fatal|Assertion failed|watchdog expired' "$dir/build" \
                     --include='*.sim' --include='*.log' 2>/dev/null | head -n 1)
            reason=${reason:-$(sed -n '2,$p' "$result" | grep -m1 -iE 'error|fail|mismatch|expected')}
            reason=${reason:-$(sed -n 2p "$result")}
        fi

        if [ $status -eq 124 ] || [ -e "$dir/timed-out" ]; then
            outcome="timeout"
            reason="wall-clock limit expired"
        elif [ $status -eq 0 ] && [ "$verdict" = PASS ]; then
            outcome="survived"
        elif [ "$verdict" != FAIL ] || grep -qiE 'build failed|did not build|step build' "$result"; then
            outcome="no-build"
            reason=${reason:-no verdict, make status $status}
        else
            outcome="killed"
        fi
        reason="${reason:+$reason, }$seconds s"
    fi

    # A survivor named equivalent in the table must pass its eqy or sby proof
    proof=$(field "$id" 10 | sed -n 's/^equivalent: *\([^ ]*\.\(eqy\|sby\)\).*/\1/p')
    if [ "$outcome" = survived ] && [ -n "$proof" ]; then
        start=$(date +%s)
        case $proof in
        *.eqy)
            (cd "$dir" && eqy -f -d eqy "$OLDPWD/$proof" > eqy.log 2>&1)
            status=$?
            log=$dir/eqy.log ;;
        *.sby)
            # The sby proof makes its own mutant from the unmutated snapshot,
            # and only its PASS marker counts.
            rm -rf "$dir/sby"
            out=$(realpath "$dir")/sby
            (cd "$WORK/source" && TMPDIR=/tmp "$TIMEOUT" "$PROOF_LIMIT" sby -f -d "$out" "$proof") \
                > "$dir/sby.log" 2>&1
            status=$?
            if [ $status -eq 0 ] && [ ! -e "$dir/sby/PASS" ]; then
                status=1
            fi
            log=$dir/sby.log ;;
        esac
        seconds=$(( $(date +%s) - start ))
        if [ $status -eq 0 ]; then
            outcome="equivalent"
            reason="$proof proved in $seconds s, test ${reason:-not run}"
        elif [ $status -eq 124 ]; then
            reason="$proof timed out after $seconds s, see $log"
        else
            reason="$proof not proved, see $log"
        fi
    fi

    printf '%s\t%s\t%s\t%s\n' "$id" "$outcome" "$test" "${reason:-}" | tee "$dir/outcome"

    # Objects and long traces go once the outcome is written, because every
    # row keeps a bench build of up to 300 MB and all rows together would
    # need about 20 GB. The small logs, the verdict and the diff stay.
    if [ -s "$dir/outcome" ]; then
        find "$dir/build" -type f -size +1000k -delete 2>/dev/null
        rm -rf "$dir/rtl" "$dir/dv"
    fi
done
