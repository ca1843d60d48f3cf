#!/usr/bin/env python3
# =============================================================================
# fair_faults.py
# Planted faults on copies of fairness case logs
# =============================================================================

import contextlib
import io
import os
import re
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_case  # noqa: E402
import tnx_model as tm  # noqa: E402

ROOT     = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
CASE_DIR = os.path.join(ROOT, "dv", "tests", "cases")

BURST_START  = 100
BURST_LENGTH = 512


def case_path(name):
    return os.path.join(CASE_DIR, f"{name}.cmd")


def run_checker(name, folder):
    buffer = io.StringIO()
    with contextlib.redirect_stdout(buffer):
        status = check_case.main(["check_case.py", case_path(name), folder])
    return status, buffer.getvalue().strip().splitlines()


# =============================================================================
# Log editing
# =============================================================================
def read_lines(folder, log):
    with open(os.path.join(folder, log)) as handle:
        return handle.read().splitlines()


def write_lines(folder, log, lines):
    with open(os.path.join(folder, log), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def record_value(line):
    value = 0
    for b, beat in enumerate(line.split()[6:]):
        value |= int(beat, 16) << (128 * b)
    return value


def with_value(line, value):
    words = line.split()
    beats = [f"{(value >> (128 * b)) & ((1 << 128) - 1):032x}" for b in range(len(words) - 6)]
    return " ".join(words[:6] + beats)


def record_lines(lines, inst):
    return [n for n, line in enumerate(lines) if line.startswith("W ") and int(line.split()[1]) == inst]


def context_of(line):
    return (record_value(line) >> 96) & 7


# =============================================================================
# Faults
# =============================================================================
def share_burst(folder):
    """The heaviest context takes every one of its points in 512 up front."""
    lines = read_lines(folder, "records.log")
    numbers = record_lines(lines, 0)
    counts = {}
    for n in numbers:
        counts[context_of(lines[n])] = counts.get(context_of(lines[n]), 0) + 1
    heavy = max(counts, key=counts.get)
    segment = numbers[BURST_START:BURST_START + BURST_LENGTH]
    moved = [lines[n] for n in segment if context_of(lines[n]) == heavy]
    rest = [lines[n] for n in segment if context_of(lines[n]) != heavy]
    for n, line in zip(segment, moved + rest):
        lines[n] = line
    write_lines(folder, "records.log", lines)
    return len(moved)


def worst_position(name, folder, inst):
    status, output = run_checker(name, folder)
    for line in output:
        match = re.match(rf"deferral inst {inst} .*played as point (\d+)\)", line)
        if match:
            return int(match.group(1))
    return None


def defer_later(name, folder, inst=0):
    """The point deferred the most plays one point later, sideband words exchanged to match."""
    position = worst_position(name, folder, inst)
    if position is None:
        return 0
    lines = read_lines(folder, "records.log")
    numbers = record_lines(lines, inst)
    first, second = numbers[position], numbers[position + 1]
    if context_of(lines[first]) == context_of(lines[second]):
        return 0
    words = [f"{tm.tone_word((record_value(lines[n]) >> 32) & (tm.FCW_MOD - 1)):08x}" for n in (first, second)]
    lines[first], lines[second] = lines[second], lines[first]
    write_lines(folder, "records.log", lines)

    sideband = read_lines(folder, "sideband.log")
    exchange = {words[0]: words[1], words[1]: words[0]}
    for n, line in enumerate(sideband):
        fields = line.split()
        if int(fields[1]) == inst:
            sideband[n] = " ".join(exchange.get(f, f) if i in (3, 6) else f for i, f in enumerate(fields))
    write_lines(folder, "sideband.log", sideband)
    return 2


def flags_cleared(folder, inst=3):
    """Deferred flags of the instance cleared in the header and every channel."""
    lines = read_lines(folder, "records.log")
    changed = 0
    header = tm.PF_DEFERRED << 112
    channels = sum(1 << (128 + 64 * ch + 56 + 1) for ch in range(tm.CHANNELS))
    for n in record_lines(lines, inst):
        value = record_value(lines[n])
        if value & header:
            lines[n] = with_value(lines[n], value & ~header & ~channels)
            changed += 1
    write_lines(folder, "records.log", lines)
    return changed


def faults():
    return [
        ("share_burst", "fair_weights_a", "a heavy context served in a burst", "served",
         lambda name, folder: share_burst(folder)),
        ("defer_later", "fair_defer_equal", "the most deferred point one point later", "passed over by 4",
         lambda name, folder: defer_later(name, folder)),
        ("flags_cleared", "fair_defer_high", "deferred flags missing", "no deferred flag",
         lambda name, folder: flags_cleared(folder)),
    ]


# =============================================================================
# Main
# =============================================================================
def main(argv):
    if len(argv) != 3:
        print("FAIL usage: fair_faults.py <folder of case runs> <scratch folder>")
        return 2
    runs, scratch = argv[1], argv[2]
    failures = []
    for tag, name, description, expected, edit in faults():
        source = os.path.join(runs, name)
        status, output = run_checker(name, source) if os.path.isdir(source) else (1, ["no run"])
        if status != 0 or output[-1] != "PASS":
            failures.append(f"{tag}: clean run of {name} does not pass ({output[-1][:60]})")
            print(f"  {tag:<15} NO CLEAN RUN {name}: {output[-1][:80]}")
            continue
        folder = os.path.join(scratch, f"{name}__{tag}")
        shutil.rmtree(folder, ignore_errors=True)
        shutil.copytree(source, folder)
        changed = edit(name, folder)
        status, output = run_checker(name, folder)
        caught = changed and status != 0 and any(expected in line for line in output)
        reason = next((line.strip() for line in output if expected in line), output[-1])
        print(f"  {tag:<15} {'caught' if caught else 'MISSED'}  {description} ({changed} records): {reason[:110]}")
        if not caught:
            failures.append(f"planted fault '{tag}' was not caught by its check")
    if failures:
        print(f"FAIL {failures[0]}" + (f" (+{len(failures) - 1} more)" if len(failures) > 1 else ""))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
