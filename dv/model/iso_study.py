#!/usr/bin/env python3
# =============================================================================
# iso_study.py
# Isolation shift over noise and bench seeds
# =============================================================================

import argparse
import math
import os
import re
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_case  # noqa: E402
import quad_checks  # noqa: E402
import tnx_model as tm  # noqa: E402

CASES = ("steady", "ramp")
DIRECTIVE = re.compile(r"^#@\s+isolation\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)")


# =============================================================================
# Variants
# =============================================================================
def variants(noise_seeds, bench_seeds, quiet):
    """(label, kind, value) of every pair, the committed and traced pairs first."""
    chosen = [("committed", "committed", None), ("traced", "traced", None)]
    if quiet:
        chosen.append(("quiet", "quiet", None))
    chosen += [(f"n{seed}", "noise", seed) for seed in noise_seeds]
    chosen += [(f"b{seed}", "bench", seed) for seed in bench_seeds]
    return chosen


def pair_names(case, label):
    return f"iso_{case}_{label}_base", f"iso_{case}_{label}"


def read_directive(case_dir, case):
    with open(os.path.join(case_dir, f"quad_iso_{case}.cmd")) as handle:
        for line in handle:
            found = DIRECTIVE.match(line.strip())
            if found:
                _, inst, ctx, channel, limit = found.groups()
                return int(inst, 0), int(ctx, 0), int(channel, 0), float(limit)
    raise SystemExit(f"quad_iso_{case}.cmd has no isolation directive")


def rewrite(lines, kind, value):
    """One variant of a committed case. The isolation directive is left out."""
    out, placed = [], False
    for line in lines:
        words = line.split()
        if line.startswith("#@ isolation"):
            continue
        if kind == "bench" and words[:1] == ["seed"]:
            out.append(f"seed {value}\n")
            placed = True
            continue
        if kind == "traced" and words[:2] == ["trace", "dac"]:
            state = words[2]
            if state == "on":
                out.append(line)
            out.append(f"trace adc {state}\n")
            if state == "off":
                out.append(line)
            placed = True
            continue
        if kind == "quiet" and words[:1] == ["noise"]:
            out.append("noise 0\n")
            placed = True
            continue

        # A reseed after the last submit of instance 0 changes the noise
        # samples of the captures only. The host skew of every write stays
        # that of the case seed, so both instances keep their committed cycles.
        if kind == "noise" and words[:1] == ["waitrec"] and not placed:
            out.append(f"seed {value}\n")
            placed = True
        out.append(line)
    if kind != "committed" and not placed:
        raise SystemExit(f"no place for the {kind} variant")
    return out


def generate(arguments):
    os.makedirs(arguments.out, exist_ok=True)
    order = []
    for case in CASES:
        sources = {}
        for role, name in (("base", f"quad_iso_base_{case}"), ("neighbour", f"quad_iso_{case}")):
            with open(os.path.join(arguments.cases, f"{name}.cmd")) as handle:
                sources[role] = handle.readlines()
        for label, kind, value in variants(arguments.seeds, arguments.bench_seeds, arguments.quiet):
            base_name, name = pair_names(case, label)
            order.append((label, base_name, name))
            for role, target in (("base", base_name), ("neighbour", name)):
                with open(os.path.join(arguments.out, f"{target}.cmd"), "w") as handle:
                    handle.writelines(rewrite(sources[role], kind, value))

    # Run order: pair by pair, so a partial run still fills whole rows
    labels = [label for label, _, _ in variants(arguments.seeds, arguments.bench_seeds, arguments.quiet)]
    order.sort(key=lambda entry: labels.index(entry[0]))
    with open(os.path.join(arguments.out, "order.txt"), "w") as handle:
        for _, base_name, name in order:
            handle.write(f"{base_name}\n{name}\n")


# =============================================================================
# Shifts of one pair
# =============================================================================
def verdict(results, name):
    path = os.path.join(results, f"{name}.txt")
    if not os.path.exists(path):
        return "no result"
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines:
        return "empty result"
    return "PASS" if lines[0] == "PASS" else "FAIL " + (lines[1] if len(lines) > 1 else "")


def pair_shifts(arguments, case, label, selection):
    """Record shifts, then the shifts without the ADC and from traced samples, or an error text."""
    inst, ctx, channel, _ = selection
    base_name, name = pair_names(case, label)
    for run in (base_name, name):
        state = verdict(arguments.results, run)
        if state != "PASS":
            return None, None, f"{run}: {state}"

    checkers = {}
    try:
        for run in (base_name, name):
            checkers[run] = check_case.Checker(os.path.join(arguments.out, f"{run}.cmd"),
                                               os.path.join(arguments.runs, run))
            checkers[run].run()
    except (check_case.CheckFailure, OSError, ValueError, IndexError, KeyError) as failure:
        return None, None, f"{run}: {type(failure).__name__}: {failure}"
    ours = [r for _, r in checkers[name].records if r.inst == inst and r.ctx == ctx and r.beats == 4]
    theirs = [r for _, r in checkers[base_name].records if r.inst == inst and r.ctx == ctx and r.beats == 4]
    if not ours or len(ours) != len(theirs):
        return None, None, f"{name}: {len(ours)} records against {len(theirs)} in {base_name}"

    shifts, unquantized, sampled = [], [], []
    for mine, other in zip(ours, theirs):
        if (mine.fcw, mine.index) != (other.fcw, other.index) or mine.aborted or other.aborted:
            return None, None, f"{name}: record line {mine.line} does not match {base_name}"
        shifts.append((mine.channels[channel][0] - other.channels[channel][0]) / 1024.0)
        window = quad_checks.window_shift(checkers[name], mine, channel)
        unquantized.append(math.nan if window is None else window)

        # Double-precision demodulation of the captured ADC samples, where traced
        pairs = [getattr(r, "accumulators", None) for r in (mine, other)]
        if all(pairs):
            level = [20.0 * math.log10(abs(y[channel] / y[0])) for y in pairs]
            sampled.append(level[0] - level[1])
    return shifts, (unquantized, sampled), None


# =============================================================================
# Noise trials on the recorded DAC words
# =============================================================================
def stream_signals(checker, record, channel):
    """Unquantized own and total plant output on the incident and channel streams."""
    point = record.point
    start = 4 * record.t0 + point.latency + point.settle
    streams = tm.channel_streams(record.inst)
    signals = []
    for stream in (streams[0], streams[channel]):
        parts = {}
        for (pair, s), path in checker.model.plant.paths.items():
            if s != stream:
                continue
            trace = checker.dac[pair]
            begin = start - path.delay - (len(path.taps) - 1) - 4 * trace.first
            end = start + point.dwell - path.delay - 4 * trace.first
            if begin < 0 or end > 4 * trace.cycles:
                raise ValueError(f"record line {record.line}: capture outside the DAC trace")
            filtered = np.convolve(trace.samples[begin:end], 0.25 * path.taps, mode="valid")[:point.dwell]
            parts[pair] = parts.get(pair, 0.0) + filtered
        signals.append((parts.get(record.inst, np.zeros(point.dwell)), sum(parts.values())))
    return signals


def spread(table):
    return table.std(axis=0, ddof=1) if table.shape[0] > 1 else np.full(table.shape[1:], math.nan)


def quantize(x):
    return np.clip(np.floor(x + 0.5), -2048, 2047)


def noise_trials(checker, record, channel, sigma, trials, generator):
    """Shift and conversion errors in dB over noise draws, the same noise in both runs of a trial.

    Returns rows of (shift, error of the run alone, error of the run with the
    neighbour), each error against the same run unquantized and without noise.
    """
    point = record.point
    n = np.arange(point.settle, point.settle + point.dwell)
    weights = np.asarray(tm.kaiser_window(point.dwell) * tm.LO_SCALE
                         * np.exp(-1j * tm.phase_radians(point.phase, point.fcw, n)), dtype=complex)
    weights = np.vstack([weights.real, weights.imag])
    signals = stream_signals(checker, record, channel)

    def level(values):
        parts = [weights @ np.asarray(x, dtype=float) for x in values]
        return 20.0 * math.log10(abs(complex(*parts[1]) / complex(*parts[0])))

    exact_alone = level([own for own, _ in signals])
    exact_together = level([total for _, total in signals])
    rows = np.empty((trials, 3))
    for trial in range(trials):
        noise = [sigma * generator.standard_normal(point.dwell) for _ in signals]
        alone = level([quantize(own + extra) for (own, _), extra in zip(signals, noise)])
        together = level([quantize(total + extra) for (_, total), extra in zip(signals, noise)])
        rows[trial] = (together - alone, alone - exact_alone, together - exact_together)
    return rows


def trials_table(arguments, case, selection):
    """Noise trials on the committed neighbour run, printed per point."""
    inst, ctx, channel, limit = selection
    _, name = pair_names(case, "committed")
    checker = check_case.Checker(os.path.join(arguments.out, f"{name}.cmd"), os.path.join(arguments.runs, name))
    try:
        checker.run()
    except (check_case.CheckFailure, OSError, ValueError, IndexError, KeyError) as failure:
        print(f"  trials FAIL {name}: {type(failure).__name__}: {failure}")
        return False
    records = [r for _, r in checker.records if r.inst == inst and r.ctx == ctx and r.beats == 4]
    if not records or any(r.t0 is None or r.point is None for r in records):
        print(f"  trials FAIL {name}: records of inst {inst} ctx {ctx} not located on the DAC trace")
        return False
    generator = np.random.default_rng(arguments.trial_seed)
    sigma = checker.model.plant.noise
    try:
        draws = np.array([noise_trials(checker, r, channel, sigma, arguments.trials, generator) for r in records])
        quiet = [noise_trials(checker, r, channel, 0.0, 1, generator)[0, 0] for r in records]
    except (ValueError, KeyError, ZeroDivisionError) as failure:
        print(f"  trials FAIL {name}: {type(failure).__name__}: {failure}")
        return False
    table = draws[:, :, 0].T
    without = [quad_checks.window_shift(checker, r, channel) for r in records]
    print(f"  model trials on the DAC words of {name}, {arguments.trials} noise draws of {sigma} LSB")
    print(f"    {'mean':<8}" + "".join(cell(v) for v in table.mean(axis=0)))
    print(f"    {'std':<8}" + "".join(cell(v) for v in spread(table)))
    print(f"    {'worst':<8}" + "".join(cell(v) for v in table[np.argmax(np.abs(table), axis=0),
                                                             range(table.shape[1])]))
    print(f"    {'no noise':<8}" + "".join(cell(v) for v in quiet))
    print(f"    {'no ADC':<8}" + "".join(cell(math.nan if v is None else v) for v in without))
    print(f"    {'alone':<8}" + "".join(cell(v) for v in draws[:, :, 1].mean(axis=1))
          + "   mean conversion error of the run alone")
    print(f"    {'with':<8}" + "".join(cell(v) for v in draws[:, :, 2].mean(axis=1))
          + "   mean conversion error of the run with the neighbour")
    print(f"    pooled   mean {table.mean():+.4f}  std {spread(table.reshape(-1, 1))[0]:.4f}  "
          f"above {limit}: {int((np.abs(table) > limit).sum())} of {table.size}, "
          f"trials failing the check {int((np.abs(table) > limit).any(axis=1).sum())} of {table.shape[0]}")
    return True


# =============================================================================
# Table
# =============================================================================
def cell(value, width=9, digits=4):
    return f"{'-':>{width}}" if value is None or math.isnan(value) else f"{value:+{width}.{digits}f}"


def report(arguments):
    chosen = variants(arguments.seeds, arguments.bench_seeds, arguments.quiet)
    selections = {case: read_directive(arguments.cases, case) for case in CASES}
    jobs = [(case, label) for case in CASES for label, _, _ in chosen]
    with ProcessPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        found = list(pool.map(pair_shifts, *zip(*[(arguments, case, label, selections[case])
                                                  for case, label in jobs])))
    outcome = dict(zip(jobs, found))

    failures, exceeded, total = 0, 0, 0
    for case in CASES:
        selection = selections[case]
        inst, ctx, channel, limit = selection
        print(f"quad_iso_{case}: inst {inst} ctx {ctx} ch {channel}, shift against the run without the "
              f"neighbour in dB (limit {limit})")
        rows = []
        for label, kind, value in chosen:
            shifts, extra, error = outcome[(case, label)]
            if error:
                failures += 1
                print(f"  {label:<10} FAIL {error}")
                continue
            unquantized, sampled = extra
            rows.append((label, kind, shifts))
            if kind != "quiet":
                total += len(shifts)
                exceeded += sum(abs(s) > limit for s in shifts)
            points = "".join(cell(s) for s in shifts)
            without = "".join(cell(u, 10, 5) for u in unquantized)
            print(f"  {label:<10}{points}   worst {cell(max(shifts, key=abs))}   without ADC{without}")
            if sampled:
                print(f"  {'':<10}" + "".join(cell(v) for v in sampled)
                      + "   from the traced ADC samples in double precision")

        # Spread over the noise seeds, per point and pooled
        for kind, title in (("noise", "noise seeds"), ("bench", "bench seeds")):
            table = np.array([shifts for _, k, shifts in rows if k == kind])
            if table.size == 0:
                continue
            worst = table.flat[np.argmax(np.abs(table))]
            print(f"  {title} ({table.shape[0]}), per point")
            print(f"    {'mean':<8}" + "".join(cell(v) for v in table.mean(axis=0)))
            print(f"    {'std':<8}" + "".join(cell(v) for v in spread(table)))
            print(f"    {'worst':<8}" + "".join(cell(v) for v in table[np.argmax(np.abs(table), axis=0),
                                                                     range(table.shape[1])]))
            print(f"    pooled   mean {table.mean():+.4f}  std {spread(table.reshape(-1, 1))[0]:.4f}  "
                  f"worst {worst:+.4f}  "
                  f"above {limit}: {int((np.abs(table) > limit).sum())} of {table.size}, "
                  f"pairs failing the check {int((np.abs(table) > limit).any(axis=1).sum())} of {table.shape[0]}")
        if arguments.trials and not trials_table(arguments, case, selection):
            failures += 1
        print()

    print(f"iso-study: {total} results with noise, {exceeded} above the limit, "
          f"{failures} pairs without a result")
    return 1 if failures else 0


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("generate", "report"))
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--out", required=True)
    parser.add_argument("--runs")
    parser.add_argument("--results")
    parser.add_argument("--seeds", default="")
    parser.add_argument("--bench-seeds", default="")
    parser.add_argument("--quiet", action="store_true")
    parser.add_argument("--trials", type=int, default=0)
    parser.add_argument("--trial-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    arguments = parser.parse_args()
    arguments.seeds = [int(s) for s in arguments.seeds.split()]
    arguments.bench_seeds = [int(s) for s in arguments.bench_seeds.split()]
    if arguments.action == "generate":
        generate(arguments)
        return 0
    return report(arguments)


if __name__ == "__main__":
    sys.exit(main())
