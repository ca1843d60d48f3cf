#!/usr/bin/env python3
# ============================================================================
# gen_dtf_tables.py
# Writes the window and exponent tables of tnx_dtf
# ============================================================================
"""Two constant tables for the sample path of tnx_dtf_prep.

tnx_dtf_window_rom.v: for the Hann and the two Kaiser windows, entry i holds
the window at t = i / 512 in 1/2^19 (two guard bits above the 18-bit value,
plus the rounding constant) and the step to the next entry. The value is
moved by -h^2 w''/16 so that the chord error of linear interpolation is
centred on zero. tnx_dtf_window folds the position to t = |u| and
interpolates with 16 fraction bits.

tnx_dtf_exp_rom.v: entry i holds 2^(i / 256) in 1/2^19, moved the same way,
and the step to the next entry. tnx_dtf_prep interpolates it to the 18-bit
mantissa of 10^(c / 20480).

Both tables are checked here against their formula with the arithmetic of
the RTL: the window over every N from 2 to 2,048 from the position step
floor(2^32 / (N + 1)), the mantissa over every magnitude code. With --check
the committed files must match a fresh generation.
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


def exp_table():
    base, slope = centred_table(
        lambda t: np.exp2(t), EXP_SEGMENTS, (1 << (MANT_W - 1)) << EXP_GUARD, 1 << (EXP_GUARD - 1)
    )
    assert base.max() < (1 << EXP_BASE_W) and base.min() >= 0
    assert slope.min() >= 0 and slope.max() < (1 << EXP_SLOPE_W)
    return base, slope


# ----------------------------------------------------------------------------
# RTL arithmetic
# ----------------------------------------------------------------------------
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out-dir", default="rtl")
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--report")
    args = parser.parse_args()

    window_tables = {code: window_table(code) for _, code in WINDOWS}
    exp = exp_table()
    files = {
        "tnx_dtf_window_rom.v": render_window(window_tables),
        "tnx_dtf_exp_rom.v": render_exp(exp),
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
    mantissa_worst, report = mantissa_errors(exp)
    lines += report
    lines.append(f"limit 2^-17 = {LIMIT:.3e} for the window and the mantissa")
    if window_worst > LIMIT or mantissa_worst > LIMIT:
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
