#!/usr/bin/env python3
# ============================================================================
# vec_model.py
# Stimulus and reference for tnx_vec followed by tnx_db
# ============================================================================
"""gen writes accumulator results for tb_vec; check compares the tnx_vec
output with an exact integer model of the block floating point conversion
and the uncorrected channel cases, and the tnx_db output with the
double-precision ratio of the accumulators."""

import argparse
import math
import sys

import numpy as np

CHN = 5
ACC_W = 56
KFS = 44520763
KIND_RL, KIND_NEXT = 0, 1
CHF_OVR, CHF_DEFERRED, CHF_ABORTED, CHF_NOLIMIT, CHF_CLAMPED, CHF_UNCORR, CHF_ZERO = range(7)
PF_DEFERRED, PF_ABORTED, PF_LAST, PF_CLAMPED, PF_UNCORR = range(5)
MAG_MIN = -(1 << 19)
MAG_MAX = (1 << 19) - 1

# Block floating point plus CORDIC and log conversion
MAG_BUDGET_DB = 0.002 + 0.004
PHASE_BUDGET_DEG = 0.01 + 0.02
RATE_CYCLES = 32


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def random_acc(rng):
    style = int(rng.integers(0, 12))
    if style == 0:
        return 0
    if style == 1:
        return int(rng.choice([-1, 1, (1 << 55) - 1, -(1 << 55), -(1 << 54), (1 << 31), -(1 << 32)]))
    bits = int(rng.integers(1, ACC_W))
    return int(rng.integers(-(1 << bits), 1 << bits))


def write_stimulus(path, seed, points):
    rng = np.random.default_rng(seed)
    lines = []
    lines.append("B")
    for tag in range(points):
        if tag == points // 8:
            lines.append("E")
        gap = int(rng.choice([0, 0, 0, 3, 30])) if tag >= points // 8 else 0
        instance = int(rng.integers(0, 4))
        kind = int(rng.integers(0, 2))
        std = int(rng.choice([0, 0, 0, 1, 4]))
        mask = int(rng.integers(0, 16))
        dwell = int(rng.choice([256, 4096, 1 << 20, int(rng.integers(256, (1 << 20) + 1))]))
        deferred = int(rng.integers(0, 4) == 0)
        last = int(rng.integers(0, 8) == 0)
        aborted = int(rng.integers(0, 16) == 0)
        ovr = int(rng.integers(0, 32)) if rng.integers(0, 4) == 0 else 0
        if rng.integers(0, 2):
            # Realistic ratios: b within 120 dB of a
            scale = 2.0 ** float(rng.uniform(20, 54))
            values = []
            for ch in range(CHN):
                level = scale * (1.0 if ch == 0 else 10 ** (-float(rng.uniform(0, 6))))
                angle = float(rng.uniform(-math.pi, math.pi))
                values.append(int(level * math.cos(angle)))
                values.append(int(level * math.sin(angle)))
        else:
            values = [random_acc(rng) for _ in range(2 * CHN)]
        if aborted:
            values = [0] * (2 * CHN)
        fields = [tag, gap, instance, kind, std, mask, dwell, deferred, last, aborted, ovr]
        fields += [v & ((1 << ACC_W) - 1) for v in values]
        lines.append("P " + " ".join(f"{f:x}" for f in fields))
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
def redundant_sign_bits(value):
    """Number of bits below the sign bit of a 56-bit value that equal it."""
    count = 0
    sign = (value >> (ACC_W - 1)) & 1
    for bit in range(ACC_W - 2, -1, -1):
        if ((value >> bit) & 1) != sign:
            break
        count += 1
    return count


def to_bfp(re, im):
    if re == 0 and im == 0:
        return 0, 0, 0
    shift = min(redundant_sign_bits(re & ((1 << ACC_W) - 1)), redundant_sign_bits(im & ((1 << ACC_W) - 1)))
    # Truncation toward minus infinity
    mant_re = (re << shift) >> 32
    mant_im = (im << shift) >> 32
    return mant_re, mant_im, 32 - shift


def parse_point(parts):
    f = [int(x, 16) for x in parts]
    point = {
        "tag": f[0], "instance": f[2], "kind": f[3], "std": f[4], "mask": f[5], "dwell": f[6],
        "deferred": f[7], "last": f[8], "aborted": f[9], "ovr": f[10],
    }
    acc = [signed(v, ACC_W) for v in f[11:21]]
    point["i"] = acc[0::2]
    point["q"] = acc[1::2]
    return point


def expected_vec(point):
    a = to_bfp(point["i"][0], point["q"][0])
    ref = to_bfp(point["dwell"] * KFS, 0)
    nums = [a] + [to_bfp(point["i"][c], point["q"][c]) for c in range(1, CHN)]
    dens = [ref] + [a] * (CHN - 1)
    chflags = []
    any_uncorr = False
    for ch in range(CHN):
        correct = False
        if ch > 0 and point["std"] == 0:
            if point["kind"] == KIND_RL and ch == 1 + point["instance"]:
                correct = True
            if point["kind"] == KIND_NEXT and (point["mask"] >> (ch - 1)) & 1:
                correct = True
        uncorr = correct and not point["aborted"]
        any_uncorr |= uncorr
        flags = (point["deferred"] << CHF_DEFERRED) | (point["aborted"] << CHF_ABORTED)
        if (point["ovr"] >> ch) & 1 and not point["aborted"]:
            flags |= 1 << CHF_OVR
        if uncorr:
            flags |= 1 << CHF_UNCORR
        chflags.append(flags)
    pflags = (point["deferred"] << PF_DEFERRED) | (point["aborted"] << PF_ABORTED) | (point["last"] << PF_LAST)
    pflags |= int(any_uncorr) << PF_UNCORR
    return nums, dens, chflags, pflags


def exact_ratio(num, den):
    if num == 0 or den == 0:
        return None, None
    db = 20 * (math.log10(abs(num)) - math.log10(abs(den)))
    turn = (math.atan2(num.imag, num.real) - math.atan2(den.imag, den.real)) / (2 * math.pi)
    return db, turn


def check(stim, out, result):
    points = {}
    for raw in open(stim, encoding="ascii"):
        parts = raw.split()
        if parts and parts[0] == "P":
            point = parse_point(parts[1:])
            points[point["tag"]] = point
    errors = []
    vec_seen = []
    db_seen = []
    rate = None
    done = False
    for raw in open(out, encoding="ascii"):
        parts = raw.split()
        if not parts:
            continue
        if parts[0] == "V":
            vec_seen.append([int(x, 16) for x in parts[1:]])
        elif parts[0] == "O":
            db_seen.append([int(x, 16) for x in parts[1:]])
        elif parts[0] == "T":
            rate = float(parts[1])
        elif parts[0] == "END":
            done = True
        else:
            errors.append(f"unparsed line: {raw.strip()}")
    if not done:
        errors.append("bench output has no END line")

    # tnx_vec output, exact
    if [r[0] for r in vec_seen] != sorted(points):
        errors.append(f"tnx_vec gave {len(vec_seen)} points for {len(points)}, or out of order")
    for record in vec_seen:
        tag = record[0]
        point = points.get(tag)
        if point is None:
            errors.append(f"unknown point {tag}")
            continue
        nums, dens, chflags, pflags = expected_vec(point)
        got_pflags, got_limit = record[1], record[2]
        if got_pflags != pflags:
            errors.append(f"point {tag}: pflags {got_pflags:x}, expected {pflags:x}")
        if got_limit != 0:
            errors.append(f"point {tag}: limit channels {got_limit:x} without calibration")
        for ch in range(CHN):
            base = 3 + 7 * ch
            num = (signed(record[base], 24), signed(record[base + 1], 24), signed(record[base + 2], 8))
            den = (signed(record[base + 3], 24), signed(record[base + 4], 24), signed(record[base + 5], 8))
            flags = record[base + 6]
            if num != nums[ch]:
                errors.append(f"point {tag} ch {ch}: numerator {num}, expected {nums[ch]}")
            if den != dens[ch]:
                errors.append(f"point {tag} ch {ch}: denominator {den}, expected {dens[ch]}")
            if flags != chflags[ch]:
                errors.append(f"point {tag} ch {ch}: flags {flags:x}, expected {chflags[ch]:x}")

    # tnx_db output against the accumulators in double precision
    worst_mag = 0.0
    worst_phase = 0.0
    scored = 0
    if [r[0] for r in db_seen] != sorted(points):
        errors.append(f"tnx_db gave {len(db_seen)} points for {len(points)}, or out of order")
    for record in db_seen:
        tag = record[0]
        point = points.get(tag)
        if point is None or point["aborted"]:
            continue
        a = complex(point["i"][0], point["q"][0])
        for ch in range(CHN):
            mag = signed(record[2 + 3 * ch], 20)
            phase = record[3 + 3 * ch]
            if ch == 0:
                db, turn = exact_ratio(a, complex(point["dwell"] * KFS, 0))
            else:
                db, turn = exact_ratio(complex(point["i"][ch], point["q"][ch]), a)
            if db is None:
                if mag != MAG_MIN or phase != 0:
                    errors.append(f"point {tag} ch {ch}: zero ratio gives {mag} {phase}")
                continue
            if not (MAG_MIN + 20 < db * 1024 < MAG_MAX - 20):
                continue
            mag_err = abs(mag / 1024 - db)
            phase_err = abs((phase / 65536 - turn + 0.5) % 1.0 - 0.5) * 360
            worst_mag = max(worst_mag, mag_err)
            worst_phase = max(worst_phase, phase_err)
            scored += 1
            if mag_err > MAG_BUDGET_DB or phase_err > PHASE_BUDGET_DEG:
                errors.append(f"point {tag} ch {ch}: error {mag_err:.5f} dB {phase_err:.5f} deg")
    if rate is None:
        errors.append("no throughput figure")
    elif rate > RATE_CYCLES:
        errors.append(f"throughput one point per {rate:.1f} cycles, target {RATE_CYCLES}")
    if scored < 1000:
        errors.append(f"only {scored} channels scored")

    status = "FAIL" if errors else "PASS"
    lines = [
        status,
        f"tnx_vec points checked exactly: {len(vec_seen)}",
        f"channels scored end to end: {scored}",
        f"worst magnitude error: {worst_mag:.5f} dB (budget {MAG_BUDGET_DB:.3f} dB)",
        f"worst phase error: {worst_phase:.5f} degree (budget {PHASE_BUDGET_DEG:.2f} degree)",
        f"throughput: one point per {rate if rate is not None else float('nan'):.1f} cycles (target {RATE_CYCLES})",
    ]
    lines += errors[:40]
    with open(result, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines[:6]))
    return 0 if status == "PASS" else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--points", type=int, default=1500)
    gen.add_argument("--out", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--stim", required=True)
    chk.add_argument("--out", required=True)
    chk.add_argument("--result", required=True)
    args = parser.parse_args()
    if args.command == "gen":
        write_stimulus(args.out, args.seed, args.points)
        return 0
    return check(args.stim, args.out, args.result)


if __name__ == "__main__":
    sys.exit(main())
