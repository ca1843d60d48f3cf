#!/usr/bin/env python3
# =============================================================================
# guard_table.py
# Smallest guard minimum per ramp length, from ramp and window
# =============================================================================

import functools
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tnx_model as tm  # noqa: E402

# -----------------------------------------------------------------------------
# Criterion
# -----------------------------------------------------------------------------
DWELL          = 4096
RAMPS          = (16, 32, 64, 128, 256, 512, 1024)
RESULT_DB      = -60.0
SHIFT_DB       = 0.05
COARSE_PER_BIN = 4
GRID_PER_BIN   = 16
BATCH          = 512
WORDS_PER_TURN = 1 << 32

# A shift of SHIFT_DB either way is reached first downwards, where the
# interference subtracts from the result.
SHIFT_FRACTION = 1.0 - 10.0 ** (-SHIFT_DB / 20.0)
LIMIT          = 10.0 ** (RESULT_DB / 20.0) * SHIFT_FRACTION


def ramp_shape(ramp):
    m = np.arange(ramp)
    return 0.5 - 0.5 * np.cos(math.pi * (m + 0.5) / ramp)


# =============================================================================
# Edge leakage
# =============================================================================
def edge_leakage(ramp, offsets, dwell=DWELL):
    """Worst rising and falling edge leakage for each offset in cycles per sample.

    Returns the largest |sum w(k) g(k) exp(j 2 pi nu k)| / sum w(k) over every
    edge start n0 from -R + 1 to D - 1, for a rising edge g and for the
    falling edge 1 - g, which share the steady part.
    """
    window = tm.kaiser_window(dwell)
    gain = float(np.sum(window))
    shape = ramp_shape(ramp)
    size = 1 << int(math.ceil(math.log2(dwell + 2 * ramp)))
    k = np.arange(dwell)

    # Edge n0 sits at index n0 + ramp of the padded arrays
    reversed_shape = np.zeros(size)
    reversed_shape[:ramp] = shape[::-1]
    shape_spectrum = np.fft.fft(reversed_shape)

    worst = np.zeros(len(offsets))
    for first in range(0, len(offsets), BATCH):
        nu = np.asarray(offsets[first:first + BATCH])[:, None]
        h = np.zeros((len(nu), size), dtype=complex)
        h[:, ramp:ramp + dwell] = window * np.exp(2j * math.pi * nu * k)

        # Ramp part: sum over m of r(m) h(n0 + m), as a correlation by FFT
        ramp_part = np.fft.ifft(np.fft.fft(h, axis=1) * shape_spectrum, axis=1)
        ramp_part = ramp_part[:, ramp:2 * ramp + dwell - 1]

        # Steady part: sum of h from n0 + R on
        suffix = np.cumsum(h[:, ::-1], axis=1)[:, ::-1]
        starts = np.arange(-ramp + 1, dwell) + 2 * ramp
        steady = np.where(starts[None, :] < size, suffix[:, np.minimum(starts, size - 1)], 0)

        rising = ramp_part + steady
        total = suffix[:, 0][:, None]
        falling = total - rising
        peak = np.maximum(np.abs(rising).max(axis=1), np.abs(falling).max(axis=1))
        worst[first:first + len(nu)] = peak / gain
    return worst


@functools.lru_cache(maxsize=None)
def coarse_leakage(ramp, dwell=DWELL):
    bin_width = 1.0 / dwell
    coarse = np.arange(0.0, 0.5 + bin_width / 8, bin_width / COARSE_PER_BIN)
    return coarse, edge_leakage(ramp, coarse, dwell)


def smallest_guard(ramp, edges=1, dwell=DWELL):
    """Smallest offset, in cycles per sample, above which every offset passes.

    A coarse grid up to fs/2 finds the last failing region, and a fine grid
    around it places the guard. Returns the offset and the worst leakage of
    a full-scale neighbour at or above it.
    """
    bin_width = 1.0 / dwell
    coarse, single = coarse_leakage(ramp, dwell)
    leakage = single * edges
    failing = np.flatnonzero(leakage > LIMIT)
    if failing.size == 0:
        return 0.0, float(leakage.max())
    if failing[-1] == len(coarse) - 1:
        return None, float(leakage[-1])
    centre = coarse[failing[-1]]
    fine = np.arange(max(0.0, centre - bin_width), centre + 2 * bin_width, bin_width / GRID_PER_BIN)
    fine_leakage = edge_leakage(ramp, fine, dwell) * edges
    fine_failing = np.flatnonzero(fine_leakage > LIMIT)
    index = int(fine_failing[-1]) + 1 if fine_failing.size else 0
    offset = float(fine[index])
    above = np.concatenate([fine_leakage[index:], leakage[coarse > fine[-1]]])
    return offset, float(above.max())


def guard_words(offset):
    return int(math.ceil(offset * WORDS_PER_TURN))


def guard_for_ramp(ramp, edges=1):
    offset, _ = smallest_guard(ramp, edges)
    if offset is None:
        raise ValueError(f"no guard below fs/2 meets the limit for R = {ramp}")
    return guard_words(offset)


# =============================================================================
# Table
# =============================================================================
def table(ramps=RAMPS):
    rows = []
    for ramp in ramps:
        single, single_peak = smallest_guard(ramp, 1)
        double, double_peak = smallest_guard(ramp, 2)
        rows.append((ramp, single, single_peak, double, double_peak))
    return rows


def describe(offset):
    if offset is None:
        return "none", "", ""
    return f"0x{guard_words(offset):08X}", f"{offset * tm.FS_HZ / 1e6:.3f}", f"{offset * DWELL:.2f}"


def main():
    print(f"D = {DWELL}, limit {20 * math.log10(LIMIT):.1f} dB of a full-scale tone "
          f"({SHIFT_DB} dB on a {RESULT_DB:.0f} dB result), grid 1/{GRID_PER_BIN} bin")
    print(f"{'R':>5} {'GUARD_MIN':>10} {'MHz':>9} {'bins':>7} {'peak dB':>8}   "
          f"{'two edges':>10} {'MHz':>9} {'bins':>7}")
    for ramp, single, single_peak, double, double_peak in table():
        hex_single, mhz_single, bins_single = describe(single)
        hex_double, mhz_double, bins_double = describe(double)
        print(f"{ramp:>5} {hex_single:>10} {mhz_single:>9} {bins_single:>7} "
              f"{20 * math.log10(single_peak):>8.1f}   {hex_double:>10} {mhz_double:>9} {bins_double:>7}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
