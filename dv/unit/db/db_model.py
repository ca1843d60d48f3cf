#!/usr/bin/env python3
# ============================================================================
# db_model.py
# Stimulus and double-precision reference for tnx_db
# ============================================================================
"""gen writes the stimulus of tb_db; check compares the bench output with a
double-precision model of magnitude and phase and an exact model of the
limit interpolation, margin and flags."""

import argparse
import math
import sys

import numpy as np

CHN = 5
LINES = 16
BREAKPOINTS = 128
MANT_MAX = (1 << 23) - 1
MANT_MIN = -(1 << 23)
MAG_MIN = -(1 << 19)
MAG_MAX = (1 << 19) - 1
MARGIN_MAX = MAG_MAX

CHF_OVR, CHF_DEFERRED, CHF_ABORTED, CHF_NOLIMIT, CHF_CLAMPED, CHF_UNCORR, CHF_ZERO = range(7)
PF_DEFERRED, PF_ABORTED, PF_LAST, PF_CLAMPED, PF_UNCORR = range(5)

# Accuracy budget of the CORDIC and log conversion
MAG_BUDGET_DB = 0.004
PHASE_BUDGET_DEG = 0.02
# Ratios this close to the 20-bit limit are not scored for accuracy
SAT_GUARD = 0.01
# Points at one per this many cycles or faster
RATE_CYCLES = 32


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def random_value(rng, kind):
    """One block floating point pair (re, im, exp) of a given kind."""
    if kind == "zero":
        return 0, 0, 0
    if kind == "full":
        angle = rng.uniform(-math.pi, math.pi)
        radius = rng.uniform(0.5, 1.0) * MANT_MAX
        re = int(round(radius * math.cos(angle)))
        im = int(round(radius * math.sin(angle)))
        return clamp24(re), clamp24(im), int(rng.integers(-40, 41))
    if kind == "small":
        bits = int(rng.integers(1, 23))
        re = int(rng.integers(-(1 << bits), 1 << bits))
        im = int(rng.integers(-(1 << bits), 1 << bits))
        if re == 0 and im == 0:
            re = 1
        return re, im, int(rng.integers(-60, 61))
    if kind == "edge":
        choices = [MANT_MIN, MANT_MAX, -MANT_MAX, 1, -1, 0, 1 << 22, -(1 << 22), (1 << 22) - 1]
        re = int(rng.choice(choices))
        im = int(rng.choice(choices))
        if re == 0 and im == 0:
            im = MANT_MIN
        return re, im, int(rng.choice([-128, -127, -1, 0, 1, 126, 127]))
    if kind == "axis":
        value = int(rng.integers(1, MANT_MAX + 1)) * int(rng.choice([1, -1]))
        if rng.integers(0, 2):
            return value, 0, int(rng.integers(-10, 11))
        return 0, value, int(rng.integers(-10, 11))
    if kind == "branch":
        # Near the negative real axis, where the phase wraps
        re = -int(rng.integers(1 << 22, MANT_MAX + 1))
        im = int(rng.integers(-4, 5))
        return re, im, int(rng.integers(-10, 11))
    raise ValueError(kind)


def clamp24(value):
    return max(MANT_MIN, min(MANT_MAX, value))


def write_stimulus(path, seed, points):
    rng = np.random.default_rng(seed)
    memory = rng.integers(-(1 << 19), 1 << 19, size=LINES * BREAKPOINTS)
    # Line 3 is smooth, line 5 is flat, line 9 spans the full range
    memory[3 * BREAKPOINTS:4 * BREAKPOINTS] = np.linspace(-60 * 1024, 20 * 1024, BREAKPOINTS).astype(int)
    memory[5 * BREAKPOINTS:6 * BREAKPOINTS] = -30 * 1024
    memory[9 * BREAKPOINTS:10 * BREAKPOINTS:2] = MAG_MAX
    memory[9 * BREAKPOINTS + 1:10 * BREAKPOINTS:2] = MAG_MIN
    lines = []
    for index, value in enumerate(memory):
        lines.append(f"M {index} {int(value) & 0xFFFFFFFF:08x}")

    # Loads: one with a read error first, then every line
    lines.append("L 7 11")
    for line in range(LINES):
        lines.append(f"L {line} -1")

    kinds = ["full", "full", "full", "small", "edge", "axis", "branch"]
    tag = 0
    for phase in range(3):
        count = points if phase != 1 else points // 4
        for n in range(count):
            if phase == 2 and n == count // 2:
                lines.append("R")
            gap = 0 if phase == 1 else int(rng.choice([0, 0, 1, 5, 40]))
            lines.append(point_line(rng, tag, gap, kinds))
            tag += 1
        if phase == 0:
            lines.append("B")
        if phase == 1:
            lines.append("E")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def point_line(rng, tag, gap, kinds):
    ctx = int(rng.integers(0, 8))
    style = int(rng.integers(0, 10))
    if style == 0:
        fcw = int(rng.integers(0, 1 << 32))
    elif style == 1:
        octave = int(rng.integers(0, 16))
        fcw = (8 + int(rng.integers(0, 8))) << (29 + octave)
    else:
        fcw = int(rng.integers(1 << 32, 1 << 48))
    lim_en = int(rng.integers(0, 4) != 0)
    line = int(rng.integers(0, LINES))
    deferred = int(rng.integers(0, 4) == 0)
    last = int(rng.integers(0, 8) == 0)
    aborted = int(rng.integers(0, 16) == 0)
    limit_ch = int(rng.integers(0, 32))
    chflags = []
    for _ in range(CHN):
        flags = (deferred << CHF_DEFERRED) | (aborted << CHF_ABORTED)
        flags |= int(rng.integers(0, 2)) << CHF_OVR
        flags |= int(rng.integers(0, 2)) << CHF_CLAMPED
        flags |= int(rng.integers(0, 2)) << CHF_UNCORR
        chflags.append(flags)
    pflags = (deferred << PF_DEFERRED) | (aborted << PF_ABORTED) | (last << PF_LAST)
    pflags |= int(rng.integers(0, 2)) << PF_CLAMPED
    pflags |= int(rng.integers(0, 2)) << PF_UNCORR
    values = []
    for _ in range(2 * CHN):
        kind = kinds[int(rng.integers(0, len(kinds)))]
        if rng.integers(0, 40) == 0:
            kind = "zero"
        values.append(random_value(rng, kind))
    fields = [tag, gap, ctx, f"{fcw:012x}", lim_en, line, deferred, last, aborted, limit_ch]
    fields += chflags + [pflags]
    for re, im, exp in values:
        fields += [re & 0xFFFFFF, im & 0xFFFFFF, exp & 0xFF]
    return "P " + " ".join(f"{f:x}" if isinstance(f, int) else f for f in fields)


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def limit_model(memory, fcw, line):
    base = line * BREAKPOINTS
    if fcw < (1 << 32):
        return memory[base]
    lead = fcw.bit_length() - 1
    g = (lead - 32) * 8 + ((fcw >> (lead - 3)) & 7)
    frac = (fcw >> (lead - 11)) & 0xFF
    if g == BREAKPOINTS - 1:
        return memory[base + g]
    low = memory[base + g]
    high = memory[base + g + 1]
    return low + ((high - low) * frac >> 8)


def saturate(value, low, high):
    return max(low, min(high, value))


def read_stimulus(path):
    memory = [0] * (LINES * BREAKPOINTS)
    points = {}
    loads = []
    for raw in open(path, encoding="ascii"):
        parts = raw.split()
        if not parts:
            continue
        if parts[0] == "M":
            memory[int(parts[1])] = signed(int(parts[2], 16), 20)
        elif parts[0] == "L":
            loads.append((int(parts[1]), int(parts[2])))
        elif parts[0] == "P":
            f = [int(x, 16) for x in parts[1:]]
            tag = f[0]
            point = {
                "ctx": f[2], "fcw": f[3], "lim_en": f[4], "line": f[5], "deferred": f[6],
                "last": f[7], "aborted": f[8], "limit_ch": f[9], "chflags": f[10:15], "pflags": f[15],
            }
            raw_values = f[16:]
            point["values"] = [
                (signed(raw_values[3 * k], 24), signed(raw_values[3 * k + 1], 24), signed(raw_values[3 * k + 2], 8))
                for k in range(2 * CHN)
            ]
            points[tag] = point
    return memory, points, loads


def expected_channel(point, ch, memory):
    num = point["values"][2 * ch]
    den = point["values"][2 * ch + 1]
    limited = bool(point["limit_ch"] >> ch & 1) and point["lim_en"] and not point["aborted"]
    zero = (num[0] == 0 and num[1] == 0) or (den[0] == 0 and den[1] == 0)
    exact = None
    angle = None
    if point["aborted"]:
        flags = (1 << CHF_ABORTED) | (1 << CHF_NOLIMIT) | (point["chflags"][ch] & (1 << CHF_DEFERRED))
        return {"flags": flags, "mag": 0, "phase": 0, "limited": False, "abort": True}
    flags = point["chflags"][ch] & ~((1 << CHF_NOLIMIT) | (1 << CHF_ZERO))
    if not limited:
        flags |= 1 << CHF_NOLIMIT
    if zero:
        flags |= 1 << CHF_ZERO
    else:
        num_c = complex(num[0], num[1]) * 2.0 ** num[2]
        den_c = complex(den[0], den[1]) * 2.0 ** den[2]
        exact = 20 * (math.log10(abs(num_c)) - math.log10(abs(den_c)))
        angle = (math.atan2(num_c.imag, num_c.real) - math.atan2(den_c.imag, den_c.real)) / (2 * math.pi)
    limit = limit_model(memory, point["fcw"], point["line"])
    return {"flags": flags, "exact_db": exact, "turn": angle, "zero": zero, "limited": limited,
            "limit": limit, "abort": False}


def check(stim, out, result):
    memory, points, loads = read_stimulus(stim)
    errors = []
    outputs = []
    margins = []
    load_results = []
    rate = None
    resets = []
    done = False
    for raw in open(out, encoding="ascii"):
        parts = raw.split()
        if not parts:
            continue
        if parts[0] == "O":
            outputs.append([int(x, 16) for x in parts[1:]])
        elif parts[0] == "G":
            margins.append((int(parts[1], 16), signed(int(parts[2], 16), 20)))
        elif parts[0] == "D":
            load_results.append((int(parts[1]), int(parts[2]), int(parts[3])))
        elif parts[0] == "T":
            rate = float(parts[1])
        elif parts[0] == "R":
            resets.append((len(outputs), int(parts[1], 16)))
        elif parts[0] == "END":
            done = True
        else:
            errors.append(f"unparsed line: {raw.strip()}")
    if not done:
        errors.append("bench output has no END line")

    # Loads
    if len(load_results) != len(loads):
        errors.append(f"{len(load_results)} load results for {len(loads)} loads")
    for (line, err_beat), got in zip(loads, load_results):
        want = (line, 0 if err_beat >= 0 else 1, 1 if err_beat >= 0 else 0)
        if got != want:
            errors.append(f"load of line {line}: got done/err {got[1:]}, expected {want[1:]}")

    # Outputs in order, each once, nothing lost except across a reset
    worst_mag = 0.0
    worst_phase = 0.0
    scored = 0
    expected_margins = []
    last_tag = -1
    seen = set()
    reset_tags = [tag for _, tag in resets]
    for record in outputs:
        tag = record[0]
        if tag in seen:
            errors.append(f"point {tag} output twice")
        seen.add(tag)
        if tag <= last_tag:
            errors.append(f"point {tag} out of order after {last_tag}")
        last_tag = tag
        point = points.get(tag)
        if point is None:
            errors.append(f"output for unknown point {tag}")
            continue
        pflags = record[1]
        want_pflags = point["pflags"]
        if point["aborted"]:
            want_pflags &= (1 << PF_DEFERRED) | (1 << PF_ABORTED) | (1 << PF_LAST)
        if pflags != want_pflags:
            errors.append(f"point {tag}: pflags {pflags:x}, expected {want_pflags:x}")
        if record[2] != point["ctx"] or record[3] != point["fcw"]:
            errors.append(f"point {tag}: bundle changed")
        best = None
        for ch in range(CHN):
            mag, phase, margin, flags = record[4 + 4 * ch: 8 + 4 * ch]
            mag = signed(mag, 20)
            margin = signed(margin, 20)
            want = expected_channel(point, ch, memory)
            where = f"point {tag} ch {ch}"
            if flags != want["flags"]:
                errors.append(f"{where}: flags {flags:02x}, expected {want['flags']:02x}")
            if want["abort"]:
                if mag or phase or margin:
                    errors.append(f"{where}: aborted channel not zero")
                continue
            if want["zero"]:
                if mag != MAG_MIN or phase != 0:
                    errors.append(f"{where}: zero channel gives {mag} {phase}")
            else:
                exact = want["exact_db"]
                target = exact * 1024
                if target > MAG_MAX + 1024 * SAT_GUARD:
                    if mag != MAG_MAX:
                        errors.append(f"{where}: {mag} not saturated high ({exact:.3f} dB)")
                elif target < MAG_MIN - 1024 * SAT_GUARD:
                    if mag != MAG_MIN:
                        errors.append(f"{where}: {mag} not saturated low ({exact:.3f} dB)")
                elif MAG_MIN + 1024 * SAT_GUARD < target < MAG_MAX - 1024 * SAT_GUARD:
                    mag_err = abs(mag / 1024 - exact)
                    turn_err = (phase / 65536 - want["turn"] + 0.5) % 1.0 - 0.5
                    phase_err = abs(turn_err) * 360
                    worst_mag = max(worst_mag, mag_err)
                    worst_phase = max(worst_phase, phase_err)
                    scored += 1
                    if mag_err > MAG_BUDGET_DB or phase_err > PHASE_BUDGET_DEG:
                        errors.append(f"{where}: error {mag_err:.5f} dB {phase_err:.5f} deg")
            if want["limited"]:
                want_margin = saturate(want["limit"] - mag, MAG_MIN, MARGIN_MAX)
                if margin != want_margin:
                    errors.append(f"{where}: margin {margin}, expected {want_margin}")
                best = want_margin if best is None else min(best, want_margin)
            elif margin != 0:
                errors.append(f"{where}: margin {margin} on an unlimited channel")
        if best is not None:
            expected_margins.append((point["ctx"], best))

    if expected_margins != margins:
        errors.append(f"margin reports differ: {len(margins)} seen, {len(expected_margins)} expected")
        for got, want in zip(margins, expected_margins):
            if got != want:
                errors.append(f"first margin report {got}, expected {want}")
                break

    # Every accepted point after the last reset reaches the output
    accepted_after = [tag for tag in points if not reset_tags or tag >= max(reset_tags)]
    missing = [tag for tag in accepted_after if tag not in seen]
    if missing:
        errors.append(f"{len(missing)} points after the reset never left, first {missing[0]}")
    lost = sum(1 for tag in points if tag not in seen)

    if rate is None:
        errors.append("no throughput figure")
    elif rate > RATE_CYCLES:
        errors.append(f"throughput one point per {rate:.1f} cycles, target {RATE_CYCLES}")
    if scored < 1000:
        errors.append(f"only {scored} channels scored")

    status = "FAIL" if errors else "PASS"
    lines = [
        status,
        f"channels scored: {scored}",
        f"worst magnitude error: {worst_mag:.5f} dB (budget {MAG_BUDGET_DB} dB)",
        f"worst phase error: {worst_phase:.5f} degree (budget {PHASE_BUDGET_DEG} degree)",
        f"throughput: one point per {rate if rate is not None else float('nan'):.1f} cycles (target {RATE_CYCLES})",
        f"points: {len(points)} sent, {len(outputs)} out, {lost} dropped by the mid-traffic reset",
        f"margin reports: {len(margins)}",
        f"line loads: {len(load_results)}",
    ]
    lines += errors[:40]
    with open(result, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines[:8]))
    return 0 if status == "PASS" else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--points", type=int, default=1200)
    gen.add_argument("--out", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--stim", required=True)
    chk.add_argument("--out", required=True)
    chk.add_argument("--result", required=True)
    args = parser.parse_args()
    if args.command == "gen":
        write_stimulus(args.out, args.seed, args.points)
        return 0
    return check(args.stim, args.out, args.result)


if __name__ == "__main__":
    sys.exit(main())
