# ============================================================================
# demod_ref.py
# NumPy reference demodulation for the demodulator bench
# ============================================================================
"""Double-precision and exact integer references for tnx_demod results.

Both references demodulate the ADC samples the bench drives. The double one
uses the exact Kaiser window and LO. The integer one reproduces the window
table, its interpolation and the LO-times-window rounding, for inputs whose
LO values are exact (phases at multiples of a quarter turn).
"""

import numpy as np

AMP = (1 << 17) - 1
FULL_SCALE = 2047
BETA = 16.0
COHERENT_GAIN = 0.31080880
PHASE_BITS = 48
PHASE_MASK = (1 << PHASE_BITS) - 1

TABLE_BITS = 8
WINDOW_ONE = (1 << 22) - 1
WINDOW_SHIFT = 22
TABLE_ONE = 2 * WINDOW_ONE
FRACTION_BITS = 16
ARCH_INPUT_BITS = 10
BEND_SHIFT = 9
WINDOW_BITS = 32


def kaiser(x):
    t = np.clip(1.0 - (2.0 * np.asarray(x, dtype=float) - 1.0) ** 2, 0.0, None)
    return np.i0(BETA * np.sqrt(t)) / np.i0(BETA)


def window_exact(dwell):
    return kaiser((np.arange(dwell) + 0.5) / dwell)


def lo_turns(phase16, fcw, n):
    """DDS phase of stimulus samples n, in turns, exact modulo 2^48."""
    n = np.asarray(n, dtype=np.int64)
    low = fcw & ((1 << 24) - 1)
    high = fcw >> 24
    phase = (phase16 << 32) + n * low + (((n * high) & ((1 << 24) - 1)) << 24)
    return (phase & PHASE_MASK).astype(np.float64) / float(1 << PHASE_BITS)


def demod_double(samples, phase16, fcw, settle, dwell):
    """I + jQ with the exact window and LO, full scale AMP."""
    x = np.asarray(samples, dtype=np.float64)
    turns = lo_turns(phase16, fcw, settle + np.arange(dwell))
    weighted = x * window_exact(dwell)
    i_value = AMP * np.sum(weighted * np.cos(2.0 * np.pi * turns))
    q_value = -AMP * np.sum(weighted * np.sin(2.0 * np.pi * turns))
    return complex(i_value, q_value)


def window_table():
    """Knots of the half window on the 2 (2^22 - 1) scale and the segment midpoints."""
    segments = 1 << TABLE_BITS
    knots = np.floor(TABLE_ONE * kaiser(np.arange(segments + 1) / (2.0 * segments)) + 0.5).astype(np.int64)
    middles = TABLE_ONE * kaiser((np.arange(segments) + 0.5) / (2.0 * segments))
    curve = np.floor(2.0 * ((knots[:-1] + knots[1:]) / 2.0 - middles) + 0.5).astype(np.int64)
    return knots, curve


def window_integer(dwell):
    """Window samples on the 2^22 - 1 scale, as the table and quadratic interpolation give."""
    knots, curve = window_table()
    increment = (1 << WINDOW_BITS) // dwell
    k = np.arange(dwell, dtype=np.int64)
    position = ((increment >> 1) + k * increment) & ((1 << WINDOW_BITS) - 1)
    mirror = (position >> (WINDOW_BITS - 1)) == 1
    folded = np.where(mirror, ((1 << (WINDOW_BITS - 1)) - 1) - (position & ((1 << (WINDOW_BITS - 1)) - 1)), position)
    index = folded >> (WINDOW_BITS - 1 - TABLE_BITS)
    fraction = (folded >> (WINDOW_BITS - 1 - TABLE_BITS - FRACTION_BITS)) & ((1 << FRACTION_BITS) - 1)
    slope = knots[index + 1] - knots[index]
    step = (slope * fraction + (1 << (FRACTION_BITS - 1))) >> FRACTION_BITS
    top = fraction >> (FRACTION_BITS - ARCH_INPUT_BITS)
    arch = (top * ((1 << ARCH_INPUT_BITS) - 1 - top)) >> ARCH_INPUT_BITS
    bend = (curve[index] * arch + (1 << (BEND_SHIFT - 1))) >> BEND_SHIFT
    return (knots[index] + 1 + step - bend) >> 1


def round_coefficient(lo_value, window):
    """round(lo * w / 2^22), halves rounded up."""
    product = lo_value * window
    return ((product >> (WINDOW_SHIFT - 1)) + 1) >> 1


def demod_integer(samples, lo_cos, lo_sin, dwell):
    """Exact I and Q for a constant LO value (lo_cos, lo_sin)."""
    x = np.asarray(samples, dtype=np.int64)
    window = window_integer(dwell)
    cos_coef = round_coefficient(lo_cos, window)
    sin_coef = round_coefficient(lo_sin, window)
    return int(np.sum(x * cos_coef)), -int(np.sum(x * sin_coef))
