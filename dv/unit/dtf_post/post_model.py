#!/usr/bin/env python3
# ============================================================================
# post_model.py
# Stimulus and double-precision reference for tnx_dtf_post
# ============================================================================
"""gen writes the jobs of tb_dtf_post; check compares the output entries and
the peak and first-bin results with the output values of the transform
definition evaluated in double precision from the same bins."""

import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dtf_prep"))
import prep_model  # noqa: E402

MANT_MAX = (1 << 23) - 1
MANT_MIN = -(1 << 23)
MAG_HIGH = (1 << 19) - 1
MAG_LOW = -MAG_HIGH
MAG_ZERO = -(1 << 19)
LEVEL_SHIFT_MAX = 6144 + (1 << 19)
WIN_ONE = 1 << 17
CODES_PER_DB = 1024.0

# Error of the post unit beyond the rounding of the codes, in codes
MAG_BUDGET = 0.25
PHASE_BUDGET = 0.2

# Accuracy limits of the whole transform (Transform, Accuracy)
BAND_DB = 40.0
BAND_MAG_CODES = 51
BAND_PHASE_DEG = 0.3
FLOOR_DB = -85.0
CODE_ROUNDING = 1.05e-4
PEAK_DB = 0.05


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def random_bin(rng, mode):
    pick = rng.random()
    if pick < 0.03:
        return 0, 0, int(rng.integers(-128, 128))
    if mode == "edge" and pick < 0.3:
        choices = [MANT_MIN, MANT_MAX, -MANT_MAX, 1, -1, 0, 1 << 22, -(1 << 22)]
        re, im = int(rng.choice(choices)), int(rng.choice(choices))
        return re, im, int(rng.choice([-128, 127, -100, 0, 40, int(rng.integers(-128, 128))]))
    bits = int(rng.integers(1, 24))
    angle = rng.uniform(-math.pi, math.pi)
    radius = rng.uniform(0.5, 1.0) * ((1 << bits) - 1)
    re = int(round(radius * math.cos(angle)))
    im = int(round(radius * math.sin(angle)))
    if re == 0 and im == 0:
        re = 1
    return max(MANT_MIN, min(MANT_MAX, re)), max(MANT_MIN, min(MANT_MAX, im)), int(rng.integers(-40, 10))


def make_job(rng, m, mode, restart=0):
    if mode == "edge":
        wsum = int(rng.choice([1, 2, (1 << 23) - 1, 1 << 23, (1 << 28), int(rng.integers(1, 1 << 28))]))
        loss_start = int(rng.choice([0, MAG_HIGH, -MAG_HIGH - 1, int(rng.integers(-(1 << 19), 1 << 19))]))
        loss_step = int(rng.choice([0, (1 << 15) - 1, -(1 << 15), int(rng.integers(-(1 << 15), 1 << 15))]))
        threshold = int(rng.choice([MAG_ZERO, MAG_HIGH, 0, int(rng.integers(-(1 << 19), 1 << 19))]))
        shift = int(rng.choice([0, LEVEL_SHIFT_MAX, int(rng.integers(0, LEVEL_SHIFT_MAX + 1))]))
    else:
        wsum = int(rng.integers(WIN_ONE // 2, 2048 * WIN_ONE + 1))
        loss_start = int(rng.integers(-20000, 20000))
        loss_step = int(rng.integers(-40, 40))
        threshold = int(rng.integers(-150000, 10000))
        shift = int(rng.integers(0, 120 * 1024)) if rng.random() < 0.5 else 0
        threshold -= shift
    bins = [random_bin(rng, mode) for _ in range(m)]
    if mode == "edge" and rng.random() < 0.3:
        bins = [(0, 0, b[2]) for b in bins]
    return {
        "m": m, "b": int(rng.integers(0, 1 << 32)), "g0": int(rng.integers(0, 1 << 32)),
        "g1": int(rng.integers(0, 1 << 32)), "loss_start": loss_start, "loss_step": loss_step,
        "threshold": threshold, "wsum": wsum, "delay": int(rng.integers(0, 80)), "restart": restart,
        "shift": shift, "bins": bins,
    }


def generate(mode, seed):
    rng = np.random.default_rng(seed)
    jobs = []
    if mode == "rate":
        jobs = [make_job(rng, 2048, "random"), make_job(rng, 1, "random"), make_job(rng, 37, "random")]
    elif mode == "edge":
        for m in (1, 2, 2048, 33, 100, 5, 64, 300):
            jobs.append(make_job(rng, m, "edge"))
    else:
        for _ in range(24):
            m = int(rng.integers(1, 400)) if rng.random() < 0.8 else int(rng.integers(1, 2049))
            restart = int(rng.integers(1, m + 1)) if rng.random() < 0.3 else 0
            jobs.append(make_job(rng, m, "random", restart))
    return jobs


# ----------------------------------------------------------------------------
# Chain: prep samples and kernel through an exact convolution
# ----------------------------------------------------------------------------
def chain_jobs(prep_seed, prep_out):
    """Post jobs whose bins are the exact convolution of the prep outputs.

    The bins are put in block floating point with one exponent per job, as
    the transform unit delivers them, so only the prep and post units and
    the 24-bit output mantissa contribute errors."""
    prep_jobs = prep_model.generate("chain", prep_seed)
    blocks, finished = prep_model.parse_output(prep_out)
    if not finished:
        raise ValueError("prep output has no END line")
    jobs = []
    for index, prep in enumerate(prep_jobs):
        block = blocks[index]
        n, m = prep["n"], prep["m"]
        length = 1 << prep["log2_len"]
        samples = np.array([s[1] + 1j * s[2] for s in block["S"]])
        pairs = np.array(block["K"])
        kernel = np.concatenate([pairs[:, 1] + 1j * pairs[:, 2], pairs[:, 3] + 1j * pairs[:, 4]])
        lags = np.arange(-(n - 1), m) % length
        values = np.convolve(samples, kernel[lags])[n - 1:n - 1 + m] / float(1 << 44)
        largest = max(np.abs(values.real).max(), np.abs(values.imag).max())
        exponent = int(math.ceil(math.log2(largest / MANT_MAX))) if largest > 0 else 0
        scale = 2.0 ** -exponent
        bins = [(int(round(v.real * scale)), int(round(v.imag * scale)), exponent) for v in values]
        jobs.append({
            "m": m, "b": prep["b"], "g0": prep["g0"], "g1": prep["g1"], "loss_start": 0, "loss_step": 0,
            "threshold": -40 * 1024, "wsum": block["W"][0], "delay": 5, "restart": 0,
            "shift": block["W"][3], "bins": bins, "prep": prep,
        })
    return jobs


def exact_profile(prep):
    """X_m of the transform definition from the entries, double precision."""
    samples, _, _, _, _, _, _ = prep_model.reference(prep)
    n, m = prep["n"], prep["m"]
    k = np.arange(n)
    a = prep["a"] / 2.0 ** 32
    b = prep_model.signed32(prep["b"]) / 2.0 ** 32
    # reference() already turned each sample by a k + b k^2 / 2, so remove
    # that and apply the definition directly
    chirp = np.exp(-2j * np.pi * (((2 * prep["a"] * k + prep_model.signed32(prep["b"]) * k * k)
                                   % (1 << 33)) / 2.0 ** 33))
    weighted = samples / float(1 << 22) * chirp
    bins = np.arange(m)
    kernel = np.exp(2j * np.pi * (np.outer(bins, k) * b + a * k))
    outer = np.exp(2j * np.pi * ((prep["g0"] + prep["g1"] * bins) % (1 << 32)) / 2.0 ** 32)
    profile = outer * (kernel @ weighted)
    u = 2.0 * (k + 1) / (n + 1) - 1.0
    window = prep_model.window_formula(prep["window"], u)
    return profile, np.abs(weighted).sum(), window.sum()


def check_chain(jobs, out_path):
    errors = []
    blocks, finished = parse_output(out_path)
    if not finished:
        errors.append("bench output has no END line")
    worst_mag = worst_phase = worst_peak = 0.0
    worst_floor = -400.0
    for index, job in enumerate(jobs):
        block = blocks.get(index)
        if block is None or len(block["E"]) != job["m"]:
            errors.append(f"job {index}: no output")
            continue
        exact, level, window = exact_profile(job["prep"])
        words = [word for _, word in block["E"]]
        mags = np.array([signed(word, 20) for word in words], dtype=float)
        phases = np.array([(word >> 20) & 0xFFFF for word in words], dtype=float)
        rebuilt = window * 10.0 ** (mags / 20480.0) * np.exp(2j * np.pi * phases / 65536.0)
        rebuilt[np.array([bool((word >> 57) & 1) for word in words])] = 0.0
        band = np.abs(exact) >= level / 100.0
        if np.any(band):
            mag_error = np.abs(mags[band] / 1024.0 - 20.0 * np.log10(np.abs(exact[band]) / window))
            phase_error = np.abs(np.degrees(np.angle(rebuilt[band] / exact[band])))
            worst_mag = max(worst_mag, mag_error.max())
            worst_phase = max(worst_phase, phase_error.max())
            if mag_error.max() * 1024.0 > BAND_MAG_CODES or phase_error.max() > BAND_PHASE_DEG:
                errors.append(f"job {index}: band error {mag_error.max():.4f} dB, {phase_error.max():.4f} deg")
        excess = np.abs(rebuilt - exact) - CODE_ROUNDING * np.abs(exact)
        floor = 20.0 * math.log10(max(excess.max(), 1e-300) / level)
        worst_floor = max(worst_floor, floor)
        if floor > FLOOR_DB:
            errors.append(f"job {index}: error floor {floor:.1f} dB re P")
        peak = int(block["R"][0])
        peak_gap = 20.0 * math.log10(np.abs(exact).max() / np.abs(exact[peak]))
        worst_peak = max(worst_peak, peak_gap)
        if peak_gap > PEAK_DB:
            errors.append(f"job {index}: peak bin {peak} is {peak_gap:.4f} dB below the largest bin")
    figures = (f"figures: prep and post with an exact convolution: band magnitude error {worst_mag:.5f} dB, "
               f"phase error {worst_phase:.5f} deg, error floor {worst_floor:.1f} dB re P beyond code "
               f"rounding, peak {worst_peak:.5f} dB below the largest bin")
    return errors, figures


def write_stimulus(jobs, path):
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(jobs)}\n")
        for job in jobs:
            fields = [
                job["m"], job["b"], job["g0"], job["g1"], job["loss_start"] & 0xFFFFF,
                job["loss_step"] & 0xFFFF, job["threshold"] & 0xFFFFF, job["wsum"], job["delay"],
                job["restart"], job["shift"],
            ]
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")
            for re, im, exp in job["bins"]:
                word = ((exp & 0xFF) << 48) | ((im & 0xFFFFFF) << 24) | (re & 0xFFFFFF)
                handle.write(f"{word:014x}\n")


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
def reference(job):
    """Exact magnitude and phase codes before rounding, per bin."""
    rows = []
    window = job["wsum"] / WIN_ONE
    b = signed(job["b"], 32)
    for m, (re, im, exp) in enumerate(job["bins"]):
        loss = job["loss_start"] + m * job["loss_step"] - job["shift"]
        if re == 0 and im == 0:
            rows.append((True, None, None, loss))
            continue
        value = complex(re, im) * 2.0 ** exp
        code = CODES_PER_DB * 20.0 * math.log10(abs(value) / window)
        chirp = ((2 * job["g0"] + 2 * job["g1"] * m + b * m * m) % (1 << 33)) / float(1 << 33)
        turn = (math.atan2(value.imag, value.real) / (2 * math.pi) + chirp) % 1.0
        rows.append((False, code, turn * 65536.0, loss))
    return rows


def parse_output(path):
    blocks = {}
    current = None
    finished = False
    with open(path, encoding="ascii") as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "J":
                current = {"E": [], "R": None, "T": None}
                blocks[int(parts[1])] = current
            elif parts[0] == "E":
                current["E"].append((int(parts[1]), int(parts[2], 16)))
            elif parts[0] == "R":
                current["R"] = [int(v) for v in parts[1:]]
            elif parts[0] == "T":
                current["T"] = int(parts[1])
            elif parts[0] == "END":
                finished = True
            else:
                raise ValueError(f"unparsed line: {line.strip()}")
    return blocks, finished


def check(jobs, out_path, mode):
    errors = []
    blocks, finished = parse_output(out_path)
    if not finished:
        errors.append("bench output has no END line")
    worst_mag = 0.0
    worst_phase = 0.0
    scored = 0
    for index, job in enumerate(jobs):
        block = blocks.get(index)
        if block is None or block["R"] is None:
            errors.append(f"job {index}: no output")
            continue
        rows = reference(job)
        entries = block["E"]
        if [e[0] for e in entries] != list(range(job["m"])):
            errors.append(f"job {index}: {len(entries)} entries, expected {job['m']}")
            continue
        mags = []
        flags_above = []
        for m, (_, word) in enumerate(entries):
            mag = signed(word, 20)
            phase = (word >> 20) & 0xFFFF
            middle = (word >> 36) & 0xFFFFF
            flags = (word >> 56) & 0xFF
            zero, code, turn, loss = rows[m]
            above = bool(flags & 1)
            mags.append(mag)
            flags_above.append(above)
            if middle != 0 or flags & 0xFC:
                errors.append(f"job {index} bin {m}: reserved bits set in {word:016x}")
            if zero:
                if (mag, phase, flags) != (MAG_ZERO, 0, 2):
                    errors.append(f"job {index} bin {m}: zero result reads {word:016x}")
                continue
            if flags & 2:
                errors.append(f"job {index} bin {m}: zero flag on a nonzero bin")
            exact = code + loss
            if MAG_LOW + 1 <= exact <= MAG_HIGH - 1:
                miss = abs(mag - exact)
                worst_mag = max(worst_mag, miss - 0.5)
                if miss > 0.5 + MAG_BUDGET:
                    errors.append(f"job {index} bin {m}: magnitude {mag}, exact {exact:.3f}")
                scored += 1
            else:
                expected = MAG_HIGH if exact > 0 else MAG_LOW
                if mag != expected:
                    errors.append(f"job {index} bin {m}: saturated magnitude {mag}, expected {expected}")
            miss = abs((phase - turn + 32768.0) % 65536.0 - 32768.0)
            worst_phase = max(worst_phase, miss - 0.5)
            if miss > 0.5 + PHASE_BUDGET:
                errors.append(f"job {index} bin {m}: phase {phase}, exact {turn:.3f}")
            if above != (mag >= job["threshold"]):
                errors.append(f"job {index} bin {m}: threshold flag {above} with magnitude {mag}")

        peak = max(range(job["m"]), key=lambda i: (mags[i], -i))
        first = next((i for i in range(job["m"]) if flags_above[i]), None)
        expected = [peak, mags[peak] & 0xFFFFF, first if first is not None else 0, 1 if first is None else 0]
        if block["R"] != expected:
            errors.append(f"job {index}: results {block['R']}, expected {expected}")
        if mode == "rate" and block["T"] != job["m"] - 1:
            errors.append(f"job {index}: entry span {block['T']}, expected {job['m'] - 1}")

    figures = (f"figures: magnitude error beyond rounding {max(worst_mag, 0.0):.3f} codes "
               f"({max(worst_mag, 0.0) / CODES_PER_DB:.2e} dB), phase error beyond rounding "
               f"{max(worst_phase, 0.0):.3f} codes ({max(worst_phase, 0.0) * 360.0 / 65536.0:.2e} deg), "
               f"{scored} bins scored")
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
    for command in (gen, chk):
        command.add_argument("--prep-seed", type=int, default=3)
        command.add_argument("--prep-out")
    args = parser.parse_args()

    try:
        if args.mode == "chain":
            jobs = chain_jobs(args.prep_seed, args.prep_out)
        else:
            jobs = generate(args.mode, args.seed)
    except (OSError, ValueError, IndexError, TypeError, KeyError) as problem:
        if args.command == "check":
            with open(args.result, "w", encoding="ascii") as handle:
                handle.write(f"FAIL\nprep output not readable: {problem}\n")
        print(f"prep output not readable: {problem}")
        return 1
    if args.command == "gen":
        write_stimulus(jobs, args.out)
        return 0
    try:
        if args.mode == "chain":
            errors, figures = check_chain(jobs, args.out)
        else:
            errors, figures = check(jobs, args.out, args.mode)
    except (OSError, ValueError, IndexError, TypeError, KeyError) as problem:
        errors, figures = [f"output not readable: {problem}"], "figures: none"
    with open(args.result, "w", encoding="ascii") as handle:
        handle.write("PASS\n" if not errors else "FAIL\n")
        handle.write(figures + "\n")
        seed = args.prep_seed if args.mode == "chain" else args.seed
        handle.write(f"mode {args.mode}, seed {seed}, {len(jobs)} jobs\n")
        for line in errors[:20]:
            handle.write(line + "\n")
    print(figures)
    for line in errors[:20]:
        print(line)
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
