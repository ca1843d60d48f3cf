#!/usr/bin/env python3
# =============================================================================
# dtf_fxp.py
# Bit-exact NumPy model of the dtf datapath
# =============================================================================
"""Entries to bin words of tnx_dtf, with the arithmetic of tnx_dtf_prep,
tnx_dtf_kernel, tnx_sincos, tnx_dtf_seq, tnx_dtf_bfly, tnx_dtf_cmul and
tnx_dtf_twiddle, and the generated tables taken from their generators. Any
rounding step can be made exact, keeping the block shifts, headrooms and
coefficient scales of the bit-exact run, so that the error of one step can
be split off. The post unit is modelled in double precision with the
rounding of its output codes."""

import math
import os
import sys
from dataclasses import dataclass, field

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "rtl", "gen"))
sys.path.insert(0, HERE)
import gen_dtf_tables as gen_tables  # noqa: E402
import gen_sincos_rom  # noqa: E402
import dtf_model  # noqa: E402

# =============================================================================
# Formats
# =============================================================================
TOP_W          = 24
MAG_W          = TOP_W - 1
HEADROOM_TOP   = 22
TWIDDLE_FRAC   = 20
BUTTERFLY_FRAC = 2
SAFE_SHIFT     = 2
INPUT_EXP      = -22
FORWARD_LIMITS = (2965639, 5931279)
INVERSE_LIMITS = (3474463, 6948926)
MAG_CLIP       = 6144
LEVEL_W        = 21
LEVEL_LOW      = -(1 << 20)
ROTATION_ONE   = 34


@dataclass(frozen=True)
class Format:
    """Buffer component width and the coefficient path of the product stage.

    comp_w      buffer component, 24 top bits and comp_w - 24 below
    coef_w      H coefficient, signed with a symmetric clip
    scale_top   largest left shift of an H word before its rounding
    coef_frac   bits dropped from Y (top 24 bits) x H in the second multiplier
    twid_frac   bits dropped from Y x H in the twiddle multiplier, coef_frac
                plus the bits below the top 24
    coef_back   bits by which both products are shifted back beyond the
                scale of their word
    """
    comp_w: int
    coef_w: int
    scale_top: int
    coef_frac: int
    twid_frac: int
    coef_back: int

    @property
    def extra(self):
        return self.comp_w - TOP_W

    @property
    def product_exp(self):
        """Exponent step of the product stage in top-24 units, without its
        block shift."""
        return TOP_W + 4 + self.coef_frac + self.coef_back + self.extra - self.coef_w - SAFE_SHIFT


FORMATS = {
    "w28": Format(comp_w=28, coef_w=18, scale_top=10, coef_frac=11, twid_frac=15, coef_back=0),
    "w36": Format(comp_w=36, coef_w=22, scale_top=14, coef_frac=6, twid_frac=18, coef_back=1),
}


def rtl_format():
    """Format of the RTL in this tree, from its buffer component width."""
    path = os.path.join(ROOT, "rtl", "tnx_dtf_defs.vh")
    with open(path, encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 3 and words[0] == "`define" and words[1] == "TNX_DTF_BUF_COMP_W":
                width = int(words[2])
                for name, fmt in FORMATS.items():
                    if fmt.comp_w == width:
                        return name
                raise SystemExit(f"no model format for {width}-bit buffer components")
    raise SystemExit(f"TNX_DTF_BUF_COMP_W not found in {path}")


# Rounding steps that can be made exact
STEPS = ("db", "logwin", "wsum", "chirp", "sincos", "amplitude", "sample", "kernel", "twiddle",
         "stage1", "kpass", "ilater", "hcoef", "ytop", "product", "ipass", "bins", "codes")


# =============================================================================
# Tables
# =============================================================================
class Tables:
    def __init__(self):
        windows = gen_tables.WINDOWS
        self.window = {code: gen_tables.window_table(code) for _, code in windows}
        self.log_window = {code: gen_tables.log_window_table(code) for _, code in windows}
        self.exp = gen_tables.exp_table()
        self.twiddle = gen_tables.twiddle_table()
        self.sine = np.array(gen_sincos_rom.table(), dtype=np.int64)


TABLES = None


def tables():
    global TABLES
    if TABLES is None:
        TABLES = Tables()
    return TABLES


# =============================================================================
# Integer helpers
# =============================================================================
def wrap(value, bits):
    """Two's complement value of the low `bits` bits."""
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return value - ((value >> (bits - 1)) << bits)


def floor_shift(value, bits):
    """value / 2^bits floored, for integer or float arrays."""
    if np.issubdtype(np.asarray(value).dtype, np.integer):
        return np.asarray(value) >> bits
    return np.floor(np.asarray(value) / float(1 << bits))


def top_bits(value, extra):
    return floor_shift(value, extra)


def ones_magnitude(value):
    value = np.asarray(value)
    if np.issubdtype(value.dtype, np.integer):
        return np.where(value < 0, ~value, value)
    value = np.floor(value)
    return np.where(value < 0, -value - 1, value)


def headroom(measure):
    """Left shift that brings the leading one of a 23-bit magnitude to bit
    22, and 22 for a zero magnitude."""
    measure = int(measure)
    return HEADROOM_TOP - (measure.bit_length() - 1) if measure > 0 else HEADROOM_TOP


def block_shift(measure, limits):
    return 0 if measure < limits[0] else (1 if measure < limits[1] else 2)


def round_half_up(value):
    return np.floor(np.asarray(value, dtype=float) + 0.5)


def mantissa(total):
    """18-bit mantissa (1.0 at 2^17) and integer part of an exponent with 24
    fraction bits, from the 2^f table as tnx_dtf_prep reads it."""
    integer = total >> 24
    fraction = total & ((1 << 24) - 1)
    base, slope = tables().exp
    index = fraction >> 16
    mant_sum = base[index] + ((slope[index] * (fraction & 0xFFFF)) >> 16)
    mant = np.where((mant_sum >> 20) & 1 == 1, (1 << 18) - 1, (mant_sum >> 2) & ((1 << 18) - 1))
    return mant, integer


# =============================================================================
# Sine generator
# =============================================================================
def sincos(phase):
    """tnx_sincos for 24-bit phases: cosine and sine, peak 2^17 - 1."""
    table = tables().sine
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFFFF
    quadrant = phase >> 22
    address = (phase >> 13) & 511
    offset = (phase & 8191) - 4096
    sin_base = table[address]
    cos_base = table[511 - address]
    delta = wrap((offset * 51472) >> 13, 16)
    sin_corr = (delta * (cos_base >> 3)) >> 17
    cos_corr = (delta * (sin_base >> 3)) >> 17
    sin_mag = (((sin_base << 4) + sin_corr) & ((1 << 25) - 1)) >> 6
    cos_mag = (((cos_base << 4) - cos_corr) & ((1 << 25) - 1)) >> 6
    sin_mag &= (1 << 17) - 1
    cos_mag &= (1 << 17) - 1
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [sin_mag, cos_mag, -sin_mag], -cos_mag)
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [cos_mag, -sin_mag, -cos_mag], sin_mag)
    return cos, sin


def twiddle(angle, exact=False):
    """Cosine and sine of angle / 4,096 turn in 1/2^20."""
    angle = np.asarray(angle, dtype=np.int64)
    if exact:
        turn = 2.0 * np.pi * angle / 4096.0
        return np.cos(turn) * (1 << TWIDDLE_FRAC), np.sin(turn) * (1 << TWIDDLE_FRAC)
    return gen_tables.twiddle_rtl(angle, tables().twiddle)


# =============================================================================
# Jobs
# =============================================================================
@dataclass
class Job:
    n: int
    m: int
    window: int
    a: int
    b: int
    g0: int = 0
    g1: int = 0
    mask: int = 0
    codes: np.ndarray = None
    phases: np.ndarray = None
    flags: np.ndarray = None
    note: str = ""

    @property
    def log2_len(self):
        return max(6, (self.n + self.m - 2).bit_length())

    @property
    def length(self):
        return 1 << self.log2_len

    @property
    def b_signed(self):
        return self.b - (1 << 32) if self.b >> 31 else self.b

    @property
    def window_step(self):
        return (1 << 32) // (self.n + 1)

    def entry_words(self):
        codes = np.asarray(self.codes, dtype=np.int64) & 0xFFFFF
        phases = np.asarray(self.phases, dtype=np.int64) & 0xFFFF
        flags = np.asarray(self.flags, dtype=np.int64) & 0xFF
        return [int(c) | (int(p) << 20) | (int(f) << 56) for c, p, f in zip(codes, phases, flags)]


def job_from_entries(n, m, window, a, b, g0, g1, mask, words, note=""):
    words = [int(w) for w in words]
    codes = np.array([wrap(w & 0xFFFFF, 20) for w in words], dtype=np.int64)
    phases = np.array([(w >> 20) & 0xFFFF for w in words], dtype=np.int64)
    flags = np.array([(w >> 56) & 0xFF for w in words], dtype=np.int64)
    return Job(n, m, window, a & 0xFFFFFFFF, b & 0xFFFFFFFF, g0 & 0xFFFFFFFF, g1 & 0xFFFFFFFF, mask,
               codes, phases, flags, note)


# =============================================================================
# Decisions of a run
# =============================================================================
@dataclass
class Decisions:
    """Block shifts, headrooms and coefficient scales, kept from the
    bit-exact run when a step is made exact."""
    kernel_shifts: list = field(default_factory=list)
    input_shifts: list = field(default_factory=list)
    inverse_shifts: list = field(default_factory=list)
    sample_norm: int = 0
    kernel_norm: int = 0
    input_norm: int = 0
    scales: np.ndarray = None
    level_shift: int = 0


@dataclass
class Run:
    job: Job
    fmt: Format
    samples: np.ndarray
    kernel: np.ndarray
    window_sum: float
    level_shift: int
    bins: np.ndarray
    bin_re: np.ndarray
    bin_im: np.ndarray
    bin_exp: int
    decisions: Decisions
    saturated: int
    h_words: tuple = None
    y_words: tuple = None
    h_exp: int = 0
    y_exp: int = 0
    subst: int = 0
    clip: int = 0


# =============================================================================
# Datapath
# =============================================================================
class Datapath:
    def __init__(self, fmt, exact=(), decisions=None):
        self.fmt = fmt
        self.exact = set(exact)
        unknown = self.exact - set(STEPS)
        if unknown:
            raise ValueError(f"unknown steps {sorted(unknown)}")
        self.forced = decisions
        self.saturated = 0

    def is_exact(self, step):
        return step in self.exact

    # -------------------------------------------------------------------------
    # Prep unit
    # -------------------------------------------------------------------------
    def prep(self, job):
        fmt = self.fmt
        t = tables()
        n = job.n
        k = np.arange(n, dtype=np.int64)
        codes = np.asarray(job.codes, dtype=np.int64)
        subst = (np.asarray(job.flags, dtype=np.int64) & job.mask) != 0
        clip = (~subst) & (codes > MAG_CLIP)
        stored = np.where(clip, MAG_CLIP, codes)

        # Input level from the log window at the mirrored positions
        step = job.window_step
        half = np.minimum(k + 1, n - k) * step
        wlog = gen_tables.log_window_rtl(job.window, half, t.log_window)
        window_db = ((wlog >> 4) * 6165) >> 16
        windowed = stored - window_db
        kept = ~subst
        level = int(max(LEVEL_LOW, windowed[kept].max())) if kept.any() else LEVEL_LOW
        level_shift = (MAG_CLIP - level) & ((1 << LEVEL_W) - 1)
        code = wrap(stored + level_shift, LEVEL_W)

        # Phase of the entry plus the input chirp
        chirp = ((job.a << 1) * k + job.b_signed * k * k) & ((1 << 33) - 1)
        phase = ((job.phases.astype(np.int64) << 8) + (chirp >> 9) + ((chirp >> 8) & 1)) & 0xFFFFFF
        amplitude = float(1 << 17) if self.is_exact("amplitude") else float((1 << 17) - 1)
        if self.is_exact("sincos"):
            turns = phase / float(1 << 24)
            if self.is_exact("chirp"):
                turns = job.phases / 65536.0 + chirp / float(1 << 33)
            cos = np.cos(2 * np.pi * turns) * amplitude
            sin = np.sin(2 * np.pi * turns) * amplitude
        else:
            cos, sin = sincos(phase)
            if self.is_exact("chirp") or self.is_exact("amplitude"):
                turn = job.phases / 65536.0 + chirp / float(1 << 33) - phase / float(1 << 24)
                if not self.is_exact("chirp"):
                    turn = 0.0
                rotated = (cos + 1j * sin) * np.exp(2j * np.pi * turn) * (amplitude / ((1 << 17) - 1))
                cos, sin = rotated.real, rotated.imag

        # Exponent and mantissa
        exponent = code * gen_tables.EXP_K_HIGH + ((code * gen_tables.EXP_K_LOW) >> 12)
        if self.is_exact("logwin"):
            log_window = -np.log2(np.maximum(dtf_model.window(n, job.window), 1e-300))
        else:
            log_window = wlog / float(1 << 20)
        if self.is_exact("db"):
            mant = np.exp2(code * (math.log2(10.0) / 20480.0) - log_window) * (1 << 17)
            integer = np.zeros(n, dtype=np.int64)
        else:
            if self.is_exact("logwin"):
                total = exponent - np.floor(log_window * (1 << 24) + 0.5).astype(np.int64)
            else:
                total = exponent - (wlog << 4)
            mant, integer = mantissa(total)

        # Rotation and shift to the sample word, 1.0 at 2^(comp_w - 2)
        rot_re = mant * cos
        rot_im = mant * sin
        shift = (ROTATION_ONE - (fmt.comp_w - 2)) - integer
        if np.issubdtype(np.asarray(rot_re).dtype, np.integer) and not self.is_exact("sample"):
            shift = np.minimum(shift, 62)
            re = self.sample_round(rot_re, shift)
            im = self.sample_round(rot_im, shift)
        else:
            scale = np.exp2(-shift.astype(float))
            re = np.asarray(rot_re, dtype=float) * scale
            im = np.asarray(rot_im, dtype=float) * scale
            if not self.is_exact("sample"):
                re = np.floor(re + 0.5)
                im = np.floor(im + 0.5)
        limit = (1 << (fmt.comp_w - 1)) - 1
        re = np.clip(re, -limit, limit)
        im = np.clip(im, -limit, limit)
        re = np.where(subst, 0, re)
        im = np.where(subst, 0, im)

        # Window sum
        position = (k + 1) * step
        window_values = gen_tables.window_rtl(job.window, position, t.window)
        window_sum = float(window_values.sum())
        return re, im, window_sum, level_shift, int(subst.sum()), int(clip.sum())

    @staticmethod
    def sample_round(rot, shift):
        out = np.empty_like(rot)
        zero = shift <= 0
        out[zero] = rot[zero] << (-shift[zero])
        pos = ~zero
        narrow = rot[pos] >> (shift[pos] - 1)
        out[pos] = (narrow + 1) >> 1
        return out

    # -------------------------------------------------------------------------
    # Kernel generator
    # -------------------------------------------------------------------------
    def kernel(self, job):
        length = job.length
        p = np.arange(length, dtype=np.int64)
        lag = np.where(p < job.m, p, length - p)
        used = (p < job.m) | ((length - p) < job.n)
        phase33 = (job.b_signed * lag * lag) & ((1 << 33) - 1)
        amplitude = float(1 << 22) if self.is_exact("amplitude") else float((1 << 22) - 32)
        if self.is_exact("kernel"):
            turns = -phase33 / float(1 << 33)
            re = np.cos(2 * np.pi * turns) * amplitude
            im = np.sin(2 * np.pi * turns) * amplitude
        else:
            phase = (((-phase33) + 256) & ((1 << 33) - 1)) >> 9
            cos, sin = sincos(phase)
            re = cos << 5
            im = sin << 5
            if self.is_exact("amplitude"):
                re = re * (amplitude / ((1 << 22) - 32))
                im = im * (amplitude / ((1 << 22) - 32))
        re = np.where(used, re, 0)
        im = np.where(used, im, 0)
        return re, im

    # -------------------------------------------------------------------------
    # Butterfly arithmetic
    # -------------------------------------------------------------------------
    def product(self, x, w, bits, step):
        if self.is_exact(step):
            return np.asarray(x, dtype=float) * w / float(1 << bits)
        if not np.issubdtype(np.asarray(w).dtype, np.integer) or \
                not np.issubdtype(np.asarray(x).dtype, np.integer):
            return np.floor(np.asarray(x, dtype=float) * w / float(1 << bits))
        return (x * w) >> bits

    def out_round(self, value, shift, step):
        bits = BUTTERFLY_FRAC + shift
        if self.is_exact(step):
            out = np.asarray(value, dtype=float) / float(1 << bits)
        else:
            out = floor_shift(value + (1 << (bits - 1)), bits)
        limit = 1 << (self.fmt.comp_w - 1)
        over = (out >= limit) | (out < -limit)
        self.saturated += int(np.count_nonzero(over))
        return np.clip(out, -limit, limit - 1)

    def measure(self, re, im):
        extra = self.fmt.extra
        mag = np.maximum(ones_magnitude(top_bits(re, extra)), ones_magnitude(top_bits(im, extra)))
        return int(min(np.max(mag), (1 << MAG_W) - 1))

    def forward_stage(self, re, im, span, shift, step):
        a_re, b_re = re.reshape(-1, 2, span)[:, 0, :], re.reshape(-1, 2, span)[:, 1, :]
        a_im, b_im = im.reshape(-1, 2, span)[:, 0, :], im.reshape(-1, 2, span)[:, 1, :]
        angle = np.arange(span, dtype=np.int64) * (2048 // span)
        cos, sin = twiddle(angle, self.is_exact("twiddle"))
        x_re, x_im = a_re - b_re, a_im - b_im
        frac = TWIDDLE_FRAC - BUTTERFLY_FRAC
        t_re = self.product(x_re, cos, frac, step) + self.product(x_im, sin, frac, step)
        t_im = self.product(x_im, cos, frac, step) - self.product(x_re, sin, frac, step)
        s_re = (a_re + b_re) * (1 << BUTTERFLY_FRAC)
        s_im = (a_im + b_im) * (1 << BUTTERFLY_FRAC)
        out_re = np.stack([self.out_round(s_re, shift, step), self.out_round(t_re, shift, step)], axis=1)
        out_im = np.stack([self.out_round(s_im, shift, step), self.out_round(t_im, shift, step)], axis=1)
        return out_re.reshape(-1), out_im.reshape(-1)

    def inverse_stage(self, re, im, span, shift, step):
        a_re, b_re = re.reshape(-1, 2, span)[:, 0, :], re.reshape(-1, 2, span)[:, 1, :]
        a_im, b_im = im.reshape(-1, 2, span)[:, 0, :], im.reshape(-1, 2, span)[:, 1, :]
        angle = np.arange(span, dtype=np.int64) * (2048 // span)
        cos, sin = twiddle(angle, self.is_exact("twiddle"))
        frac = TWIDDLE_FRAC - BUTTERFLY_FRAC
        t_re = self.product(b_re, cos, frac, step) - self.product(b_im, sin, frac, step)
        t_im = self.product(b_im, cos, frac, step) + self.product(b_re, sin, frac, step)
        p_re = a_re * (1 << BUTTERFLY_FRAC)
        p_im = a_im * (1 << BUTTERFLY_FRAC)
        out_re = np.stack([self.out_round(p_re + t_re, shift, step), self.out_round(p_re - t_re, shift, step)], axis=1)
        out_im = np.stack([self.out_round(p_im + t_im, shift, step), self.out_round(p_im - t_im, shift, step)], axis=1)
        return out_re.reshape(-1), out_im.reshape(-1)

    def coef_scale(self, h_re, h_im):
        comp_w = self.fmt.comp_w
        mask = (1 << (comp_w - 1)) - 1
        bits = (ones_magnitude(h_re).astype(np.int64) & mask) | (ones_magnitude(h_im).astype(np.int64) & mask)
        length = np.zeros(bits.shape, dtype=np.int64)
        nonzero = bits > 0
        length[nonzero] = np.floor(np.log2(bits[nonzero].astype(float))).astype(np.int64) + 1
        # log2 of a float can round up just below a power of two
        length = np.where((length > 0) & ((np.int64(1) << np.maximum(length - 1, 0)) > bits), length - 1, length)
        return np.minimum((comp_w - 1) - length, self.fmt.scale_top)

    def coef_round(self, value, scale):
        fmt = self.fmt
        drop = fmt.comp_w - fmt.coef_w
        limit = (1 << (fmt.coef_w - 1)) - 1
        shifted = value * (1 << scale) if np.issubdtype(np.asarray(value).dtype, np.integer) \
            else np.asarray(value) * np.exp2(scale)
        if self.is_exact("hcoef"):
            return np.asarray(shifted, dtype=float) / float(1 << drop)
        rounded = floor_shift(shifted + (1 << (drop - 1)), drop)
        return np.clip(rounded, -limit, limit)

    def product_stage(self, y_re, y_im, h_re, h_im):
        fmt = self.fmt
        a_re, b_re = y_re[0::2], y_re[1::2]
        a_im, b_im = y_im[0::2], y_im[1::2]
        scale = self.coef_scale(h_re, h_im)
        if self.forced is not None:
            scale = self.forced.scales
        self.scales = scale
        scale0, scale1 = scale[0::2], scale[1::2]
        back0, back1 = scale0 + fmt.coef_back, scale1 + fmt.coef_back
        h0_re = self.coef_round(h_re[0::2], scale0)
        h0_im = self.coef_round(h_im[0::2], scale0)
        h1_re = self.coef_round(h_re[1::2], scale1)
        h1_im = self.coef_round(h_im[1::2], scale1)

        # Y x H of the first word from the top 24 bits of Y
        if self.is_exact("ytop"):
            at_re = np.asarray(a_re, dtype=float) / float(1 << fmt.extra)
            at_im = np.asarray(a_im, dtype=float) / float(1 << fmt.extra)
        else:
            at_re, at_im = top_bits(a_re, fmt.extra), top_bits(a_im, fmt.extra)
        step = "product"
        p_re = self.product(at_re, h0_re, fmt.coef_frac, step) - self.product(at_im, h0_im, fmt.coef_frac, step)
        p_im = self.product(at_im, h0_re, fmt.coef_frac, step) + self.product(at_re, h0_im, fmt.coef_frac, step)

        # Y x H of the second word through the twiddle multiplier
        frac = fmt.twid_frac
        t_re = self.product(b_re, h1_re, frac, step) - self.product(b_im, h1_im, frac, step)
        t_im = self.product(b_im, h1_re, frac, step) + self.product(b_re, h1_im, frac, step)

        # Scale back
        if self.is_exact(step) or not np.issubdtype(np.asarray(p_re).dtype, np.integer) \
                or not np.issubdtype(np.asarray(t_re).dtype, np.integer):
            p_re = self.scale_back(p_re, back0, step)
            p_im = self.scale_back(p_im, back0, step)
            t_re = self.scale_back(t_re, back1, step)
            t_im = self.scale_back(t_im, back1, step)
        else:
            p_re, p_im = p_re >> back0, p_im >> back0
            t_re, t_im = t_re >> back1, t_im >> back1
        out_re = np.stack([self.out_round(p_re + t_re, SAFE_SHIFT, step),
                           self.out_round(p_re - t_re, SAFE_SHIFT, step)], axis=1)
        out_im = np.stack([self.out_round(p_im + t_im, SAFE_SHIFT, step),
                           self.out_round(p_im - t_im, SAFE_SHIFT, step)], axis=1)
        return out_re.reshape(-1), out_im.reshape(-1)

    def scale_back(self, value, scale, step):
        value = np.asarray(value, dtype=float) / np.exp2(scale)
        return value if self.is_exact(step) else np.floor(value)

    # -------------------------------------------------------------------------
    # Passes
    # -------------------------------------------------------------------------
    def pick_shift(self, forced, index, measure, limits):
        if forced is not None:
            return forced[index]
        return block_shift(measure, limits)

    def run(self, job, keep_transforms=False):
        fmt = self.fmt
        decisions = Decisions()
        self.saturated = 0
        s_re, s_im, window_sum, level_shift, subst, clip = self.prep(job)
        k_re, k_im = self.kernel(job)
        decisions.level_shift = level_shift
        out = self.transform(k_re, k_im, s_re, s_im, job.n, job.m, job.log2_len, decisions)
        mant_re, mant_im, bin_exp, bins, transforms = out
        run = Run(job, fmt, np.asarray(s_re, dtype=float) + 1j * np.asarray(s_im, dtype=float),
                  np.asarray(k_re, dtype=float) + 1j * np.asarray(k_im, dtype=float), window_sum,
                  level_shift, bins, mant_re, mant_im, bin_exp, decisions, self.saturated,
                  subst=subst, clip=clip)
        if keep_transforms:
            run.h_words, run.y_words, run.h_exp, run.y_exp = transforms
        return run

    def transform(self, k_re, k_im, s_re, s_im, n, m, log2_len, decisions):
        """Kernel, input and inverse passes from 24-bit kernel components and
        samples in buffer units, to the top 24 bits of bins 0 to M - 1."""
        fmt = self.fmt
        length = 1 << log2_len
        forced = self.forced
        extra = fmt.extra

        # Kernel pass
        re = k_re * (1 << extra) if np.issubdtype(np.asarray(k_re).dtype, np.integer) else k_re * float(1 << extra)
        im = k_im * (1 << extra) if np.issubdtype(np.asarray(k_im).dtype, np.integer) else k_im * float(1 << extra)
        exp = INPUT_EXP
        for stage in range(1, log2_len + 1):
            if stage == 1:
                shift = SAFE_SHIFT
            else:
                shift = self.pick_shift(forced and forced.kernel_shifts, stage - 1, self.measure(re, im),
                                        FORWARD_LIMITS)
            decisions.kernel_shifts.append(shift)
            exp += shift
            re, im = self.forward_stage(re, im, length >> stage, shift, "kpass")
        h_re, h_im, h_exp = re, im, exp
        kernel_norm = forced.kernel_norm if forced else headroom(self.measure(re, im))
        decisions.kernel_norm = kernel_norm

        # Input pass
        re = np.zeros(length, dtype=np.asarray(s_re).dtype)
        im = np.zeros(length, dtype=np.asarray(s_im).dtype)
        re[:n] = s_re
        im[:n] = s_im
        sample_max = self.measure(re, im)
        sample_norm = forced.sample_norm if forced else headroom(sample_max)
        decisions.sample_norm = sample_norm
        measure = ((sample_max << sample_norm) | ((1 << sample_norm) - 1)) & ((1 << MAG_W) - 1)
        re = re * (1 << sample_norm)
        im = im * (1 << sample_norm)
        exp = INPUT_EXP - sample_norm
        for stage in range(1, log2_len + 1):
            if stage > 1:
                measure = self.measure(re, im)
            shift = self.pick_shift(forced and forced.input_shifts, stage - 1, measure, FORWARD_LIMITS)
            decisions.input_shifts.append(shift)
            exp += shift
            re, im = self.forward_stage(re, im, length >> stage, shift, "stage1" if stage == 1 else "ilater")
        y_re, y_im, y_exp = re, im, exp
        input_norm = forced.input_norm if forced else headroom(self.measure(re, im))
        decisions.input_norm = input_norm

        # Inverse pass, the product stage first
        re, im = self.product_stage(y_re * (1 << input_norm), y_im * (1 << input_norm),
                                    h_re * (1 << kernel_norm), h_im * (1 << kernel_norm))
        decisions.scales = self.scales
        decisions.inverse_shifts.append(SAFE_SHIFT)
        exp = y_exp - input_norm + h_exp - kernel_norm + fmt.product_exp + SAFE_SHIFT
        for stage in range(2, log2_len + 1):
            shift = self.pick_shift(forced and forced.inverse_shifts, stage - 1, self.measure(re, im),
                                    INVERSE_LIMITS)
            decisions.inverse_shifts.append(shift)
            exp += shift
            re, im = self.inverse_stage(re, im, 1 << (stage - 1), shift, "ipass")
        bin_exp = exp - log2_len

        # Bins carry the top 24 bits
        out_re, out_im = re[:m], im[:m]
        if self.is_exact("bins"):
            mant_re = np.asarray(out_re, dtype=float) / float(1 << extra)
            mant_im = np.asarray(out_im, dtype=float) / float(1 << extra)
        else:
            mant_re, mant_im = top_bits(out_re, extra), top_bits(out_im, extra)
        bins = (np.asarray(mant_re, dtype=float) + 1j * np.asarray(mant_im, dtype=float)) * 2.0 ** bin_exp
        return mant_re, mant_im, bin_exp, bins, ((h_re, h_im), (y_re, y_im), h_exp, y_exp)


def run_job(job, fmt, exact=(), decisions=None, keep_transforms=False):
    return Datapath(fmt, exact, decisions).run(job, keep_transforms)


# =============================================================================
# Reference and output values
# =============================================================================
@dataclass
class Reference:
    x: np.ndarray
    level: float
    window_sum: float
    weights: np.ndarray


def output_turns(job, m):
    """g0 + g1 m + b m^2 / 2 in turns, reduced exactly."""
    word = (2 * job.g0 + 2 * job.g1 * m + job.b_signed * m * m) & ((1 << 33) - 1)
    return word / float(1 << 33)


def reference(job):
    """Double-precision evaluation of the transform definition with the
    window from its formula, by an exact-phase Bluestein convolution."""
    n, m = job.n, job.m
    k = np.arange(n, dtype=np.int64)
    used = np.where(job.codes > MAG_CLIP, MAG_CLIP, job.codes)
    subst = (job.flags & job.mask) != 0
    g = np.where(subst, 0.0, 10.0 ** (used / 20480.0) * np.exp(2j * np.pi * job.phases / 65536.0))
    w = dtf_model.window(n, job.window)
    x = w * g
    chirp_in = ((job.a << 1) * k + job.b_signed * k * k) & ((1 << 33) - 1)
    y = x * np.exp(2j * np.pi * chirp_in / float(1 << 33))
    size = 1 << max(6, (n + m - 2).bit_length())
    lag = np.arange(size, dtype=np.int64)
    lag = np.where(lag < m, lag, lag - size)
    h = np.exp(-2j * np.pi * ((job.b_signed * lag * lag) & ((1 << 33) - 1)) / float(1 << 33))
    v = np.fft.ifft(np.fft.fft(np.concatenate([y, np.zeros(size - n)])) * np.fft.fft(h))[:m]
    bins = np.arange(m, dtype=np.int64)
    out = v * np.exp(2j * np.pi * output_turns(job, bins))
    return Reference(out, float(np.sum(w * np.abs(g))), float(np.sum(w)), w)


def direct_reference(job):
    """The transform definition summed term by term, for checking."""
    k = np.arange(job.n, dtype=np.int64)[:, None]
    used = np.where(job.codes > MAG_CLIP, MAG_CLIP, job.codes)
    subst = (job.flags & job.mask) != 0
    g = np.where(subst, 0.0, 10.0 ** (used / 20480.0) * np.exp(2j * np.pi * job.phases / 65536.0))
    x = dtf_model.window(job.n, job.window) * g
    out = np.zeros(job.m, dtype=complex)
    for m0 in range(0, job.m, 256):
        m = np.arange(m0, min(m0 + 256, job.m), dtype=np.int64)[None, :]
        word = (job.a * k + job.b * ((k * m) & 0xFFFFFFFF)) & 0xFFFFFFFF
        out[m0:m0 + m.shape[1]] = x @ np.exp(2j * np.pi * word / 2.0 ** 32)
    bins = np.arange(job.m, dtype=np.int64)
    word = (job.g0 + job.g1 * bins) & 0xFFFFFFFF
    return out * np.exp(2j * np.pi * word / 2.0 ** 32)


def output_values(run, ref, exact_codes=False, exact_gain=False):
    """Values rebuilt from the output codes as the specification does, with
    the post unit in double precision and the rounding of its codes."""
    job = run.job
    bins = np.arange(job.m, dtype=np.int64)
    window_sum = run.window_sum
    if window_sum >= (1 << 23):
        window_sum = float(int(window_sum + 32) >> 6 << 6)
    if exact_gain:
        window_sum = ref.window_sum * (1 << 17)
    magnitude = np.abs(run.bins)
    zero = (run.bin_re == 0) & (run.bin_im == 0)
    with np.errstate(divide="ignore"):
        code = 20480.0 * np.log10(np.maximum(magnitude, 1e-300) * (1 << 17) / window_sum) - run.level_shift
    angle = np.angle(run.bins) / (2 * np.pi)
    turns = output_turns(job, bins) + angle
    if not exact_codes:
        code = round_half_up(code)
        turns = np.floor(turns * 65536.0 + 0.5) / 65536.0
    value = ref.window_sum * 10.0 ** (code / 20480.0) * np.exp(2j * np.pi * turns)
    return np.where(zero, 0.0, value)


FLOOR = 10.0 ** (-85.0 / 20.0)
ROUNDING_TERM = 1.05e-4


def shares(values, ref):
    """Complex error of every bin as a share of its allowed error."""
    limit = FLOOR * ref.level + ROUNDING_TERM * np.abs(ref.x)
    return np.abs(values - ref.x) / limit


# =============================================================================
# Split of the error by step
# =============================================================================
def split(job, fmt, steps=STEPS, bins=None):
    """Error of each step alone at the given bins, in units of the
    transform: the run in which only that step rounds, less the run in
    which none does. The amplitude of the sine generator (2^17 - 1) stays in
    both, so that repeated kernel words keep their values, and is a step of
    its own against the exact run. The block shifts, headrooms and
    coefficient scales of the bit-exact run are kept."""
    ref = reference(job)
    fixed = run_job(job, fmt)
    decisions = fixed.decisions
    everything = set(STEPS)
    base_steps = everything - {"amplitude"}
    base = run_job(job, fmt, base_steps, decisions)
    base_values = output_values(base, ref, exact_codes=True, exact_gain=True)
    result = {}
    for step in steps:
        if step == "codes":
            diff = output_values(base, ref, exact_gain=True) - base_values
        elif step == "wsum":
            diff = output_values(base, ref, exact_codes=True) - base_values
        elif step == "amplitude":
            exact = run_job(job, fmt, everything, decisions)
            diff = base_values - output_values(exact, ref, exact_codes=True, exact_gain=True)
        else:
            alone = run_job(job, fmt, base_steps - {step}, decisions)
            diff = output_values(alone, ref, exact_codes=True, exact_gain=True) - base_values
        result[step] = diff if bins is None else diff[bins]
    return ref, fixed, base_values, result


# =============================================================================
# Transform unit bench
# =============================================================================
def fft_bench_jobs(stim, fmt):
    """Jobs of a tb_dtf_fft stimulus file: 24-bit kernel components and
    samples in buffer units."""
    jobs = []
    with open(stim, encoding="ascii") as handle:
        lines = handle.read().split("\n")
    index = 0
    mask = (1 << 24) - 1
    while index < len(lines):
        fields = lines[index].split()
        index += 1
        if not fields:
            continue
        log2_len, n, m, event = int(fields[1]), int(fields[2]), int(fields[3]), int(fields[7])
        half = 1 << (log2_len - 1)
        k_re = np.zeros(2 * half, dtype=np.int64)
        k_im = np.zeros(2 * half, dtype=np.int64)
        for i in range(half):
            value = int(lines[index], 16)
            index += 1
            for position, word in ((i, value & ((1 << 48) - 1)), (i + half, value >> 48)):
                k_re[position] = int(wrap(word & mask, 24))
                k_im[position] = int(wrap((word >> 24) & mask, 24))
        width = fmt.comp_w
        words = [int(lines[index + k], 16) for k in range(n)]
        index += n
        s_re = np.array([int(wrap(w & ((1 << width) - 1), width)) for w in words], dtype=np.int64)
        s_im = np.array([int(wrap(w >> width, width)) for w in words], dtype=np.int64)
        jobs.append((log2_len, n, m, event, k_re, k_im, s_re, s_im))
    return jobs


def fft_bench_bins(out):
    bins = {}
    with open(out, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "bin":
                bins.setdefault(int(fields[1]), {})[int(fields[2])] = int(fields[3], 16)
    return bins


def check_fft_bench(stim, out, fmt):
    """Compares the model's bin words with those of a tb_dtf_fft run. Returns
    the numbers of jobs and bins compared and the list of differences."""
    jobs = fft_bench_jobs(stim, fmt)
    bins = fft_bench_bins(out)
    compared_jobs = compared_bins = 0
    differences = []
    for index, (log2_len, n, m, event, k_re, k_im, s_re, s_im) in enumerate(jobs):
        if event != 0:
            continue
        words = bins.get(index, {})
        if len(words) != m:
            differences.append(f"job {index}: {len(words)} bins in the trace, expected {m}")
            continue
        path = Datapath(fmt)
        mant_re, mant_im, bin_exp, _, _ = path.transform(k_re, k_im, s_re, s_im, n, m, log2_len, Decisions())
        for bin_index in range(m):
            word = words[bin_index]
            got = (int(wrap(word & ((1 << 24) - 1), 24)), int(wrap((word >> 24) & ((1 << 24) - 1), 24)),
                   int(wrap(word >> 48, 8)))
            model = (int(mant_re[bin_index]), int(mant_im[bin_index]), int(wrap(bin_exp, 8)))
            if got != model:
                differences.append(f"job {index} bin {bin_index}: trace {got}, model {model}")
        compared_jobs += 1
        compared_bins += m
    return compared_jobs, compared_bins, differences


# =============================================================================
# Prep unit bench
# =============================================================================
def check_prep_bench(mode, seed, out, fmt):
    """Compares the model's samples, kernel pairs, window sum, counts and
    level shift with those of a tb_dtf_prep run."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "dtf_prep"))
    import prep_model
    jobs = prep_model.generate(mode, seed)
    blocks, finished = prep_model.parse_output(out)
    differences = [] if finished else ["no END line"]
    compared = 0
    for index, spec in enumerate(jobs):
        block = blocks.get(index)
        if block is None:
            differences.append(f"job {index}: not in the trace")
            continue
        job = job_from_entries(spec["n"], spec["m"], spec["window"], spec["a"], spec["b"], 0, 0,
                               spec["mask"], spec["entries"])
        path = Datapath(fmt)
        s_re, s_im, window_sum, level_shift, subst, clip = path.prep(job)
        k_re, k_im = path.kernel(job)
        samples = {row[0]: (row[1], row[2]) for row in block["S"]}
        for k in range(job.n):
            if samples.get(k) != (int(s_re[k]), int(s_im[k])):
                differences.append(f"job {index} sample {k}: trace {samples.get(k)}, "
                                   f"model {(int(s_re[k]), int(s_im[k]))}")
        half = job.length // 2
        for row in block["K"]:
            i = row[0]
            model = [int(k_re[i]), int(k_im[i]), int(k_re[i + half]), int(k_im[i + half])]
            if row[1:5] != model:
                differences.append(f"job {index} pair {i}: trace {row[1:5]}, model {model}")
        if len(block["K"]) != half:
            differences.append(f"job {index}: {len(block['K'])} kernel pairs, expected {half}")
        results = [int(window_sum), subst, clip, level_shift]
        if block["W"] != results:
            differences.append(f"job {index}: window sum, counts and shift {block['W']}, model {results}")
        compared += 1
    return compared, differences


# =============================================================================
# Top-level cases
# =============================================================================
REG_CTRL, REG_IN_ADDR_LO, REG_IN_STRIDE, REG_IN_RING, REG_IN_START = 0x004, 0x040, 0x048, 0x04C, 0x050
REG_IN_COUNT, REG_IN_MASK, REG_JOB_CTRL = 0x054, 0x058, 0x05C
REG_CHIRP_A, REG_CHIRP_B, REG_PHASE_G0, REG_PHASE_G1, REG_OUT_COUNT = 0x060, 0x064, 0x068, 0x06C, 0x078


def case_jobs(path):
    """Jobs submitted by a case file made of mem64 and wr lines, in order.
    Refused submits are not recognised, so a case is expected to submit
    only legal jobs."""
    memory = {}
    regs = {REG_IN_STRIDE: 8, REG_IN_COUNT: 2, REG_OUT_COUNT: 1}
    jobs = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if words[0] == "mem64":
                address = int(words[1], 16)
                for offset, value in enumerate(words[2:]):
                    memory[address + 8 * offset] = int(value, 16)
            elif words[0] == "wr":
                address, data = int(words[1], 16), int(words[2], 16)
                regs[address] = data
                if address == REG_CTRL and data & 1 and not data & 2:
                    n, m = regs[REG_IN_COUNT] & 0xFFF, regs[REG_OUT_COUNT] & 0xFFF
                    ring = regs.get(REG_IN_RING, 0) & 0x1F
                    base = regs.get(REG_IN_ADDR_LO, 0)
                    stride = regs[REG_IN_STRIDE] & 0x1FFF
                    start = regs.get(REG_IN_START, 0) & 0xFFFF
                    words64 = []
                    for k in range(n):
                        index = (start + k) % (1 << ring) if ring else start + k
                        words64.append(memory.get(base + index * stride, 0))
                    jobs.append(job_from_entries(n, m, regs.get(REG_JOB_CTRL, 0) & 7, regs.get(REG_CHIRP_A, 0),
                                                 regs.get(REG_CHIRP_B, 0), regs.get(REG_PHASE_G0, 0),
                                                 regs.get(REG_PHASE_G1, 0), regs.get(REG_IN_MASK, 0) & 0xFF,
                                                 words64, note=os.path.basename(path)))
    return jobs


# =============================================================================
# Bounds
# =============================================================================
# Block shift invariant: a stage that shifts by s >= 1 saw an input component
# of at least (2^23 - 512) 2^(s-1) / g, and its largest output is at least as
# large, so its top-24 step is at most KAPPA times its largest output.
KAPPA_FORWARD = 4.0 * math.sqrt(2.0) / ((1 << 23) - 512)
KAPPA_INVERSE = 2.0 * (1.0 + math.sqrt(2.0)) / ((1 << 23) - 512)
KERNEL_AMPLITUDE = 1.0 - 2.0 ** -17
# The largest windowed sample of a job converts at most 2.80 codes below
# full scale (Tayberry-NEXT Engine Design Description, section 7.5), so P in
# sample units is at least this much
P_SAMPLE_MIN = 10.0 ** ((MAG_CLIP - 2.80) / 20480.0) * (1.0 - 1e-5)
PHASE_STEP = 2.0 * math.pi * 2.0 ** -25

ROW_ORDER = ("db", "logwin", "chirp", "sincos", "sample", "kernel", "twiddle", "stage1", "kpass",
             "ilater", "hcoef", "ytop", "product", "ipass", "bins")
ROW_NAMES = {
    "db": "dB to linear", "logwin": "log window", "chirp": "input chirp phase",
    "sincos": "sample sine and cosine", "sample": "sample rounding", "kernel": "kernel values",
    "twiddle": "twiddles", "stage1": "first input stage", "kpass": "kernel pass",
    "ilater": "later input stages", "hcoef": "H coefficients", "ytop": "Y to 24 bits",
    "product": "product stage", "ipass": "later inverse stages", "bins": "bins to 24 bits",
    "wsum": "window sum", "codes": "output codes",
}


@dataclass
class TableFigures:
    sincos: float
    sincos_shape: float
    exp_table: float
    exp_constant: float
    log_window: float
    window_gain: tuple
    twiddle: float


def table_figures():
    """Worst errors of the generated tables and the sine generator, over
    every value their inputs can take."""
    t = tables()
    worst = shape = 0.0
    for start in range(0, 1 << 24, 1 << 21):
        phase = np.arange(start, start + (1 << 21), dtype=np.int64)
        cos, sin = sincos(phase)
        exact = np.exp(2j * np.pi * phase / float(1 << 24))
        value = cos + 1j * sin
        worst = max(worst, float(np.max(np.abs(value / float(1 << 17) - exact))))
        shape = max(shape, float(np.max(np.abs(value / float((1 << 17) - 1) - exact))))

    fraction = np.arange(1 << 24, dtype=np.int64)
    mant, _ = mantissa(fraction)
    exp_table = float(np.max(np.abs(mant / float(1 << 17) / np.exp2(fraction / float(1 << 24)) - 1.0)))
    code = np.arange(-(1 << 19), 121420, dtype=np.int64)
    exponent = code * gen_tables.EXP_K_HIGH + ((code * gen_tables.EXP_K_LOW) >> 12)
    exp_constant = float(np.max(np.abs(exponent / float(1 << 24) - code * math.log2(10.0) / 20480.0))) * math.log(2.0)

    log_window = 0.0
    gain_low = gain_high = 0.0
    for n in range(2, 2049):
        step = (1 << 32) // (n + 1)
        k = np.arange(n, dtype=np.int64)
        for code_w in range(4):
            values = gen_tables.window_rtl(code_w, (k + 1) * step, t.window)
            total = int(values.sum())
            if total >= (1 << 23):
                total = (total + 32) >> 6 << 6
            formula = dtf_model.window(n, code_w)
            gain = formula.sum() * (1 << 17) / total - 1.0
            gain_low, gain_high = min(gain_low, gain), max(gain_high, gain)
            if code_w:
                half = np.minimum(k + 1, n - k) * step
                wlog = gen_tables.log_window_rtl(code_w, half, t.log_window)
                log_window = max(log_window, float(np.max(np.abs(np.exp2(-wlog / float(1 << 20)) / formula - 1.0))))
    angle = np.arange(4096)
    cos, sin = twiddle(angle)
    twiddle_error = float(np.max(np.abs((cos + 1j * sin) / float(1 << 20) - np.exp(2j * np.pi * angle / 4096.0))))
    return TableFigures(worst, shape, exp_table, exp_constant, log_window, (gain_low, gain_high), twiddle_error)


def row_bounds(fmt, figures, n, log2_len, kernel_len):
    """Worst-case error of each row at one bin, in units of P, for a job of
    N entries, transform length L and kernel support K = N + M - 1. Bounds
    are first order in the errors."""
    length = 1 << log2_len
    extra = 2.0 ** -fmt.extra
    big_k = float(kernel_len)
    root = math.sqrt(length * big_k)
    lsb_product = 2.0 ** (fmt.product_exp - 42) * big_k
    bounds = {
        "db": figures.exp_table + figures.exp_constant,
        "logwin": figures.log_window,
        "chirp": PHASE_STEP,
        "sincos": figures.sincos_shape,
        "sample": n * math.sqrt(0.5) * 2.0 ** -(fmt.comp_w - 2) / P_SAMPLE_MIN,
        "kernel": figures.sincos_shape + PHASE_STEP,
        "twiddle": 3 * (log2_len - 1) * figures.twiddle * math.sqrt(big_k),
        "stage1": 0.75 * math.sqrt(2.0) * extra * KAPPA_FORWARD * min(big_k, root * 2.0 ** -0.5),
        "kpass": sum((0.625 if stage == 1 else 1.0) * math.sqrt(2.0) * extra
                     * max(2.0 ** -20 / KERNEL_AMPLITUDE,
                           0.0 if stage == 1 else KAPPA_FORWARD * min(2.0 ** stage, big_k))
                     for stage in range(1, log2_len + 1)),
        "ilater": sum(math.sqrt(2.0) * extra * KAPPA_FORWARD * min(big_k, root * 2.0 ** (-stage / 2.0))
                      for stage in range(2, log2_len + 1)),
        "hcoef": math.sqrt(0.5) * 1.0001 * (2.0 ** -(fmt.coef_w - 2) * math.sqrt(big_k)
                                            + 2.0 ** (2 - fmt.coef_w - fmt.scale_top) * big_k),
        "ytop": 2.0 ** -22 * math.sqrt(big_k),
        "product": 0.75 * math.sqrt(2.0) / 2.0 * extra * lsb_product,
        "ipass": sum(math.sqrt(2.0) * extra * max(KAPPA_INVERSE * min(length, 2.0 ** stage * big_k), lsb_product)
                     * 2.0 ** (log2_len - stage) / length for stage in range(2, log2_len + 1)),
        "bins": math.sqrt(2.0) * max(KAPPA_INVERSE, lsb_product / length),
    }
    return bounds


def worst_bounds(fmt, figures):
    """Each row's bound at its worst legal job."""
    worst = {}
    for log2_len in range(6, 13):
        length = 1 << log2_len
        kernel_len = min(length, 4095)
        n = min(2048, kernel_len)
        for row, value in row_bounds(fmt, figures, n, log2_len, kernel_len).items():
            worst[row] = max(worst.get(row, 0.0), value)
    return worst


def gain_figures(figures):
    """Gain of every bin: the sample and kernel amplitudes of 2^17 - 1 and
    2^22 - 32 and the window sum."""
    amplitude = (1.0 - 2.0 ** -17) ** 2
    low = amplitude * (1.0 + figures.window_gain[0]) - 1.0
    high = amplitude * (1.0 + figures.window_gain[1]) - 1.0
    return low, high


def kernel_support(job):
    return job.n + job.m - 1


def row_errors(job, fmt, rows=ROW_ORDER):
    """Worst error of each row alone over the bins, in units of P, and the
    largest difference between the bit-exact error and the sum of the
    errors of every step but the code rounding."""
    steps = tuple(step for step in STEPS if step != "codes")
    ref, fixed, _, parts = split(job, fmt, steps)
    errors = {}
    for row in rows:
        error = np.abs(parts[row])
        worst = int(np.argmax(error))
        errors[row] = (float(error[worst]) / ref.level, worst)
    total = output_values(fixed, ref, exact_codes=True) - ref.x
    residual = float(np.max(np.abs(total - sum(parts.values())))) / ref.level
    return errors, ref, residual


# =============================================================================
# Job search
# =============================================================================
SUBSTITUTED = 1 << 56
MASK_SUBST = 0x01


def make_job(n, m, window, a, b, strong, weak=None, g0=0, g1=0, note=""):
    """A job whose entries are given as {k: (code, phase)}. The other
    entries are substituted, or kept at the (code, phase) of weak."""
    words = []
    for k in range(n):
        if k in strong:
            code, phase = strong[k]
            words.append((int(code) & 0xFFFFF) | ((int(phase) & 0xFFFF) << 20))
        elif weak is not None:
            words.append((int(weak[0]) & 0xFFFFF) | ((int(weak[1]) & 0xFFFF) << 20))
        else:
            words.append(SUBSTITUTED)
    return job_from_entries(n, m, window, a, b, g0, g1, MASK_SUBST, words, note)


def cancel_phase(job_a, job_b, k1, k2, m0, phase1):
    """Entry phase of k2 that opposes entry k1 at bin m0."""
    turns = phase1 / 65536.0 + (job_a * (k1 - k2) + job_b * (k1 - k2) * m0) / 2.0 ** 32 + 0.5
    return int(round(turns * 65536.0)) & 0xFFFF


def score(job, fmt, exact_codes=True):
    """Largest share of the allowed error over the bins, and its bin. With
    exact_codes the output codes are not rounded, so the share is that of
    the datapath up to the bin words and the window sum."""
    ref = reference(job)
    if ref.level == 0.0:
        return 0.0, 0
    values = output_values(run_job(job, fmt), ref, exact_codes=exact_codes)
    share = shares(values, ref)
    worst = int(np.argmax(share))
    return float(share[worst]), worst


def random_shape(rng, family):
    if family == "short":
        n = int(rng.integers(2, 33))
        m = int(rng.integers(1, 65 - n + 1))
    elif family == "full" or rng.random() < 0.4:
        n, m = 2048, 2048
    else:
        n = int(rng.integers(2, 2049))
        m = int(rng.integers(1, min(2048, 4096 - n) + 1))
    return n, m


B_SPECIAL = (0, 0x80000000, 0x40000000, 0xC0000000, 0x20000000, 0x10000000, 0x55555555, 1, 0xFFFFFFFF)


def random_b(rng, family, n, m):
    if family in ("b0", "full"):
        return 0
    if family == "period":
        return int(B_SPECIAL[int(rng.integers(1, len(B_SPECIAL)))])
    pick = rng.random()
    if pick < 0.15:
        return int(B_SPECIAL[int(rng.integers(0, len(B_SPECIAL)))])
    if pick < 0.5:
        # Spans of the profile near the whole range
        return int(round(2.0 ** 32 / (rng.uniform(0.5, 2.0) * (n + m)))) * int(rng.choice([1, -1])) & 0xFFFFFFFF
    return int(rng.integers(0, 1 << 32))


def random_job(rng, family):
    """One job of a family, built by aligned_job: two strong entries that
    cancel at one bin, with the others substituted or kept weak at one code
    and phase, so that their rounding ties."""
    n, m = random_shape(rng, family)
    window = int(rng.integers(0, 4))
    b = random_b(rng, family, n, m)
    weak = None
    if family == "weak" or (family != "short" and rng.random() < 0.25):
        weak = (int(rng.integers(-200000, -100000)), int(rng.integers(0, 1 << 16)))
    job, keys = aligned_job(rng, n, m, window, b, weak)
    job.note = family
    return job, keys


def perturb(rng, job, keys):
    """A neighbour of a searched job: one strong entry moved by a few codes
    or phase steps, the weak level or phase, or the chirp word."""
    k1, k2, _ = keys
    codes = job.codes.copy()
    phases = job.phases.copy()
    b = job.b
    pick = rng.random()
    k = k1 if rng.random() < 0.5 else k2
    if pick < 0.35:
        phases[k] = (phases[k] + int(rng.integers(-40, 41))) & 0xFFFF
    elif pick < 0.6:
        codes[k] = codes[k] + int(rng.integers(-30, 31))
    elif pick < 0.75:
        delta = int(rng.integers(-2000, 2001))
        codes[k1] += delta
        codes[k2] += delta
    elif pick < 0.85 and ((job.flags & job.mask) == 0).sum() > 2:
        weak = np.ones(job.n, dtype=bool)
        weak[[k1, k2]] = False
        codes[weak] = codes[weak] + int(rng.integers(-200, 201))
        phases[weak] = (phases[weak] + int(rng.integers(-300, 301))) & 0xFFFF
    elif b not in (0, 0x80000000):
        b = (b + int(rng.integers(-(1 << 12), (1 << 12) + 1))) & 0xFFFFFFFF
    else:
        phases[k] = (phases[k] + int(rng.integers(-400, 401))) & 0xFFFF
    codes = np.clip(codes, -(1 << 19), 6144)
    neighbour = Job(job.n, job.m, job.window, job.a, b, job.g0, job.g1, job.mask, codes, phases,
                    job.flags.copy(), job.note)
    return neighbour


FAMILIES = ("pair", "b0", "period", "short", "full", "weak")


def search(fmt, seed, starts, steps, log=None):
    """Random starts in every family, then a local search from the best
    start of each family. Returns the best job of each family with its
    share and bin."""
    rng = np.random.default_rng(seed)
    best = {}
    for family in FAMILIES:
        found = []
        for _ in range(starts):
            job, keys = random_job(rng, family)
            value, worst = score(job, fmt)
            found.append((value, worst, job, keys))
        found.sort(key=lambda item: -item[0])
        value, worst, job, keys = found[0]
        for _ in range(steps):
            candidate = perturb(rng, job, keys)
            candidate_value, candidate_worst = score(candidate, fmt)
            if candidate_value > value:
                value, worst, job = candidate_value, candidate_worst, candidate
        best[family] = (value, worst, job, keys)
        if log:
            log(f"search {family}: {value:.3f} of the allowed error at bin {worst}, N {job.n} M {job.m} "
                f"window {job.window} b 0x{job.b:08X}")
    return best


def entry_turns(job, k, phase):
    """24-bit phase of entry k for entry phases `phase`, and its exact value
    in turns."""
    chirp = ((job.a << 1) * k + job.b_signed * k * k) & ((1 << 33) - 1)
    phase = np.asarray(phase, dtype=np.int64)
    rounded = ((phase << 8) + (chirp >> 9) + ((chirp >> 8) & 1)) & 0xFFFFFF
    return rounded, phase / 65536.0 + chirp / float(1 << 33)


def sincos_error(rounded, turns):
    cos, sin = sincos(rounded)
    return (cos + 1j * sin) / (((1 << 17) - 1) * np.exp(2j * np.pi * turns)) - 1.0


def db_error(raised, wlog):
    """Relative error of the mantissa and shift of raised codes against
    10^(c / 20480) x 2^(-wlog / 2^20)."""
    raised = np.asarray(raised, dtype=np.int64)
    exponent = raised * gen_tables.EXP_K_HIGH + ((raised * gen_tables.EXP_K_LOW) >> 12)
    total = exponent - (np.int64(wlog) << 4)
    mant, integer = mantissa(total)
    value = mant / float(1 << 17) * np.exp2(integer.astype(float))
    return value / np.exp2(raised * math.log2(10.0) / 20480.0 - wlog / float(1 << 20)) - 1.0


def aligned_job(rng, n, m, window, b, weak=None):
    """Two strong entries that cancel at one bin, placed and phased so that
    the errors of their kernel words, log window, dB conversion and sine and
    cosine add there."""
    t = tables()
    probe = make_job(n, m, window, 0, b, {})
    length = probe.length
    exact_kernel = Datapath(FORMATS["w36"], {"kernel"}).kernel(probe)
    fixed_kernel = Datapath(FORMATS["w36"]).kernel(probe)
    exact_h = exact_kernel[0] + 1j * exact_kernel[1]
    kernel_error = (fixed_kernel[0] + 1j * fixed_kernel[1]) / np.where(exact_h == 0, 1, exact_h) - 1.0
    k = np.arange(n, dtype=np.int64)
    step = probe.window_step
    wlog = gen_tables.log_window_rtl(window, np.minimum(k + 1, n - k) * step, t.log_window)
    window_error = np.exp2(-wlog / float(1 << 20)) / dtf_model.window(n, window) - 1.0
    attenuation = ((wlog >> 4) * 6165) >> 16
    usable = attenuation < 20000

    # Bin and pair with the largest difference of fixed errors
    m0 = int(rng.integers(0, m))
    lag = (m0 - k) % length
    fixed = kernel_error[lag] + window_error
    candidates = np.flatnonzero(usable)
    direction = np.exp(2j * np.pi * rng.random())
    projection = np.real(fixed[candidates] * np.conj(direction))
    k1 = int(candidates[np.argmax(projection)])
    k2 = int(candidates[np.argmin(projection)])
    if k1 == k2:
        k2 = int(candidates[(np.argmin(projection) + 1) % len(candidates)])

    # Phase of entry 1, the other follows by the cancellation
    phase1 = np.arange(1 << 16, dtype=np.int64)
    phase2 = (phase1 + cancel_phase(0, b, k1, k2, m0, 0)) & 0xFFFF
    rounded1, turns1 = entry_turns(probe, k1, phase1)
    rounded2, turns2 = entry_turns(probe, k2, phase2)
    total = fixed[k1] - fixed[k2] + sincos_error(rounded1, turns1) - sincos_error(rounded2, turns2)

    # Codes: equal windowed codes at the top, each moved down by a few codes
    offsets = np.arange(-160, 1, dtype=np.int64)
    raised1 = MAG_CLIP + int(attenuation[k1]) + offsets
    raised2 = MAG_CLIP + int(attenuation[k2]) + offsets
    error1 = db_error(raised1, int(wlog[k1]))
    error2 = db_error(raised2, int(wlog[k2]))
    spread = error1[:, None] - error2[None, :]
    close = np.abs(offsets[:, None] - offsets[None, :]) <= 8
    best = (0.0, 0, 0, 0)
    for pick in np.argsort(-np.abs(total))[:64]:
        value = np.abs(total[pick] + np.where(close, spread, np.nan))
        index = np.nanargmax(value)
        if value.flat[index] > best[0]:
            best = (float(value.flat[index]), int(pick), *np.unravel_index(index, value.shape))
    _, pick, i1, i2 = best
    level = -int(max(attenuation[k1], attenuation[k2]))
    strong = {k1: (MAG_CLIP + level + int(attenuation[k1]) + int(offsets[i1]) - MAG_CLIP, int(phase1[pick])),
              k2: (MAG_CLIP + level + int(attenuation[k2]) + int(offsets[i2]) - MAG_CLIP, int(phase2[pick]))}
    return make_job(n, m, window, 0, b, strong, weak, note="aligned"), (k1, k2, m0)


def row_score(job, fmt, row):
    """Error of one row alone at its worst bin, in units of P, with the bin."""
    ref, _, _, parts = split(job, fmt, (row,))
    error = np.abs(parts[row])
    worst = int(np.argmax(error))
    return float(error[worst]) / ref.level, worst


SEARCH_ROWS = ("twiddle", "hcoef", "ytop", "kpass", "product", "ipass", "bins", "stage1", "ilater",
               "sincos", "kernel", "db", "logwin")


def row_search(fmt, seed, starts, steps, figures, log=None):
    """For each row, random starts over the families and a local search
    on that row's own error. Every job seen is held against the row's
    bound."""
    rng = np.random.default_rng(seed)
    found = {}
    checked = 0
    beaten = []
    for row in SEARCH_ROWS:
        best = None
        for index in range(starts):
            family = FAMILIES[index % len(FAMILIES)]
            job, keys = random_job(rng, family)
            value, worst = row_score(job, fmt, row)
            checked += 1
            bound = row_bounds(fmt, figures, job.n, job.log2_len, kernel_support(job))[row]
            if value > bound:
                beaten.append((row, value, bound, job))
            if best is None or value > best[0]:
                best = (value, worst, job, keys)
        value, worst, job, keys = best
        for _ in range(steps):
            candidate = perturb(rng, job, keys)
            candidate_value, candidate_worst = row_score(candidate, fmt, row)
            checked += 1
            bound = row_bounds(fmt, figures, candidate.n, candidate.log2_len, kernel_support(candidate))[row]
            if candidate_value > bound:
                beaten.append((row, candidate_value, bound, candidate))
            if candidate_value > value:
                value, worst, job = candidate_value, candidate_worst, candidate
        found[row] = (value, worst, job)
        if log:
            log(f"row {row}: {value:.3g} P at bin {worst}, {describe(job)}")
    return found, checked, beaten


def describe(job):
    kept = np.flatnonzero((job.flags & job.mask) == 0)
    strong = [int(k) for k in kept if job.codes[k] > -20000][:4]
    return (f"N {job.n} M {job.m} window {job.window} a 0x{job.a:08X} b 0x{job.b:08X}, strong entries "
            f"{', '.join(f'{k} (code {int(job.codes[k])}, phase {int(job.phases[k])})' for k in strong)}, "
            f"{len(kept) - len(strong)} other entries kept")


# =============================================================================
# Case files
# =============================================================================
IN_BASE = 0x100000
OUT_BASE = 0x800000
JOB_SPACING = (0x10000, 0x4000)


def job_cycles(job):
    return 3 * (job.length // 2) * job.log2_len + 2 * job.m + 4 * job.n + 2000


def case_text(title, seed, jobs, comments):
    """A top-level case that loads and runs the jobs one after the other,
    in the format of the distance-to-fault bench."""
    limits = [4 * job_cycles(job) for job in jobs]
    lines = [f"# {title}", "# Written by dv/dtf/model/dtf_fxp.py budget --write-cases", f"seed {seed}",
             f"timeout {sum(limits) + 20000}", ""]
    for number, (job, comment, limit) in enumerate(zip(jobs, comments, limits)):
        lines += ["", f"# {comment}"]
        in_addr = IN_BASE + number * JOB_SPACING[0]
        out_addr = OUT_BASE + number * JOB_SPACING[1]
        words = job.entry_words()
        for start in range(0, len(words), 8):
            run = " ".join(f"0x{word:016X}" for word in words[start:start + 8])
            lines.append(f"mem64 0x{in_addr + 8 * start:X} {run}")
        staged = [(REG_IN_ADDR_LO, in_addr), (0x044, 0), (REG_IN_STRIDE, 8), (REG_IN_RING, 0),
                  (REG_IN_START, 0), (REG_IN_COUNT, job.n), (REG_IN_MASK, job.mask),
                  (REG_JOB_CTRL, job.window), (REG_CHIRP_A, job.a), (REG_CHIRP_B, job.b),
                  (REG_PHASE_G0, job.g0), (REG_PHASE_G1, job.g1), (0x070, out_addr), (0x074, 0),
                  (REG_OUT_COUNT, job.m), (0x07C, 0), (0x080, 0), (0x084, 0x7FFFF), (REG_CTRL, 1)]
        lines += [f"wr 0x{offset:03X} 0x{value & 0xFFFFFFFF:08X}" for offset, value in staged]
        lines.append(f"waitend {number} {limit}")
    lines += ["", "end", ""]
    return "\n".join(lines)


# =============================================================================
# Budget report
# =============================================================================
LIMIT = FLOOR
BUDGET_CASES = os.path.join(ROOT, "dv", "tests", "cases", "dtf")


def e6(value):
    return f"{value * 1e6:8.2f}e-6"


def budget_report(fmt_name, seed, starts, steps, row_starts, row_steps, write_cases=False, out=print):
    fmt = FORMATS[fmt_name]
    out(f"format {fmt_name}: {fmt.comp_w}-bit buffer components, {fmt.coef_w}-bit H, scale up to "
        f"{fmt.scale_top}")
    figures = table_figures()
    out("tables over every input value:")
    out(f"  sine generator, against 2^17: {figures.sincos:.3e}, against 2^17 - 1: {figures.sincos_shape:.3e}")
    out(f"  2^f table at every 24-bit fraction {figures.exp_table:.3e}, exponent constant "
        f"{figures.exp_constant:.3e}")
    out(f"  log window {figures.log_window:.3e}, window sum gain {figures.window_gain[0]:+.3e} to "
        f"{figures.window_gain[1]:+.3e}, twiddle {figures.twiddle:.3e}")
    low, high = gain_figures(figures)
    out(f"  gain of every bin (amplitudes and window sum) {low:+.3e} to {high:+.3e} of abs(X_m)")

    # Search over the families, then over each row alone
    best = search(fmt, seed, starts, steps, log=lambda text: out("  " + text))
    found, checked, beaten = row_search(fmt, seed + 1, row_starts, row_steps, figures,
                                        log=lambda text: out("  " + text))

    # Every row of the searched and the budget case jobs against its bound
    case_jobs_found = []
    for path in sorted(os.listdir(BUDGET_CASES)):
        if path.startswith("budget_") and path.endswith(".cmd"):
            for number, job in enumerate(case_jobs(os.path.join(BUDGET_CASES, path))):
                case_jobs_found.append((f"{path[:-4]} job {number}", job))
    checked_jobs = [(f"search {family}", entry[2]) for family, entry in best.items()] + case_jobs_found
    worst_rows = {row: (value, f"row search, {describe(job)}") for row, (value, _, job) in found.items()}
    agreement = 0.0
    for _, job in case_jobs_found:
        ref = reference(job)
        agreement = max(agreement, float(np.max(np.abs(ref.x - direct_reference(job)))) / ref.level)
    out(f"reference: the chirp-Z evaluation against the direct sum, {agreement:.1e} P at worst over the "
        f"{len(case_jobs_found)} case jobs")
    residual = 0.0
    for name, job in checked_jobs:
        errors, _, job_residual = row_errors(job, fmt)
        residual = max(residual, job_residual)
        bounds = row_bounds(fmt, figures, job.n, job.log2_len, kernel_support(job))
        for row in ROW_ORDER:
            checked += 1
            if errors[row][0] > bounds[row]:
                beaten.append((row, errors[row][0], bounds[row], job))
            if errors[row][0] > worst_rows.get(row, (-1.0,))[0]:
                worst_rows[row] = (errors[row][0], name)

    out("rows, in units of P: bound at the worst legal job, largest error found")
    bounds = worst_bounds(fmt, figures)
    for row in ROW_ORDER:
        value, where = worst_rows.get(row, (0.0, "none"))
        out(f"  {ROW_NAMES[row]:<22} bound {e6(bounds[row])}  found {e6(value)}  ({where})")
    norm_rows = ("twiddle", "hcoef", "ytop")
    total = sum(bounds[row] for row in ROW_ORDER if row != "twiddle")
    mixed = sum(bounds[row] for row in ROW_ORDER if row not in norm_rows) + \
        sum(worst_rows[row][0] for row in norm_rows)
    out(f"sum of the bounds of every row but the twiddles: {e6(total)} = {total / LIMIT:.3f} of the limit")
    out(f"sum with the found figures of the twiddles, H and Y rows in place of bounds: {e6(mixed)} = "
        f"{mixed / LIMIT:.3f} of the limit")
    out(f"bound checks: {checked} row figures of searched and case jobs, {len(beaten)} above their bound")
    out(f"step errors against the bit-exact error, largest difference over {len(checked_jobs)} jobs: "
        f"{residual:.2e} P")
    for row, value, bound, job in beaten[:10]:
        out(f"  BEATEN {row}: {value:.3e} above {bound:.3e}, {describe(job)}")

    out("worst shares of the allowed error, datapath to the bin words (codes not rounded), and with the "
        "codes rounded in double precision:")
    ranked = sorted(best.items(), key=lambda item: -item[1][0])
    for family, (value, worst, job, _) in ranked:
        rounded, rounded_bin = score(job, fmt, exact_codes=False)
        out(f"  search {family:<7} {value:.3f} at bin {worst}, rounded {rounded:.3f} at bin {rounded_bin}, "
            f"{describe(job)}")
    for name, job in case_jobs_found:
        value, worst = score(job, fmt)
        rounded, rounded_bin = score(job, fmt, exact_codes=False)
        out(f"  {name:<28} {value:.3f} at bin {worst}, rounded {rounded:.3f} at bin {rounded_bin}")

    if write_cases:
        top = [item for item in ranked if item[0] != "short"][:2] + [("short", best["short"])]
        jobs = [entry[2] for _, entry in top]
        comments = [f"{family} search: entries {entry[3][0]} and {entry[3][1]} cancel at bin {entry[3][2]}, "
                    f"{'weak entries tie' if ((job.flags & job.mask) == 0).sum() > 2 else 'others substituted'}"
                    for (family, entry), job in zip(top, jobs)]
        text = case_text("Searched jobs whose table, twiddle and rounding errors add where two entries cancel",
                         seed, jobs, comments)
        path = os.path.join(BUDGET_CASES, "budget_search.cmd")
        with open(path, "w", encoding="ascii") as handle:
            handle.write(text)
        out(f"wrote {os.path.relpath(path, ROOT)}")
    return 1 if beaten else 0


# =============================================================================
# Command line
# =============================================================================
def main():
    import argparse
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    budget = sub.add_parser("budget", help="bounds, search and case figures of the error budget")
    budget.add_argument("--format", default="rtl", choices=sorted(FORMATS) + ["rtl"])
    budget.add_argument("--seed", type=int, default=1)
    budget.add_argument("--starts", type=int, default=40)
    budget.add_argument("--steps", type=int, default=400)
    budget.add_argument("--row-starts", type=int, default=18)
    budget.add_argument("--row-steps", type=int, default=60)
    budget.add_argument("--write-cases", action="store_true")
    fft = sub.add_parser("check-fft", help="bin words of a tb_dtf_fft run against the model")
    fft.add_argument("--format", default="rtl", choices=sorted(FORMATS) + ["rtl"])
    fft.add_argument("--stim", required=True)
    fft.add_argument("--out", required=True)
    prep = sub.add_parser("check-prep", help="samples and kernel pairs of a tb_dtf_prep run")
    prep.add_argument("--format", default="rtl", choices=sorted(FORMATS) + ["rtl"])
    prep.add_argument("--mode", required=True)
    prep.add_argument("--seed", type=int, required=True)
    prep.add_argument("--out", required=True)
    case = sub.add_parser("case", help="shares of the jobs of a top-level case in the model")
    case.add_argument("--format", default="rtl", choices=sorted(FORMATS) + ["rtl"])
    case.add_argument("cases", nargs="+")
    args = parser.parse_args()
    if args.format == "rtl":
        args.format = rtl_format()

    if args.command == "budget":
        return budget_report(args.format, args.seed, args.starts, args.steps, args.row_starts,
                             args.row_steps, args.write_cases)
    if args.command == "check-fft":
        jobs, bins, differences = check_fft_bench(args.stim, args.out, FORMATS[args.format])
        for line in differences[:20]:
            print(line)
        print(f"{'PASS' if jobs and not differences else 'FAIL'} {jobs} jobs, {bins} bins, "
              f"{len(differences)} differences")
        return 0 if jobs and not differences else 1
    if args.command == "check-prep":
        jobs, differences = check_prep_bench(args.mode, args.seed, args.out, FORMATS[args.format])
        for line in differences[:20]:
            print(line)
        print(f"{'PASS' if jobs and not differences else 'FAIL'} {jobs} jobs, {len(differences)} differences")
        return 0 if jobs and not differences else 1
    for path in args.cases:
        for number, job in enumerate(case_jobs(path)):
            value, worst = score(job, FORMATS[args.format])
            rounded, rounded_bin = score(job, FORMATS[args.format], exact_codes=False)
            print(f"{os.path.basename(path)} job {number}: {value:.3f} at bin {worst} with exact codes, "
                  f"{rounded:.3f} at bin {rounded_bin} with rounded codes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
