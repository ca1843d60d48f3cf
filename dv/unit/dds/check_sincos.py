#!/usr/bin/env python3
# ============================================================================
# check_sincos.py
# Checks the exhaustive tnx_sincos dump against NumPy
# ============================================================================
"""Every 24-bit phase must give round((2^17 - 1) * cos) and sin within one
LSB. The dump holds one little-endian 64-bit word {phase, cos, sin} per
phase."""

import argparse
import os
import sys

import numpy as np

PHASE_W = 24
AMP_W = 18
AMPLITUDE = (1 << (AMP_W - 1)) - 1
LIMIT = 1


def to_signed(values):
    values = values.astype(np.int64)
    return np.where(values >= 1 << (AMP_W - 1), values - (1 << AMP_W), values)


def check(path):
    errors, notes = [], []
    words = np.fromfile(path, dtype="<u8")
    total = 1 << PHASE_W
    if len(words) != total:
        return [f"dump holds {len(words)} words, expected {total}"], notes
    phase = (words >> np.uint64(2 * AMP_W)) & np.uint64(total - 1)
    if not np.array_equal(phase, np.arange(total, dtype=np.uint64)):
        errors.append("dump phases out of order")
    cos = to_signed((words >> np.uint64(AMP_W)) & np.uint64((1 << AMP_W) - 1))
    sin = to_signed(words & np.uint64((1 << AMP_W) - 1))
    angle = 2 * np.pi * phase.astype(np.float64) / total
    exact_cos = AMPLITUDE * np.cos(angle)
    exact_sin = AMPLITUDE * np.sin(angle)
    for name, got, exact in (("cos", cos, exact_cos), ("sin", sin, exact_sin)):
        off = np.abs(got - np.round(exact))
        notes.append(f"{name}: largest |out - round| {int(off.max())} LSB, "
                     f"largest |out - exact| {np.abs(got - exact).max():.3f} LSB, "
                     f"{int(np.count_nonzero(off))} of {total} phases differ from round")
        if off.max() > LIMIT:
            errors.append(f"{name} off by {int(off.max())} LSB at phase {int(np.argmax(off))}")
    error = (cos - exact_cos) + 1j * (sin - exact_sin)
    spectrum = np.abs(np.fft.fft(error)) / total
    notes.append(f"largest error spur over the full phase cycle: "
                 f"{20 * np.log10(spectrum.max() / AMPLITUDE):.1f} dBc")
    return errors, notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("result")
    args = parser.parse_args()
    try:
        errors, notes = check(args.dump)
    except (OSError, ValueError) as exc:
        errors, notes = [f"checker could not run: {exc}"], []
    status = "FAIL" if errors else "PASS"
    with open(args.result, "w", encoding="ascii") as handle:
        handle.write(status + "\n")
        for line in notes + errors:
            handle.write(line + "\n")
    print(status)
    for line in notes + errors:
        print("  " + line)
    if os.path.exists(args.dump):
        os.remove(args.dump)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
