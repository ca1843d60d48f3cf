# =============================================================================
# tnx_calflow.py
# Calibration error terms, table images and their error bounds
# =============================================================================

import math

import numpy as np

import tnx_model as tm

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
TERM_MANT_MAX   = 32767
TERM_EXP_MIN    = -32
TERM_EXP_MAX    = 31
TERMS           = 7
SERIES_ORDER    = 10

# Half a record step of magnitude (1/2048 dB) and of phase (1/131072 turn),
# as relative errors of a complex ratio
RECORD_ROUNDING = (math.log(10.0) / 20.0) * 0.5 / 1024.0 + 2.0 * math.pi * 0.5 / 65536.0

# Window leakage of the negative-frequency image stays below -110 dB for
# tones six or more bins from 0 and fs/2, so 1e-5 covers it with margin.
IMAGE_LEAKAGE   = 1.0e-5

# First-order bounds get 10 % for the neglected second-order terms
SECOND_ORDER    = 1.1


# =============================================================================
# Table images
# =============================================================================
def term_exponent(value):
    peak = max(abs(value.real), abs(value.imag))
    if peak == 0.0:
        return TERM_EXP_MIN
    exponent = math.ceil(math.log2(peak / TERM_MANT_MAX))
    while exponent < TERM_EXP_MAX and max(abs(round(value.real / 2.0 ** exponent)),
                                          abs(round(value.imag / 2.0 ** exponent))) > TERM_MANT_MAX:
        exponent += 1
    return max(TERM_EXP_MIN, min(TERM_EXP_MAX, exponent))


def encode_term(value):
    exponent = term_exponent(value)
    re = int(round(value.real / 2.0 ** exponent))
    im = int(round(value.imag / 2.0 ** exponent))
    re = max(-TERM_MANT_MAX - 1, min(TERM_MANT_MAX, re))
    im = max(-TERM_MANT_MAX - 1, min(TERM_MANT_MAX, im))
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16) | ((exponent & 0x3F) << 32)


def quantization_error(value):
    """Largest distance between a term and its stored value."""
    return 2.0 ** term_exponent(value) * math.sqrt(0.5)


def point_block(terms):
    """512-bit image of one grid point from seven complex terms."""
    return sum(encode_term(complex(v)) << (64 * t) for t, v in enumerate(terms))


def table_lines(address, blocks):
    """mem lines (address, 32 hex digits) of a calibration table."""
    lines = []
    for k, block in enumerate(blocks):
        for beat in range(4):
            lines.append((address + 64 * k + 16 * beat, (block >> (128 * beat)) & ((1 << 128) - 1)))
    return lines


def limit_lines(address, values, high_bits=None):
    """mem lines of a limit line, optional junk in bits [31:20] of each word."""
    words = []
    for g, value in enumerate(values):
        word = value & 0xFFFFF
        if high_bits is not None:
            word |= (high_bits[g] & 0xFFF) << 20
        words.append(word)
    return [(address + 16 * beat, sum(w << (32 * i) for i, w in enumerate(words[4 * beat:4 * beat + 4])))
            for beat in range(32)]


# =============================================================================
# FIR responses
# =============================================================================
def omega(fcw):
    return 2.0 * math.pi * fcw / tm.FCW_MOD


def response(taps, fcw):
    """DTFT of taps that start at sample 0."""
    k = np.arange(len(taps))
    return complex(np.sum(np.asarray(taps, dtype=float) * np.exp(-1j * omega(fcw) * k)))


def slope_bounds(taps):
    """Bounds of the first and second derivative of a response over omega."""
    k = np.arange(len(taps), dtype=float)
    weights = np.abs(np.asarray(taps, dtype=float))
    return float(np.sum(weights * k)), float(np.sum(weights * k * k))


def convolve(*filters):
    result = np.array([1.0])
    for taps in filters:
        result = np.convolve(result, np.asarray(taps, dtype=float))
    return result


def add(first, second):
    length = max(len(first), len(second))
    result = np.zeros(length)
    result[:len(first)] += first
    result[:len(second)] += second
    return result


def trim(taps, floor=1e-12):
    taps = np.asarray(taps, dtype=float)
    keep = np.flatnonzero(np.abs(taps) > floor)
    return taps[:keep[-1] + 1] if keep.size else np.zeros(1)


# =============================================================================
# Bridge
# =============================================================================
class Bridge:
    """One-port bridge: incident path, directivity, source match and tracking."""

    def __init__(self, incident, directivity, source_match, tracking):
        self.incident = np.asarray(incident, dtype=float)
        self.directivity = np.asarray(directivity, dtype=float)
        self.source_match = np.asarray(source_match, dtype=float)
        self.tracking = np.asarray(tracking, dtype=float)

    def reflected(self, reflection):
        """Reflected-port taps for a termination given as taps (a constant is one tap).

        The source-match loop 1/(1 - E_S G) is expanded as a series, which is
        exact to within remainder(reflection) for the orders kept.
        """
        loop = convolve(self.source_match, reflection)
        series = np.array([1.0])
        power = np.array([1.0])
        for _ in range(SERIES_ORDER):
            power = np.convolve(power, loop)
            series = add(series, power)
        wave = convolve(self.tracking, reflection, series)
        return trim(convolve(self.incident, add(self.directivity, wave)))

    def remainder(self, reflection):
        loop = float(np.sum(np.abs(self.source_match))) * float(np.sum(np.abs(reflection)))
        if loop >= 1.0:
            return float("inf")
        tracking = float(np.sum(np.abs(self.tracking))) * float(np.sum(np.abs(reflection)))
        return tracking * loop ** (SERIES_ORDER + 1) / (1.0 - loop)

    def terms(self, fcw):
        return (response(self.directivity, fcw), response(self.source_match, fcw),
                response(self.tracking, fcw))


# =============================================================================
# One-port solution and correction
# =============================================================================
def one_port_terms(m_open, m_short, m_load):
    """E_D, E_S, E_T from ideal open (+1), short (-1) and load (0)."""
    a, b = m_open - m_load, m_short - m_load
    return m_load, (a + b) / (a - b), -2.0 * a * b / (a - b)


def one_port_jacobian(m_open, m_short, m_load):
    """Rows E_D, E_S, E_T; columns open, short, load."""
    a, b = m_open - m_load, m_short - m_load
    d2 = (a - b) ** 2
    ds_da, ds_db = -2.0 * b / d2, 2.0 * a / d2
    dt_da, dt_db = 2.0 * b * b / d2, -2.0 * a * a / d2
    return [[0.0, 0.0, 1.0],
            [ds_da, ds_db, -ds_da - ds_db],
            [dt_da, dt_db, -dt_da - dt_db]]


def correction_gradient(m, ed, es, et):
    """Derivatives of the corrected reflection over E_D, E_S, E_T and M."""
    x = m - ed
    den = es * x + et
    d_x = et / den ** 2
    return -d_x, -x * x / den ** 2, -x / den ** 2, d_x


def ratio_from_record(magnitude, phase):
    return 10.0 ** (magnitude / 1024.0 / 20.0) * complex(math.cos(2 * math.pi * phase / 65536.0),
                                                         math.sin(2 * math.pi * phase / 65536.0))


def record_rounded(value):
    return ratio_from_record(tm.magnitude_code(value), tm.phase_code(value))


def relative_to_db_deg(relative):
    return 20.0 / math.log(10.0) * relative, math.degrees(relative)


# =============================================================================
# Grid interpolation error of a smooth term
# =============================================================================
def interpolation_error(taps, step):
    """Linear interpolation between grid points plus the 1/256 position step."""
    first, second = slope_bounds(taps)
    step_omega = omega(step)
    return step_omega ** 2 / 8.0 * second + step_omega / 256.0 * first


# =============================================================================
# Predicted standard records
# =============================================================================
def predicted_ratio(plant, fcw, channel, dwell, settle, ramp, latency, phase=0, kind=tm.KIND_RL,
                    standard=1, mask=1, inst=0):
    """Channel-over-incident ratio that the model predicts for a standard point."""
    point = tm.Point(0, 0, fcw, phase, settle, dwell, ramp, latency, kind, standard, mask, False, None)
    values, _, _ = tm.PointPredictor(plant, inst).accumulators(point)
    return values[channel] / values[0]
