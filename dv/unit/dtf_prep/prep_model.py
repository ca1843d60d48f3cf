#!/usr/bin/env python3
# ============================================================================
# prep_model.py
# Stimulus and double-precision reference for tnx_dtf_prep
# ============================================================================
"""gen writes the jobs of tb_dtf_prep; check compares the samples, kernel
pairs, window sum and counts with the formulas of the transform definition
evaluated in double precision, and bounds the input level by the largest
windowed sample."""

import argparse
import math
import sys

import numpy as np

ONE = 1 << 22
SAMPLE_ONE = 1 << 34
WIN_ONE = 1 << 17
MAG_CLIP = 6144
MAG_MIN = -(1 << 19)
MAG_MAX = (1 << 19) - 1

# Sample error budget relative to |w_k G_k| (window, mantissa, sine
# generator and its gain), plus the rounding of the output word. Samples
# carry 1.0 at 2^34 and kernel words 1.0 at 2^22, each rounded to its LSB.
SAMPLE_BUDGET = 2.0 ** -14.5
KERNEL_BUDGET = 2.0 ** -15
WORD_LSB = 1.0
WINDOW_BUDGET = 2.0 ** -17

# Samples below 2^-22, one step of the top 24 bits, where the rounding of the
# word outweighs the relative error, and whose errors can add in a bin where
# many share one phase
SMALL_SAMPLE = 2.0 ** -22 * SAMPLE_ONE

# Samples from 2^-10 at window values from 0.25 give the dB and degree figures
FIGURE_SAMPLE = 2.0 ** -10 * SAMPLE_ONE

# The level puts the largest windowed sample of a job at full scale, from
# at most LEVEL_BELOW codes under it to LEVEL_ABOVE codes over it. With no
# entry kept the level stays at its floor.
LEVEL_BELOW = 6.0
LEVEL_ABOVE = 0.5
LEVEL_EMPTY = MAG_CLIP + (1 << 20)


# ----------------------------------------------------------------------------
# Formulas
# ----------------------------------------------------------------------------
def window_formula(code, u):
    u = np.asarray(u, dtype=float)
    if code == 0:
        return np.ones_like(u)
    if code == 1:
        return np.cos(np.pi * u / 2.0) ** 2
    beta = 6.0 if code == 2 else 13.0
    return np.i0(beta * np.sqrt(np.clip(1.0 - u * u, 0.0, None))) / np.i0(beta)


def signed32(value):
    return value - (1 << 32) if value >= (1 << 31) else value


def entry_fields(word):
    mag = word & 0xFFFFF
    if mag >= 1 << 19:
        mag -= 1 << 20
    return mag, (word >> 20) & 0xFFFF, (word >> 56) & 0xFF


def reference(job):
    """Expected samples, kernel pairs, window sum and counts of one job."""
    n, m, mask, window, a, b, log2_len = (job[key] for key in ("n", "m", "mask", "window", "a", "b", "log2_len"))
    bs = signed32(b)
    k = np.arange(n)
    u = 2.0 * (k + 1) / (n + 1) - 1.0
    w = window_formula(window, u)
    samples = np.zeros(n, dtype=complex)
    gains = np.zeros(n)
    subst = clip = 0
    for i, word in enumerate(job["entries"]):
        mag, phase, flags = entry_fields(word)
        if flags & mask:
            subst += 1
            continue
        if mag > MAG_CLIP:
            clip += 1
            mag = MAG_CLIP
        chirp = (2 * a * i + bs * i * i) % (1 << 33)
        turn = phase / 65536.0 + chirp / float(1 << 33)
        gains[i] = 10.0 ** (mag / 20480.0)
        samples[i] = w[i] * gains[i] * np.exp(2j * np.pi * turn)
    length = 1 << log2_len
    kernel = np.zeros(length, dtype=complex)
    for p in range(length):
        if p < m:
            nn = p
        elif length - p < n:
            nn = length - p
        else:
            continue
        kernel[p] = np.exp(-2j * np.pi * ((bs * nn * nn) % (1 << 33)) / float(1 << 33))
    return samples * SAMPLE_ONE, gains, w, kernel * ONE, w.sum(), subst, clip


def level_error(job, window, shift):
    """Codes by which the largest windowed sample at the given shift lies
    above full scale, or None where no entry is kept."""
    top = None
    for (mag, _, flags), w in zip(map(entry_fields, job["entries"]), window):
        if flags & job["mask"]:
            continue
        code = min(mag, MAG_CLIP) + 20480.0 * math.log10(w)
        top = code if top is None else max(top, code)
    return None if top is None else top + shift - MAG_CLIP


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def random_entry(rng, mask, mode):
    pick = rng.random()
    if mode == "edge" and pick < 0.3:
        mag = int(rng.choice([MAG_MIN, MAG_MAX, MAG_CLIP, MAG_CLIP + 1, MAG_CLIP - 1, 0, -1, -61440, -122880]))
    elif pick < 0.05:
        mag = int(rng.integers(MAG_CLIP + 1, MAG_MAX + 1))
    elif pick < 0.10:
        mag = int(rng.integers(MAG_MIN, -200 * 1024))
    else:
        mag = int(rng.integers(-100 * 1024, MAG_CLIP + 1))
    phase = int(rng.integers(0, 1 << 16))
    flags = int(rng.integers(0, 256)) if rng.random() < 0.1 else 0
    junk = int(rng.integers(0, 1 << 20))
    return (flags << 56) | (junk << 36) | (phase << 20) | (mag & 0xFFFFF)


def make_job(rng, n, m, window, mode, restart=0):
    log2_len = max(6, (n + m - 2).bit_length())
    mask = int(rng.integers(0, 256)) if rng.random() < 0.7 else 0
    if mode == "edge":
        a = int(rng.choice([0, (1 << 32) - 1, 1 << 31, int(rng.integers(0, 1 << 32))]))
        b = int(rng.choice([0, 1 << 31, (1 << 31) - 1, 1, (1 << 32) - 1, int(rng.integers(0, 1 << 32))]))
    else:
        a = int(rng.integers(0, 1 << 32))
        b = int(rng.integers(0, 1 << 32))
    entries = [random_entry(rng, mask, mode) for _ in range(n)]
    if mode == "edge" and rng.random() < 0.2:
        mask = 0xFF
        entries = [e | (1 << 60) for e in entries]
    return {
        "n": n, "m": m, "mask": mask, "window": window, "a": a, "b": b, "log2_len": log2_len,
        "step": (1 << 32) // (n + 1), "restart": restart, "entries": entries,
    }


def word(fraction):
    return int(round((fraction % 1.0) * (1 << 32))) & 0xFFFFFFFF


def cable_job(rng, n, m, window, b, reflections):
    """Entries of reflections r at bin positions q for the chirp words."""
    a = float(rng.random())
    ratio = float(rng.uniform(0.5, 8.0))
    a_word, b_word = word(a), word(b)
    g0_word, g1_word = word(ratio * a), word(ratio * b)
    a, bs = a_word / 2.0 ** 32, signed32(b_word) / 2.0 ** 32
    g0, g1 = g0_word / 2.0 ** 32, g1_word / 2.0 ** 32
    k = np.arange(n)
    coefficient = np.zeros(n, dtype=complex)
    for r, q in reflections:
        coefficient += r * np.exp(-2j * np.pi * (g0 + q * g1 + k * a + k * q * bs))
    mags = np.round(20480.0 * np.log10(np.abs(coefficient))).astype(np.int64)
    phases = np.round(65536.0 * np.angle(coefficient) / (2 * np.pi)).astype(np.int64) % 65536
    entries = [(int(p) << 20) | (int(c) & 0xFFFFF) for c, p in zip(mags, phases)]
    job = {
        "n": n, "m": m, "mask": 0x03, "window": window, "a": a_word, "b": b_word,
        "log2_len": max(6, (n + m - 2).bit_length()), "step": (1 << 32) // (n + 1), "restart": 0,
        "entries": entries, "g0": g0_word, "g1": g1_word,
    }
    return job


def edge_job(rng, n, m, window, kept, low_db=None):
    """Entry kept at code 0 with the others substituted, or with the others
    kept at low_db and random phases."""
    entries = []
    for k in range(n):
        phase = int(rng.integers(0, 1 << 16))
        if k in kept:
            mag = 0
        elif low_db is None:
            mag = int(rng.integers(MAG_MIN, MAG_CLIP + 1))
        else:
            mag = int(round(low_db * 1024))
        flags = 0x01 if (k not in kept and low_db is None) else 0
        entries.append((flags << 56) | (phase << 20) | (mag & 0xFFFFF))
    return {
        "n": n, "m": m, "mask": 0x03, "window": window, "a": int(rng.integers(0, 1 << 32)), "b": 1 << 21,
        "log2_len": max(6, (n + m - 2).bit_length()), "step": (1 << 32) // (n + 1), "restart": 0,
        "entries": entries,
    }


def generate(mode, seed):
    rng = np.random.default_rng(seed)
    jobs = []
    if mode == "window":
        for window in (1, 3, 2, 0):
            for kept in ((0,), (10,), (2047,), (1024,)):
                jobs.append(edge_job(rng, 2048, 2048, window, kept))
        for n in (2, 3, 7, 1023, 1024):
            jobs.append(edge_job(rng, n, 64, int(rng.integers(1, 4)), (0,)))
            jobs.append(edge_job(rng, n, 64, int(rng.integers(1, 4)), (n - 1,)))
        for window in (1, 3):
            for low_db in (-80, -90):
                jobs.append(edge_job(rng, 2048, 2048, window, (0,), low_db))
        job = edge_job(rng, 2048, 2048, 1, (0, 2047), -500)
        job["entries"][0] = (job["entries"][0] & ~0xFFFFF) | 7000
        jobs.append(job)
        job = edge_job(rng, 2048, 2048, 1, (0,))
        job["entries"][0] = (job["entries"][0] & ~0xFFFFF) | (MAG_MIN & 0xFFFFF)
        jobs.append(job)
        # Two entries at full scale cancel, and the others give samples
        # just below one 2^-22 step at a common phase
        for low in (-145039, -147500):
            job = edge_job(rng, 2048, 2048, 0, (0, 1))
            job["a"], job["b"] = 0, 0
            job["entries"] = [(1 << 35) if k == 1 else 0 if k == 0 else (8192 << 20) | (low & 0xFFFFF)
                              for k in range(2048)]
            jobs.append(job)
    elif mode == "chain":
        jobs.append(cable_job(rng, 1601, 2048, 3, 1.0 / 3202, ((0.01, 300), (1e-4, 900))))
        jobs.append(cable_job(rng, 1601, 2048, 1, 1.0 / 3202, ((1e-3, 500.5),)))
        jobs.append(cable_job(rng, 1601, 2048, 3, 1.0 / 6404, ((0.3, 3000), (1e-3, 700), (3e-4, 1500))))
        jobs.append(cable_job(rng, 401, 300, 0, 1.0 / 802, ((0.5, 120), (0.25, 200.5))))
        jobs.append(cable_job(rng, 800, 1000, 2, -1.0 / 1600, ((0.3, 200), (0.05, 640.3))))
        jobs.append(cable_job(rng, 2, 1, 1, 0.25, ((0.7, 0),)))
    elif mode == "rate":
        for window in range(4):
            jobs.append(make_job(rng, 1601, 2048, window, "random"))
        jobs.append(make_job(rng, 2048, 1, 3, "random"))
        jobs.append(make_job(rng, 2, 63, 1, "random"))
    elif mode == "edge":
        for n, m in ((2, 1), (2, 2048), (2048, 1), (2048, 2048), (3, 62), (33, 32), (1024, 1025), (64, 1)):
            jobs.append(make_job(rng, n, m, int(rng.integers(0, 4)), "edge"))
    else:
        for _ in range(24):
            n = int(rng.integers(2, 400)) if rng.random() < 0.8 else int(rng.integers(2, 2049))
            m = int(rng.integers(1, 2049))
            restart = int(rng.integers(1, n + 1)) if rng.random() < 0.3 else 0
            jobs.append(make_job(rng, n, m, int(rng.integers(0, 4)), "random", restart))
    return jobs


def write_stimulus(jobs, path):
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(jobs)}\n")
        for job in jobs:
            fields = [job[key] for key in ("n", "m", "mask", "window", "a", "b", "log2_len", "step", "restart")]
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")
            for word in job["entries"]:
                handle.write(f"{word:016x}\n")


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
def parse_output(path):
    blocks = {}
    current = None
    finished = False
    with open(path, encoding="ascii") as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            tag = parts[0]
            if tag == "J":
                current = {"S": [], "K": [], "W": None, "T": None}
                blocks[int(parts[1])] = current
            elif tag == "S":
                current["S"].append([int(v) for v in parts[1:4]])
            elif tag == "K":
                current["K"].append([int(v) for v in parts[1:]])
            elif tag == "W":
                current["W"] = [int(v) for v in parts[1:]]
            elif tag == "T":
                current["T"] = [int(v) for v in parts[1:]]
            elif tag == "END":
                finished = True
            else:
                raise ValueError(f"unparsed line: {line.strip()}")
    return blocks, finished


def check(jobs, out_path, mode):
    errors = []
    blocks, finished = parse_output(out_path)
    if not finished:
        errors.append("bench output has no END line")
    worst_sample = 0.0
    worst_kernel = 0.0
    worst_window = 0.0
    worst_db = 0.0
    worst_deg = 0.0
    worst_level = 0.0
    worst_sum = 0.0
    samples_checked = 0
    for index, job in enumerate(jobs):
        block = blocks.get(index)
        if block is None or block["W"] is None:
            errors.append(f"job {index}: no output")
            continue
        samples, gains, window, kernel, wsum, subst, clip = reference(job)
        rtl_wsum, rtl_subst, rtl_clip, rtl_shift = block["W"]
        above = level_error(job, window, rtl_shift)
        if above is None:
            if rtl_shift != LEVEL_EMPTY:
                errors.append(f"job {index}: level shift {rtl_shift} with no entry kept, expected {LEVEL_EMPTY}")
        else:
            worst_level = max(worst_level, -above)
            if not -LEVEL_BELOW <= above <= LEVEL_ABOVE:
                errors.append(f"job {index}: level shift {rtl_shift} puts the largest windowed sample "
                              f"{above:.2f} codes from full scale")
        shift = rtl_shift
        samples = samples * 10.0 ** (shift / 20480.0)
        gains = gains * 10.0 ** (shift / 20480.0)
        n = job["n"]
        got = np.array(block["S"])
        if len(got) != n or list(got[:, 0]) != list(range(n)):
            errors.append(f"job {index}: {len(got)} samples, expected {n}")
            continue
        rtl = got[:, 1] + 1j * got[:, 2]
        error = np.abs(rtl - samples)
        small = (gains != 0.0) & (np.abs(samples) < SMALL_SAMPLE)
        small_sum = abs(np.sum((rtl - samples)[small]))
        worst_sum = max(worst_sum, small_sum * ONE / SAMPLE_ONE)
        if small_sum > np.count_nonzero(small) * WORD_LSB:
            errors.append(f"job {index}: errors of {np.count_nonzero(small)} samples below 2^-22 add to "
                          f"{small_sum:.1f} LSB")
        for k in range(n):
            if gains[k] == 0.0:
                if rtl[k] != 0:
                    errors.append(f"job {index} sample {k}: substituted entry gives {rtl[k]}")
                continue
            scale = window[k] * gains[k] * SAMPLE_ONE
            relative = max(error[k] - 0.71, 0.0) / scale
            worst_sample = max(worst_sample, relative)
            if error[k] > scale * SAMPLE_BUDGET + WORD_LSB:
                errors.append(f"job {index} sample {k}: error {error[k]:.2f} LSB, |y| {abs(samples[k]):.1f}")
            if window[k] >= 0.25 and abs(samples[k]) >= FIGURE_SAMPLE:
                worst_db = max(worst_db, abs(20 * math.log10(abs(rtl[k]) / abs(samples[k]))))
                worst_deg = max(worst_deg, abs(math.degrees(np.angle(rtl[k] / samples[k]))))
            samples_checked += 1

        pairs = np.array(block["K"])
        half = (1 << job["log2_len"]) // 2
        if len(pairs) != half or list(pairs[:, 0]) != list(range(half)):
            errors.append(f"job {index}: {len(pairs)} kernel pairs, expected {half}")
        else:
            rtl_kernel = np.concatenate([pairs[:, 1] + 1j * pairs[:, 2], pairs[:, 3] + 1j * pairs[:, 4]])
            zero = kernel == 0
            if np.any(rtl_kernel[zero] != 0):
                errors.append(f"job {index}: kernel nonzero where h is zero")
            kernel_error = np.abs(rtl_kernel[~zero] - kernel[~zero])
            worst_kernel = max(worst_kernel, max(kernel_error.max() - 0.71, 0.0) / ONE)
            if kernel_error.max() > ONE * KERNEL_BUDGET + WORD_LSB:
                errors.append(f"job {index}: kernel error {kernel_error.max():.2f} LSB")

        window_error = abs(rtl_wsum / WIN_ONE - wsum) / n
        worst_window = max(worst_window, window_error)
        if abs(rtl_wsum / WIN_ONE - wsum) > n * WINDOW_BUDGET:
            errors.append(f"job {index}: window sum {rtl_wsum / WIN_ONE:.6f}, expected {wsum:.6f}")
        if (rtl_subst, rtl_clip) != (subst, clip):
            errors.append(f"job {index}: counts {rtl_subst}/{rtl_clip}, expected {subst}/{clip}")
        if mode == "rate":
            spans = block["T"]
            if spans != [n - 1, half - 1]:
                errors.append(f"job {index}: sample span {spans[0]} (expected {n - 1}), "
                              f"kernel span {spans[1]} (expected {half - 1})")

    figures = (f"figures: sample error {worst_sample:.2e} of |w G| (2^{math.log2(max(worst_sample, 1e-30)):.1f}), "
               f"{worst_db:.2e} dB, {worst_deg:.2e} deg where w >= 0.25 and |y| >= 2^-10; kernel error {worst_kernel:.2e}; "
               f"window sum error per entry {worst_window:.2e}; errors of a job's samples below 2^-22 add to at most "
               f"{worst_sum:.2f} x 2^-22; largest windowed sample at most "
               f"{worst_level:.2f} codes below full scale; {samples_checked} samples")
    return errors, figures


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--mode", default="random")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--out", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--mode", default="random")
    chk.add_argument("--seed", type=int, default=1)
    chk.add_argument("--out", required=True)
    chk.add_argument("--result", required=True)
    args = parser.parse_args()

    jobs = generate(args.mode, args.seed)
    if args.command == "gen":
        write_stimulus(jobs, args.out)
        return 0
    try:
        errors, figures = check(jobs, args.out, args.mode)
    except (OSError, ValueError, IndexError, TypeError, KeyError) as problem:
        errors, figures = [f"output not readable: {problem}"], "figures: none"
    with open(args.result, "w", encoding="ascii") as handle:
        handle.write("PASS\n" if not errors else "FAIL\n")
        handle.write(figures + "\n")
        handle.write(f"mode {args.mode}, seed {args.seed}, {len(jobs)} jobs\n")
        for line in errors[:20]:
            handle.write(line + "\n")
    print(figures)
    for line in errors[:20]:
        print(line)
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
