#!/usr/bin/env python3
# ============================================================================
# check_dds.py
# Reference model and checks for the synthesizer log
# ============================================================================
"""Replays the testbench log against a floating-point model of the point
timeline and writes a result file whose first line is PASS or FAIL."""

import argparse
import math
import sys

import numpy as np

# ----------------------------------------------------------------------------
# Model constants
# ----------------------------------------------------------------------------
AMPLITUDE = 131071 * 262082 / 2**22
FULL_SCALE = 2**48
MIN_START_GAP = 64
DAC_BITS = 14
TOLERANCE = 1.6
SFDR_TARGET = 84.0
SFDR_BETA = 20.0
SFDR_GUARD_BINS = 10


class Point:
    def __init__(self, fields, ramp_log2):
        self.h, self.ctx, self.slot = int(fields[0]), int(fields[1]), int(fields[2])
        self.fcw = int(fields[3], 16)
        self.phase = int(fields[4], 16)
        self.settle, self.dwell = int(fields[5]), int(fields[6])
        self.guard = int(fields[7], 16)
        self.ramp = 1 << ramp_log2
        self.start = None
        self.t0 = None
        self.cut_sample = None
        self.hold = self.ramp - 1
        self.withdrawn = False

    def key(self):
        return (self.ctx, self.fcw, self.phase, self.settle, self.dwell, self.ramp)

    def length(self):
        if self.cut_sample is not None:
            return self.cut_sample + self.ramp
        return self.settle + self.dwell + self.ramp

    def cycles(self):
        return (self.length() + 3) // 4

    def gain(self):
        n = np.arange(self.length())
        r = self.ramp
        dwell_end = self.settle + self.dwell
        pos = np.full(n.shape, -1)
        up = n < r
        pos[up] = n[up]
        if self.cut_sample is None:
            down = n >= dwell_end
            pos[down] = np.where(up[down], np.minimum(n[down], (r - 1) - (n[down] - dwell_end)),
                                 (r - 1) - (n[down] - dwell_end))
        else:
            down = n >= self.cut_sample
            pos[down] = np.minimum(self.hold, (r - 1) - (n[down] - self.cut_sample))
        shape = 0.5 - 0.5 * np.cos(np.pi * (pos + 0.5) / r)
        return np.where(pos < 0, 1.0, shape)

    def waveform(self):
        n = np.arange(self.length(), dtype=np.uint64)
        mask = np.uint64((1 << 24) - 1)
        high = np.uint64(self.fcw >> 24)
        low = np.uint64(self.fcw & ((1 << 24) - 1))
        acc = (((n * high) & mask) << np.uint64(24)) + n * low + np.uint64(self.phase << 32)
        acc &= np.uint64(FULL_SCALE - 1)
        return AMPLITUDE * self.gain() * np.cos(2 * np.pi * acc.astype(np.float64) / FULL_SCALE)


# ----------------------------------------------------------------------------
# Log parsing
# ----------------------------------------------------------------------------
def signed14(value):
    value = int(value, 16)
    return value - (1 << DAC_BITS) if value >= 1 << (DAC_BITS - 1) else value


def parse(path):
    log = {"points": [], "starts": [], "caps": [], "cuts": [], "withdraws": [], "aborts": [],
           "dac": {}, "tone": {}, "end": None, "test": None, "fail": [], "resets": []}
    ramp_log2 = 4
    with open(path, encoding="ascii") as handle:
        for line in handle:
            f = line.split()
            if not f:
                continue
            tag = f[0]
            if tag == "D":
                c = int(f[1])
                log["dac"][c] = [signed14(v) for v in f[2:6]]
                log["tone"][c] = (int(f[6]), int(f[7], 16), int(f[8], 16))
            elif tag == "H":
                log["points"].append(Point(f[1:], ramp_log2))
            elif tag == "S":
                log["starts"].append(int(f[1]))
            elif tag == "C":
                log["caps"].append(Point(f[1:], ramp_log2))
            elif tag == "X":
                log["cuts"].append((int(f[1]), int(f[2])))
            elif tag == "W":
                log["withdraws"].append((int(f[1]), int(f[2]), int(f[3])))
            elif tag == "A":
                log["aborts"].append((int(f[1]), int(f[2])))
            elif tag == "R":
                ramp_log2 = int(f[2])
                log["resets"].append(int(f[1]))
            elif tag == "T":
                log["test"] = f[1]
            elif tag == "END":
                log["end"] = int(f[1])
            elif tag == "FAIL":
                log["fail"].append(line.strip())
            else:
                raise ValueError(f"unparsed log line: {line.strip()}")
    return log


def epochs(log):
    """Splits the log at every reset. An epoch ended by a reset is
    truncated: what was in flight is lost without a report."""
    last = log["end"] if log["end"] is not None else max(log["dac"], default=0)
    bounds = sorted(log["resets"]) + [last + 1]
    result = []
    for i in range(len(bounds) - 1):
        lo, hi = bounds[i], bounds[i + 1]
        epoch = {"lo": lo, "hi": hi, "truncated": i < len(bounds) - 2}
        epoch["points"] = [p for p in log["points"] if lo <= p.h < hi]
        epoch["caps"] = [p for p in log["caps"] if lo <= p.h < hi]
        for key in ("starts",):
            epoch[key] = [c for c in log[key] if lo <= c < hi]
        for key in ("cuts", "withdraws", "aborts"):
            epoch[key] = [e for e in log[key] if lo <= e[0] < hi]
        for key in ("dac", "tone"):
            epoch[key] = {c: v for c, v in log[key].items() if lo <= c < hi}
        result.append(epoch)
    return result


# ----------------------------------------------------------------------------
# Timeline model
# ----------------------------------------------------------------------------
def build_timeline(log, errors):
    points = log["points"]
    starts = sorted(log["starts"])
    aborts = sorted(log["aborts"])

    # Withdrawn or started, in issue order
    start_iter = iter(starts)
    next_start = next(start_iter, None)
    played = []
    for p in points:
        while next_start is not None and next_start <= p.h:
            errors.append(f"start in cycle {next_start} without a pending point")
            next_start = next(start_iter, None)
        first_abort = next((a for a, c in aborts if c == p.ctx and a > p.h), None)
        if first_abort is not None and (next_start is None or first_abort < next_start):
            p.withdrawn = True
            p.withdraw_cycle = first_abort
            continue
        if next_start is None:
            if not log["truncated"]:
                errors.append(f"point issued in cycle {p.h} never started")
            continue
        p.start = next_start
        played.append(p)
        next_start = next(start_iter, None)
    if next_start is not None:
        errors.append(f"unexpected start in cycle {next_start}")

    # Cuts, in time order
    for a, c in aborts:
        for p in played:
            if p.ctx != c or p.start > a:
                continue
            g = a - p.start
            if g >= p.cycles() or p.cut_sample is not None:
                continue
            last_dwell_cycle = (p.settle + p.dwell - 1) // 4
            if g < last_dwell_cycle:
                p.cut_sample = 4 * (g + 1)
                p.hold = 4 * g + 3 if g < p.ramp // 4 else p.ramp - 1
                p.abort_cycle = a
    return played


def check_points(log, played, errors, notes):
    caps = log["caps"]
    if len(caps) != len(played) and not (log["truncated"] and len(caps) <= len(played)):
        errors.append(f"{len(caps)} capture starts for {len(played)} started points")
    latencies = set()
    for p, cap in zip(played, caps):
        if cap.key()[:5] != p.key()[:5] or cap.slot != p.slot:
            errors.append(f"capture start in cycle {cap.h} carries the wrong point")
        p.t0 = cap.h
        latencies.add(p.t0 - p.start)
    if len(latencies) > 1:
        errors.append(f"start to T0 latency varies: {sorted(latencies)}")
    if latencies:
        notes.append(f"o_point_start to T0: {sorted(latencies)[0]} cycles")
    handshake_latency = [p.start - p.h for p in played]
    if handshake_latency:
        notes.append(f"handshake to T0, shortest: {min(handshake_latency) + sorted(latencies)[0]} cycles")

    previous = None
    for p in played:
        if p.start <= p.h:
            errors.append(f"point started in cycle {p.start} before its handshake")
        if previous is not None:
            last = previous.start + previous.cycles() - 1
            if p.start <= last:
                errors.append(f"start in cycle {p.start} before the previous point ended in cycle {last}")
            if p.start - previous.start < MIN_START_GAP:
                errors.append(f"start in cycle {p.start} only {p.start - previous.start} cycles after the last")
        previous = p

    expected_withdraws = sorted((p.withdraw_cycle + 1, p.slot, p.ctx) for p in log["points"]
                                if p.withdrawn and p.withdraw_cycle + 1 < log["hi"])
    if expected_withdraws != sorted(log["withdraws"]):
        errors.append(f"withdraws {sorted(log['withdraws'])}, expected {expected_withdraws}")

    expected_cuts = sorted(cut for cut in ((max(p.abort_cycle + 1, p.t0 + 1), p.slot)
                                           for p in played if p.cut_sample is not None and p.t0 is not None)
                           if cut[0] < log["hi"])
    if expected_cuts != sorted(log["cuts"]):
        errors.append(f"cuts {sorted(log['cuts'])}, expected {expected_cuts}")
    notes.append(f"points: {len(log['points'])} issued, {len(played)} played, "
                 f"{len(expected_withdraws)} withdrawn, {len(expected_cuts)} cut")


def check_dac(log, played, errors, notes):
    cycles = sorted(log["dac"])
    if not cycles:
        errors.append("no DAC samples in the log")
        return None
    first, last = cycles[0], cycles[-1]
    count = (last - first + 1) * 4
    words = np.zeros(count, dtype=np.int64)
    present = np.zeros(count, dtype=bool)
    for c, lanes in log["dac"].items():
        words[(c - first) * 4:(c - first) * 4 + 4] = lanes
        present[(c - first) * 4:(c - first) * 4 + 4] = True
    expected = np.zeros(count)
    inside = np.zeros(count, dtype=bool)
    worst = 0.0
    ramps = {}
    for p in played:
        if p.t0 is None:
            continue
        base = (p.t0 - first) * 4
        wave = p.waveform()
        if base + len(wave) > count:
            if not log["truncated"]:
                errors.append(f"point starting in cycle {p.start} runs past the end of the log")
                continue
            wave = wave[:count - base]
        if inside[base:base + len(wave)].any():
            errors.append(f"point starting in cycle {p.start} overlaps the previous point")
        expected[base:base + len(wave)] = wave
        inside[base:base + len(wave)] = True
        got = words[base:base + len(wave)]
        deviation = np.abs(got - wave)
        ramp_samples = p.gain()[:len(wave)] < 1.0
        ramps.setdefault(p.ramp, [0, 0.0])
        ramps[p.ramp][0] += int(np.count_nonzero(ramp_samples))
        ramps[p.ramp][1] = max(ramps[p.ramp][1], float(deviation[ramp_samples].max(initial=0.0)))
        worst = max(worst, float(deviation.max()))
        bad = np.nonzero(deviation > TOLERANCE)[0]
        if len(bad):
            n = int(bad[0])
            errors.append(f"point starting in cycle {p.start}: sample {n} is {int(got[n])}, "
                          f"model {wave[n]:.2f} ({len(bad)} samples off)")
        p.words = got
    outside = (~inside) & present
    stray = np.nonzero(words[outside] != 0)[0]
    if len(stray):
        errors.append(f"{len(stray)} nonzero DAC words outside every point")
    if not present.all():
        gaps = np.nonzero(~present)[0]
        if inside[gaps].any():
            errors.append("log has gaps inside a point")
    notes.append(f"largest |DAC - model| inside points: {worst:.3f} LSB (limit {TOLERANCE})")
    for ramp, (samples, deviation) in sorted(ramps.items()):
        notes.append(f"R = {ramp}: {samples} ramp samples, largest |DAC - model| {deviation:.3f} LSB")
    return first


def check_tone(log, played, errors):
    cycles = sorted(log["tone"])
    if not cycles:
        return
    first = cycles[0]
    count = cycles[-1] - first + 1
    want_valid = np.zeros(count, dtype=bool)
    want_word = np.full(count, -1, dtype=np.int64)
    want_guard = np.full(count, -1, dtype=np.int64)
    for p in played:
        begin = max(p.start - first, 0)
        if begin >= count:
            continue
        want_word[begin:] = p.fcw >> 16
        want_guard[begin:] = p.guard
        if p.t0 is not None:
            want_valid[begin:max(p.t0 + p.cycles() - first, begin)] = True
        elif log["truncated"]:
            want_valid[begin:] = True
    bad = []
    for c in cycles:
        valid, word, guard = log["tone"][c]
        i = c - first
        ok = valid == int(want_valid[i])
        if want_valid[i]:
            ok = ok and word == want_word[i] and guard == want_guard[i]
        if not ok:
            bad.append((c, valid, bool(want_valid[i])))
    if bad:
        errors.append(f"active tone wrong in {len(bad)} cycles, first {bad[0]}")


def check_repeats(played, errors, notes):
    groups = {}
    for p in played:
        if p.cut_sample is None and hasattr(p, "words"):
            groups.setdefault(p.key(), []).append(p)
    compared = 0
    for same in groups.values():
        for other in same[1:]:
            compared += 1
            if not np.array_equal(same[0].words, other.words):
                errors.append(f"point in cycle {other.start} differs from its repeat in cycle {same[0].start}")
    if compared:
        notes.append(f"repeated points compared word for word: {compared}")


# ----------------------------------------------------------------------------
# SFDR
# ----------------------------------------------------------------------------
def sfdr(samples, fcw):
    n = len(samples)
    window = np.kaiser(n, SFDR_BETA)
    spectrum = np.abs(np.fft.rfft(samples * window)) ** 2
    carrier_bin = fcw / FULL_SCALE * n
    bins = np.arange(len(spectrum))
    near = np.abs(bins - carrier_bin) <= SFDR_GUARD_BINS
    carrier = spectrum[near].max()
    spur_bin = int(np.argmax(np.where(near, 0.0, spectrum)))
    return 10 * math.log10(carrier / spectrum[spur_bin]), spur_bin


def check_sfdr(played, errors, notes, figures):
    worst = None
    for p in played:
        if not hasattr(p, "words"):
            continue
        dwell = p.words[p.settle:p.settle + p.dwell].astype(np.float64)
        value, spur_bin = sfdr(dwell, p.fcw)
        mhz = p.fcw / FULL_SCALE * 1800.0
        figures.append(f"SFDR {mhz:9.4f} MHz phase 0x{p.phase:04x}: {value:6.2f} dBc "
                       f"(spur at bin {spur_bin} of {p.dwell})")
        if worst is None or value < worst[0]:
            worst = (value, mhz, p.phase)
        if value < SFDR_TARGET:
            errors.append(f"SFDR {value:.2f} dBc at {mhz:.4f} MHz phase 0x{p.phase:04x} below {SFDR_TARGET}")
    if worst is None:
        errors.append("no SFDR points measured")
    else:
        notes.append(f"worst SFDR {worst[0]:.2f} dBc at {worst[1]:.4f} MHz phase 0x{worst[2]:04x} "
                     f"(target {SFDR_TARGET} dBc, Kaiser beta {SFDR_BETA}, dwell {played[0].dwell})")
    return len(figures)


def summarize(notes):
    """Merges the per-epoch notes into one line each."""
    merged, seen = [], {}
    for line in notes:
        head = line.split(":")[0]
        if head in seen and head.startswith(("o_point_start", "handshake", "points", "largest", "R = ")):
            merged[seen[head]] += " | " + line.split(":", 1)[1].strip()
        else:
            seen[head] = len(merged)
            merged.append(line)
    return merged


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("result")
    parser.add_argument("--sfdr", action="store_true")
    parser.add_argument("--min-points", type=int, default=1)
    args = parser.parse_args()

    errors, notes, figures = [], [], []
    try:
        log = parse(args.log)
        if log["end"] is None:
            errors.append("log has no END line")
        errors.extend(log["fail"])
        played = []
        for epoch in epochs(log):
            epoch_played = build_timeline(epoch, errors)
            check_points(epoch, epoch_played, errors, notes)
            check_dac(epoch, epoch_played, errors, notes)
            check_tone(epoch, epoch_played, errors)
            played.extend(epoch_played)
        notes = summarize(notes)
        busy = sum(1 for e in epochs(log) if e["truncated"] and e["tone"] and e["tone"][max(e["tone"])][0])
        notes.append(f"resets: {len(log['resets'])}, {busy} of them with a point in flight")
        if len(played) < args.min_points:
            errors.append(f"only {len(played)} points played, expected at least {args.min_points}")
        check_repeats(played, errors, notes)
        if args.sfdr:
            count = check_sfdr(played, errors, notes, figures)
            if count != 22:
                errors.append(f"{count} SFDR points measured, expected 22")
    except Exception as exc:  # pylint: disable=broad-except
        errors.append(f"checker could not run: {exc}")

    status = "FAIL" if errors else "PASS"
    with open(args.result, "w", encoding="ascii") as handle:
        handle.write(status + "\n")
        for line in figures + notes + errors:
            handle.write(line + "\n")
    print(status)
    for line in figures + notes + errors[:20]:
        print("  " + line)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
