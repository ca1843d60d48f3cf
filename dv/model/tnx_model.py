# =============================================================================
# tnx_model.py
# Transaction-level reference model of the engine
# =============================================================================

import math
from dataclasses import dataclass, field

import numpy as np

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
FCW_BITS      = 48
FCW_MOD       = 1 << 48
FCW_MAX       = 0x71C71C71C71C
DAC_AMPLITUDE = 8190
LO_SCALE      = (1 << 17) - 1
KFS           = 41695364
KAISER_BETA   = 16.0
FS_HZ         = 1.8e9
MAG_MIN       = -524288
MAG_MAX       = 524287
MARGIN_MAX    = 0x7FFFF
SETTLE_MIN    = 64
DWELL_MIN     = 256
DWELL_MAX     = 1048576
SETTLE_MAX    = 1048576
QUEUE_DEPTH   = 4
CONTEXTS      = 8
CHANNELS      = 5
ID_VALUE      = 0x544E5801

KIND_RL   = 0
KIND_NEXT = 1
STD_NONE  = 0

ERR_QUEUE_FULL = 1
ERR_KIND       = 2
ERR_STD        = 3
ERR_POINTS     = 4
ERR_DWELL      = 5
ERR_SETTLE     = 6
ERR_WEIGHT     = 7
ERR_FREQ       = 8
ERR_LIST_ALIGN = 9
ERR_MASK       = 10
ERR_LINE_BUSY  = 11
ERR_LIST_ENTRY = 12
ERR_LIST_READ  = 13
ERR_REC_WRITE  = 14

# Channel flags
CHF_OVR      = 0x01
CHF_DEFERRED = 0x02
CHF_ABORTED  = 0x04
CHF_NOLIMIT  = 0x08
CHF_CLAMPED  = 0x10
CHF_UNCORR   = 0x20
CHF_ZERO     = 0x40

# Point flags
PF_DEFERRED = 0x01
PF_ABORTED  = 0x02
PF_LAST     = 0x04
PF_CLAMPED  = 0x08
PF_UNCORR   = 0x10

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
REG_ID          = 0x0000
REG_CTRL        = 0x0004
REG_STATUS      = 0x0008
REG_RAMP        = 0x000C
REG_LATENCY     = 0x0010
REG_GUARD_MIN   = 0x0014
REG_GUARD_BINS  = 0x0018
REG_IRQ_STATUS  = 0x0020
REG_IRQ_ENABLE  = 0x0024
REG_CAL_ADDR_LO = 0x0040
REG_CAL_ADDR_HI = 0x0044
REG_CAL_F0_LO   = 0x0048
REG_CAL_F0_HI   = 0x004C
REG_CAL_STEP_LO = 0x0050
REG_CAL_STEP_HI = 0x0054
REG_CAL_POINTS  = 0x0058
REG_CAL_CTRL    = 0x005C
REG_LIM_ADDR_LO = 0x0080
REG_LIM_ADDR_HI = 0x0084
REG_LIM_CTRL    = 0x0088
REG_LIM_STATUS  = 0x008C
REG_CAL_STATUS  = 0x0060

CTX_BASE   = 0x1000
CTX_STRIDE = 0x100

CR_DESC0        = 0x00
CR_DESC7        = 0x1C
CR_RING_BASE_LO = 0x20
CR_RING_BASE_HI = 0x24
CR_RING_SIZE    = 0x28
CR_RING_HEAD    = 0x2C
CR_RING_TAIL    = 0x30
CR_CTRL         = 0x34
CR_STATUS       = 0x38
CR_POINTS_DONE  = 0x40
CR_DEFERRALS    = 0x44
CR_OVERFLOWS    = 0x48
CR_WORST_MARGIN = 0x4C

COUNTER_OFFSETS = (CR_POINTS_DONE, CR_DEFERRALS, CR_OVERFLOWS, CR_WORST_MARGIN)


def context_register(ctx, offset):
    return CTX_BASE + CTX_STRIDE * ctx + offset


def decode_context_address(addr):
    if addr < CTX_BASE or addr >= CTX_BASE + CTX_STRIDE * CONTEXTS:
        return None, None
    return (addr - CTX_BASE) // CTX_STRIDE, (addr - CTX_BASE) % CTX_STRIDE


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def fcw_to_hz(fcw):
    return fcw * FS_HZ / FCW_MOD


def hz_to_fcw(hz):
    return int(round(hz * FCW_MOD / FS_HZ))


# -----------------------------------------------------------------------------
# Sideband tones
# -----------------------------------------------------------------------------
TONE_MASK = (1 << 32) - 1


def tone_word(fcw):
    return (fcw >> 16) & TONE_MASK


def tone_guard(guard_min, guard_bins, dwell):
    bins = guard_bins * ((1 << 32) // dwell) if dwell else 0
    return min(max(guard_min, bins), TONE_MASK)


def tones_conflict(word_a, guard_a, word_b, guard_b):
    return abs(word_a - word_b) < max(guard_a, guard_b)


# =============================================================================
# Case files
# =============================================================================
@dataclass
class Command:
    op: str
    args: list
    line: int
    text: str
    index: int = 0
    inst: int = 0
    read_data: list = field(default_factory=list)


def parse_number(token):
    return int(token, 0)


def okay_writes(commands, addr):
    """Register writes to addr that the case expects to be answered OKAY,
    as (command, data), for plain writes and writes right after a reset."""
    for command in commands:
        if command.op == "wr":
            target, data, options = command.args[0], command.args[1], command.args[2:]
        elif command.op == "resetwr":
            target, data, options = command.args[1], command.args[2], command.args[3:]
        else:
            continue
        if parse_number(target) & ~3 != addr:
            continue
        if options and options[0].lower() != "okay":
            continue
        yield command, parse_number(data)


def parse_case(path):
    commands = []
    directives = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            stripped = raw.strip()
            if stripped.startswith("#@"):
                directives.append((number, stripped[2:].split()))
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            commands.append(Command(words[0].lower(), words[1:], number, text))
    for index, command in enumerate(commands):
        command.index = index
    return commands, directives


# =============================================================================
# Plant
# =============================================================================
@dataclass
class Path:
    pair: int
    stream: int
    delay: int
    taps: np.ndarray


class Plant:
    def __init__(self):
        self.paths = {}
        self.noise = 0.0

    def set_path(self, pair, stream, delay, taps):
        self.paths[(pair, stream)] = Path(pair, stream, delay, np.asarray(taps, dtype=float))

    def copy(self):
        other = Plant()
        other.paths = dict(self.paths)
        other.noise = self.noise
        return other

    def path(self, pair, stream):
        return self.paths.get((pair, stream))

    def response(self, pair, stream, fcw, latency):
        path = self.path(pair, stream)
        if path is None:
            return 0j
        omega = 2 * math.pi * fcw / FCW_MOD
        k = np.arange(len(path.taps))
        return 0.25 * complex(np.sum(path.taps * np.exp(-1j * omega * (k + path.delay - latency))))

    def foreign_gain(self, pair, stream):
        """Sum of absolute taps of other pairs' paths into a stream."""
        return sum(float(np.sum(np.abs(path.taps))) for (p, s), path in self.paths.items()
                   if s == stream and p != pair)

    def foreign_dominated(self, pair, stream):
        """True where other pairs may put more on a stream than the own pair."""
        foreign = self.foreign_gain(pair, stream)
        path = self.path(pair, stream)
        own = float(np.sum(np.abs(path.taps))) if path is not None else 0.0
        return foreign > own

    def longest_reach(self, pair):
        reach = 0
        for (p, _), path in self.paths.items():
            if p == pair:
                reach = max(reach, path.delay + len(path.taps) - 1)
        return reach


# =============================================================================
# Memory image
# =============================================================================
class Memory:
    def __init__(self):
        self.bytes = {}

    def write(self, addr, value, length):
        for i in range(length):
            self.bytes[addr + i] = (value >> (8 * i)) & 0xFF

    def read(self, addr, length):
        value = 0
        for i in range(length):
            value |= self.bytes.get(addr + i, 0) << (8 * i)
        return value


def ranges_overlap(lo_a, hi_a, lo_b, hi_b):
    return lo_a < hi_b and lo_b < hi_a


# =============================================================================
# Stimulus and demodulation
# =============================================================================
_window_cache = {}


def kaiser_window(dwell):
    if dwell not in _window_cache:
        x = (np.arange(dwell) + 0.5) / dwell
        arg = KAISER_BETA * np.sqrt(np.maximum(0.0, 1.0 - (2 * x - 1) ** 2))
        _window_cache[dwell] = np.i0(arg) / np.i0(KAISER_BETA)
    return _window_cache[dwell]


def phase_words(start_phase, fcw, samples):
    samples = np.asarray(samples, dtype=np.int64).astype(np.uint64)
    product = samples * np.uint64(fcw % FCW_MOD)
    offset = np.uint64((start_phase << 32) % FCW_MOD)
    return (product + offset) & np.uint64(FCW_MOD - 1)


def phase_radians(start_phase, fcw, samples):
    return phase_words(start_phase, fcw, samples).astype(np.float64) * (2 * math.pi / FCW_MOD)


def ramp_profile(samples, settle, dwell, ramp):
    n = np.asarray(samples, dtype=np.float64)
    total = settle + dwell + ramp
    gain = np.ones_like(n)
    rising = n < ramp
    gain[rising] = 0.5 - 0.5 * np.cos(math.pi * (n[rising] + 0.5) / ramp)
    falling = n >= settle + dwell
    mirror = total - 1 - n[falling]
    gain[falling] = 0.5 - 0.5 * np.cos(math.pi * (mirror + 0.5) / ramp)
    gain[(n < 0) | (n >= total)] = 0.0
    return gain


def ideal_dac(point, samples):
    gain = ramp_profile(samples, point.settle, point.dwell, point.ramp)
    return DAC_AMPLITUDE * gain * np.cos(phase_radians(point.phase, point.fcw, samples))


def demodulate(x, point):
    """Double-precision accumulator of one channel over the dwell."""
    n = np.arange(point.settle, point.settle + point.dwell)
    lo = np.exp(-1j * phase_radians(point.phase, point.fcw, n))
    return complex(np.sum(np.asarray(x, dtype=float) * kaiser_window(point.dwell) * LO_SCALE * lo))


# =============================================================================
# Descriptors and sweeps
# =============================================================================
@dataclass
class Descriptor:
    words: list
    kind: int = 0
    standard: int = 0
    mask: int = 0
    list_mode: int = 0
    irq: int = 0
    limit_enable: int = 0
    limit_line: int = 0
    weight: int = 0
    phase: int = 0
    points: int = 0
    f_start: int = 0
    f_stop: int = 0
    list_address: int = 0
    dwell: int = 0
    settle: int = 0

    @classmethod
    def decode(cls, words):
        d = cls(list(words))
        w0 = words[0]
        d.kind = w0 & 3
        d.standard = (w0 >> 2) & 7
        d.mask = (w0 >> 8) & 15
        d.list_mode = (w0 >> 12) & 1
        d.irq = (w0 >> 13) & 1
        d.limit_enable = (w0 >> 14) & 1
        d.limit_line = (w0 >> 16) & 15
        d.weight = (w0 >> 24) & 15
        d.phase = words[1] & 0xFFFF
        d.points = words[1] >> 16
        d.f_start = words[2] | ((words[3] & 0xFFFF) << 32)
        d.list_address = words[2] | (words[3] << 32)
        d.f_stop = words[4] | ((words[5] & 0xFFFF) << 32)
        d.dwell = words[6] & 0x1FFFFF
        d.settle = words[7] & 0x1FFFFF
        return d


@dataclass
class Point:
    ctx: int
    index: int
    fcw: int
    phase: int
    settle: int
    dwell: int
    ramp: int
    latency: int
    kind: int
    standard: int
    mask: int
    last: bool
    sweep: object
    last_uncertain: bool = False
    guard: int = 0
    submitted: int = 0
    earliest: int = 0
    latest: int = 0
    options: list = field(default_factory=list)

    # R, LAT and the guard are read when the point plays. The settings
    # versions it may have played with run from earliest to latest, and
    # the checker narrows them to options from the record's response cycle.
    def use(self, version):
        settings = self.sweep.settings[version]
        self.ramp = settings.ramp
        self.latency = settings.latency
        self.guard = settings.guard(self.dwell)

    def guard_candidates(self):
        """Guards the point's claim may carry. A claim up when a guard
        write was accepted keeps the guard of the settings before it."""
        settings = self.sweep.settings
        guards = set()
        for version in self.options or [self.latest]:
            guards.add(settings[version].guard(self.dwell))
            while version > self.submitted and settings[version].enable:
                version -= 1
                guards.add(settings[version].guard(self.dwell))
        return guards


@dataclass
class Settings:
    """Global settings in force after an accepted write (or at reset)."""
    command: int
    ramp_log2: int = 4
    latency: int = 0
    guard_min: int = 0
    guard_bins: int = 8
    enable: int = 0

    @property
    def ramp(self):
        return 1 << self.ramp_log2

    def guard(self, dwell):
        return tone_guard(self.guard_min, self.guard_bins, dwell)


@dataclass
class Bank:
    valid: bool = False
    f0: int = 0
    step: int = 0
    points: int = 0
    terms: object = None


@dataclass
class Sweep:
    ctx: int
    descriptor: Descriptor
    ramp: int
    latency: int
    ring: object
    banks: list
    limit: object
    command: int
    points: list = field(default_factory=list)
    error: int = 0
    cut_possible: bool = False
    counted_read_error: bool = False
    note: str = ""
    guard: int = 0
    plant: object = None
    window_open: bool = True
    ended: bool = False
    bound: object = None
    submit_bank: object = None
    settings: list = field(default_factory=list)
    may_play: bool = True
    queued_sure: bool = False

    @property
    def most_records(self):
        if self.error == ERR_LIST_ENTRY:
            return len(self.points)
        return self.descriptor.points


@dataclass
class RingConfig:
    ctx: int
    base: int
    size_log2: int
    command: int
    ident: int = 0
    tails: list = field(default_factory=list)

    @property
    def size(self):
        return 1 << self.size_log2

    @property
    def tail_written(self):
        return bool(self.tails)

    def fill_limits(self, heads):
        """Issue count at which the ring is full, from its start and each tail write.

        heads holds, per tail write, the range of records completed on the
        ring when the write took effect, and the smallest count is kept.
        """
        limits = [(self.command, self.size - 1)]
        for (command, tail), (low, high) in zip(self.tails, heads):
            fill = min(head + (tail - 1 - head) % self.size for head in range(low, high + 1))
            limits.append((command, fill))
        return limits


@dataclass
class Group:
    """Sweeps of one context between two aborts; records form a prefix."""
    ctx: int
    sweeps: list = field(default_factory=list)
    abort_command: object = None
    cut_reasons: list = field(default_factory=list)

    @property
    def points(self):
        return [p for s in self.sweeps for p in s.points]

    @property
    def cut_allowed(self):
        return bool(self.cut_reasons)


def linear_points(descriptor):
    count = descriptor.points
    if count == 1:
        return [descriptor.f_start]
    span = abs(descriptor.f_stop - descriptor.f_start)
    sign = 1 if descriptor.f_stop >= descriptor.f_start else -1
    return [descriptor.f_start + sign * ((i * span) // (count - 1)) for i in range(count)]


# =============================================================================
# Calibration and limit lines
# =============================================================================
def decode_term(word):
    re = signed(word, 16)
    im = signed(word >> 16, 16)
    exponent = signed(word >> 32, 6)
    return complex(re, im) * (2.0 ** exponent)


def load_bank(memory, addr, f0, step, points):
    terms = np.zeros((points, 7), dtype=complex)
    for k in range(points):
        block = memory.read(addr + 64 * k, 64)
        for t in range(7):
            terms[k, t] = decode_term((block >> (64 * t)) & ((1 << 38) - 1))
    return Bank(True, f0, step, points, terms)


def grid_position(bank, fcw):
    if fcw < bank.f0:
        return 0, 0, True
    e = bank.step.bit_length()
    m = ((1 << (e + 31)) - 1) // bank.step
    x = ((fcw - bank.f0) * m) >> (e + 23)
    k, fraction = x >> 8, x & 0xFF
    if k >= bank.points - 1:
        return bank.points - 1, 0, not (k == bank.points - 1 and fraction == 0)
    return k, fraction, False


def interpolate_terms(bank, fcw):
    k, fraction, clamped = grid_position(bank, fcw)
    lower = bank.terms[k]
    upper = bank.terms[min(k + 1, bank.points - 1)]
    return lower + (upper - lower) * (fraction / 256.0), clamped


def limit_value(line, fcw):
    if fcw < (1 << 32):
        return line[0]
    p = fcw.bit_length() - 1
    g = 8 * (p - 32) + ((fcw >> (p - 3)) & 7)
    if g >= 127:
        return line[127]
    fraction = (fcw >> (p - 11)) & 0xFF
    return line[g] + ((line[g + 1] - line[g]) * fraction) // 256


# =============================================================================
# Expected channel values
# =============================================================================
@dataclass
class ChannelExpectation:
    value: complex = 0j
    expect_zero: object = False
    zero_uncertain: bool = False
    check_value: bool = True
    mag_tolerance_db: float = 0.0
    phase_tolerance_deg: float = 0.0
    corrected: bool = False
    uncorrected: bool = False
    clamped: bool = False
    limit: object = None
    overrange: object = False
    peak: float = 0.0


MAG_BUDGET_DB    = 0.004 + 0.004 + 0.002 + 0.0005
PHASE_BUDGET_DEG = 0.02 + 0.02 + 0.01 + 0.003
SIGMA_BOUND      = 6.0
QUANTIZER_DITHER_LSB = 0.5
QUANTIZER_FOLD_LSB   = 0.5
ADC_CLIP_LEVEL       = 2040.0
FOREIGN_PEAK_PER_TAP = 0.25 * DAC_AMPLITUDE


def channel_streams(inst):
    return [2 * inst] + [2 * p + 1 for p in range(4)]


def ideal_stream(plant, inst, stream, point, samples):
    """Noise-free ADC value of a stream at capture samples n (DAC sample index)."""
    path = plant.path(inst, stream)
    x = np.zeros(len(samples))
    if path is None:
        return x
    shift = point.latency - path.delay
    for k, tap in enumerate(path.taps):
        if tap != 0.0:
            x += 0.25 * tap * ideal_dac(point, samples + shift - k)
    return x


def noise_sigma(plant, inst, stream):
    path = plant.path(inst, stream)
    dac_error = 0.0
    if path is not None:
        dac_error = 0.25 * 0.5 * math.sqrt(float(np.sum(path.taps ** 2)))
    return math.sqrt(1.0 / 12.0 + plant.noise ** 2 + dac_error ** 2)


class PointPredictor:
    def __init__(self, plant, inst):
        self.plant = plant
        self.inst = inst

    def plant_for(self, point):
        return getattr(point.sweep, "plant", None) or self.plant

    def accumulators(self, point):
        n = np.arange(point.settle, point.settle + point.dwell)
        values, peaks, sigmas = [], [], []
        window = kaiser_window(point.dwell)
        energy = float(np.sum(window ** 2)) * LO_SCALE ** 2
        plant = self.plant_for(point)
        for stream in channel_streams(self.inst):
            x = ideal_stream(plant, self.inst, stream, point, n)
            values.append(demodulate(x, point))
            peaks.append(float(np.max(np.abs(x))) if len(x) else 0.0)
            sigmas.append(noise_sigma(plant, self.inst, stream) * math.sqrt(energy))
        return values, peaks, sigmas

    def channel_function(self, point, channel, bank, uncorrected_ok=True):
        """Returns (function of accumulators, corrected, uncorrected, clamped)."""
        dwell_scale = point.dwell * KFS
        if channel == 0:
            return (lambda y: (y[0], dwell_scale)), False, False, False
        pair = channel - 1
        standard_none = point.standard == STD_NONE
        wants = False
        if standard_none and point.kind == KIND_RL and pair == self.inst:
            wants = True
        if standard_none and point.kind == KIND_NEXT and (point.mask >> pair) & 1:
            wants = True
        if not wants:
            return (lambda y: (y[channel], y[0])), False, False, False
        if bank is None or not bank.valid:
            return (lambda y: (y[channel], y[0])), False, True, False
        terms, clamped = interpolate_terms(bank, point.fcw)
        if point.kind == KIND_RL:
            ed, es, et = terms[0], terms[1], terms[2]

            def rl(y):
                num = y[channel] - ed * y[0]
                return num, es * num + et * y[0]
            return rl, True, False, clamped
        through = terms[3 + pair]
        return (lambda y: (y[channel], y[0] * through)), True, False, clamped

    def predict(self, point, bank, limit_line):
        values, peaks, sigmas = self.accumulators(point)
        plant = self.plant_for(point)
        result = []
        for channel in range(CHANNELS):
            function, corrected, uncorrected, clamped = self.channel_function(point, channel, bank)
            expectation = ChannelExpectation(corrected=corrected, uncorrected=uncorrected,
                                             clamped=clamped, peak=peaks[channel])
            num, den = function(values)
            expectation.value = num / den if den != 0 and num != 0 else 0j

            # Exact zero only without noise and with every sample rounding to 0
            involved = [0, channel] if channel else [0]
            exact_zero = []
            for c in involved:
                if plant.noise > 0:
                    exact_zero.append(False)
                elif peaks[c] < 0.45:
                    exact_zero.append(True)
                elif peaks[c] < 0.55:
                    exact_zero.append(None)
                else:
                    exact_zero.append(False)
            if any(z is True for z in exact_zero):
                expectation.expect_zero = True
            elif any(z is None for z in exact_zero):
                expectation.expect_zero = None
            if plant.noise > 0 and any(peaks[c] < 0.5 for c in involved):
                expectation.expect_zero = None
                expectation.check_value = False

            # Terms that interpolate to exactly zero make the pair zero
            # whatever the accumulators hold
            if corrected and (num == 0 or den == 0) and all(values[c] != 0 for c in involved):
                expectation.expect_zero = True

            mag_sigma, phase_sigma = self.propagate(function, values, sigmas)
            expectation.mag_tolerance_db = SIGMA_BOUND * mag_sigma + MAG_BUDGET_DB
            expectation.phase_tolerance_deg = SIGMA_BOUND * phase_sigma + PHASE_BUDGET_DEG

            # Without noise the ADC rounding error is periodic for rational tones and
            # folds onto the fundamental, so allow half an LSB of amplitude per channel.
            if plant.noise < QUANTIZER_DITHER_LSB:
                folded = sum(QUANTIZER_FOLD_LSB / max(peaks[c], 1e-9) for c in involved)
                expectation.mag_tolerance_db += 20.0 / math.log(10.0) * folded
                expectation.phase_tolerance_deg += math.degrees(folded)
            if any(peaks[c] > ADC_CLIP_LEVEL for c in involved):
                expectation.check_value = False

            # Other instances' stimuli are not part of the truth. A stream that
            # carries them is value-checked only while the own signal is the
            # stronger, and their tones are then assumed outside the guard.
            foreign = [FOREIGN_PEAK_PER_TAP * plant.foreign_gain(self.inst, channel_streams(self.inst)[c])
                       for c in involved]
            if any(f > 0.0 for f in foreign):
                if expectation.expect_zero is True:
                    expectation.expect_zero = None
                if any(f > peaks[c] for f, c in zip(foreign, involved)):
                    expectation.check_value = False
            if not math.isfinite(expectation.mag_tolerance_db) or mag_sigma > 1.0:
                expectation.check_value = False

            stream_sigma = sigmas[channel] / math.sqrt(float(np.sum(kaiser_window(point.dwell) ** 2))) / LO_SCALE
            peak = peaks[channel] + foreign[-1]
            if peak + 6 * stream_sigma < 2047.0:
                expectation.overrange = False
            elif peak - 6 * stream_sigma > 2048.5 and foreign[-1] == 0.0:
                expectation.overrange = True
            else:
                expectation.overrange = None

            if corrected and limit_line is not None:
                expectation.limit = limit_value(limit_line, point.fcw)
            result.append(expectation)
        return result

    @staticmethod
    def propagate(function, values, sigmas):
        """Standard deviation of dB and degrees from accumulator noise."""
        num, den = function(values)
        if num == 0 or den == 0:
            return float("inf"), float("inf")
        base = np.log(num / den)
        variance = 0.0
        for i, value in enumerate(values):
            if sigmas[i] == 0:
                continue
            step = max(abs(value), 1.0) * 1e-7
            shifted = list(values)
            shifted[i] = value + step
            n2, d2 = function(shifted)
            if n2 == 0 or d2 == 0:
                return float("inf"), float("inf")
            derivative = (np.log(n2 / d2) - base) / step
            variance += abs(derivative) ** 2 * sigmas[i] ** 2
        component = math.sqrt(variance / 2.0)
        return 20.0 / math.log(10.0) * component, math.degrees(component)


def magnitude_code(value):
    if value == 0:
        return MAG_MIN
    return saturate(int(round(20.0 * math.log10(abs(value)) * 1024.0)), 20)


def phase_code(value):
    return int(round(math.atan2(value.imag, value.real) / (2 * math.pi) * 65536.0)) & 0xFFFF


# =============================================================================
# Instance state
# =============================================================================
class ContextState:
    def __init__(self, ctx, epoch):
        self.ctx = ctx
        self.staging = [0] * 8
        self.groups = [Group(ctx)]
        self.sweeps = []
        self.settled = 0
        self.ring = RingConfig(ctx, 0, 4, -1)
        self.rings = [self.ring]
        self.accepted_since_abort = 0
        self.counter_clears = {offset: [] for offset in COUNTER_OFFSETS}
        self.aborts = []
        self.epoch = epoch


class InstanceState:
    def __init__(self, inst, epoch, ring_counter):
        self.inst = inst
        self.epoch = epoch
        self.enable = 0
        self.ramp_log2 = 4
        self.latency = 0
        self.guard_min = 0
        self.guard_bins = 8
        self.cal = {"addr": 0, "f0": 0, "step": 0, "points": 0}
        self.banks = [Bank(), Bank()]
        self.active_bank = 0
        self.lim_addr = 0
        self.lines = [None] * 16
        self.lines_loading = set()
        self.contexts = [ContextState(c, epoch) for c in range(CONTEXTS)]
        self.settings = [Settings(-1)]
        self.ring_counter = ring_counter
        self.counted_write_error = False
        self.enabled_once = False
        for context in self.contexts:
            context.ring.ident = next(ring_counter)

    @property
    def ramp(self):
        return 1 << self.ramp_log2


@dataclass
class Epoch:
    index: int
    command: int
    instances: list = field(default_factory=list)


# A counted error lands on whichever burst or list read comes Nth, so the
# model lets every context of the instance fail, and the checker keeps the
# cut only where the logs show the error
COUNTED_WRITE_CUT = "counted record write error"


class ModelError(Exception):
    pass


# =============================================================================
# Case replay
# =============================================================================
class CaseModel:
    def __init__(self, path, reads=None):
        self.path = path
        self.reads = reads
        self.read_position = 0
        self.commands, self.directives = parse_case(path)
        self.instances = 1
        self.plant = Plant()
        self.memory = Memory()
        self.seed = 0
        self.errors = []
        self.epochs = []
        self.write_errors = []
        self.read_errors = []
        self.counted_writes = set()
        self.counted_reads = set()
        self.traces = {"dac": False, "adc": False}
        self.ovr_commands = []
        self.axi_stress = False
        self.submits = {}
        self.abort_targets = {}
        self._rings = iter(range(1, 1 << 30))
        self.replay()

    def new_epoch(self, command_index):
        epoch = Epoch(len(self.epochs), command_index)
        epoch.instances = [InstanceState(i, epoch.index, self._rings) for i in range(self.instances)]
        for state in epoch.instances:
            state.counted_write_error = state.inst in self.counted_writes
        self.epochs.append(epoch)
        return epoch

    def error(self, command, text):
        self.errors.append(f"line {command.line}: {text}")

    def replay(self):
        if self.commands and self.commands[0].op == "ninst":
            self.instances = parse_number(self.commands[0].args[0])
        epoch = self.new_epoch(-1)
        inst = 0
        active_write_errors = []
        active_read_errors = []
        for command in self.commands:
            op, args = command.op, command.args
            command.inst = inst
            command.read_data = self.logged_reads(command)
            if op == "ninst":
                if command.index != 0:
                    self.error(command, "ninst must be the first command")
            elif op == "seed":
                self.seed = parse_number(args[0])
            elif op in ("timeout", "end", "rdlog"):
                pass
            elif op in ("wait", "waitrec", "waitirq", "poll", "rd", "waitdac"):
                self.observe(epoch, inst, command)
            elif op == "topup":
                self.topup(epoch, inst, command, active_read_errors)
            elif op == "inst":
                inst = parse_number(args[0])
                if inst >= self.instances:
                    self.error(command, f"instance {inst} is not present")
            elif op in ("reset", "resetwr", "resetrd"):
                self.finish_epoch(epoch, command)
                epoch = self.new_epoch(command.index)
                if op == "resetwr":
                    response = args[3].lower() if len(args) > 3 else "okay"
                    self.register_write(epoch, inst, command, parse_number(args[1]),
                                        parse_number(args[2]), response, active_read_errors)
            elif op == "wr":
                response = args[2].lower() if len(args) > 2 else "okay"
                self.register_write(epoch, inst, command, parse_number(args[0]),
                                    parse_number(args[1]), response, active_read_errors)
            elif op in ("bwr", "dacwr"):
                # A timed write waits on the design before it is presented
                at = 2 if op == "bwr" else 1
                response = args[at + 2].lower() if len(args) > at + 2 else "okay"
                self.observe(epoch, inst, command)
                self.register_write(epoch, inst, command, parse_number(args[at]),
                                    parse_number(args[at + 1]), response, active_read_errors)
            elif op == "dacrd":
                self.observe(epoch, inst, command)
            elif op == "wrrd":
                self.register_write(epoch, inst, command, parse_number(args[1]),
                                    parse_number(args[2]), "okay", active_read_errors)
            elif op == "rdwr":
                # The write of an overlapped access must be answered OKAY
                self.register_write(epoch, inst, command, parse_number(args[0]),
                                    parse_number(args[1]), "okay", active_read_errors)
            elif op == "mem":
                self.memory.write(parse_number(args[0]), int(args[1], 16), 16)
            elif op == "mem64":
                self.memory.write(parse_number(args[0]), int(args[1], 16), 8)
            elif op == "fir":
                pair, stream, delay = (parse_number(a) for a in args[:3])
                taps = [float(t) for t in args[3:]]
                if delay < 8:
                    self.error(command, "fir DELAY below 8")
                self.plant.set_path(pair, stream, delay, taps)
            elif op == "noise":
                self.plant.noise = float(args[0])
            elif op == "ovr":
                self.ovr_commands.append(command)
            elif op in ("axibp", "axilat", "awstall", "axireorder"):
                self.axi_stress = True
            elif op == "axierrresp":
                # SLVERR and DECERR are both error responses with one outcome
                pass
            elif op == "axierrcount":
                if args[0].lower() == "wr":
                    self.counted_writes.add(inst)
                    epoch.instances[inst].counted_write_error = True
                else:
                    self.counted_reads.add(inst)
            elif op == "axierr":
                if args[0].lower() == "off":
                    active_write_errors.clear()
                    active_read_errors.clear()
                    self.counted_writes.clear()
                    self.counted_reads.clear()
                else:
                    # A window replaces the earlier one of its kind, as in the memory model
                    span = (parse_number(args[1]), parse_number(args[2]))
                    if args[0].lower() == "wr":
                        active_write_errors[:] = [span]
                        self.write_errors.append(span)
                    else:
                        active_read_errors[:] = [span]
                        self.read_errors.append(span)
            elif op == "trace":
                self.traces[args[0].lower()] = args[1].lower() == "on"
            else:
                self.error(command, f"unknown command '{op}'")
        self.finish_epoch(epoch, None)

    # -------------------------------------------------------------------------
    # Register writes
    # -------------------------------------------------------------------------
    def register_write(self, epoch, inst, command, addr, data, response, read_errors):
        state = epoch.instances[inst]
        okay = response == "okay"
        ctx, offset = decode_context_address(addr)
        if ctx is not None:
            self.context_write(state, state.contexts[ctx], command, offset, data, okay, read_errors)
            return
        if not okay:
            if addr == REG_RAMP and not 4 <= (data & 15) <= 10:
                return
            return
        if addr == REG_CTRL:
            state.enable = data & 1
            state.enabled_once |= bool(state.enable)
            if state.enable:
                for context in state.contexts:
                    for sweep in context.sweeps:
                        sweep.may_play = True
        elif addr == REG_RAMP:
            if not 4 <= (data & 15) <= 10:
                self.error(command, "RAMP outside 4 to 10 must receive SLVERR")
            else:
                state.ramp_log2 = data & 15
                self.settings_written(state, command)
        elif addr == REG_LATENCY:
            state.latency = data & 0x3FF
            self.settings_written(state, command)
        elif addr == REG_GUARD_MIN:
            state.guard_min = data
            self.settings_written(state, command)
        elif addr == REG_GUARD_BINS:
            state.guard_bins = data & 0xFF
            self.settings_written(state, command)
        elif addr == REG_CAL_ADDR_LO:
            state.cal["addr"] = (state.cal["addr"] & ~0xFFFFFFFF) | (data & 0xFFFFFFF0)
        elif addr == REG_CAL_ADDR_HI:
            state.cal["addr"] = (state.cal["addr"] & 0xFFFFFFFF) | (data << 32)
        elif addr == REG_CAL_F0_LO:
            state.cal["f0"] = (state.cal["f0"] & ~0xFFFFFFFF) | data
        elif addr == REG_CAL_F0_HI:
            state.cal["f0"] = (state.cal["f0"] & 0xFFFFFFFF) | ((data & 0xFFFF) << 32)
        elif addr == REG_CAL_STEP_LO:
            state.cal["step"] = (state.cal["step"] & ~0xFFFFFFFF) | data
        elif addr == REG_CAL_STEP_HI:
            state.cal["step"] = (state.cal["step"] & 0xFFFFFFFF) | ((data & 0xFFFF) << 32)
        elif addr == REG_CAL_POINTS:
            state.cal["points"] = data & 0x7FF
        elif addr == REG_CAL_CTRL:
            self.calibration_control(state, command, data, read_errors)
        elif addr == REG_LIM_ADDR_LO:
            state.lim_addr = (state.lim_addr & ~0xFFFFFFFF) | (data & 0xFFFFFFF0)
        elif addr == REG_LIM_ADDR_HI:
            state.lim_addr = (state.lim_addr & 0xFFFFFFFF) | (data << 32)
        elif addr == REG_LIM_CTRL:
            if data & 0x100:
                line = data & 15
                state.lines_loading = {line}
                lo, hi = state.lim_addr, state.lim_addr + 512
                if any(ranges_overlap(lo, hi, a, b) for a, b in read_errors):
                    state.lines[line] = None
                else:
                    state.lines[line] = [signed(self.memory.read(lo + 4 * g, 4), 20) for g in range(128)]

    def settings_written(self, state, command):
        """An accepted global-setting write found no point in flight, so it
        applies to every point selected after it. Points of a sweep that
        could not yet play (enable low since its submit) take it for sure,
        and those of any other sweep not known to have ended may take it."""
        state.settings.append(Settings(command.index, state.ramp_log2, state.latency,
                                       state.guard_min, state.guard_bins, state.enable))
        version = len(state.settings) - 1
        for context in state.contexts:
            for sweep in context.sweeps:
                if sweep.ended:
                    continue
                for point in sweep.points:
                    point.latest = version
                    if not sweep.may_play:
                        point.earliest = version
                    point.use(version)

    def calibration_control(self, state, command, data, read_errors):
        if data & 1 and data & 2:
            self.error(command, "CAL_CTRL with load and swap must receive SLVERR")
            return
        if data & 1:
            cal = state.cal
            if not 2 <= cal["points"] <= 1024 or cal["step"] == 0:
                self.error(command, "calibration load with a bad grid must receive SLVERR")
                return
            target = 1 - state.active_bank
            lo, hi = cal["addr"], cal["addr"] + 64 * cal["points"]
            if any(ranges_overlap(lo, hi, a, b) for a, b in read_errors):
                state.banks[target] = Bank()
            else:
                state.banks[target] = load_bank(self.memory, lo, cal["f0"], cal["step"], cal["points"])
        if data & 2:
            state.active_bank = 1 - state.active_bank
            active = state.banks[state.active_bank]
            for context in state.contexts:
                for sweep in context.sweeps[context.settled:]:
                    if sweep.window_open and all(bank is not active for bank in sweep.banks):
                        sweep.banks.append(active)

    # -------------------------------------------------------------------------
    # Sweep start windows
    # -------------------------------------------------------------------------
    # A sweep binds to the bank active when it starts, which lies between its
    # submit and the first command that shows it has started. Until then
    # every swap adds the newly active bank to the sweep's candidates.
    def observe(self, epoch, inst, command):
        op, args = command.op, command.args
        if op == "waitdac":
            self.point_started(epoch, command)
        elif op == "waitrec":
            target = parse_number(args[0])
            if target < len(epoch.instances):
                context = epoch.instances[target].contexts[parse_number(args[1]) % CONTEXTS]
                self.records_seen(context, parse_number(args[2]))
        elif op in ("rd", "poll") and inst < len(epoch.instances):
            ctx, offset = decode_context_address(parse_number(args[0]))
            options = [a.lower() for a in args[2:]]
            okay = op == "poll" or "slverr" not in options
            masks = [a for a in options if a not in ("okay", "slverr")]
            mask = parse_number(masks[0]) if masks else 0xFFFFFFFF
            if ctx is not None and offset == CR_STATUS and okay:
                state = epoch.instances[inst]
                self.status_seen(state, state.contexts[ctx], parse_number(args[1]), mask)

        # The start after a submit to an idle context is not given in cycles,
        # so the model takes it to have passed once the case waits on the design.
        if op == "rd" or (op == "wait" and parse_number(args[0]) == 0):
            return
        for state in epoch.instances:
            for context in state.contexts:
                self.time_passed(context)

    def point_started(self, epoch, command):
        """A point seen on the DAC has been selected, so every earlier sweep of
        its context has ended, its own sweep has started, and the sweep ends
        with it when it is the last point."""
        target, fcw, phase = (parse_number(a) for a in command.args[:3])
        if target >= len(epoch.instances):
            return
        for context in epoch.instances[target].contexts:
            for sweep in context.sweeps:
                if sweep.ended:
                    continue
                point = next((p for p in sweep.points if p.fcw == fcw and p.phase == phase), None)
                if point is None:
                    continue
                for earlier in context.sweeps:
                    if earlier is sweep:
                        break
                    earlier.window_open = False
                    earlier.ended = True
                sweep.window_open = False
                sweep.ended = point.last
                command.found_point = point
                return
        self.error(command, f"waitdac names no point of a sweep that can still play (F 0x{fcw:012x})")

    def logged_reads(self, command):
        """Data of the register reads of a command, taken in order from the
        register log where the model was given one."""
        op, args = command.op, command.args
        if self.reads is None or op not in ("rd", "rdlog", "resetrd", "poll", "rdwr", "topup"):
            return []
        if op == "topup":
            mask = parse_number(args[0])
            addrs = [context_register(c, CR_STATUS) for c in range(CONTEXTS) if mask >> c & 1]
        else:
            addrs = [parse_number(args[{"resetrd": 1, "rdwr": 2}.get(op, 0)])]
        found = []
        for addr in addrs:
            while self.read_position < len(self.reads):
                data, raddr = self.reads[self.read_position][3], self.reads[self.read_position][2]
                if raddr != addr:
                    break
                self.read_position += 1
                found.append(data)
                if op != "poll" or data & parse_number(args[2]) == parse_number(args[1]) & parse_number(args[2]):
                    break
        return found

    def topup(self, epoch, inst, command, read_errors):
        """Submits the staged descriptor to every context of the mask whose
        STATUS read shows it not halted and below the queue level."""
        state = epoch.instances[inst]
        mask, level = parse_number(command.args[0]), parse_number(command.args[1])
        contexts = [c for c in range(CONTEXTS) if mask >> c & 1]
        if len(command.read_data) != len(contexts):
            self.error(command, "topup needs the STATUS reads of the register log")
            return
        for ctx, data in zip(contexts, command.read_data):
            context = state.contexts[ctx]
            self.status_seen(state, context, data, 0xFFFFFFFF)
            if data & 0x10 == 0 and (data >> 1) & 7 < level:
                self.register_write(epoch, inst, command, context_register(ctx, CR_DESC7),
                                    context.staging[7], "okay", read_errors)

    def records_seen(self, context, count):
        before = 0
        for sweep in context.sweeps:
            if sweep.ring is not context.ring:
                continue
            if count > before:
                sweep.window_open = False
            before += sweep.most_records
            if count >= before:
                sweep.ended = True

    def status_seen(self, state, context, expected, mask):
        if mask & 0xE != 0xE:
            return
        live = [s for s in context.sweeps if not s.ended]
        queued = min((expected >> 1) & 7, len(live))
        started = len(live) - queued
        for sweep in live[:started]:
            sweep.window_open = False

        # Still queued at the read, so only banks active from now on count
        for sweep in live[started:]:
            sweep.queued_sure = True
            sweep.window_open = True
            sweep.banks = [state.banks[state.active_bank]]
        if mask & 1:
            for sweep in live[:max(0, started - (expected & 1))]:
                sweep.ended = True

    def time_passed(self, context):
        ready = True
        for sweep in context.sweeps[context.settled:]:
            if not ready:
                break
            sweep.window_open = False
            ready = sweep.ended
        while context.settled < len(context.sweeps) and context.sweeps[context.settled].ended \
                and not context.sweeps[context.settled].window_open:
            context.settled += 1

    def end_sweeps(self, context):
        for sweep in context.sweeps:
            sweep.window_open = False
            sweep.ended = True
        context.settled = len(context.sweeps)

    def context_write(self, state, context, command, offset, data, okay, read_errors):
        if offset < CR_DESC7 and offset % 4 == 0:
            if okay:
                context.staging[offset // 4] = data
            return
        if offset == CR_DESC7:
            words = context.staging[:7] + [data]
            self.submit(state, context, command, words, okay, read_errors)
            if okay:
                context.staging[7] = data
            return
        if offset in (CR_RING_BASE_LO, CR_RING_BASE_HI, CR_RING_SIZE):
            if offset == CR_RING_SIZE and not 4 <= (data & 31) <= 16 and okay:
                self.error(command, "RING_SIZE outside 4 to 16 must receive SLVERR")
                return
            if not okay:
                return
            base, size = context.ring.base, context.ring.size_log2
            if offset == CR_RING_BASE_LO:
                base = (base & ~0xFFFFFFFF) | (data & 0xFFFFFFC0)
            elif offset == CR_RING_BASE_HI:
                base = (base & 0xFFFFFFFF) | (data << 32)
            else:
                size = data & 31
            self.end_sweeps(context)
            context.ring = RingConfig(context.ctx, base, size, command.index, ident=next(state.ring_counter))
            context.rings.append(context.ring)
            context.groups.append(Group(context.ctx))
            context.accepted_since_abort = 0
            return
        if offset == CR_RING_TAIL:
            tail = data & 0xFFFF
            if okay and tail >= context.ring.size:
                self.error(command, "RING_TAIL not below the ring size must receive SLVERR")
            elif okay:
                context.ring.tails.append((command.index, tail))
            return
        if offset == CR_CTRL:
            if okay and data & 1:
                self.end_sweeps(context)
                context.groups[-1].abort_command = command.index
                context.groups[-1].cut_reasons.append("aborted")
                context.aborts.append(command.index)
                self.abort_targets[command.index] = (state.inst, context.ctx)
                context.groups.append(Group(context.ctx))
                context.accepted_since_abort = 0
            return
        if offset in COUNTER_OFFSETS and okay:
            context.counter_clears[offset].append(command.index)

    def submit(self, state, context, command, words, okay, read_errors):
        descriptor = Descriptor.decode(words)
        code = self.check_descriptor(state, descriptor)
        if okay and code:
            self.error(command, f"submit accepted by the case but rejected by the checks (code {code})")
            return
        if not okay:
            # The model loads a limit line at once, so a line the case loaded
            # last may still be loading in the design and refuse the submit.
            loading = descriptor.limit_enable and descriptor.limit_line in state.lines_loading

            # A record write error halts the ring, and a halted ring refuses
            # every submit (code 14) until it is written again
            ring = context.ring
            halted = any(ranges_overlap(ring.base, ring.base + 64 * ring.size, a, b) for a, b in self.write_errors)
            halted |= state.counted_write_error
            if code == 0 and context.accepted_since_abort < QUEUE_DEPTH and not loading and not halted:
                self.error(command, "submit expected to fail but passes every check and the queue cannot be full")
            return
        if descriptor.limit_enable:
            state.lines_loading.discard(descriptor.limit_line)
        context.accepted_since_abort += 1
        bank = state.banks[state.active_bank]
        limit = state.lines[descriptor.limit_line] if descriptor.limit_enable else None
        sweep = Sweep(context.ctx, descriptor, state.ramp, state.latency, context.ring,
                      [bank], limit, command.index)
        sweep.guard = tone_guard(state.guard_min, state.guard_bins, descriptor.dwell)
        sweep.submit_bank = bank
        sweep.settings = state.settings
        sweep.may_play = bool(state.enable)

        # Nothing has been selected since the reset, so the sweep is queued
        # before the last point of the one ahead of it is selected
        sweep.queued_sure = not state.enabled_once

        # A case may change the plant between sweeps (calibration standards)
        sweep.plant = self.plant.copy()
        self.expand(state, sweep, read_errors)
        context.groups[-1].sweeps.append(sweep)
        context.sweeps.append(sweep)
        self.submits[command.index] = (state.inst, sweep)

    def check_descriptor(self, state, d):
        if d.kind > 1:
            return ERR_KIND
        if d.standard > 4:
            return ERR_STD
        if d.points == 0:
            return ERR_POINTS
        if not DWELL_MIN <= d.dwell <= DWELL_MAX:
            return ERR_DWELL
        if not max(SETTLE_MIN, state.ramp) <= d.settle <= SETTLE_MAX:
            return ERR_SETTLE
        if d.weight == 0:
            return ERR_WEIGHT
        if not d.list_mode and (d.f_start > FCW_MAX or d.f_stop > FCW_MAX):
            return ERR_FREQ
        if d.list_mode and d.list_address & 15:
            return ERR_LIST_ALIGN
        own = 1 << state.inst
        if d.kind == KIND_RL and d.mask != own:
            return ERR_MASK
        if d.kind == KIND_NEXT and (d.mask == 0 or d.mask & own):
            return ERR_MASK
        if d.limit_enable and state.lines[d.limit_line] is None:
            return ERR_LINE_BUSY
        return 0

    def expand(self, state, sweep, read_errors):
        d = sweep.descriptor
        if d.list_mode:
            words = []
            for i in range(d.points):
                addr = d.list_address + 8 * i
                beat = addr & ~15
                if any(ranges_overlap(beat, beat + 16, a, b) for a, b in read_errors):
                    sweep.error = ERR_LIST_READ
                    break
                fcw = self.memory.read(addr, 8) & (FCW_MOD - 1)
                if fcw > FCW_MAX:
                    sweep.error = ERR_LIST_ENTRY
                    break
                words.append(fcw)
            if self.read_errors and not sweep.error:
                sweep.cut_possible = True
            if state.inst in self.counted_reads and not sweep.error:
                sweep.counted_read_error = True
                sweep.cut_possible = True
        else:
            words = linear_points(d)
        for i, fcw in enumerate(words):
            sweep.points.append(Point(sweep.ctx, i, fcw, d.phase, d.settle, d.dwell, sweep.ramp,
                                      sweep.latency, d.kind, d.standard, d.mask,
                                      i == d.points - 1, sweep,
                                      last_uncertain=bool(sweep.error) and i == len(words) - 1))
        version = len(sweep.settings) - 1 if sweep.settings else 0
        for point in sweep.points:
            point.submitted = point.earliest = point.latest = version
            point.guard = sweep.guard

    # -------------------------------------------------------------------------
    # End of an epoch
    # -------------------------------------------------------------------------
    def finish_epoch(self, epoch, reset_command):
        for state in epoch.instances:
            for context in state.contexts:
                context.groups = [g for g in context.groups if g.sweeps or g.abort_command is not None]
                rings_overfilled = set()
                for ring in context.rings:
                    total = sum(len(s.points) for g in context.groups for s in g.sweeps if s.ring is ring)
                    if total > ring.size - 1:
                        rings_overfilled.add(ring.ident)
                ring_may_error = any(
                    ranges_overlap(ring.base, ring.base + 64 * ring.size, a, b)
                    for ring in context.rings for a, b in self.write_errors)
                for group in context.groups:
                    if any(s.ring.ident in rings_overfilled for s in group.sweeps):
                        group.cut_reasons.append("ring full")
                    if ring_may_error:
                        group.cut_reasons.append("record write error")
                    if state.counted_write_error:
                        group.cut_reasons.append(COUNTED_WRITE_CUT)
                    if any(s.cut_possible for s in group.sweeps):
                        group.cut_reasons.append("list read error")
                    if reset_command is not None:
                        group.cut_reasons.append("reset")
                    if not state.enable:
                        group.cut_reasons.append("engine disabled")


# =============================================================================
# Record encoding
# =============================================================================
def encode_record(seq, point, flags, channels):
    """channels: list of (magnitude, phase, margin, flags)."""
    header = (seq & 0xFFFFFFFF) | (point.fcw << 32) | (point.index << 80) | (point.ctx << 96)
    header |= (point.kind << 104) | (point.standard << 108) | (flags << 112)
    value = header
    for ch, (mag, phs, margin, chflags) in enumerate(channels):
        entry = (mag & 0xFFFFF) | ((phs & 0xFFFF) << 20) | ((margin & 0xFFFFF) << 36) | (chflags << 56)
        value |= entry << (128 + 64 * ch)
    return value


def record_beats(value):
    return [f"{(value >> (128 * b)) & ((1 << 128) - 1):032x}" for b in range(4)]
