#!/usr/bin/env python3
# ============================================================================
# gen_window_rom.py
# Writes the half Kaiser window table tnx_window_rom.v
# ============================================================================
"""Segment i of the rising half covers x from i / 512 to (i + 1) / 512.

With K[i] = round(S * W(i / 512)) and S = 2 * (2^22 - 1), entry i holds the
base K[i] + 1, the slope K[i+1] - K[i] and the curve, twice the amount by
which the chord midpoint (K[i] + K[i+1]) / 2 exceeds S * W((i + 0.5) / 512),
rounded. tnx_demod_lane folds the window phase, splits it into segment i and
a 16-bit fraction t and forms

  base + round(slope * t / 2^16) - round(curve * arch / 2^9)

where u is the top 10 bits of t and arch = floor(u (1023 - u) / 2^10), about
2^8 x 4t(1 - t). The sum drops its last bit, so the window value is 22 bits
with 1.0 = 2^22 - 1.

W is the Kaiser window with beta 16 on [0, 1]. With --check the committed
table is compared with a fresh one, the interpolation is evaluated at every
segment and fraction, and the leakage of the window samples as the lane forms
them is measured for every dwell up to SCAN_LAST and a fixed set above it.
"""

import argparse
import math
import pathlib
import sys
from dataclasses import dataclass, replace

import numpy as np

BETA = 16.0
PHASE_W = 32
FRACTION_W = 16


@dataclass(frozen=True)
class Design:
    addr_w: int = 8
    value_w: int = 22
    guard_w: int = 1
    arch_in_w: int = 10
    arch_w: int = 8
    curve_frac: int = 1
    quadratic: bool = True


BUILT = Design()
BASE_W = 23
SLOPE_W = 17
CURVE_W = 10
DATA_W = CURVE_W + SLOPE_W + BASE_W

LEAKAGE_BINS = 8
IDEAL_NEAR_BINS = 6
LEAKAGE_LIMIT_DB = -130.0
DWELL_MIN = 256
DWELL_MAX = 1 << 20
SCAN_LAST = 8192
SCAN_PER_BIN = 4
FINE_PER_BIN = 32
REFINED = 24
SAMPLE_SEED = 1
SAMPLE_COUNT = 32
ROUNDING_SIGMAS = 6.0
ERROR_POINTS = 1 << 21
ERROR_PER_BIN = 8
PRECISION_LAST = 2048
LO_AMP = (1 << 17) - 1
LO_CYCLES = (0.1, 0.1234567, 0.2500001, 0.3333)


# ============================================================================
# Table and datapath
# ============================================================================
def kaiser(x):
    """W(x) = I0(beta * sqrt(1 - (2x - 1)^2)) / I0(beta) on [0, 1]."""
    t = np.clip(1.0 - (2.0 * np.asarray(x, dtype=float) - 1.0) ** 2, 0.0, None)
    return np.i0(BETA * np.sqrt(t)) / np.i0(BETA)


def value_one(design):
    return (1 << design.value_w) - 1


def table(design=BUILT):
    """Base, slope and curve of every segment, as integers."""
    depth = 1 << design.addr_w
    scale = value_one(design) << design.guard_w
    knots = np.floor(scale * kaiser(np.arange(depth + 1) / (2.0 * depth)) + 0.5).astype(np.int64)
    middle = scale * kaiser((np.arange(depth) + 0.5) / (2.0 * depth))
    bias = (1 << design.guard_w) >> 1
    base = knots[:-1] + bias
    slope = np.diff(knots)
    if design.quadratic:
        chord = knots[:-1] + slope / 2.0
        curve = np.floor((chord - middle) * (1 << design.curve_frac) + 0.5).astype(np.int64)
    else:
        curve = np.zeros(depth, dtype=np.int64)
    return base, slope, curve


def interpolate(tables, index, fraction, design=BUILT):
    """Window value of segment index at fraction, exactly as the lane forms it."""
    base, slope, curve = tables
    step = (slope[index] * fraction + (1 << (FRACTION_W - 1))) >> FRACTION_W
    top = fraction >> (FRACTION_W - design.arch_in_w)
    arch = (top * ((1 << design.arch_in_w) - 1 - top)) >> (2 * design.arch_in_w - 2 - design.arch_w)
    bend_shift = design.arch_w + design.curve_frac
    bend = (curve[index] * arch + (1 << (bend_shift - 1))) >> bend_shift
    return (base[index] + step - bend) >> design.guard_w


def positions(dwell, design=BUILT):
    """Segment and fraction of every dwell sample from the folded window phase."""
    increment = (1 << PHASE_W) // dwell
    k = np.arange(dwell, dtype=np.int64)
    phase = ((increment >> 1) + k * increment) & ((1 << PHASE_W) - 1)
    low = (1 << (PHASE_W - 1)) - 1
    folded = np.where((phase >> (PHASE_W - 1)) == 1, ~phase & low, phase)
    index = folded >> (PHASE_W - 1 - design.addr_w)
    fraction = (folded >> (PHASE_W - 1 - design.addr_w - FRACTION_W)) & ((1 << FRACTION_W) - 1)
    return index, fraction


def window(dwell, tables, design=BUILT):
    index, fraction = positions(dwell, design)
    return interpolate(tables, index, fraction, design)


# ============================================================================
# Measurements
# ============================================================================
def leakage_db(samples, per_bin=SCAN_PER_BIN):
    """Largest response at LEAKAGE_BINS bins and beyond, relative to the peak."""
    dwell = len(samples)
    spectrum = np.abs(np.fft.rfft(np.asarray(samples, dtype=float), per_bin * dwell))
    first = int(math.ceil(LEAKAGE_BINS * per_bin))
    return 20.0 * math.log10(spectrum[first:].max() / spectrum[0])


def scan(dwells, tables, design=BUILT):
    """Leakage of every dwell, with the worst REFINED ones measured again finer."""
    found = {dwell: leakage_db(window(dwell, tables, design)) for dwell in dwells}
    for dwell in sorted(found, key=found.get, reverse=True)[:REFINED]:
        found[dwell] = max(found[dwell], leakage_db(window(dwell, tables, design), FINE_PER_BIN))
    return found


def sampled_dwells():
    """Dwells above SCAN_LAST: powers of two and their neighbours, and a seeded draw."""
    chosen = set()
    power = SCAN_LAST * 2
    while power <= DWELL_MAX:
        for dwell in (power - 1, power, power + 1, 3 * power // 4, 3 * power // 4 + 1):
            if SCAN_LAST < dwell <= DWELL_MAX:
                chosen.add(dwell)
        power *= 2
    generator = np.random.default_rng(SAMPLE_SEED)
    for value in generator.uniform(math.log(SCAN_LAST + 1), math.log(DWELL_MAX), SAMPLE_COUNT):
        chosen.add(int(math.exp(value)))
    return sorted(chosen)


def interpolation_error(tables, design=BUILT):
    """Value range and errors against W over every segment and fraction.

    Returns the lowest and highest value, the largest error of the values,
    the root mean square of that error, and the largest error of the same
    quadratic evaluated without any rounding. Positions are those of the
    fraction itself, so the seven phase bits below it are left to the bound.
    """
    depth = 1 << design.addr_w
    one = value_one(design)
    fraction = np.arange(1 << FRACTION_W, dtype=np.int64)
    t = fraction / float(1 << FRACTION_W)
    lowest, highest, worst, power, smooth = None, None, 0.0, 0.0, 0.0
    for index in range(depth):
        values = interpolate(tables, np.full_like(fraction, index), fraction, design)
        ends = kaiser(np.array([index, index + 0.5, index + 1]) / (2.0 * depth))
        exact = kaiser((index + t) / (2.0 * depth))
        chord = ends[0] + (ends[2] - ends[0]) * t
        quadratic = chord - 4.0 * ((ends[0] + ends[2]) / 2.0 - ends[1]) * t * (1.0 - t)
        error = values - one * exact
        lowest = int(values.min()) if lowest is None else min(lowest, int(values.min()))
        highest = int(values.max()) if highest is None else max(highest, int(values.max()))
        worst = max(worst, float(np.abs(error).max()))
        power += float(np.sum(error ** 2))
        smooth = max(smooth, float(np.abs(quadratic - exact).max()) * one)
    rms = math.sqrt(power / (depth << FRACTION_W))
    return lowest, highest, worst, rms, smooth


def ideal_leakage(bins=LEAKAGE_BINS):
    dwell = SCAN_LAST
    samples = kaiser((np.arange(dwell) + 0.5) / dwell)
    spectrum = np.abs(np.fft.rfft(samples, FINE_PER_BIN * dwell))
    return 20.0 * math.log10(spectrum[int(bins * FINE_PER_BIN):].max() / spectrum[0])


def quadratic_leakage(design=BUILT):
    """Spectrum bound of the unrounded quadratic's error for dwells above SCAN_LAST.

    The error e(x) = Q(x) - W(x) of the quadratic through W at the ends and
    the middle of every segment is sampled at ERROR_POINTS over the window
    and transformed, which gives its continuous transform E at 1/ERROR_PER_BIN
    bin. Dwell samples of e add D x (sum over n of E(f + nD)) at f bins, so
    relative to the window they add at most max |E| at 8 bins and beyond plus
    every alias, each alias term taken at its largest |E| above (n - 1/2) D.
    """
    depth = 1 << design.addr_w
    x = (np.arange(ERROR_POINTS) + 0.5) / ERROR_POINTS
    folded = np.minimum(x, 1.0 - x) * 2.0 * depth
    index = np.minimum(np.floor(folded), depth - 1)
    t = folded - index
    start, middle, end = (kaiser((index + offset) / (2.0 * depth)) for offset in (0.0, 0.5, 1.0))
    quadratic = start + (end - start) * t - 4.0 * ((start + end) / 2.0 - middle) * t * (1.0 - t)
    error = quadratic - kaiser(x)
    spectrum = np.abs(np.fft.rfft(error, ERROR_PER_BIN * ERROR_POINTS)) / ERROR_POINTS
    offset = np.arange(len(spectrum)) / ERROR_PER_BIN
    direct = float(spectrum[offset >= LEAKAGE_BINS].max())

    # Tail maxima from the top down, then one term per alias
    tail = np.maximum.accumulate(spectrum[::-1])[::-1]
    dwell = SCAN_LAST + 1
    aliases = 0.0
    n = 1
    while (n - 0.5) * dwell < offset[-1]:
        aliases += 2.0 * float(tail[int((n - 0.5) * dwell * ERROR_PER_BIN)])
        n += 1
    return direct + aliases


def above_scan_bound(ideal_db, rms_lsb, design=BUILT):
    """Leakage bound for the dwells above SCAN_LAST.

    The samples are the ideal window, plus the error of the unrounded
    quadratic (quadratic_leakage), plus the roundings and the phase bits
    dropped below the fraction. Those are taken as independent, at
    ROUNDING_SIGMAS standard deviations of their sum over D = SCAN_LAST + 1
    samples. The dropped bits also stretch the window by 2^-25 about its
    centre, which moves no leakage.
    """
    one = float(value_one(design))
    gain = float(np.mean(kaiser((np.arange(SCAN_LAST) + 0.5) / SCAN_LAST)))
    grid = np.linspace(0.0, 0.5, 1 << 16)
    slope = np.abs(np.gradient(kaiser(grid), grid))
    step = 2.0 ** -(design.addr_w + FRACTION_W + 1)
    position_lsb = float(np.sqrt(np.mean(slope ** 2))) * one * step / math.sqrt(12.0)
    sigma = math.hypot(rms_lsb, position_lsb)
    dwell = SCAN_LAST + 1
    interpolation = quadratic_leakage(design) / gain
    rounding = ROUNDING_SIGMAS * sigma * math.sqrt(dwell) / (one * gain * dwell)
    total = 10.0 ** (ideal_db / 20.0) + interpolation + rounding
    return 20.0 * math.log10(interpolation), 20.0 * math.log10(rounding), 20.0 * math.log10(total)


def coefficient_floor(dwell, tables, cycles):
    """Leakage of the LO-times-window coefficients, both rounded to 18 bits.

    The LO is round(LO_AMP cos) and round(LO_AMP sin) of the exact phase at
    cycles per sample, so the figure leaves out the first-order correction
    error of tnx_sincos. Returns the level and its offset in bins.
    """
    samples = window(dwell, tables)
    phase = 2.0 * math.pi * cycles * np.arange(dwell)
    lo = np.floor(LO_AMP * np.cos(phase) + 0.5) - 1j * np.floor(LO_AMP * np.sin(phase) + 0.5)
    shift = BUILT.value_w
    real = (lo.real.astype(np.int64) * samples + (1 << (shift - 1))) >> shift
    imag = (lo.imag.astype(np.int64) * samples + (1 << (shift - 1))) >> shift
    kernel = (real + 1j * imag) * np.exp(1j * phase)
    peak = abs(np.sum(kernel))
    spectrum = np.abs(np.fft.fft(kernel, SCAN_PER_BIN * dwell))
    offset = np.fft.fftfreq(SCAN_PER_BIN * dwell) * dwell
    spectrum[np.abs(offset) < LEAKAGE_BINS] = 0.0
    worst = int(np.argmax(spectrum))
    return 20.0 * math.log10(spectrum[worst] / peak), float(offset[worst])


PRECISION_VARIANTS = (
    ("as built", BUILT),
    ("window value 21 bits", replace(BUILT, value_w=21)),
    ("window value 20 bits", replace(BUILT, value_w=20)),
    ("no guard bit", replace(BUILT, guard_w=0)),
    ("arch from 8 fraction bits", replace(BUILT, arch_in_w=8)),
    ("128 segments", replace(BUILT, addr_w=7)),
    ("linear, 1024 segments", replace(BUILT, addr_w=10, quadratic=False)),
    ("linear, 2048 segments", replace(BUILT, addr_w=11, quadratic=False)),
)


# ============================================================================
# Output
# ============================================================================
def render(tables):
    base, slope, curve = tables
    rule = "// " + "=" * 76
    lines = [
        rule,
        "// tnx_window_rom.v",
        "// Half Kaiser window table, generated by rtl/gen/gen_window_rom.py",
        rule,
        "",
        "module tnx_window_rom #(",
        f"    parameter ADDR_W = {BUILT.addr_w},",
        f"    parameter DATA_W = {DATA_W}",
        ") (",
        "    input  wire [ADDR_W-1:0] i_addr,",
        "    output reg  [DATA_W-1:0] o_data",
        ");",
        "",
        "    // Entry: curve (two's complement), slope and base",
        "    always @(*) begin",
        "        case (i_addr)",
    ]
    for i, (value, step, bend) in enumerate(zip(base, slope, curve)):
        label = f"{BUILT.addr_w}'d{i}:"
        bend_text = f"{CURVE_W}'h{int(bend) & ((1 << CURVE_W) - 1):0{(CURVE_W + 3) // 4}X}"
        lines.append(f"            {label:<8} o_data = {{{bend_text}, {SLOPE_W}'d{step}, {BASE_W}'d{value}}};")
    lines += [
        "        endcase",
        "    end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def check_fields(tables):
    base, slope, curve = tables
    assert base.min() >= 0 and base.max() < (1 << BASE_W), "base field too narrow"
    assert slope.min() >= 0 and slope.max() < (1 << SLOPE_W), "slope field too narrow"
    assert -(1 << (CURVE_W - 1)) <= curve.min() and curve.max() < (1 << (CURVE_W - 1)), "curve field too narrow"


def band(dwell):
    """Octave of a scanned dwell, with SCAN_LAST kept in the octave below it."""
    low = 1 << int(math.log2(dwell - 1))
    return max(low, DWELL_MIN)


def run_check(path):
    lines = []
    ok = True
    tables = table()
    check_fields(tables)
    if not path.exists() or path.read_text(encoding="ascii") != render(tables):
        ok = False
        lines.append(f"table {path} differs from a fresh generation")

    base, slope, curve = tables
    lines.append(f"window: Kaiser beta {BETA:g}, {1 << BUILT.addr_w} segments per half, "
                 f"{'quadratic' if BUILT.quadratic else 'linear'} interpolation")
    lines.append(f"table: base {BASE_W} bits, slope {SLOPE_W} bits, curve {CURVE_W} bits signed "
                 f"({BUILT.curve_frac} fraction bit), arch {BUILT.arch_w} bits, {BUILT.guard_w} guard bit")
    lines.append(f"window value: {BUILT.value_w} bits, 1.0 = {value_one(BUILT)}")

    lowest, highest, error, rms, smooth = interpolation_error(tables)
    lines.append(f"every segment and fraction: values {lowest} to {highest}, error against W "
                 f"{error:.3f} LSB largest, {rms:.3f} LSB rms, {smooth:.4f} LSB for the unrounded quadratic")
    if lowest < 0 or highest > value_one(BUILT):
        ok = False
        lines.append(f"window value outside 0 to {value_one(BUILT)}")

    lines.append(f"leakage at {LEAKAGE_BINS} bins and beyond, limit {LEAKAGE_LIMIT_DB:.1f} dB "
                 f"(1/{SCAN_PER_BIN} bin, the worst {REFINED} of each set again at 1/{FINE_PER_BIN} bin):")
    ideal = ideal_leakage()
    lines.append(f"  {'ideal window':<34}{ideal:8.2f} dB ({ideal_leakage(IDEAL_NEAR_BINS):.2f} dB "
                 f"at {IDEAL_NEAR_BINS} bins and beyond)")

    worst, worst_dwell = -1000.0, None
    every = scan(range(DWELL_MIN, SCAN_LAST + 1), tables)
    groups = {}
    for dwell, leak in every.items():
        groups.setdefault(band(dwell), []).append((leak, dwell))
    for low in sorted(groups):
        leak, dwell = max(groups[low])
        high = max(dwell for _, dwell in groups[low])
        lines.append(f"  {f'D = {low} to {high}, every dwell':<34}{leak:8.2f} dB at D = {dwell}")
        if leak > worst:
            worst, worst_dwell = leak, dwell

    sampled = scan(sampled_dwells(), tables)
    leak, dwell = max((value, key) for key, value in sampled.items())
    lines.append(f"  {f'D = {SCAN_LAST + 1} to {DWELL_MAX}, {len(sampled)} dwells':<34}"
                 f"{leak:8.2f} dB at D = {dwell}")
    if leak > worst:
        worst, worst_dwell = leak, dwell

    interpolation_db, rounding_db, bound = above_scan_bound(ideal, rms)
    lines.append(f"  {f'bound above D = {SCAN_LAST}':<34}{bound:8.2f} dB (ideal, unrounded quadratic "
                 f"{interpolation_db:.1f} dB, rounding at {ROUNDING_SIGMAS:g} sigma {rounding_db:.1f} dB)")
    lines.append(f"worst leakage {worst:.2f} dB at D = {worst_dwell}, bound above D = {SCAN_LAST} "
                 f"{bound:.2f} dB, limit {LEAKAGE_LIMIT_DB:.1f} dB")
    if worst > LEAKAGE_LIMIT_DB or bound > LEAKAGE_LIMIT_DB:
        ok = False

    lines.append(f"precision, worst leakage over every dwell from {DWELL_MIN} to {PRECISION_LAST}:")
    for name, design in PRECISION_VARIANTS:
        variant = table(design)
        found = scan(range(DWELL_MIN, PRECISION_LAST + 1), variant, design)
        dwell = max(found, key=found.get)
        lines.append(f"  {name:<34}{found[dwell]:8.2f} dB at D = {dwell}")

    lines.append("LO and LO-times-window both rounded to 18 bits, not part of the limit:")
    for dwell in (256, 1000, 4096, 65536):
        level, offset, cycles = max(coefficient_floor(dwell, tables, cycles) + (cycles,) for cycles in LO_CYCLES)
        lines.append(f"  {f'D = {dwell}':<34}{level:8.2f} dB at {offset:+.2f} bins, LO at {cycles:g} fs")

    lines.insert(0, "PASS" if ok else "FAIL")
    return ok, "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="rtl/tnx_window_rom.v")
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--report")
    args = parser.parse_args()

    tables = table()
    check_fields(tables)
    if not args.check:
        pathlib.Path(args.out).write_text(render(tables), encoding="ascii")
        return 0

    ok, report = run_check(pathlib.Path(args.out))
    sys.stdout.write(report)
    if args.report:
        pathlib.Path(args.report).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(args.report).write_text(report)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
