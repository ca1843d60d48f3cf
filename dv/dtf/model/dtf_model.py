#!/usr/bin/env python3
# =============================================================================
# dtf_model.py
# Distance-to-fault reference model, job by job
# =============================================================================

import math
from dataclasses import dataclass, field

import numpy as np
import scipy.signal

# =============================================================================
# Registers
# =============================================================================
ID_VALUE = 0x54444601

REG_ID          = 0x000
REG_CTRL        = 0x004
REG_STATUS      = 0x008
REG_SUBMIT_ERR  = 0x00C
REG_IRQ_STATUS  = 0x010
REG_IRQ_ENABLE  = 0x014
REG_JOB_COUNT   = 0x018
REG_IN_ADDR_LO  = 0x040
REG_IN_ADDR_HI  = 0x044
REG_IN_STRIDE   = 0x048
REG_IN_RING     = 0x04C
REG_IN_START    = 0x050
REG_IN_COUNT    = 0x054
REG_IN_MASK     = 0x058
REG_JOB_CTRL    = 0x05C
REG_CHIRP_A     = 0x060
REG_CHIRP_B     = 0x064
REG_PHASE_G0    = 0x068
REG_PHASE_G1    = 0x06C
REG_OUT_ADDR_LO = 0x070
REG_OUT_ADDR_HI = 0x074
REG_OUT_COUNT   = 0x078
REG_LOSS_START  = 0x07C
REG_LOSS_STEP   = 0x080
REG_THRESHOLD   = 0x084
REG_RESULT_CODE    = 0x0C0
REG_RESULT_PEAK    = 0x0C4
REG_RESULT_PEAK_MAG = 0x0C8
REG_RESULT_FIRST   = 0x0CC
REG_RESULT_SUBST   = 0x0D0
REG_RESULT_CLIP    = 0x0D4
REG_RESULT_WRITTEN = 0x0D8
REG_RESULT_CYCLES  = 0x0DC

RESULT_REGS = [REG_RESULT_CODE, REG_RESULT_PEAK, REG_RESULT_PEAK_MAG, REG_RESULT_FIRST,
               REG_RESULT_SUBST, REG_RESULT_CLIP, REG_RESULT_WRITTEN, REG_RESULT_CYCLES]

# Staging registers: field mask and reset value
STAGING = {
    REG_IN_ADDR_LO:  (0xFFFFFFFF, 0),
    REG_IN_ADDR_HI:  (0x000000FF, 0),
    REG_IN_STRIDE:   (0x00001FFF, 8),
    REG_IN_RING:     (0x0000001F, 0),
    REG_IN_START:    (0x0000FFFF, 0),
    REG_IN_COUNT:    (0x00000FFF, 2),
    REG_IN_MASK:     (0x000000FF, 0),
    REG_JOB_CTRL:    (0x00000107, 0),
    REG_CHIRP_A:     (0xFFFFFFFF, 0),
    REG_CHIRP_B:     (0xFFFFFFFF, 0),
    REG_PHASE_G0:    (0xFFFFFFFF, 0),
    REG_PHASE_G1:    (0xFFFFFFFF, 0),
    REG_OUT_ADDR_LO: (0xFFFFFFFF, 0),
    REG_OUT_ADDR_HI: (0x000000FF, 0),
    REG_OUT_COUNT:   (0x00000FFF, 1),
    REG_LOSS_START:  (0x000FFFFF, 0),
    REG_LOSS_STEP:   (0x0000FFFF, 0),
    REG_THRESHOLD:   (0x000FFFFF, 0),
}

# Every mapped register with its access and reset value
REGISTER_MAP = {
    REG_ID:             ("RO", ID_VALUE),
    REG_CTRL:           ("WO", 0),
    REG_STATUS:         ("RO", 0),
    REG_SUBMIT_ERR:     ("RO", 0),
    REG_IRQ_STATUS:     ("W1C", 0),
    REG_IRQ_ENABLE:     ("RW", 0),
    REG_JOB_COUNT:      ("RO", 0),
}
REGISTER_MAP.update({offset: ("RW", reset) for offset, (_, reset) in STAGING.items()})
REGISTER_MAP.update({offset: ("RO", 0) for offset in RESULT_REGS})

# End codes
END_NONE    = 0
END_DONE    = 1
END_ABORTED = 2
END_READ    = 3
END_WRITE   = 4
END_NAMES   = {0: "none", 1: "done", 2: "aborted", 3: "read error", 4: "write error"}

# Submit error codes
ERR_NONE, ERR_FULL, ERR_ABORT, ERR_N, ERR_M = 0, 1, 2, 3, 4
ERR_IN_ALIGN, ERR_OUT_ALIGN, ERR_STRIDE, ERR_RING, ERR_START, ERR_WINDOW = 5, 6, 7, 8, 9, 10

# =============================================================================
# Entry and transform constants
# =============================================================================
MAG_CLIP      = 6144
MAG_ZERO      = -524288
MAG_MAX       = 524287
FLAG_ABOVE    = 0x01
FLAG_ZERO     = 0x02
BURST_ENTRIES = 32
MAX_COUNT     = 2048

# Accuracy limits
BAND_RATIO    = 0.01
BAND_MAG_DB   = 0.05
BAND_MAG_CODE = 51
BAND_PHASE    = 0.3
FLOOR_DB      = -85.0
ROUNDING_TERM = 1.05e-4
PEAK_DB       = 0.05
CZT_AGREEMENT = 1e-8

# Largest power of ten a code is rebuilt with, well inside double range
REBUILD_EXPONENT_MAX = 300.0


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def round_half_up(value):
    return np.floor(np.asarray(value, dtype=float) + 0.5).astype(np.int64)


# =============================================================================
# Staging registers and submit checks
# =============================================================================
class Staging:
    def __init__(self):
        self.values = {offset: reset for offset, (_, reset) in STAGING.items()}

    def write(self, offset, data):
        offset &= 0xFFC
        if offset in STAGING:
            self.values[offset] = data & STAGING[offset][0]

    def read(self, offset):
        return self.values[offset & 0xFFC]


def static_submit_code(values, ctrl):
    """Lowest code of section 14.6.1 that does not depend on the queue."""
    if ctrl & 2:
        return ERR_ABORT
    n = values[REG_IN_COUNT]
    m = values[REG_OUT_COUNT]
    stride = values[REG_IN_STRIDE]
    ring = values[REG_IN_RING]
    if not 2 <= n <= MAX_COUNT:
        return ERR_N
    if not 1 <= m <= MAX_COUNT:
        return ERR_M
    if values[REG_IN_ADDR_LO] & 0x7:
        return ERR_IN_ALIGN
    if values[REG_OUT_ADDR_LO] & 0xFF:
        return ERR_OUT_ALIGN
    if not 8 <= stride <= 4096 or stride % 8:
        return ERR_STRIDE
    if ring > 16:
        return ERR_RING
    if ring and values[REG_IN_START] >= (1 << ring):
        return ERR_START
    if values[REG_JOB_CTRL] & 0x7 > 3:
        return ERR_WINDOW
    return ERR_NONE


def submit_code(values, ctrl, running, waiting):
    if running and waiting:
        return ERR_FULL
    return static_submit_code(values, ctrl)


# =============================================================================
# Job
# =============================================================================
@dataclass
class Job:
    number: int
    in_addr: int
    stride: int
    ring: int
    start: int
    n: int
    mask: int
    window: int
    irq_on_done: bool
    a: int
    b: int
    g0: int
    g1: int
    out_addr: int
    m: int
    loss_start: int
    loss_step: int
    threshold: int
    addr_w: int = 40

    @classmethod
    def from_staging(cls, values, number, addr_w=40):
        space = (1 << addr_w) - 1
        return cls(
            number=number,
            in_addr=((values[REG_IN_ADDR_HI] << 32) | values[REG_IN_ADDR_LO]) & space,
            stride=values[REG_IN_STRIDE],
            ring=values[REG_IN_RING],
            start=values[REG_IN_START],
            n=values[REG_IN_COUNT],
            mask=values[REG_IN_MASK],
            window=values[REG_JOB_CTRL] & 0x7,
            irq_on_done=bool(values[REG_JOB_CTRL] & 0x100),
            a=values[REG_CHIRP_A],
            b=values[REG_CHIRP_B],
            g0=values[REG_PHASE_G0],
            g1=values[REG_PHASE_G1],
            out_addr=((values[REG_OUT_ADDR_HI] << 32) | values[REG_OUT_ADDR_LO]) & space,
            m=values[REG_OUT_COUNT],
            loss_start=signed(values[REG_LOSS_START], 20),
            loss_step=signed(values[REG_LOSS_STEP], 16),
            threshold=signed(values[REG_THRESHOLD], 20),
            addr_w=addr_w,
        )

    @property
    def length(self):
        length = 64
        while length < self.n + self.m - 1:
            length *= 2
        return length

    def loss(self, m):
        return self.loss_start + m * self.loss_step


# =============================================================================
# Memory layout
# =============================================================================
def entry_address(job, k):
    index = job.start + k
    if job.ring:
        index %= 1 << job.ring
    return (job.in_addr + index * job.stride) & ((1 << job.addr_w) - 1)


def read_segments(job):
    """Stride 8: runs of 16-byte lines, one run per stretch between ring ends."""
    segments = []
    current = []
    last_index = None
    for k in range(job.n):
        index = job.start + k
        if job.ring:
            index %= 1 << job.ring
        line = entry_address(job, k) >> 4
        if last_index is not None and index != last_index + 1:
            segments.append(current)
            current = []
        if not current or current[-1] != line:
            current.append(line)
        last_index = index
    segments.append(current)
    return segments


def read_singles(job):
    return [entry_address(job, k) for k in range(job.n)]


def write_bursts(job):
    """(address, beats, first entry, entries) of every burst of a done job."""
    bursts = []
    for j in range((job.m + BURST_ENTRIES - 1) // BURST_ENTRIES):
        first = j * BURST_ENTRIES
        entries = min(BURST_ENTRIES, job.m - first)
        address = (job.out_addr + 256 * j) & ((1 << job.addr_w) - 1)
        bursts.append((address, (entries + 1) // 2, first, entries))
    return bursts


# =============================================================================
# Input entries
# =============================================================================
def window(n, code):
    k = np.arange(n, dtype=float)
    u = 2.0 * (k + 1.0) / (n + 1.0) - 1.0
    if code == 0:
        return np.ones(n)
    if code == 1:
        return np.cos(np.pi * u / 2.0) ** 2
    beta = 6.0 if code == 2 else 13.0
    return np.i0(beta * np.sqrt(1.0 - u * u)) / np.i0(beta)


@dataclass
class Input:
    raw: np.ndarray
    codes: np.ndarray
    phases: np.ndarray
    flags: np.ndarray
    substituted: np.ndarray
    clipped: np.ndarray
    g: np.ndarray
    w: np.ndarray


def decode(job, read64):
    raw = np.array([read64(entry_address(job, k)) for k in range(job.n)], dtype=np.uint64)
    codes = np.array([signed(int(e) & 0xFFFFF, 20) for e in raw], dtype=np.int64)
    phases = np.array([(int(e) >> 20) & 0xFFFF for e in raw], dtype=np.int64)
    flags = np.array([(int(e) >> 56) & 0xFF for e in raw], dtype=np.int64)
    substituted = (flags & job.mask) != 0
    clipped = (~substituted) & (codes > MAG_CLIP)
    used = np.where(clipped, MAG_CLIP, codes)
    g = 10.0 ** (used / 20480.0) * np.exp(2j * np.pi * phases / 65536.0)
    g = np.where(substituted, 0.0, g)
    return Input(raw, codes, phases, flags, substituted, clipped, g, window(job.n, job.window))


# =============================================================================
# Transform
# =============================================================================
def output_turns(job):
    m = np.arange(job.m, dtype=np.int64)
    return ((job.g0 + job.g1 * m) & 0xFFFFFFFF).astype(float) / 2.0 ** 32


def transform_direct(job, x):
    """Direct sum with the phase of every term reduced exactly in integers."""
    k = np.arange(job.n, dtype=np.int64)[:, None]
    result = np.zeros(job.m, dtype=complex)
    chunk = 256
    for m0 in range(0, job.m, chunk):
        m = np.arange(m0, min(m0 + chunk, job.m), dtype=np.int64)[None, :]
        word = (job.a * k + (job.b * ((k * m) & 0xFFFFFFFF))) & 0xFFFFFFFF
        terms = np.exp(2j * np.pi * (word.astype(float) / 2.0 ** 32))
        result[m0:m0 + m.shape[1]] = x @ terms
    return result * np.exp(2j * np.pi * output_turns(job))


def transform_czt(job, x):
    b = signed(job.b, 32) / 2.0 ** 32
    a = job.a / 2.0 ** 32
    values = scipy.signal.czt(x, m=job.m, w=np.exp(2j * np.pi * b), a=np.exp(-2j * np.pi * a))
    return values * np.exp(2j * np.pi * output_turns(job))


# =============================================================================
# Reference
# =============================================================================
@dataclass
class Reference:
    job: Job
    inp: Input
    x: np.ndarray
    x_czt: np.ndarray
    window_sum: float
    level: float
    czt_error: float
    zero: np.ndarray
    mag_code: np.ndarray
    code: np.ndarray
    above: np.ndarray
    peak: int
    first: int
    subst: int
    clip: int


def evaluate(job, read64):
    inp = decode(job, read64)
    samples = inp.w * inp.g
    x = transform_direct(job, samples)
    x_czt = transform_czt(job, samples)
    window_sum = float(np.sum(inp.w))
    level = float(np.sum(inp.w * np.abs(inp.g)))
    czt_error = float(np.max(np.abs(x - x_czt))) / level if level > 0 else float(np.max(np.abs(x_czt)))

    # Only a job whose every entry is substituted has exact zeros. A null of
    # the window response is merely tiny, and the floor check covers it.
    zero = np.full(job.m, level == 0.0)
    loss = np.array([job.loss(m) for m in range(job.m)], dtype=float)
    magnitude = np.maximum(np.abs(x), 1e-300)
    mag_code = np.where(zero, -np.inf, 1024.0 * 20.0 * np.log10(magnitude / window_sum) + loss)
    code = np.where(zero, MAG_ZERO,
                    np.clip(round_half_up(np.where(zero, 0.0, mag_code)), -MAG_MAX, MAG_MAX))
    above = (~zero) & (code >= job.threshold)
    peak = int(np.argmax(code))
    first = int(np.argmax(above)) if above.any() else -1
    return Reference(job, inp, x, x_czt, window_sum, level, czt_error, zero, mag_code, code,
                     above, peak, first, int(inp.substituted.sum()), int(inp.clipped.sum()))


# =============================================================================
# Output entries
# =============================================================================
@dataclass
class Entry:
    mag: int
    phase: int
    middle: int
    flags: int

    @classmethod
    def unpack(cls, value):
        return cls(signed(value & 0xFFFFF, 20), (value >> 20) & 0xFFFF,
                   (value >> 36) & 0xFFFFF, (value >> 56) & 0xFF)

    @property
    def zero(self):
        return bool(self.flags & FLAG_ZERO)

    @property
    def above(self):
        return bool(self.flags & FLAG_ABOVE)


@dataclass
class Accuracy:
    bins: int = 0
    band_bins: int = 0
    worst_mag_db: float = 0.0
    worst_mag_bin: int = -1
    worst_phase_deg: float = 0.0
    worst_phase_bin: int = -1
    worst_floor_ratio: float = 0.0
    worst_floor_bin: int = -1
    worst_error_db: float = -math.inf
    worst_floor_db: float = -math.inf
    peak_error_db: float = 0.0
    band_flags: int = 0
    floor_flags: int = 0
    failures: list = field(default_factory=list)


def level_code(value, window_sum, loss):
    """Magnitude code of section 14.4.2 for abs(X_m) = value, unrounded and
    unsaturated."""
    if value <= 0.0:
        return -math.inf
    return 20480.0 * math.log10(value / window_sum) + loss


def value_flags(values, window_sum, loss, threshold):
    """Threshold flags of section 14.4.2 for values of the given magnitudes,
    with rounding, loss and saturation. A value of zero is a zero result and
    never flagged."""
    values = np.asarray(values, dtype=float)
    positive = values > 0.0
    ratio = np.where(positive, values, window_sum) / window_sum
    codes = np.floor(20480.0 * np.log10(ratio) + 0.5) + loss
    return positive & (np.clip(codes, -MAG_MAX, MAG_MAX) >= threshold)


def flags_decided(magnitude, limit, wanted, window_sum, loss, threshold):
    """Bins whose flag section 14.4.3 demands: more than 51 codes from
    THRESHOLD, and one flag for every value within the complex error limit.
    The code rises with the magnitude, so the two ends of the range decide,
    and a lower end at or below zero stands for a zero result."""
    magnitude = np.asarray(magnitude, dtype=float)
    limit = np.asarray(limit, dtype=float)
    far = np.abs(np.asarray(wanted, dtype=float) - threshold) > BAND_MAG_CODE
    lowest = value_flags(magnitude - limit, window_sum, loss, threshold)
    highest = value_flags(magnitude + limit, window_sum, loss, threshold)
    return far & (lowest == highest)


def decided_bins(ref):
    """flags_decided for every bin of a job. A reference that is exactly
    zero is always decided."""
    job = ref.job
    magnitude = np.abs(ref.x)
    limit = 10.0 ** (FLOOR_DB / 20.0) * ref.level + ROUNDING_TERM * magnitude
    loss = np.array([job.loss(m) for m in range(job.m)], dtype=float)
    wanted = np.clip(np.where(ref.zero, 0.0, ref.mag_code), -MAG_MAX, MAG_MAX)
    return ref.zero | flags_decided(magnitude, limit, wanted, ref.window_sum, loss, job.threshold)


def check_entries(ref, entries, accuracy=None):
    """Checks written entries {bin: 64-bit word} against section 14.4."""
    job = ref.job
    acc = accuracy if accuracy is not None else Accuracy()
    floor = 10.0 ** (FLOOR_DB / 20.0) * ref.level
    decided = decided_bins(ref)

    def fail(text):
        acc.failures.append(f"job {job.number} {text}")

    for m, word in sorted(entries.items()):
        entry = Entry.unpack(word)
        acc.bins += 1
        loss = job.loss(m)
        if entry.middle != 0 or entry.flags & ~(FLAG_ABOVE | FLAG_ZERO):
            fail(f"bin {m}: reserved bits set in {word:016x}")

        reference = ref.x[m]
        magnitude = abs(reference)
        limit = floor + ROUNDING_TERM * magnitude
        saturated = not entry.zero and abs(entry.mag) == MAG_MAX

        # Zero results
        if entry.zero:
            if entry.mag != MAG_ZERO or entry.phase != 0 or entry.above:
                fail(f"bin {m}: zero result reads {word:016x}")
            error = magnitude
        else:
            if entry.mag == MAG_ZERO:
                fail(f"bin {m}: code -524288 without the zero flag")
            if entry.above != (entry.mag >= job.threshold):
                fail(f"bin {m}: threshold flag {int(entry.above)} with code {entry.mag}, "
                     f"threshold {job.threshold}")

        # A saturated code bounds the engine's value from one side only, so
        # it is held against the reference widened by the error limit. The
        # comparison is made in codes, because a long loss ramp puts the
        # rebuilt value far outside the floating-point range.
        if saturated:
            if entry.mag > 0:
                widened = level_code(magnitude + limit, ref.window_sum, loss)
                wrong = widened < MAG_MAX
            else:
                widened = level_code(magnitude - limit, ref.window_sum, loss)
                wrong = widened > -MAG_MAX
            if wrong:
                fail(f"bin {m}: saturated code {entry.mag}, reference {ref.mag_code[m]:.1f}")
        elif not entry.zero:
            exponent = (entry.mag - loss) / 20480.0
            if exponent > REBUILD_EXPONENT_MAX:
                error = math.inf
            else:
                rebuilt = ref.window_sum * 10.0 ** exponent \
                    * np.exp(2j * np.pi * entry.phase / 65536.0)
                error = abs(rebuilt - reference)

        if not saturated:
            # Complex error floor
            ratio = error / limit if limit > 0 else (0.0 if error == 0 else math.inf)
            if ratio > acc.worst_floor_ratio:
                acc.worst_floor_ratio, acc.worst_floor_bin = ratio, m
            if ref.level > 0 and error > 0:
                relative = 20.0 * math.log10(error / ref.level)
                acc.worst_error_db = max(acc.worst_error_db, relative)
                if magnitude < BAND_RATIO * ref.level:
                    acc.worst_floor_db = max(acc.worst_floor_db, relative)
            if error > limit:
                fail(f"bin {m}: complex error {error:.3e} above {limit:.3e} "
                     f"(P {ref.level:.4g}, |X| {magnitude:.4g}, code {entry.mag}, "
                     f"reference {ref.mag_code[m]:.1f})")

        # Band within 40 dB of P, against the saturated reference code
        wanted = min(max(ref.mag_code[m], -MAG_MAX), MAG_MAX)
        if ref.level > 0 and magnitude >= BAND_RATIO * ref.level:
            acc.band_bins += 1
            if entry.zero:
                fail(f"bin {m}: zero result inside the band")
            else:
                mag_error = (entry.mag - wanted) / 1024.0
                phase_ref = math.degrees(math.atan2(reference.imag, reference.real))
                phase_error = (entry.phase * 360.0 / 65536.0 - phase_ref + 180.0) % 360.0 - 180.0
                if abs(mag_error) > abs(acc.worst_mag_db):
                    acc.worst_mag_db, acc.worst_mag_bin = mag_error, m
                if abs(phase_error) > abs(acc.worst_phase_deg):
                    acc.worst_phase_deg, acc.worst_phase_bin = phase_error, m
                if abs(entry.mag - wanted) > BAND_MAG_CODE:
                    fail(f"bin {m}: magnitude {entry.mag} against {wanted:.1f} ({mag_error:+.4f} dB)")
                if abs(phase_error) > BAND_PHASE:
                    fail(f"bin {m}: phase {entry.phase} off by {phase_error:+.3f} degree")

        # Threshold flag where the error limit decides it
        if ref.zero[m]:
            if not entry.zero:
                fail(f"bin {m}: reference is exactly zero, engine reads {word:016x}")
        elif decided[m]:
            if magnitude < BAND_RATIO * ref.level:
                acc.floor_flags += 1
            if entry.above != bool(ref.above[m]):
                fail(f"bin {m}: threshold flag {int(entry.above)}, reference code "
                     f"{wanted:.1f} against threshold {job.threshold}, limit "
                     f"{limit:.3e} at |X| {magnitude:.4g}")
        else:
            acc.band_flags += 1
    return acc


def check_results(ref, entries, peak, peak_mag, first_word, acc):
    """Peak and first bin of a done job against its own entries and the reference."""
    job = ref.job

    def fail(text):
        acc.failures.append(f"job {job.number} {text}")

    codes = np.array([Entry.unpack(entries[m]).mag for m in range(job.m)], dtype=np.int64)
    flags = np.array([Entry.unpack(entries[m]).above for m in range(job.m)])
    own_peak = int(np.argmax(codes))
    if peak != own_peak:
        fail(f"RESULT_PEAK {peak}, largest written code is at bin {own_peak}")
    if peak < job.m and signed(peak_mag, 20) != codes[min(peak, job.m - 1)]:
        fail(f"RESULT_PEAK_MAG {signed(peak_mag, 20)}, bin {peak} reads {codes[min(peak, job.m - 1)]}")
    if peak_mag >> 20:
        fail(f"RESULT_PEAK_MAG {peak_mag:08x} has bits above the field")
    if peak < job.m:
        # Reference values of section 14.4.2 before rounding, loss and saturation included
        value = np.where(ref.zero, MAG_ZERO, np.clip(np.where(ref.zero, 0.0, ref.mag_code),
                                                     -MAG_MAX, MAG_MAX))
        error = (float(np.max(value)) - float(value[peak])) / 1024.0
        # The rule holds only when the largest bin lies within 40 dB of P
        in_band = ref.level > 0.0 and float(np.max(np.abs(ref.x))) >= ref.level / 100.0
        if in_band:
            acc.peak_error_db = max(acc.peak_error_db, error)
        if in_band and error > PEAK_DB:
            fail(f"peak bin {peak} is {error:.4f} dB below the reference maximum "
                 f"at bin {int(np.argmax(value))}")
    else:
        fail(f"RESULT_PEAK {peak} outside M = {job.m}")

    own_first = int(np.argmax(flags)) if flags.any() else -1
    expected_word = (1 << 31) if own_first < 0 else own_first
    if first_word != expected_word:
        fail(f"RESULT_FIRST {first_word:08x}, written flags give {expected_word:08x}")

    # A first bin of none counts as M
    if own_first != ref.first:
        lower = min(first if first >= 0 else job.m for first in (own_first, ref.first))
        if decided_bins(ref)[:lower + 1].all():
            fail(f"first bin {own_first}, reference {ref.first}")
    return acc


# =============================================================================
# Self test
# =============================================================================
if __name__ == "__main__":
    values = Staging().values
    values[REG_IN_COUNT] = 1601
    values[REG_OUT_COUNT] = 2048
    values[REG_CHIRP_B] = (1 << 32) // 4096
    values[REG_JOB_CTRL] = 3
    job = Job.from_staging(values, 0)
    rng = np.random.default_rng(1)
    memory = {}
    for k in range(job.n):
        code = int(rng.integers(-60000, 6144))
        phase = int(rng.integers(0, 65536))
        memory[entry_address(job, k)] = (code & 0xFFFFF) | (phase << 20)
    ref = evaluate(job, lambda address: memory.get(address, 0))
    print(f"L {job.length} W {ref.window_sum:.3f} P {ref.level:.3f} czt agreement {ref.czt_error:.2e}")

    # Threshold predicate on known bins: (|X|, limit, loss, THRESHOLD, decided)
    known = [
        (0.5,    0.01,   0,       0,            True),
        (0.995,  0.001,  0,       0,            False),
        (0.9,    0.2,    0,       0,            False),
        (1e-6,   1e-5,   0,       -300000,      False),
        (1e-6,   1e-5,   0,       -50000,       True),
        (1.0,    0.1,    600000,  MAG_MAX,      False),
        (1.0,    0.1,    600000,  MAG_MAX - 100, True),
        (1e-3,   1e-4,   -400000, -524288,      True),
        (1e-3,   2e-3,   -400000, -524288,      False),
    ]
    for magnitude, limit, loss, threshold, wanted_answer in known:
        code = min(max(level_code(magnitude, 1.0, loss), -MAG_MAX), MAG_MAX)
        answer = bool(flags_decided(magnitude, limit, code, 1.0, loss, threshold))
        assert answer == wanted_answer, (magnitude, limit, loss, threshold, answer)

    # Against flags of sampled values on and inside the limit circle
    def sampled_flag(value, window_sum, loss, threshold):
        if value == 0:
            return False
        code = int(round_half_up(1024.0 * 20.0 * math.log10(abs(value) / window_sum))) + loss
        return min(max(code, -MAG_MAX), MAG_MAX) >= threshold

    rng = np.random.default_rng(7)
    disagreements = 0
    trials = 1000
    for _ in range(trials):
        window_sum = float(rng.uniform(1.0, 2000.0))
        loss = int(rng.integers(-3000, 3000))
        center = window_sum * 10.0 ** rng.uniform(-8.0, 0.3) * np.exp(2j * np.pi * rng.uniform())
        limit = abs(center) * 10.0 ** rng.uniform(-4.0, 0.5)
        code = level_code(abs(center), window_sum, loss)
        threshold = int(round(code + rng.uniform(-3000.0, 3000.0)))
        angles = np.exp(2j * np.pi * rng.uniform(size=400))
        radii = np.concatenate([np.ones(200), rng.uniform(size=200)])
        points = list(center + limit * radii * angles)
        points += [center * (1 + limit / abs(center)), center * (1 - limit / abs(center))]
        if limit >= abs(center):
            points.append(0.0)
        seen = {sampled_flag(point, window_sum, loss, threshold) for point in points}
        far = abs(min(max(code, -MAG_MAX), MAG_MAX) - threshold) > BAND_MAG_CODE
        answer = bool(flags_decided(abs(center), limit, min(max(code, -MAG_MAX), MAG_MAX),
                                    window_sum, loss, threshold))
        disagreements += answer != (far and len(seen) == 1)
    assert disagreements == 0, f"{disagreements} of {trials} sampled bins disagree"
    print(f"threshold predicate {len(known)} known bins and {trials} sampled bins agree")
