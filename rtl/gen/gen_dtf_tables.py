#!/usr/bin/env python3
# ============================================================================
# gen_dtf_tables.py
# Writes the window, exponent and twiddle tables of tnx_dtf
# ============================================================================
"""Three constant tables for the sample path of tnx_dtf_prep and one for
the butterfly of tnx_dtf_fft.

tnx_dtf_window_rom.v: for the Hann and the two Kaiser windows, entry i holds
the window at t = i / 512 in 1/2^19 (two guard bits above the 18-bit value,
plus the rounding constant) and the step to the next entry. The value is
moved by -h^2 w''/16 so that the chord error of linear interpolation is
centred on zero. tnx_dtf_window folds the position to t = |u| and
interpolates with 16 fraction bits.

tnx_dtf_exp_rom.v: entry i holds 2^(i / 256) in 1/2^19, moved the same way,
and the step to the next entry. tnx_dtf_prep interpolates it to the 18-bit
mantissa of 10^(c / 20480).

tnx_dtf_window_log_rom.v: -log2 of the Hann and Kaiser windows over
s = 1 - t, in octaves of s from [1/2, 1) down to [2^-11, 2^-10) with 32
segments each. Entry (z, i) holds the value at the start of segment i of
octave z in 1/2^20, its drop to the segment end, and the curvature term
2 (g0 + g1) - 4 gm that makes the quadratic through the two ends and the
middle. tnx_dtf_window_log interpolates it with 16 fraction bits, so the
window keeps its relative precision at the edges, where the linear table
has only its absolute step.

tnx_dtf_twiddle_rom.v: entry a holds cos(2 pi a / 4096) for a = 0 to 1,023,
rounded to 1/2^20, so 1.0 is exact. tnx_dtf_twiddle reads it at a and
1,024 - a, takes zero for a = 1,024 and folds the quadrant into the signs.

The tables are checked here against their formula with the arithmetic of
the RTL: the windows over every N from 2 to 2,048 from the position step
floor(2^32 / (N + 1)), the mantissa over every magnitude code, and the
folded twiddle over all 4,096 phases against half a step (2^-21) per
component. With --check the committed files must match a fresh generation.
"""

import argparse
import math
import pathlib
import sys

import numpy as np

RULE = "// " + "=" * 76

# Window table
WIN_INDEX_W = 9
WIN_SEGMENTS = 1 << WIN_INDEX_W
WIN_FRAC_W = 16
WIN_GUARD = 2
WIN_ONE = 1 << 17
WIN_BASE_W = 20
WIN_SLOPE_W = 13
WINDOWS = (("hann", 1), ("kaiser6", 2), ("kaiser13", 3))

# Exponent table
EXP_INDEX_W = 8
EXP_SEGMENTS = 1 << EXP_INDEX_W
EXP_FRAC_W = 16
EXP_GUARD = 2
EXP_BASE_W = 21
EXP_SLOPE_W = 13
MANT_W = 18

# Exponent of 10^(c / 20480) in base 2, in 1/2^24, as c * K / 2^12
EXP_K_SHIFT = 36
EXP_K = round(math.log2(10.0) / 20480.0 * (1 << EXP_K_SHIFT))
EXP_K_HIGH = EXP_K >> 12
EXP_K_LOW = EXP_K & 0xFFF
MAG_MIN = -(1 << 19)
MAG_CLIP = 6144

# Log window table
LOG_OCTAVES = 11
LOG_OCTAVE_W = 4
LOG_INDEX_W = 5
LOG_SEGMENTS = 1 << LOG_INDEX_W
LOG_FRAC_W = 16
LOG_VALUE_FRAC = 20
LOG_BASE_W = 25
LOG_DROP_W = 18
LOG_CURVE_W = 13
LOG_HALF_W = 31

# Window attenuation of the input level in 1/1024 dB, floor(floor(w_log /
# 2^4) x 6165 / 2^16), which may lie up to LEVEL_UNDER codes under its exact
# value and LEVEL_OVER codes over it
LEVEL_DROP = 4
LEVEL_K = 6165
LEVEL_SHIFT = 16
LEVEL_UNDER = 6.0
LEVEL_OVER = 0.5

# Twiddle table
TWID_PHASES = 4096
TWID_QUARTER = TWID_PHASES // 4
TWID_ADDR_W = 10
TWID_FRAC = 20
TWID_MAG_W = TWID_FRAC + 1
TWID_LIMIT = 2.0 ** -(TWID_FRAC + 1)

LIMIT = 2.0 ** -17


# ----------------------------------------------------------------------------
# Formulas
# ----------------------------------------------------------------------------
def window_formula(code, t):
    t = np.asarray(t, dtype=float)
    if code == 0:
        return np.ones_like(t)
    if code == 1:
        return np.cos(np.pi * t / 2.0) ** 2
    beta = 6.0 if code == 2 else 13.0
    return np.i0(beta * np.sqrt(np.clip(1.0 - t * t, 0.0, None))) / np.i0(beta)


def window_of_s(code, s):
    """Window at t = 1 - s, written so that it keeps its precision as s -> 0."""
    s = np.asarray(s, dtype=float)
    if code == 1:
        return np.sin(np.pi * s / 2.0) ** 2
    beta = 6.0 if code == 2 else 13.0
    return np.i0(beta * np.sqrt(s * (2.0 - s))) / np.i0(beta)


def second_derivative(func, t, h):
    return (func(t + h) - 2.0 * func(t) + func(t - h)) / (h * h)


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------
def centred_table(func, segments, scale, bias):
    """Segment ends moved by half the chord error, rounded, plus bias."""
    h = 1.0 / segments
    t = np.arange(segments + 1) * h
    curvature = second_derivative(func, np.clip(t, 1e-3, 1.0 - 1e-3), 1e-4)
    ends = np.floor(scale * (func(t) - curvature * h * h / 16.0) + 0.5).astype(np.int64) + bias
    return ends[:-1], np.diff(ends)


def window_table(code):
    base, slope = centred_table(
        lambda t: window_formula(code, t), WIN_SEGMENTS, WIN_ONE << WIN_GUARD, 1 << (WIN_GUARD - 1)
    )
    # The centring lifts the top of the window, which must stay at 1.0
    ends = np.minimum(np.append(base, base[-1] + slope[-1]), (WIN_ONE << WIN_GUARD) + (1 << WIN_GUARD) - 1)
    base, slope = ends[:-1], np.diff(ends)
    assert base.max() < (1 << WIN_BASE_W) and base.min() >= 0
    assert -(1 << (WIN_SLOPE_W - 1)) <= slope.min() and slope.max() < (1 << (WIN_SLOPE_W - 1))
    return base, slope


def log_window_table(code):
    """Start value, drop and curvature of every segment, in 1/2^20."""
    z = np.repeat(np.arange(LOG_OCTAVES), LOG_SEGMENTS)
    i = np.tile(np.arange(LOG_SEGMENTS), LOG_OCTAVES)
    width = np.exp2(-(z + 1.0)) / LOG_SEGMENTS
    start = np.exp2(-(z + 1.0)) + i * width

    def value(s):
        return np.floor(-np.log2(window_of_s(code, s)) * (1 << LOG_VALUE_FRAC) + 0.5).astype(np.int64)

    g0, g1, gm = value(start), value(start + width), value(start + width / 2.0)
    base, drop, curve = g0, g0 - g1, 2 * (g0 + g1) - 4 * gm
    assert base.min() >= 0 and base.max() < (1 << LOG_BASE_W)
    assert drop.min() >= 0 and drop.max() < (1 << LOG_DROP_W)
    assert -(1 << (LOG_CURVE_W - 1)) <= curve.min() and curve.max() < (1 << (LOG_CURVE_W - 1))
    return base, drop, curve


def exp_table():
    base, slope = centred_table(
        lambda t: np.exp2(t), EXP_SEGMENTS, (1 << (MANT_W - 1)) << EXP_GUARD, 1 << (EXP_GUARD - 1)
    )
    assert base.max() < (1 << EXP_BASE_W) and base.min() >= 0
    assert slope.min() >= 0 and slope.max() < (1 << EXP_SLOPE_W)
    return base, slope


def twiddle_table():
    a = np.arange(TWID_QUARTER)
    table = np.floor(np.cos(2.0 * np.pi * a / TWID_PHASES) * (1 << TWID_FRAC) + 0.5).astype(np.int64)
    assert table.min() >= 0 and table.max() == (1 << TWID_FRAC)
    return table


# ----------------------------------------------------------------------------
# RTL arithmetic
# ----------------------------------------------------------------------------
def twiddle_rtl(angle, table):
    """Cosine and sine of tnx_dtf_twiddle for angles in 1/4,096 turn."""
    angle = np.asarray(angle, dtype=np.int64)
    quadrant = angle >> 10
    residual = angle & (TWID_QUARTER - 1)
    near = table[residual]
    far = np.where(residual == 0, 0, table[(TWID_QUARTER - residual) & (TWID_QUARTER - 1)])
    swap = (quadrant & 1) == 1
    cos = np.where(swap, far, near)
    sin = np.where(swap, near, far)
    cos = np.where(((quadrant >> 1) ^ quadrant) & 1 == 1, -cos, cos)
    sin = np.where((quadrant >> 1) == 1, -sin, sin)
    return cos, sin


def window_rtl(code, position, tables):
    """Window value of tnx_dtf_window for 32-bit positions."""
    position = np.asarray(position, dtype=np.int64)
    if code == 0:
        return np.full(position.shape, WIN_ONE, dtype=np.int64)
    low = position & ((1 << 31) - 1)
    t = np.where(position >> 31 == 1, low, ~low & ((1 << 31) - 1))
    index = t >> (31 - WIN_INDEX_W)
    frac = (t >> (31 - WIN_INDEX_W - WIN_FRAC_W)) & ((1 << WIN_FRAC_W) - 1)
    base, slope = tables[code]
    value = base[index] + ((slope[index] * frac) >> WIN_FRAC_W)
    return value >> WIN_GUARD


def log_window_rtl(code, half, tables):
    """-log2 of the window in 1/2^20 from tnx_dtf_window_log, for the
    mirrored positions j floor(2^32 / (N + 1)), j = min(k + 1, N - k)."""
    half = np.asarray(half, dtype=np.int64)
    if code == 0:
        return np.zeros(half.shape, dtype=np.int64)
    low = np.minimum(half, (1 << LOG_HALF_W) - 1)
    top = np.floor(np.log2(np.maximum(low, 1))).astype(np.int64)
    octave = np.minimum(LOG_HALF_W - 1 - top, LOG_OCTAVES - 1)
    norm = (low << octave) & ((1 << LOG_HALF_W) - 1)
    index = (norm >> (LOG_HALF_W - 1 - LOG_INDEX_W)) & (LOG_SEGMENTS - 1)
    frac = (norm >> (LOG_HALF_W - 1 - LOG_INDEX_W - LOG_FRAC_W)) & ((1 << LOG_FRAC_W) - 1)
    return log_interpolate(tables[code], octave * LOG_SEGMENTS + index, frac)


def log_interpolate(table, address, frac):
    base, drop, curve = table
    square = (frac * (((1 << LOG_FRAC_W) - 1) - frac)) >> LOG_FRAC_W
    return base[address] - ((drop[address] * frac) >> LOG_FRAC_W) - ((curve[address] * square) >> LOG_FRAC_W)


def mantissa_rtl(code, tables):
    """Mantissa and integer exponent of tnx_dtf_prep for magnitude codes."""
    c = np.asarray(code, dtype=np.int64)
    exponent = c * EXP_K_HIGH + ((c * EXP_K_LOW) >> 12)
    integer = exponent >> 24
    fraction = exponent & ((1 << 24) - 1)
    index = fraction >> (24 - EXP_INDEX_W)
    frac = (fraction >> (24 - EXP_INDEX_W - EXP_FRAC_W)) & ((1 << EXP_FRAC_W) - 1)
    base, slope = tables
    value = (base[index] + ((slope[index] * frac) >> EXP_FRAC_W)) >> EXP_GUARD
    return np.minimum(value, (1 << MANT_W) - 1), integer


# ----------------------------------------------------------------------------
# Error report
# ----------------------------------------------------------------------------
def window_errors(tables):
    lines = []
    worst_all = 0.0
    for name, code in (("rectangular", 0),) + WINDOWS:
        worst = 0.0
        worst_n = 0
        for n in range(2, 2049):
            step = (1 << 32) // (n + 1)
            k = np.arange(n, dtype=np.int64)
            got = window_rtl(code, (k + 1) * step, tables) / WIN_ONE
            u = 2.0 * (k + 1) / (n + 1) - 1.0
            error = np.abs(got - window_formula(code, np.abs(u))).max()
            if error > worst:
                worst, worst_n = error, n
        worst_all = max(worst_all, worst)
        lines.append(f"window {name:<11} worst error {worst:.3e} = 2^{math.log2(max(worst, 1e-30)):6.2f} at N={worst_n}")
    return worst_all, lines


def log_window_errors(tables):
    lines = []
    worst_all = 0.0
    lowest = 0
    level_under = 0.0
    level_over = 0.0
    level_largest = 0
    for name, code in WINDOWS:
        base, drop, curve = tables[code]
        # Every fraction of every segment must stay at or above zero
        frac = np.arange(1 << LOG_FRAC_W, dtype=np.int64)
        for address in range(LOG_OCTAVES * LOG_SEGMENTS):
            lowest = min(lowest, int(log_interpolate(tables[code], np.full(frac.shape, address), frac).min()))
        worst = 0.0
        worst_n = 0
        for n in range(2, 2049):
            step = (1 << 32) // (n + 1)
            k = np.arange(n, dtype=np.int64)
            half = np.minimum(k + 1, n - k) * step
            value = log_window_rtl(code, half, tables)
            got = np.exp2(-value / float(1 << LOG_VALUE_FRAC))
            u = 2.0 * (k + 1) / (n + 1) - 1.0
            exact = window_of_s(code, 1.0 - np.abs(u))
            error = np.abs(got / exact - 1.0).max()
            level = ((value >> LEVEL_DROP) * LEVEL_K) >> LEVEL_SHIFT
            level_error = -20480.0 * np.log10(exact) - level
            level_under = max(level_under, level_error.max())
            level_over = max(level_over, -level_error.min())
            level_largest = max(level_largest, int(level.max()))
            if error > worst:
                worst, worst_n = error, n
        worst_all = max(worst_all, worst)
        lines.append(f"log window {name:<8} worst relative error {worst:.3e} = 2^{math.log2(max(worst, 1e-30)):6.2f} "
                     f"at N={worst_n}")
    lines.append(f"level attenuation from {level_under:.3f} codes under to {level_over:.3f} over its exact value, "
                 f"at most {level_largest} codes (limits {LEVEL_UNDER} under, {LEVEL_OVER} over)")
    if lowest < 0:
        lines.append(f"log window interpolation reaches {lowest}, below zero")
        worst_all = 1.0
    if level_under > LEVEL_UNDER or level_over > LEVEL_OVER:
        lines.append("level attenuation out of its limits")
        worst_all = 1.0
    return worst_all, lines


def mantissa_errors(tables):
    code = np.arange(MAG_MIN, MAG_CLIP + 1, dtype=np.int64)
    mantissa, integer = mantissa_rtl(code, tables)
    got = mantissa.astype(float) / (1 << (MANT_W - 1)) * np.exp2(integer.astype(float))
    exact = np.power(10.0, code / 20480.0)
    relative = np.abs(got / exact - 1.0)
    worst = relative.max()
    lines = [
        f"dB to linear worst relative error {worst:.3e} = 2^{math.log2(worst):6.2f} "
        f"({20 * math.log10(1 + worst):.2e} dB) over codes {MAG_MIN}..{MAG_CLIP}",
        f"exponent constant K = {EXP_K} / 2^{EXP_K_SHIFT}: high {EXP_K_HIGH}, low {EXP_K_LOW}",
    ]
    return worst, lines


def twiddle_errors(table):
    angle = np.arange(TWID_PHASES)
    cos, sin = twiddle_rtl(angle, table)
    exact = np.exp(2j * np.pi * angle / TWID_PHASES)
    scale = float(1 << TWID_FRAC)
    worst = max(np.abs(cos / scale - exact.real).max(), np.abs(sin / scale - exact.imag).max())
    gain = np.abs((cos + 1j * sin) / scale).max() - 1.0
    lines = [
        f"twiddle worst component error {worst:.3e} = 2^{math.log2(worst):6.2f} over {TWID_PHASES} phases, "
        f"largest magnitude 1 + {gain:.3e}, limit 2^-{TWID_FRAC + 1} = {TWID_LIMIT:.3e}",
    ]
    return worst, lines


# ----------------------------------------------------------------------------
# Output files
# ----------------------------------------------------------------------------
def header(name, text):
    return [RULE, f"// {name}", f"// {text}, generated by rtl/gen/gen_dtf_tables.py", RULE, ""]


def render_window(tables):
    data_w = WIN_BASE_W + WIN_SLOPE_W
    select_w = 2 + WIN_INDEX_W
    lines = header("tnx_dtf_window_rom.v", "Hann and Kaiser segment tables")
    lines += [
        "module tnx_dtf_window_rom (",
        "    input  wire [1:0]  i_window,",
        f"    input  wire [{WIN_INDEX_W - 1}:0]  i_index,",
        f"    output reg  [{WIN_BASE_W - 1}:0] o_base,",
        f"    output reg  [{WIN_SLOPE_W - 1}:0] o_slope",
        ");",
        "",
        f"    reg [{data_w - 1}:0] entry;",
        "",
        "    // Entry: value in the top bits, signed step below",
        "    always @(*) begin",
        "        case ({i_window, i_index})",
    ]
    for _, code in WINDOWS:
        base, slope = tables[code]
        for i in range(WIN_SEGMENTS):
            word = (int(base[i]) << WIN_SLOPE_W) | (int(slope[i]) & ((1 << WIN_SLOPE_W) - 1))
            label = f"{select_w}'d{(code << WIN_INDEX_W) | i}:"
            lines.append(f"            {label:<10} entry = {data_w}'h{word:09X};")
    lines += [
        f"            default:   entry = {data_w}'h00000000;",
        "        endcase",
        f"        o_base  = entry[{data_w - 1}:{WIN_SLOPE_W}];",
        f"        o_slope = entry[{WIN_SLOPE_W - 1}:0];",
        "    end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def render_exp(table):
    data_w = EXP_BASE_W + EXP_SLOPE_W
    base, slope = table
    lines = header("tnx_dtf_exp_rom.v", "Segment table of 2^f")
    lines += [
        "module tnx_dtf_exp_rom (",
        f"    input  wire [{EXP_INDEX_W - 1}:0]  i_index,",
        f"    output reg  [{EXP_BASE_W - 1}:0] o_base,",
        f"    output reg  [{EXP_SLOPE_W - 1}:0] o_slope",
        ");",
        "",
        f"    reg [{data_w - 1}:0] entry;",
        "",
        "    // Entry: value in the top bits, step below",
        "    always @(*) begin",
        "        case (i_index)",
    ]
    for i in range(EXP_SEGMENTS):
        word = (int(base[i]) << EXP_SLOPE_W) | int(slope[i])
        label = f"{EXP_INDEX_W}'d{i}:"
        lines.append(f"            {label:<7} entry = {data_w}'h{word:09X};")
    lines += [
        f"            default: entry = {data_w}'h000000000;",
        "        endcase",
        f"        o_base  = entry[{data_w - 1}:{EXP_SLOPE_W}];",
        f"        o_slope = entry[{EXP_SLOPE_W - 1}:0];",
        "    end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def render_log_window(tables):
    """One case per window, so that each is inferred as a ROM of its own
    below the synthesis flow's memory limit."""
    data_w = LOG_BASE_W + LOG_DROP_W + LOG_CURVE_W
    address_w = LOG_OCTAVE_W + LOG_INDEX_W
    lines = header("tnx_dtf_window_log_rom.v", "Octave tables of -log2 of the windows")
    lines += [
        "module tnx_dtf_window_log_rom (",
        "    input  wire [1:0]  i_window,",
        f"    input  wire [{LOG_OCTAVE_W - 1}:0]  i_octave,",
        f"    input  wire [{LOG_INDEX_W - 1}:0]  i_index,",
        f"    output reg  [{LOG_BASE_W - 1}:0] o_base,",
        f"    output reg  [{LOG_DROP_W - 1}:0] o_drop,",
        f"    output reg  [{LOG_CURVE_W - 1}:0] o_curve",
        ");",
        "",
    ]
    for name, _ in WINDOWS:
        lines.append(f"    reg [{data_w - 1}:0] {name}_entry;")
    lines += [f"    reg [{data_w - 1}:0] entry;", "", "    // Entry: value, drop to the segment end, signed curvature", ""]
    titles = {"hann": "Hann", "kaiser6": "Kaiser, beta 6", "kaiser13": "Kaiser, beta 13"}
    for name, code in WINDOWS:
        base, drop, curve = tables[code]
        lines += [
            f"    // {titles[name]}",
            "    always @(*) begin",
            "        case ({i_octave, i_index})",
        ]
        for address in range(LOG_OCTAVES * LOG_SEGMENTS):
            octave, index = divmod(address, LOG_SEGMENTS)
            select = (octave << LOG_INDEX_W) | index
            word = ((int(base[address]) << (LOG_DROP_W + LOG_CURVE_W)) | (int(drop[address]) << LOG_CURVE_W)
                    | (int(curve[address]) & ((1 << LOG_CURVE_W) - 1)))
            label = f"{address_w}'d{select}:"
            lines.append(f"            {label:<9} {name}_entry = {data_w}'h{word:014X};")
        lines += [
            f"            default:  {name}_entry = {data_w}'h{0:014X};",
            "        endcase",
            "    end",
            "",
        ]
    lines += [
        "    // Window select",
        "    always @(*) begin",
        "        case (i_window)",
    ]
    for name, code in WINDOWS:
        lines.append(f"            2'd{code}:    entry = {name}_entry;")
    lines += [
        f"            default: entry = {data_w}'h{0:014X};",
        "        endcase",
        f"        o_base  = entry[{data_w - 1}:{LOG_DROP_W + LOG_CURVE_W}];",
        f"        o_drop  = entry[{LOG_DROP_W + LOG_CURVE_W - 1}:{LOG_CURVE_W}];",
        f"        o_curve = entry[{LOG_CURVE_W - 1}:0];",
        "    end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def render_twiddle(table):
    lines = header("tnx_dtf_twiddle_rom.v", "Quarter-wave cosine table")
    lines += [
        "module tnx_dtf_twiddle_rom (",
        f"    input  wire [{TWID_ADDR_W - 1}:0] i_addr,",
        f"    output reg  [{TWID_MAG_W - 1}:0] o_data",
        ");",
        "",
        "    // Entry: cos(2 pi a / 4096) in 1/2^20",
        "    always @(*) begin",
        "        case (i_addr)",
    ]
    for a in range(TWID_QUARTER):
        label = f"{TWID_ADDR_W}'d{a}:"
        lines.append(f"            {label:<9} o_data = {TWID_MAG_W}'h{int(table[a]):06X};")
    lines += [
        f"            default:  o_data = {TWID_MAG_W}'h{0:06X};",
        "        endcase",
        "    end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out-dir", default="rtl")
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--report")
    args = parser.parse_args()

    window_tables = {code: window_table(code) for _, code in WINDOWS}
    log_tables = {code: log_window_table(code) for _, code in WINDOWS}
    exp = exp_table()
    twiddle = twiddle_table()
    files = {
        "tnx_dtf_window_rom.v": render_window(window_tables),
        "tnx_dtf_exp_rom.v": render_exp(exp),
        "tnx_dtf_window_log_rom.v": render_log_window(log_tables),
        "tnx_dtf_twiddle_rom.v": render_twiddle(twiddle),
    }

    ok = True
    lines = []
    for name, text in files.items():
        path = pathlib.Path(args.out_dir) / name
        if args.check:
            if not path.exists() or path.read_text(encoding="ascii") != text:
                ok = False
                lines.append(f"table {path} differs from a fresh generation")
        else:
            path.write_text(text, encoding="ascii")

    window_worst, report = window_errors(window_tables)
    lines += report
    log_worst, report = log_window_errors(log_tables)
    lines += report
    mantissa_worst, report = mantissa_errors(exp)
    lines += report
    twiddle_worst, report = twiddle_errors(twiddle)
    lines += report
    lines.append(f"limit 2^-17 = {LIMIT:.3e} for the window, the relative log window and the mantissa")
    if window_worst > LIMIT or log_worst > LIMIT or mantissa_worst > LIMIT or twiddle_worst > TWID_LIMIT:
        ok = False

    lines.insert(0, "PASS" if ok else "FAIL")
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.report:
        pathlib.Path(args.report).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(args.report).write_text(text, encoding="ascii")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
