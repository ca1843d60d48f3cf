#!/usr/bin/env python3
# ============================================================================
# fft_model.py
# Stimulus and NumPy reference for tnx_dtf_fft
# ============================================================================
"""gen writes the jobs of one case for tb_dtf_fft: the kernel pairs, the
samples, stream gaps, bin backpressure and an abort or error to inject.
check compares the bins with the convolution of the samples and the kernel
in double precision, and the kernel and input transforms read from the
buffers with numpy.fft.fft in bit-reversed order."""

import argparse
import math
import sys

import numpy as np

COMP_W = 24
ONE = 1 << 22
FULL = (1 << 23) - 1

# The buffers hold each component with twelve more bits below the stream
# LSB, and their exponents count the top 24 bits. Samples arrive in the
# buffer format, so they can carry fractions of a stream LSB in steps of
# 1/4,096.
BUFFER_COMP_W = 36
BUFFER_EXTRA = BUFFER_COMP_W - COMP_W
SAMPLE_STEPS = 1 << BUFFER_EXTRA
SAMPLE_FULL = (1 << (BUFFER_COMP_W - 1)) - 1

# The product stage rounds H to 22 bits from the top of its word and divides
# Y x H by 2^21 in those units
COEF_W = 22
COEF_STEP = 1 << (COMP_W - COEF_W)
COEF_MAX = (1 << (COEF_W - 1)) - 1

# Accuracy limits of the specification (section 14.4.3), applied to the bins,
# except the error floor. The bench holds it to its own limit, 100 dB below
# P against the specification's 85 dB. With 36-bit buffer components the
# rounding of the stages no longer leads, and the worst floor of the eight
# cases is -109.1 dB re P (test-dtf-fft-tones).
FLOOR_DB = -100.0
BAND_DB = -40.0
MAG_DB = 0.05
PHASE_DEG = 0.3

# The bench's own limit for the transforms held in the buffers, relative to
# their largest value. The 22-bit twiddles alone leave about -128 dB rms per
# stage, so twelve stages reach about -113 dB at the worst of 4,096 values,
# and the worst of the eight cases is -112.2 dB (H in test-dtf-fft-tones).
TRANSFORM_DB = -105.0

# Throughput target of the specification (section 14.9)
CYCLE_BUDGET = 100000

EVENT_NONE, EVENT_ABORT, EVENT_READ, EVENT_WRITE = range(4)
END_DONE, END_ABORTED, END_READ, END_WRITE = 1, 2, 3, 4
EXPECT_CODE = {EVENT_NONE: END_DONE, EVENT_ABORT: END_ABORTED, EVENT_READ: END_READ,
               EVENT_WRITE: END_WRITE}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clip(values):
    return np.clip(np.round(values), -FULL - 1, FULL).astype(np.int64)


def quantize(z):
    return clip(z.real) + 1j * clip(z.imag)


def quantize_fine(z):
    """Samples rounded to 1/4,096 of a stream LSB, in stream LSB units."""
    def fine(values):
        return np.clip(np.round(values * SAMPLE_STEPS), -SAMPLE_FULL - 1, SAMPLE_FULL) / SAMPLE_STEPS
    return fine(z.real) + 1j * fine(z.imag)


def pack(word):
    re = int(word.real) & 0xFFFFFF
    im = int(word.imag) & 0xFFFFFF
    return (im << 24) | re


def pack_sample(word):
    mask = (1 << BUFFER_COMP_W) - 1
    re = int(round(word.real * SAMPLE_STEPS)) & mask
    im = int(round(word.imag * SAMPLE_STEPS)) & mask
    return (im << BUFFER_COMP_W) | re


def unpack(value, bits=COMP_W):
    return complex(signed(value, bits), signed(value >> bits, bits))


def bit_reverse(index, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (index & 1)
        index >>= 1
    return result


def length_of(n, m):
    return max(6, (n + m - 2).bit_length())


# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------
class Job:
    """One transform job: kernel in circular order and samples y_0..y_{N-1}."""

    def __init__(self, log2_len, n, m, kernel, samples, **options):
        self.log2_len = log2_len
        self.n = n
        self.m = m
        self.kernel = kernel
        self.samples = samples
        self.kernel_gap = options.get("kernel_gap", 0)
        self.sample_gap = options.get("sample_gap", 0)
        self.ready = options.get("ready", 100)
        self.event = options.get("event", EVENT_NONE)
        self.event_pass = options.get("event_pass", 0)
        self.event_delay = options.get("event_delay", 0)
        self.sample_delay = options.get("sample_delay", 8)
        self.back_to_back = options.get("back_to_back", 0)
        self.note = options.get("note", "")

    def write(self, handle):
        length = 1 << self.log2_len
        handle.write(f"job {self.log2_len} {self.n} {self.m} {self.kernel_gap} {self.sample_gap} "
                     f"{self.ready} {self.event} {self.event_pass} {self.event_delay} "
                     f"{self.sample_delay} {self.back_to_back}\n")
        half = length // 2
        for i in range(half):
            handle.write(f"{pack(self.kernel[i + half]):012x}{pack(self.kernel[i]):012x}\n")
        for k in range(self.n):
            handle.write(f"{pack_sample(self.samples[k]):018x}\n")


def chirp_kernel(log2_len, n, m, b):
    """h at circular position p: exp(-j 2 pi b n^2 / 2) for n = p < M and for
    n = L - p with 0 < L - p < N, zero between."""
    length = 1 << log2_len
    kernel = np.zeros(length, dtype=complex)
    for p in range(length):
        if p < m:
            lag = p
        elif 0 < length - p < n:
            lag = length - p
        else:
            continue
        kernel[p] = np.exp(-2j * math.pi * b * lag * lag / 2.0) * (ONE - 1)
    return quantize(kernel)


def random_samples(rng, n, scale):
    values = (rng.uniform(-1, 1, n) + 1j * rng.uniform(-1, 1, n)) * scale
    return quantize(values)


def random_shape(rng, log2_len):
    """N and M whose transform length is exactly 2^log2_len."""
    length = 1 << log2_len
    while True:
        if log2_len == 6:
            total = int(rng.integers(3, 65))
        else:
            total = int(rng.integers(length // 2 + 1, length + 1))
        n = int(rng.integers(2, min(2048, total) + 1))
        m = total + 1 - n
        if 1 <= m <= 2048 and length_of(n, m) == log2_len:
            return n, m


# ----------------------------------------------------------------------------
# Worst-case growth
# ----------------------------------------------------------------------------
# Largest ones' complement magnitude for block shifts 0 and 1, forward and
# inverse stages, as in the sequencer
FORWARD_LIMITS = (2965639, 5931279)
INVERSE_LIMITS = (3474463, 6948926)


def dif_stage(values, stage, log2_len):
    """Forward decimation-in-frequency stage on natural-order storage."""
    span = 1 << (log2_len - stage)
    blocks = values.reshape(-1, 2, span)
    twiddle = np.exp(-2j * math.pi * np.arange(span) / (2 * span))
    upper = blocks[:, 0, :] + blocks[:, 1, :]
    lower = (blocks[:, 0, :] - blocks[:, 1, :]) * twiddle
    return np.stack([upper, lower], axis=1).reshape(-1)


def dif_stage_inverse(values, stage, log2_len):
    span = 1 << (log2_len - stage)
    blocks = values.reshape(-1, 2, span)
    twiddle = np.exp(-2j * math.pi * np.arange(span) / (2 * span))
    lower = blocks[:, 1, :] / twiddle
    return np.stack([(blocks[:, 0, :] + lower) / 2, (blocks[:, 0, :] - lower) / 2], axis=1).reshape(-1)


def dit_stage(values, stage):
    """Inverse decimation-in-time stage (conjugate twiddles) on bit-reversed
    storage."""
    span = 1 << (stage - 1)
    blocks = values.reshape(-1, 2, span)
    product = blocks[:, 1, :] * np.exp(2j * math.pi * np.arange(span) / (2 * span))
    return np.stack([blocks[:, 0, :] + product, blocks[:, 0, :] - product], axis=1).reshape(-1)


def dit_stage_inverse(values, stage):
    span = 1 << (stage - 1)
    blocks = values.reshape(-1, 2, span)
    twiddle = np.exp(2j * math.pi * np.arange(span) / (2 * span))
    upper = (blocks[:, 0, :] + blocks[:, 1, :]) / 2
    lower = (blocks[:, 0, :] - blocks[:, 1, :]) / 2 / twiddle
    return np.stack([upper, lower], axis=1).reshape(-1)


def ones_magnitude(values):
    parts = np.round(np.concatenate([values.real, values.imag]))
    return int(np.max(np.where(parts < 0, -parts - 1, parts)))


def block_shift(measure, limits):
    return 0 if measure < limits[0] else (1 if measure < limits[1] else 2)


def headroom(measure):
    """A zero magnitude takes the shift of a magnitude of 1, because the
    bits below the top 24 can still hold up to one step of them."""
    return 23 - max(int(measure).bit_length(), 1)


def sample_measure(samples):
    """Input magnitude of the first input stage as the sequencer forms it:
    the ones' complement magnitude of the top 24 bits of the samples,
    shifted by their headroom with ones filled in below."""
    parts = np.floor(np.concatenate([samples.real, samples.imag]))
    top = int(np.max(np.where(parts < 0, -parts - 1, parts)))
    shift = headroom(top)
    return shift, (top << shift) | ((1 << shift) - 1)


def emulate(kernel, samples, log2_len, last):
    """Input magnitude of every stage under the block shift rule, without
    rounding, up to stage `last`: kernel stages, input stages, inverse
    stages."""
    length = 1 << log2_len
    measures = []
    data = kernel.astype(complex)
    for stage in range(1, log2_len + 1):
        measures.append(ones_magnitude(data))
        shift = 2 if stage == 1 else block_shift(measures[-1], FORWARD_LIMITS)
        data = dif_stage(data, stage, log2_len) / 2 ** shift
    spectrum_h = data
    data = np.zeros(length, dtype=complex)
    data[:len(samples)] = samples
    shift, measure = sample_measure(data)
    data *= 2 ** shift
    for stage in range(1, log2_len + 1):
        measures.append(measure if stage == 1 else ones_magnitude(data))
        if len(measures) > last:
            return measures
        data = dif_stage(data, stage, log2_len) / 2 ** block_shift(measures[-1], FORWARD_LIMITS)
    y_norm = data * 2 ** headroom(ones_magnitude(data))
    h_norm = np.round(spectrum_h * 2 ** headroom(ones_magnitude(spectrum_h)) / COEF_STEP)
    h_norm = np.clip(h_norm.real, -COEF_MAX, COEF_MAX) + 1j * np.clip(h_norm.imag, -COEF_MAX, COEF_MAX)
    measures.append(ones_magnitude(y_norm))
    data = dit_stage(y_norm * h_norm / 2 ** (COEF_W - 1), 1) / 4
    for stage in range(2, log2_len + 1):
        measures.append(ones_magnitude(data))
        if len(measures) > last:
            return measures
        data = dit_stage(data / 2 ** block_shift(measures[-1], INVERSE_LIMITS), stage)
    return measures


def edges(kernel, pattern, log2_len, target, limits):
    """Sample sets that put the input magnitude of stage `target` just below
    and just above each block shift limit it can reach. Where an earlier
    shift steps up at the limit, only the side below is reachable."""
    def measure(scale):
        return emulate(kernel, quantize(pattern * scale * FULL), log2_len, target)[target]

    def bisect(low, high, left_side):
        for _ in range(24):
            middle = (low + high) / 2
            if left_side(middle):
                low = middle
            else:
                high = middle
        return low, high

    grid = np.linspace(0.5, 1.0, 81)
    values = [measure(scale) for scale in grid]
    found = []
    for limit in limits:
        for index in range(len(grid) - 1):
            before, after = values[index], values[index + 1]
            if before < limit <= after < 2 * before:
                low, high = bisect(grid[index], grid[index + 1], lambda scale: measure(scale) < limit)
                scales = (low * (1 - 2e-4), high * (1 + 2e-4))
            elif 0.98 * limit < before < limit and after < 0.75 * before:
                low, high = bisect(grid[index], grid[index + 1], lambda scale: measure(scale) > 0.75 * before)
                if measure(low) < limit:
                    scales = (low,)
                else:
                    low, high = bisect(grid[index], low, lambda scale: measure(scale) < limit)
                    scales = (low * (1 - 2e-4), high * (1 + 2e-4))
            else:
                continue
            for scale in scales:
                found.append((limit, measure(scale), quantize(pattern * scale * FULL)))
            break
    return found


def forward_growth(rng, log2_len, stage):
    """Samples whose stage-s butterflies see a = -b at corner values. The
    samples repeat with period L / 2^(s-1), so every earlier stage doubles
    the first block and clears the others."""
    length = 1 << log2_len
    period = length >> (stage - 1)
    corners = rng.choice([-1, 1], size=(2, period // 2))
    upper = corners[0] + 1j * corners[1]
    block = np.concatenate([upper, -upper])
    return np.tile(block, length // period).astype(complex)


def inverse_growth(rng, log2_len, stage):
    """Kernel whose transform, times a flat input transform, gives corner
    values at the input of inverse stage s with the growth 1 + sqrt 2. Odd
    addresses stay zero from the product stage on, so the product stage
    adds both words alike and its fixed shift leaves half of full scale."""
    length = 1 << log2_len
    span = 1 << (stage - 1)
    angle = 2 * math.pi * np.arange(span) / (2 * span)
    lower = np.exp(-1j * angle)
    lower = np.where(lower.real >= 0, 1, -1) + 1j * np.where(lower.imag >= 0, 1, -1)
    upper = rng.choice([-1, 1], size=(length // (2 * span), 1)) * (1 + 1j)
    blocks = np.stack([np.tile(upper, (1, span)), np.tile(lower, (length // (2 * span), 1))], axis=1)
    target = blocks.reshape(-1)
    target[1::2] = 0
    for earlier in range(stage - 1, 1, -1):
        target = dit_stage_inverse(target, earlier)
    product = np.repeat(target[0::2], 2)
    spectrum = np.zeros(length, dtype=complex)
    spectrum[[bit_reverse(address, log2_len) for address in range(length)]] = product
    kernel = np.fft.ifft(spectrum)
    kernel /= np.max(np.abs(np.concatenate([kernel.real, kernel.imag])))
    # The kernel scale that leaves the 22-bit coefficients nearest full scale
    best = None
    for scale in np.linspace(0.5, 1.0, 41):
        words = quantize(kernel * scale * FULL)
        peak = coefficient_peak(words, log2_len)
        if best is None or peak > best[0]:
            best = (peak, words)
    return best[1]


def coefficient_peak(kernel, log2_len):
    data = kernel.astype(complex)
    for stage in range(1, log2_len + 1):
        shift = 2 if stage == 1 else block_shift(ones_magnitude(data), FORWARD_LIMITS)
        data = dif_stage(data, stage, log2_len) / 2 ** shift
    data = np.round(data * 2 ** headroom(ones_magnitude(data)) / COEF_STEP)
    return int(np.max(np.abs(np.concatenate([data.real, data.imag]))))


def unit_kernel(log2_len):
    kernel = np.zeros(1 << log2_len, dtype=complex)
    kernel[0] = ONE
    return quantize(kernel)


def corner_kernel(rng, log2_len):
    length = 1 << log2_len
    signs = rng.choice([-1, 1], size=(2, length))
    return quantize((signs[0] + 1j * signs[1]) * FULL)


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def case_jobs(case, rng):
    jobs = []
    if case == "random":
        for log2_len in range(6, 13):
            n, m = random_shape(rng, log2_len)
            b = rng.uniform(-0.5, 0.5)
            scale = FULL * rng.uniform(0.05, 1.0)
            jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, b), random_samples(rng, n, scale),
                            note=f"random L={1 << log2_len}"))
        for log2_len in (7, 10):
            n, m = random_shape(rng, log2_len)
            kernel = random_samples(rng, 1 << log2_len, FULL)
            jobs.append(Job(log2_len, n, m, kernel, random_samples(rng, n, FULL),
                            note=f"random kernel L={1 << log2_len}"))
    elif case == "tones":
        log2_len, n, m = 9, 201, 300
        b = 1.0 / 512
        kernel = chirp_kernel(log2_len, n, m, b)
        impulse = np.zeros(n, dtype=complex)
        impulse[0] = FULL
        jobs.append(Job(log2_len, n, m, kernel, quantize(impulse), note="impulse at 0"))
        impulse = np.zeros(n, dtype=complex)
        impulse[n - 1] = -FULL * 1j
        jobs.append(Job(log2_len, n, m, kernel, quantize(impulse), note="impulse at N-1"))
        k = np.arange(n)
        tone = np.exp(2j * math.pi * 17 * k / 512) * FULL * 0.7
        jobs.append(Job(log2_len, n, m, kernel, quantize(tone), note="tone on bin"))
        tone = np.exp(2j * math.pi * 40.37 * k / 512) * FULL * 0.3
        jobs.append(Job(log2_len, n, m, kernel, quantize(tone), note="tone between bins"))
        log2_len, n, m = 12, 1601, 2048
        k = np.arange(n)
        window = np.sin(math.pi * (k + 1) / (n + 1)) ** 2
        tones = (0.5 * np.exp(2j * math.pi * 0.1 * k) + 0.001 * np.exp(2j * math.pi * 0.3 * k)) * window * ONE
        jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, 1.0 / 4096), quantize(tones),
                        note="two tones 54 dB apart, Hann"))
        # Two full-scale samples cancel, and the rest lie below one stream
        # LSB at a common phase, so their fractions decide every bin
        log2_len, n, m = 12, 2048, 2048
        rest = np.full(n, complex(7, 7) / 16)
        rest[0], rest[1] = FULL, -FULL
        jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, 0.0), quantize_fine(rest),
                        note="fractions of an LSB beside two cancelling samples"))
        # The same with fractions that only the lowest eight buffer bits hold
        rest = np.full(n, complex(7, 7) / SAMPLE_STEPS)
        rest[0], rest[1] = FULL, -FULL
        jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, 0.0), quantize_fine(rest),
                        note="fractions of 1/4,096 LSB beside two cancelling samples"))
    elif case == "growth":
        # The input of every stage is put just below and just above each
        # block shift limit it can reach, with the largest growth at that
        # stage: a = -b corner values forward, and through an impulse input
        # and a shaped kernel, corner values with the growth 1 + sqrt 2
        # inverse.
        log2_len = 9
        length = 1 << log2_len
        for stage in range(1, log2_len + 1):
            kernel = corner_kernel(rng, log2_len)
            target = log2_len + stage - 1
            for limit, measure, samples in edges(kernel, forward_growth(rng, log2_len, stage), log2_len, target,
                                                 FORWARD_LIMITS):
                jobs.append(Job(log2_len, length, length, kernel, samples,
                                note=f"forward growth stage {stage}, input {measure - limit:+d} from limit {limit}"))
        impulse = np.zeros(length, dtype=complex)
        impulse[0] = 1
        for stage in range(2, log2_len + 1):
            kernel = inverse_growth(rng, log2_len, stage)
            target = 2 * log2_len + stage - 1
            for limit, measure, samples in edges(kernel, impulse, log2_len, target, INVERSE_LIMITS):
                jobs.append(Job(log2_len, length, length, kernel, samples,
                                note=f"inverse growth stage {stage}, input {measure - limit:+d} from limit {limit}"))
    elif case == "extremes":
        log2_len, n, m = 8, 129, 128
        length = 1 << log2_len
        full = np.full(n, complex(FULL, FULL))
        jobs.append(Job(log2_len, n, m, quantize(np.full(length, complex(FULL, FULL))), quantize(full),
                        note="largest, all corners"))
        alternate = quantize(np.array([complex(-FULL - 1, -FULL - 1) if k % 2 else complex(FULL, FULL)
                                       for k in range(n)]))
        jobs.append(Job(log2_len, n, m, corner_kernel(rng, log2_len), alternate, note="largest, alternating"))
        kernel = chirp_kernel(log2_len, n, m, 0.013)
        tiny = quantize(rng.choice([-1, 0, 1], size=n) + 1j * rng.choice([-1, 0, 1], size=n))
        jobs.append(Job(log2_len, n, m, kernel, tiny, note="smallest, one step"))
        single = np.zeros(n, dtype=complex)
        single[5] = 1
        jobs.append(Job(log2_len, n, m, kernel, quantize(single), note="smallest, one sample of one step"))
        jobs.append(Job(log2_len, n, m, kernel, quantize(np.zeros(n, dtype=complex)), note="zero samples"))
        jobs.append(Job(6, 2, 1, chirp_kernel(6, 2, 1, 0.2), random_samples(rng, 2, FULL), note="N=2, M=1"))
        jobs.append(Job(12, 2048, 2048, chirp_kernel(12, 2048, 2048, -0.3), random_samples(rng, 2048, FULL),
                        note="N=M=2048"))
        # Samples below one step of the top 24 bits take the largest headroom
        jobs.append(Job(log2_len, n, m, kernel, quantize(np.full(n, complex(-1, -1))), note="every sample -1"))
        fractions = rng.integers(1 - SAMPLE_STEPS, SAMPLE_STEPS, size=(2, n))
        jobs.append(Job(log2_len, n, m, kernel, quantize_fine((fractions[0] + 1j * fractions[1]) / SAMPLE_STEPS),
                        note="smallest, fractions of one step"))
    elif case == "stall":
        for log2_len in (6, 9, 11):
            n, m = random_shape(rng, log2_len)
            jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, rng.uniform(-0.5, 0.5)),
                            random_samples(rng, n, FULL * 0.5), kernel_gap=40, sample_gap=60, ready=25,
                            note=f"bubbles and backpressure L={1 << log2_len}"))
    elif case == "abort":
        log2_len = 8
        plan = [(EVENT_ABORT, 1, 30), (EVENT_ABORT, 1, 700), (EVENT_ABORT, 2, 100), (EVENT_ABORT, 3, 500),
                (EVENT_ABORT, 4, 10), (EVENT_ABORT, 5, 2), (EVENT_READ, 1, 40), (EVENT_WRITE, 4, 50),
                (EVENT_WRITE, 5, 5)]
        for event, event_pass, delay in plan:
            # Long enough for every event to land in its pass
            n, m = 100, 150
            jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, rng.uniform(-0.5, 0.5)),
                            random_samples(rng, n, FULL), event=event, event_pass=event_pass,
                            event_delay=delay, sample_gap=30, ready=50,
                            note=f"event {event} in pass {event_pass}"))
            n, m = random_shape(rng, log2_len)
            jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, rng.uniform(-0.5, 0.5)),
                            random_samples(rng, n, FULL), back_to_back=1, note="job right after"))
    elif case == "concentrated":
        # Chirps that repeat or hardly turn over the kernel, so that H holds
        # a few large bins and the rest lie 60 to 70 dB below them
        k = np.arange(21)
        hann = np.sin(math.pi * (k + 1) / 22) ** 2
        for log2_len, n, m, b, samples, note in (
                (6, 2, 62, -0.5, random_samples(rng, 2, FULL), "b = -1/2, N = 2, L = 64"),
                (12, 2, 2048, -0.5, random_samples(rng, 2, FULL), "b = -1/2, N = 2, L = 4,096"),
                (11, 21, 1501, -0.5, quantize(random_samples(rng, 21, FULL) * hann), "b = -1/2, N = 21, Hann"),
                (12, 2, 2048, 0.25, random_samples(rng, 2, FULL), "b = 1/4, N = 2"),
                (12, 2, 2048, 0.0, random_samples(rng, 2, FULL), "b = 0, N = 2"),
                (12, 2, 2048, 2.0 ** -32, random_samples(rng, 2, FULL), "b = 2^-32, N = 2"),
                (12, 1601, 2048, 0.0, quantize(np.eye(1, 1601)[0] * FULL), "b = 0, impulse, N = 1,601")):
            jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, b), samples, note=note))
    elif case == "rate":
        log2_len, n, m = 12, 1601, 2048
        jobs.append(Job(log2_len, n, m, chirp_kernel(log2_len, n, m, 0.37 / 4096),
                        random_samples(rng, n, FULL * 0.25), sample_delay=64, note="throughput"))
    else:
        raise SystemExit(f"unknown case {case}")
    return jobs


def generate(case, seed, path):
    rng = np.random.default_rng(seed)
    jobs = case_jobs(case, rng)
    with open(path, "w", encoding="ascii") as handle:
        for job in jobs:
            job.write(handle)
    with open(path + ".notes", "w", encoding="ascii") as handle:
        for index, job in enumerate(jobs):
            handle.write(f"{index} {job.note}\n")
    return 0


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
def read_jobs(path):
    jobs = []
    with open(path, encoding="ascii") as handle:
        lines = handle.read().split("\n")
    index = 0
    while index < len(lines):
        fields = lines[index].split()
        index += 1
        if not fields:
            continue
        log2_len, n, m = int(fields[1]), int(fields[2]), int(fields[3])
        event = int(fields[7])
        length = 1 << log2_len
        half = length // 2
        kernel = np.zeros(length, dtype=complex)
        for i in range(half):
            value = int(lines[index], 16)
            index += 1
            kernel[i] = unpack(value & ((1 << 48) - 1))
            kernel[i + half] = unpack(value >> 48)
        samples = np.array([unpack(int(lines[index + k], 16), BUFFER_COMP_W) / SAMPLE_STEPS for k in range(n)],
                           dtype=complex)
        index += n
        jobs.append({"log2_len": log2_len, "n": n, "m": m, "kernel": kernel, "samples": samples,
                     "event": event})
    return jobs


def read_output(path):
    result = {"bin": {}, "h": {}, "y": {}, "hexp": {}, "yexp": {}, "end": {}, "peak": {}, "error": []}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind in ("bin", "h", "y"):
                job, index, value = int(fields[1]), int(fields[2]), int(fields[3], 16)
                result[kind].setdefault(job, {})[index] = value
            elif kind in ("hexp", "yexp", "peak"):
                result[kind][int(fields[1])] = int(fields[2])
            elif kind == "end":
                result["end"][int(fields[1])] = [int(x) for x in fields[2:]]
            elif kind == "error":
                result["error"].append(line.strip())
            else:
                result["error"].append(f"unparsed line: {line.strip()}")
    return result


def db(value):
    return 20 * math.log10(value) if value > 0 else -math.inf


def check_transform(words, exponent, reference, log2_len):
    length = 1 << log2_len
    if words is None or len(words) != length or exponent is None:
        return None
    hardware = np.zeros(length, dtype=complex)
    for address, value in words.items():
        hardware[bit_reverse(address, log2_len)] = unpack(value, BUFFER_COMP_W) * 2.0 ** (exponent - BUFFER_EXTRA)
    scale = np.max(np.abs(reference))
    if scale == 0:
        return -math.inf if np.max(np.abs(hardware)) == 0 else math.inf
    return db(np.max(np.abs(hardware - reference)) / scale)


def check(stim, out, result, notes):
    jobs = read_jobs(stim)
    output = read_output(out)
    with open(notes, encoding="ascii") as handle:
        labels = [line.strip().split(" ", 1)[1] for line in handle if line.strip()]
    errors = list(output["error"])
    lines = []
    worst = {"floor": -math.inf, "mag": 0.0, "phase": 0.0, "h": -math.inf, "y": -math.inf}
    for index, job in enumerate(jobs):
        label = labels[index]
        end = output["end"].get(index)
        if end is None:
            errors.append(f"job {index} ({label}): no end")
            continue
        code, cycles = end[0], end[1]
        expect = EXPECT_CODE[job["event"]]
        if code != expect:
            errors.append(f"job {index} ({label}): end code {code}, expected {expect}")
        if job["event"] != EVENT_NONE:
            lines.append(f"job {index} ({label}): end code {code} after {cycles} cycles")
            continue
        log2_len, n, m = job["log2_len"], job["n"], job["m"]
        length = 1 << log2_len
        padded = np.zeros(length, dtype=complex)
        padded[:n] = job["samples"] / ONE
        kernel = job["kernel"] / ONE
        h_ref = np.fft.fft(kernel)
        y_ref = np.fft.fft(padded)
        v_ref = np.fft.ifft(y_ref * h_ref)[:m]

        bins = output["bin"].get(index, {})
        if len(bins) != m:
            errors.append(f"job {index} ({label}): {len(bins)} bins, expected {m}")
            continue
        values = np.zeros(m, dtype=complex)
        for bin_index in range(m):
            word = bins[bin_index]
            exponent = signed(word >> 48, 8)
            values[bin_index] = unpack(word & ((1 << 48) - 1)) * 2.0 ** exponent
        reference_level = np.sum(np.abs(padded)) * np.max(np.abs(kernel))
        if reference_level == 0:
            floor = -math.inf if np.all(values == 0) else math.inf
            mag_err = phase_err = 0.0
        else:
            floor = db(np.max(np.abs(values - v_ref)) / reference_level)
            band = np.abs(v_ref) >= reference_level * 10 ** (BAND_DB / 20)
            if np.any(band):
                mag_err = float(np.max(np.abs(20 * np.log10(np.abs(values[band]) / np.abs(v_ref[band])))))
                phase_err = float(np.max(np.abs(np.angle(values[band] / v_ref[band], deg=True))))
            else:
                mag_err = phase_err = 0.0
        h_err = check_transform(output["h"].get(index), output["hexp"].get(index), h_ref, log2_len)
        y_err = check_transform(output["y"].get(index), output["yexp"].get(index), y_ref, log2_len)
        worst["floor"] = max(worst["floor"], floor)
        worst["mag"] = max(worst["mag"], mag_err)
        worst["phase"] = max(worst["phase"], phase_err)
        passes = " ".join(str(x) for x in end[2:])
        peak = output["peak"].get(index, 0)
        headroom = db((peak + 1) / (FULL + 1)) if peak >= 0 else math.inf
        lines.append(f"job {index} ({label}): L={length} N={n} M={m} floor {floor:.1f} dB, "
                     f"band {mag_err:.4f} dB {phase_err:.4f} deg, H {h_err if h_err is None else round(h_err, 1)} dB, "
                     f"Y {y_err if y_err is None else round(y_err, 1)} dB, largest stage output {headroom:.2f} dB "
                     f"of full scale, {cycles} cycles (passes {passes})")
        if floor > FLOOR_DB:
            errors.append(f"job {index} ({label}): floor {floor:.1f} dB above {FLOOR_DB} dB")
        if mag_err > MAG_DB or phase_err > PHASE_DEG:
            errors.append(f"job {index} ({label}): band error {mag_err:.4f} dB {phase_err:.4f} deg")
        for name, value in (("H", h_err), ("Y", y_err)):
            if value is None:
                errors.append(f"job {index} ({label}): {name} not dumped")
            else:
                worst[name.lower()] = max(worst[name.lower()], value)
                if value > TRANSFORM_DB:
                    errors.append(f"job {index} ({label}): {name} error {value:.1f} dB")
        if length == 4096 and n == 1601 and m == 2048 and cycles > CYCLE_BUDGET:
            errors.append(f"job {index} ({label}): {cycles} cycles, budget {CYCLE_BUDGET}")

    summary = (f"figures: worst floor {worst['floor']:.1f} dB re P, band {worst['mag']:.4f} dB "
               f"{worst['phase']:.4f} deg, H {worst['h']:.1f} dB, Y {worst['y']:.1f} dB")
    with open(result, "w", encoding="ascii") as handle:
        handle.write("FAIL\n" if errors else "PASS\n")
        handle.write(summary + "\n")
        for line in errors:
            handle.write(f"ERROR {line}\n")
        for line in lines:
            handle.write(line + "\n")
    print(summary)
    for line in errors[:20]:
        print("ERROR", line)
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--case", required=True)
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--out", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--stim", required=True)
    chk.add_argument("--out", required=True)
    chk.add_argument("--result", required=True)
    args = parser.parse_args()
    if args.command == "gen":
        return generate(args.case, args.seed, args.out)
    return check(args.stim, args.out, args.result, args.stim + ".notes")


if __name__ == "__main__":
    sys.exit(main())
