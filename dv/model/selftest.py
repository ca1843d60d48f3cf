#!/usr/bin/env python3
# =============================================================================
# selftest.py
# Checker runs on synthetic logs, clean and with planted faults
# =============================================================================

import glob
import io
import math
import os
import shutil
import sys
from contextlib import redirect_stdout

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_case  # noqa: E402
import tnx_model as tm  # noqa: E402
import tnx_synth  # noqa: E402

ROOT      = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
CASE_DIR  = os.path.join(ROOT, "dv", "tests", "cases")
BUILD_DIR = os.path.join(ROOT, os.environ.get("BUILD") or "build", "model")

# Four-instance cases without conflicting tones, which the stand-in can play
QUAD_CLEAN = ["quad_ident_alone", "quad_iso_base_steady"]

# Cycles from the start of a sweep's last point to its queued head
QUEUED_LATE = 120


def case_path(name):
    return os.path.join(CASE_DIR, f"{name}.cmd")


def run_checker(name, folder):
    buffer = io.StringIO()
    with redirect_stdout(buffer):
        status = check_case.main(["check_case.py", case_path(name), folder])
    lines = buffer.getvalue().strip().splitlines()
    return status, lines


# -----------------------------------------------------------------------------
# Record edits
# -----------------------------------------------------------------------------
def edit_records(folder, select, change):
    """Applies change(value) to the records picked by select(index, words)."""
    path = os.path.join(folder, "records.log")
    with open(path) as handle:
        lines = handle.read().splitlines()
    index = 0
    for i, line in enumerate(lines):
        words = line.split()
        if words[0] != "W":
            continue
        if select(index, words):
            value = sum(int(b, 16) << (128 * k) for k, b in enumerate(words[6:]))
            result = change(value, words)
            if result is None:
                lines[i] = None
            elif isinstance(result, str):
                lines[i] = result
            else:
                lines[i] = " ".join(words[:6] + tm.record_beats(result))
        index += 1
    with open(path, "w") as handle:
        handle.write("\n".join(line for line in lines if line is not None) + "\n")


def set_field(value, low, width, new):
    mask = ((1 << width) - 1) << low
    return (value & ~mask) | ((new & ((1 << width) - 1)) << low)


def get_field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def channel_low(ch):
    return 128 + 64 * ch


def nudge_magnitude(ch, codes):
    def change(value, words):
        low = channel_low(ch)
        return set_field(value, low, 20, tm.signed(get_field(value, low, 20), 20) + codes)
    return change


def header_ctx(words):
    return (int(words[6], 16) >> 96) & 7


def nth_of_ctx(ctx, n):
    seen = {"count": 0}

    def select(index, words):
        if header_ctx(words) != ctx:
            return False
        seen["count"] += 1
        return seen["count"] == n + 1
    return select


def first_aborted(index, words):
    return bool((int(words[6], 16) >> 112) & tm.PF_ABORTED)


# -----------------------------------------------------------------------------
# Planted faults
# -----------------------------------------------------------------------------
def plant_faults():
    faults = []

    def fault(name, base, description, edit=None, synth_options=None, check_as=None):
        faults.append((name, base, description, edit, synth_options or {}, check_as or base))

    fault("drop", "sig_rl_sweep", "a record of context 0 is missing",
          lambda f: edit_records(f, nth_of_ctx(0, 4), lambda v, w: None))
    fault("magnitude", "sig_rl_sweep", "channel 0 magnitude 0.05 dB high",
          lambda f: edit_records(f, nth_of_ctx(0, 7), nudge_magnitude(0, 51)))
    fault("phase", "sig_next_sweep", "channel 2 phase 1 degree off",
          lambda f: edit_records(f, nth_of_ctx(0, 10),
                                 lambda v, w: set_field(v, channel_low(2) + 20, 16,
                                                        get_field(v, channel_low(2) + 20, 16) + 182)))
    fault("sequence", "sig_rl_sweep", "a sequence number repeats",
          lambda f: edit_records(f, nth_of_ctx(1, 3), lambda v, w: set_field(v, 0, 32, 1)))
    fault("address", "sig_rl_sweep", "a record one slot off in its ring",
          lambda f: edit_records(f, nth_of_ctx(2, 0),
                                 lambda v, w: " ".join(w[:3] + [f"{int(w[3], 16) + 64:x}"] + w[4:])))
    fault("overrange", "sig_rl_sweep", "overrange flag without overrange",
          lambda f: edit_records(f, nth_of_ctx(0, 2), lambda v, w: v | (tm.CHF_OVR << (channel_low(1) + 56))))
    fault("last", "sig_rl_sweep", "last flag on a middle point",
          lambda f: edit_records(f, nth_of_ctx(0, 5), lambda v, w: v | (tm.PF_LAST << 112)))
    fault("frequency", "sig_next_sweep", "descending sweep one tuning-word LSB off",
          lambda f: edit_records(f, nth_of_ctx(3, 6), lambda v, w: v + (1 << 32)))
    fault("margin", "sig_random_mix2", "a limit margin one unit off",
          lambda f: edit_records(f, lambda i, w: any(
              not (int(w[6 + (1 + ch // 2)], 16) >> (64 * (ch % 2) + 56)) & tm.CHF_NOLIMIT
              for ch in range(5)), add_margin))
    fault("aborted_value", "sig_abort_dwell", "aborted record with a nonzero magnitude",
          lambda f: edit_records(f, first_aborted, nudge_magnitude(0, 5)))
    fault("cut_last", "sig_abort_dwell", "last flag of a cut point inverted",
          lambda f: edit_records(f, first_aborted, lambda v, w: v ^ (tm.PF_LAST << 112)))
    fault("header", "sig_rl_sweep", "reserved bit 3 of the context byte set",
          lambda f: edit_records(f, nth_of_ctx(1, 2), lambda v, w: v | (1 << 99)))
    fault("never_cut", "sig_abort_dwell", "abort never cuts the running point",
          synth_options={"cut_rule": lambda response, last_dwell: False})
    fault("late_cut", "sig_dr4_aborts", "abort cuts points whose dwell had finished",
          synth_options={"cut_rule": lambda response, last_dwell: response < last_dwell + 40})
    fault("late_start", "sig_odd_lengths", "every next point starts five cycles late",
          synth_options={"start_delay": 5})
    fault("queued_late", "ctl_gap_prepared_r16", "first points of prepared queued sweeps 120 cycles late",
          synth_options={"queued_first_delay": QUEUED_LATE})
    fault("gap", "sig_dr1_aborts", "a completed record of context 3 lost",
          lambda f: edit_records(f, nth_of_ctx(3, 2), lambda v, w: None))
    fault("dac_phase", "sig_odd_lengths", "DAC start phase 16/65536 turn off",
          synth_options={"dac_error": lambda p, n: tm.DAC_AMPLITUDE * (
              np_cos_shift(p, n, 16) - np_cos_shift(p, n, 0))})
    fault("demod", "sig_demod_70dbfs", "ratio channel 0.03 dB off the NumPy demodulation",
          lambda f: edit_records(f, lambda i, w: i == 3, nudge_magnitude(1, 31)))
    fault("ovr_missing", "sig_ovr_settle_dwell", "overrange in the dwell not flagged",
          lambda f: edit_records(f, lambda i, w: i == 1,
                                 lambda v, w: v & ~(tm.CHF_OVR << (channel_low(1) + 56))))
    fault("identity", "sig_ident_mix", "one record of context 3 differs from the run alone",
          lambda f: edit_records(f, nth_of_ctx(3, 5), lambda v, w: v ^ (1 << channel_low(0))))
    fault("plant", "sig_lat_edges", "every sweep played through the last fir paths",
          synth_options={"fixed_plant": True})
    fault("counter", "sig_rl_sweep", "POINTS_DONE one high",
          lambda f: edit_regs(f, 0x1040, 1))
    fault("irq_lost", "sig_random_mix1", "IRQ_STATUS read without the done bit of context 5",
          lambda f: edit_regs(f, tm.REG_IRQ_STATUS, -0x20))
    fault("irq_spurious", "sig_random_mix2", "IRQ_STATUS read with a done bit no sweep end set",
          lambda f: edit_regs(f, tm.REG_IRQ_STATUS, 0x01))
    fault("unparsed", "sig_rl_sweep", "records.log holds an unparsed line",
          lambda f: append_line(f, "records.log", "W 0 12 zz"))
    fault("missing", "sig_rl_sweep", "records.log missing",
          lambda f: os.remove(os.path.join(f, "records.log")))

    # Four instances
    fault("overlap", "quad_dr8_continuous", "conflicting tones of two instances played together",
          synth_options={"cut_rule": None})
    fault("isolation", "quad_iso_base_steady", "-60 dB channel 0.06 dB off the run without the neighbour",
          lambda f: edit_records(f, nth_of_ctx(0, 2), nudge_magnitude(2, 61)), check_as="quad_iso_steady")
    fault("deferrals", "quad_ident_alone", "DEFERRALS above three per deferred point",
          lambda f: edit_regs(f, 0x1344, 5))
    return faults


def add_margin(value, words):
    for ch in range(tm.CHANNELS):
        low = channel_low(ch)
        if not get_field(value, low + 56, 8) & tm.CHF_NOLIMIT:
            return set_field(value, low + 36, 20, tm.signed(get_field(value, low + 36, 20), 20) + 1)
    return value


def np_cos_shift(point, n, steps):
    import numpy as np
    gain = tm.ramp_profile(n, point.settle, point.dwell, point.ramp)
    return gain * np.cos(tm.phase_radians(point.phase, point.fcw, n) + 2 * math.pi * steps / 65536)


def edit_regs(folder, addr, delta):
    path = os.path.join(folder, "regs.log")
    with open(path) as handle:
        lines = handle.read().splitlines()
    for i, line in enumerate(lines):
        words = line.split()
        if int(words[3], 16) == addr:
            words[4] = f"{int(words[4], 16) + delta:08x}"
            lines[i] = " ".join(words)
            break
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def append_line(folder, name, text):
    with open(os.path.join(folder, name), "a") as handle:
        handle.write(text + "\n")


# -----------------------------------------------------------------------------
# Model and checker pieces on hand-made inputs
# -----------------------------------------------------------------------------
def settings_at_play():
    """RAMP and LATENCY written after a submit with the enable low apply to
    the points of that sweep, which play after the write."""
    name = "ctl_ramp_queued"
    if not os.path.exists(case_path(name)):
        return f"{name}.cmd not found"
    model = tm.CaseModel(case_path(name))
    wanted = {0: (256, 64), 1: (32, 64)}
    for ctx, (ramp, latency) in wanted.items():
        points = [p for e in model.epochs for state in e.instances
                  for g in state.contexts[ctx].groups for p in g.points]
        if not points:
            return f"no points of ctx {ctx}"
        for point in points:
            if (point.ramp, point.latency) != (ramp, latency) or point.earliest != point.latest:
                return (f"ctx {ctx} point {point.index} plays with R {point.ramp} LAT {point.latency} "
                        f"(versions {point.earliest} to {point.latest}), expected R {ramp} LAT {latency}")
    return None


def cut_before_twin():
    """A cut point is placed at its own start, not at a later identical point."""
    import numpy as np
    settle, dwell, ramp = 64, 256, 16
    sweep = tm.Sweep(0, None, ramp, 0, None, [], None, 0)
    point = tm.Point(0, 0, tm.hz_to_fcw(100e6), 0x1234, settle, dwell, ramp, 0, 0, 0, 1, False, sweep)
    trace = check_case.DenseTrace(0, 1999, 4)
    trace.present[:] = True
    trace.samples = np.zeros(4 * trace.cycles)
    cut_at, twin_at = 100, 600
    trace.samples[4 * cut_at:4 * cut_at + 40] = np.round(tm.ideal_dac(point, np.arange(40)))
    total = settle + dwell + ramp
    trace.samples[4 * twin_at:4 * twin_at + total] = np.round(tm.ideal_dac(point, np.arange(total)))
    record = check_case.Record(0, 1900, 0, 4, True, [], 1)
    record.flags = tm.PF_ABORTED
    record.point = point
    checker = check_case.Checker.__new__(check_case.Checker)
    found = checker.locate(trace, record, 0)
    if found != cut_at:
        return f"cut point placed at cycle {found}, expected {cut_at}"
    return None


def cut_at_first_samples():
    """A point cut within its first samples is placed where the DAC shows
    them, not in the silence before it, which is longer than one search
    chunk (soak seed 31)."""
    import numpy as np
    sweep = tm.Sweep(0, None, 256, 0, None, [], None, 0)
    point = tm.Point(0, 0, 0x39F87D9D09AD, 39466, 2066, 8437, 256, 0, 0, 0, 1, False, sweep)
    trace = check_case.DenseTrace(0, 2999, 4)
    trace.present[:] = True
    trace.samples = np.zeros(4 * trace.cycles)
    cut_at = 1500
    shown = [0, 1, 2, -1, -3, 0, 3, 1, -4, -2, 3, 3, -1, -3, 1, 4, 1, -4, -2, 3, 3, -2, -3, 2]
    trace.samples[4 * cut_at:4 * cut_at + len(shown)] = shown
    record = check_case.Record(0, 2900, 0, 4, True, [], 1)
    record.flags = tm.PF_ABORTED
    record.point = point
    checker = check_case.Checker.__new__(check_case.Checker)
    found = checker.locate(trace, record, 0)
    if found != cut_at:
        return f"cut point placed at cycle {found}, expected {cut_at}"
    return None


def unprepared_head_late():
    """A queued head that was not next for J cycles may take part up to
    1,071 cycles after its start, so a late first point passes."""
    name = "ctl_gap_queued_r16"
    if not os.path.exists(case_path(name)):
        return f"{name}.cmd not found"
    folder = os.path.join(BUILD_DIR, f"{name}__late_head")
    shutil.rmtree(folder, ignore_errors=True)
    tnx_synth.synthesize(case_path(name), folder, queued_first_delay=QUEUED_LATE)
    status, lines = run_checker(name, folder)
    verdict = lines[-1] if lines else "no output"
    if status != 0 or verdict != "PASS":
        return f"late first points of unprepared queued sweeps fail: {verdict[:80]}"
    return None


def unit_checks():
    failures = []
    for name, test in (("settings at play", settings_at_play), ("cut point before its twin", cut_before_twin),
                       ("cut at its first samples", cut_at_first_samples),
                       ("unprepared queued head late", unprepared_head_late)):
        error = test()
        print(f"  {name:<28} {'PASS' if error is None else 'FAIL ' + error}")
        if error is not None:
            failures.append(f"{name}: {error}")
    return failures


# =============================================================================
# Main
# =============================================================================
def main():
    os.makedirs(BUILD_DIR, exist_ok=True)
    failures = []
    print("model and checker pieces")
    failures += unit_checks()
    names = sorted(os.path.basename(p)[:-4] for p in glob.glob(os.path.join(CASE_DIR, "sig_*.cmd")))
    if not names:
        print("FAIL no sig_ cases found")
        return 1
    names.sort(key=lambda n: n == "sig_ident_mix")
    names += [name for name in QUAD_CLEAN if os.path.exists(case_path(name))]

    print("clean synthetic runs")
    for name in names:
        folder = os.path.join(BUILD_DIR, name)
        try:
            tnx_synth.synthesize(case_path(name), folder)
        except (RuntimeError, ValueError) as error:
            failures.append(f"{name}: synthesis failed: {error}")
            print(f"  {name:<28} synthesis failed: {error}")
            continue
        status, lines = run_checker(name, folder)
        verdict = lines[-1] if lines else "no output"
        print(f"  {name:<28} {verdict[:100]}")
        if status != 0 or verdict != "PASS":
            failures.append(f"{name}: clean run did not pass: {verdict}")

    print("planted faults")
    for tag, base, description, edit, options, check_as in plant_faults():
        folder = os.path.join(BUILD_DIR, f"{base}__{tag}")
        shutil.rmtree(folder, ignore_errors=True)
        if options:
            tnx_synth.synthesize(case_path(base), folder, **options)
        else:
            shutil.copytree(os.path.join(BUILD_DIR, base), folder)
        if edit:
            edit(folder)
        status, lines = run_checker(check_as, folder)
        verdict = lines[-1] if lines else "no output"
        caught = status != 0 and verdict.startswith("FAIL")
        print(f"  {tag:<14} {'caught' if caught else 'MISSED'}  {description}: {verdict[:90]}")
        if not caught:
            failures.append(f"planted fault '{tag}' ({description}) was not caught")

    if failures:
        print(f"FAIL {failures[0]}" + (f" (+{len(failures) - 1} more)" if len(failures) > 1 else ""))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
