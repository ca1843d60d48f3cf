#!/usr/bin/env python3
# =============================================================================
# cal_faults.py
# Planted faults on copies of calibration case logs
# =============================================================================

import contextlib
import io
import os
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_case  # noqa: E402
import tnx_calflow as cf  # noqa: E402
import tnx_model as tm  # noqa: E402

ROOT     = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
CASE_DIR = os.path.join(ROOT, "dv", "tests", "cases")


def case_path(name):
    return os.path.join(CASE_DIR, f"{name}.cmd")


def run_checker(name, folder):
    buffer = io.StringIO()
    with contextlib.redirect_stdout(buffer):
        status = check_case.main(["check_case.py", case_path(name), folder])
    lines = buffer.getvalue().strip().splitlines()
    return status, lines[-1] if lines else "no output"


# =============================================================================
# Faulty arithmetic
# =============================================================================
@contextlib.contextmanager
def patched(name, replacement):
    original = getattr(tm, name)
    setattr(tm, name, replacement(original))
    try:
        yield
    finally:
        setattr(tm, name, original)


def grid_index_zero(original):
    def position(bank, fcw):
        _, _, clamped = original(bank, fcw)
        return 0, 0, clamped
    return position


def fraction_four_bits(original):
    def position(bank, fcw):
        k, fraction, clamped = original(bank, fcw)
        return k, fraction & 0xF0, clamped
    return position


def fraction_seven_bits(original):
    def position(bank, fcw):
        k, fraction, clamped = original(bank, fcw)
        return k, fraction & 0xFE, clamped
    return position


def short_reciprocal(original):
    """Reciprocal mantissa with its low 12 bits cleared."""
    def position(bank, fcw):
        last = bank.f0 + (bank.points - 1) * bank.step
        if fcw < bank.f0:
            return 0, 0, True
        e = bank.step.bit_length()
        m = (((1 << (e + 31)) - 1) // bank.step) >> 12 << 12
        x = ((fcw - bank.f0) * m) >> (e + 23)
        k, fraction = x >> 8, x & 0xFF
        if k >= bank.points - 1:
            return bank.points - 1, 0, fcw != last
        return k, fraction, False
    return position


def terms_edited(edit):
    def wrap(original):
        def interpolate(bank, fcw):
            terms, clamped = original(bank, fcw)
            return edit(list(terms)), clamped
        return interpolate
    return wrap


def swap_match_and_tracking(terms):
    terms[1], terms[2] = terms[2], terms[1]
    return terms


def no_source_match(terms):
    terms[1] = 0j
    return terms


def neighbouring_through(terms):
    terms[4], terms[5], terms[6] = terms[5], terms[6], terms[4]
    return terms


def limit_truncated(original):
    def value(line, fcw):
        if fcw < (1 << 32):
            return line[0]
        p = fcw.bit_length() - 1
        g = 8 * (p - 32) + ((fcw >> (p - 3)) & 7)
        if g >= 127:
            return line[127]
        fraction = (fcw >> (p - 11)) & 0xFF
        return line[g] + int((line[g + 1] - line[g]) * fraction / 256)
    return value


def limit_next_segment(original):
    def value(line, fcw):
        if fcw < (1 << 32):
            return line[0]
        p = fcw.bit_length() - 1
        g = min(126, 8 * (p - 32) + ((fcw >> (p - 3)) & 7) + 1)
        fraction = (fcw >> (p - 11)) & 0xFF
        return line[g] + ((line[g + 1] - line[g]) * fraction) // 256
    return value


# =============================================================================
# Record rewriting
# =============================================================================
def read_records(folder):
    with open(os.path.join(folder, "records.log")) as handle:
        return handle.read().splitlines()


def write_records(folder, lines):
    with open(os.path.join(folder, "records.log"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def replace_record(lines, record, value):
    words = lines[record.line - 1].split()
    lines[record.line - 1] = " ".join(words[:6] + tm.record_beats(value))


def set_channel(value, ch, mag=None, phs=None, margin=None, flags=None):
    low = 128 + 64 * ch
    entry = (value >> low) & ((1 << 64) - 1)
    if mag is not None:
        entry = (entry & ~0xFFFFF) | (mag & 0xFFFFF)
    if phs is not None:
        entry = (entry & ~(0xFFFF << 20)) | ((phs & 0xFFFF) << 20)
    if margin is not None:
        entry = (entry & ~(0xFFFFF << 36)) | ((margin & 0xFFFFF) << 36)
    if flags is not None:
        entry = (entry & ~(0xFF << 56)) | ((flags & 0xFF) << 56)
    return (value & ~(((1 << 64) - 1) << low)) | (entry << low)


def clean_checker(name, folder):
    checker = check_case.Checker(case_path(name), folder)
    checker.run()
    return checker


def rewrite_values(name, folder, fault):
    """Scales every corrected channel by the ratio of the faulty to the clean prediction."""
    checker = clean_checker(name, folder)
    lines = read_records(folder)
    changed = 0
    for _, record in checker.records:
        if record.point is None or record.aborted:
            continue
        predictor = tm.PointPredictor(checker.model.plant, record.inst)
        sweep = record.point.sweep
        clean = predictor.predict(record.point, sweep.bound, sweep.limit)
        with fault():
            faulty = predictor.predict(record.point, sweep.bound, sweep.limit)
        value = record.value
        for ch in range(tm.CHANNELS):
            if not clean[ch].corrected or clean[ch].value == 0 or faulty[ch].value == 0:
                continue
            mag, phs, margin, flags = record.channels[ch]
            ratio = cf.ratio_from_record(mag, phs) * faulty[ch].value / clean[ch].value
            new_mag, new_phs = tm.magnitude_code(ratio), tm.phase_code(ratio)
            new_margin = margin
            if faulty[ch].limit is not None:
                new_margin = tm.saturate(faulty[ch].limit - new_mag, 20)
            if (new_mag, new_phs, new_margin) != (mag, phs, margin):
                value = set_channel(value, ch, new_mag, new_phs, new_margin)
                changed += 1
        replace_record(lines, record, value)
    write_records(folder, lines)
    return changed


def rewrite_margins(name, folder, fault):
    """Recomputes every margin with a faulty limit lookup."""
    checker = clean_checker(name, folder)
    lines = read_records(folder)
    changed = 0
    for _, record in checker.records:
        if record.point is None or record.aborted or record.point.sweep.limit is None:
            continue
        value = record.value
        with fault():
            limit = tm.limit_value(record.point.sweep.limit, record.fcw)
        for ch in range(tm.CHANNELS):
            mag, _, margin, flags = record.channels[ch]
            if flags & tm.CHF_NOLIMIT:
                continue
            new_margin = tm.saturate(limit - mag, 20)
            if new_margin != margin:
                value = set_channel(value, ch, margin=new_margin)
                changed += 1
        replace_record(lines, record, value)
    write_records(folder, lines)
    return changed


def edit_first(name, folder, select, change):
    checker = clean_checker(name, folder)
    lines = read_records(folder)
    for _, record in checker.records:
        if record.point is not None and select(record):
            result = change(record)
            if result is None:
                lines[record.line - 1] = None
            else:
                replace_record(lines, record, result)
            write_records(folder, [line for line in lines if line is not None])
            return 1
    return 0


def clear_clamped(record):
    value = record.value & ~(tm.PF_CLAMPED << 112)
    for ch in range(tm.CHANNELS):
        value = set_channel(value, ch, flags=record.channels[ch][3] & ~tm.CHF_CLAMPED)
    return value


def clear_uncorrected(record):
    value = record.value & ~(tm.PF_UNCORR << 112)
    for ch in range(tm.CHANNELS):
        value = set_channel(value, ch, flags=record.channels[ch][3] & ~tm.CHF_UNCORR)
    return value


def nudge(ch, codes):
    def change(record):
        return set_channel(record.value, ch, mag=record.channels[ch][0] + codes)
    return change


def worst_margin_off(name, folder):
    path = os.path.join(folder, "regs.log")
    with open(path) as handle:
        lines = handle.read().splitlines()
    for i, line in enumerate(lines):
        words = line.split()
        ctx, offset = tm.decode_context_address(int(words[3], 16))
        if offset == tm.CR_WORST_MARGIN and int(words[4], 16) != tm.MARGIN_MAX:
            words[4] = f"{(int(words[4], 16) + 1) & 0xFFFFFFFF:08x}"
            lines[i] = " ".join(words)
            break
    else:
        return 0
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 1


# =============================================================================
# Fault list
# =============================================================================
def faults():
    values = lambda fault: lambda name, folder: rewrite_values(name, folder, fault)  # noqa: E731
    margins = lambda fault: lambda name, folder: rewrite_margins(name, folder, fault)  # noqa: E731
    first = lambda select, change: lambda name, folder: edit_first(name, folder, select, change)  # noqa: E731
    return [
        ("grid_k0", "cal_grid_1024", "grid position stuck at point 0 (reciprocal underflow)",
         values(lambda: patched("grid_position", grid_index_zero))),
        ("fraction4", "cal_grid_1024", "interpolation fraction of 4 bits instead of 8",
         values(lambda: patched("grid_position", fraction_four_bits))),
        ("fraction7", "cal_grid_1024", "interpolation fraction of 7 bits",
         values(lambda: patched("grid_position", fraction_seven_bits))),
        ("reciprocal20", "cal_grid_1024", "step reciprocal mantissa of 20 bits",
         values(lambda: patched("grid_position", short_reciprocal))),
        ("clamp_flag", "cal_grid_1024", "clamped flags missing on a point beyond the grid",
         first(lambda r: bool(r.flags & tm.PF_CLAMPED), clear_clamped)),
        ("match_tracking", "cal_flow_rl", "source match and tracking exchanged",
         values(lambda: patched("interpolate_terms", terms_edited(swap_match_and_tracking)))),
        ("no_match", "cal_flow_rl", "source match left out of the correction",
         values(lambda: patched("interpolate_terms", terms_edited(no_source_match)))),
        ("rl_truth", "cal_flow_rl", "a corrected termination record 0.03 dB high",
         first(lambda r: r.standard == 0 and r.ctx == 0, nudge(1, 31))),
        ("through_pair", "cal_flow_next", "through term of the neighbouring pair",
         values(lambda: patched("interpolate_terms", terms_edited(neighbouring_through)))),
        ("limit_trunc", "cal_limits", "limit interpolation rounded toward zero",
         margins(lambda: patched("limit_value", limit_truncated))),
        ("limit_segment", "cal_limits", "limit segment one breakpoint late",
         margins(lambda: patched("limit_value", limit_next_segment))),
        ("worst_margin", "cal_limits", "WORST_MARGIN one unit high", worst_margin_off),
        ("swap_bank", "cal_swap_live", "a record of context 5 one code off the run alone",
         first(lambda r: r.ctx == 5 and r.index == 20, nudge(1, 1))),
        ("uncorrected", "cal_load_errors", "uncorrected flags missing with an invalid bank",
         first(lambda r: bool(r.flags & tm.PF_UNCORR), clear_uncorrected)),
        ("burst_drop", "sig_abort_burst", "a record of the context that was never aborted lost",
         first(lambda r: r.ctx == 6 and r.index == 5, lambda r: None)),
    ]


# =============================================================================
# Main
# =============================================================================
def main(argv):
    if len(argv) != 3:
        print("FAIL usage: cal_faults.py <folder of case runs> <scratch folder>")
        return 2
    runs, scratch = argv[1], argv[2]
    failures = []
    for tag, name, description, edit in faults():
        source = os.path.join(runs, name)
        status, verdict = run_checker(name, source) if os.path.isdir(source) else (1, "no run")
        if status != 0 or verdict != "PASS":
            failures.append(f"{tag}: clean run of {name} does not pass ({verdict[:60]})")
            print(f"  {tag:<15} NO CLEAN RUN {name}: {verdict[:80]}")
            continue
        folder = os.path.join(scratch, f"{name}__{tag}")
        shutil.rmtree(folder, ignore_errors=True)
        shutil.copytree(source, folder)
        if name == "cal_swap_live":
            alone = os.path.join(scratch, "cal_swap_alone")
            shutil.rmtree(alone, ignore_errors=True)
            shutil.copytree(os.path.join(runs, "cal_swap_alone"), alone)
        changed = edit(name, folder)
        status, verdict = run_checker(name, folder)
        caught = changed and status != 0 and verdict.startswith("FAIL")
        print(f"  {tag:<15} {'caught' if caught else 'MISSED'}  {description} ({changed} fields): {verdict[:90]}")
        if not caught:
            failures.append(f"planted fault '{tag}' was not caught")
    if failures:
        print(f"FAIL {failures[0]}" + (f" (+{len(failures) - 1} more)" if len(failures) > 1 else ""))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
