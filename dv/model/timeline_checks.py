# =============================================================================
# timeline_checks.py
# Point gaps, quiet samples and cut ramps on the DAC trace
# =============================================================================

import bisect
import math

import numpy as np

import tnx_model as tm

DAC_TOLERANCE    = 2.0
MIN_START_GAP    = 64
NEXT_START_LIMIT = 4
NEXT_START_LEAD  = 15
JOIN_DELAY       = 13
QUEUED_JOIN      = 23
UNPREPARED_JOIN  = 1071
NEXT_FOR_J       = 1051
PIPELINE_CREDITS = 8
ABORT_REACH      = 32


# =============================================================================
# Cut points
# =============================================================================
def falling(ramp, offset):
    """Ramp-down gain at offset samples after its first sample, zero after it."""
    gain = np.zeros(len(offset))
    inside = (offset >= 0) & (offset < ramp)
    gain[inside] = 0.5 - 0.5 * np.cos(math.pi * (ramp - 1 - offset[inside] + 0.5) / ramp)
    return gain


def bounded_fit(actual, cosine, upper):
    """Whether a gain that never rises and stays within upper explains the
    samples to within the DAC tolerance."""
    cap = math.inf
    for value, phase, bound in zip(actual, cosine, upper):
        high = min(cap, bound)
        scale = tm.DAC_AMPLITUDE * phase
        if abs(scale) < 1e-9:
            if abs(value) > DAC_TOLERANCE:
                return False
            cap = high
            continue
        first, second = (value - DAC_TOLERANCE) / scale, (value + DAC_TOLERANCE) / scale
        low, top = max(0.0, min(first, second)), min(high, max(first, second))
        if low > top:
            return False
        cap = top
    return True


def fit_cut(trace, record, limit):
    """First ramp-down sample of a cut point, and the worst error of the
    fit. Cuts from R samples before the first sample that leaves the uncut
    waveform up to that sample are tried, never after the end of the dwell.
    A cut at full gain must follow the ramp-down profile from the cut. The
    shape of a cut in the ramp up is not given exactly, so its gain must
    never rise, stay within its value at the cut and the ramp-down profile
    from the cut, and be zero R samples after the cut. limit is the first
    sample of the next point."""
    point = record.point
    ramp = point.ramp
    total = point.settle + point.dwell + ramp
    begin = 4 * (record.t0 - trace.first)
    length = min(total, len(trace.samples) - begin, limit)
    actual = trace.samples[begin:begin + length]
    error = np.abs(actual - tm.ideal_dac(point, np.arange(length)))
    leaving = np.flatnonzero(error > DAC_TOLERANCE)
    if leaving.size == 0:
        if length < total:
            return None, 0.0
        return point.settle + point.dwell, 0.0
    first = int(leaving[0])
    low = max(0, first - ramp)
    high = min(first, point.settle + point.dwell)
    stop = min(first + ramp + 4, len(trace.samples) - begin, limit)
    if high < low or stop <= low:
        return None, math.inf
    samples = np.arange(low, stop)
    window = trace.samples[begin + low:begin + stop]
    cosine = np.cos(tm.phase_radians(point.phase, point.fcw, samples))
    rising = tm.ramp_profile(samples, point.settle, point.dwell, ramp)
    best, best_error, bounded = None, math.inf, None
    for cut in range(high, low - 1, -1):
        if cut + ramp > limit:
            continue
        after = samples >= cut
        ramp_down = falling(ramp, samples - cut)
        if cut >= ramp:
            model = tm.DAC_AMPLITUDE * np.where(after, ramp_down, rising) * cosine
            worst = float(np.max(np.abs(window - model)))
            if worst < best_error:
                best, best_error = cut, worst
        elif bounded is None:
            if np.max(np.abs(window[~after] - tm.DAC_AMPLITUDE * rising[~after] * cosine[~after]),
                      initial=0.0) > DAC_TOLERANCE:
                continue
            level = tm.ramp_profile(np.array([cut]), point.settle, point.dwell, ramp)[0]
            if bounded_fit(window[after], cosine[after], np.minimum(level, ramp_down[after])):
                bounded = cut
    if best_error <= DAC_TOLERANCE or bounded is None:
        return best, best_error
    return bounded, 0.0


# =============================================================================
# Enable, rings and credits around a gap
# =============================================================================
def write_commands(checker, epoch, inst, addr):
    """Accepted writes of one global register of the instance in the epoch,
    as (command index, data)."""
    found = []
    following = [e.command for e in checker.model.epochs if e.command > epoch.command]
    end = min(following) if following else len(checker.model.commands)
    for command, data in tm.okay_writes(checker.model.commands[max(epoch.command, 0):end], addr):
        if command.inst == inst:
            found.append((command.index, data))
    return found


def enable_low_spans(checker, epoch, inst, placed):
    """Cycle spans in which CTRL[0] may be low. A write takes effect between
    the logged events around it, and the enable is low from each reset.
    Nothing is selected while the enable has been low since the reset, so
    the first point played after the first write that sets it ends that
    span as well."""
    spans = []
    low_from = checker.epoch_start(epoch)
    since_reset = True
    for index, data in write_commands(checker, epoch, inst, tm.REG_CTRL):
        before, after = checker.bracket(index)
        if data & 1:
            if low_from is not None:
                if since_reset:
                    first = next((r.t0 for r in placed if r.t0 > before), None)
                    if first is not None and (after is None or first <= after):
                        after = first - 1
                spans.append((low_from, after))
                low_from = None
            since_reset = False
        elif low_from is None:
            low_from = before
    if low_from is not None:
        spans.append((low_from, None))
    return spans


def abort_spans(checker, state):
    """Cycle spans in which an abort of any context of the instance may act.
    An abort can withdraw a point that was already claimed or handed over to
    follow the previous one, and the next claim then starts late, so the
    four cycles are not checked across it. A point that starts up to 16
    cycles after the abort's response may still be cut at its start."""
    spans = []
    for context in state.contexts:
        for index in context.aborts:
            before, after = checker.bracket(index)
            spans.append((before, None if after is None else after + ABORT_REACH))
    return spans


def guard_spans(checker, epoch, inst):
    """Cycle spans in which a GUARD_MIN or GUARD_BINS write may come in
    force. It is in force from the cycle after it is accepted and ends the
    backlog run of every context, which then takes part again only 13
    cycles later."""
    spans = []
    for addr in (tm.REG_GUARD_MIN, tm.REG_GUARD_BINS):
        for index, _ in write_commands(checker, epoch, inst, addr):
            before, after = checker.bracket(index)
            spans.append((before, None if after is None else after + 1))
    return spans


def overlaps(spans, first, last):
    return any(low <= last and (high is None or high >= first) for low, high in spans)


def queued_prior(record):
    """The sweep ahead of the record's sweep when the record is the first
    point of a sweep that was surely queued at the selection of that
    sweep's last point, and so started then (Interface Specification,
    section 5.3). Otherwise None."""
    group = getattr(record, "group", None)
    sweep = record.point.sweep
    if group is None or not sweep.queued_sure:
        return None
    position = next((k for k, s in enumerate(group.sweeps) if s is sweep), 0)
    if position == 0:
        return None
    prior = group.sweeps[position - 1]
    if prior.error or not prior.points or not prior.points[-1].last:
        return None
    return prior


def queued_join(checker, later, prior, index):
    """Latest cycle from which the first point of a surely queued sweep
    takes part in the selection. The sweep starts at the selection of the
    last point of the sweep ahead, before that point's first sample. Its
    first point takes part within 23 cycles of the start when the
    descriptor was next for J cycles, counted from its submit response or
    the first point ahead, whichever is later, and within 1,071 cycles
    otherwise. That selection comes after a credit was returned, so after
    the first sample of the point played eight points before it."""
    last = index["points"].get((id(prior), len(prior.points) - 1))
    if last is None:
        return None
    joined = last.t0 + UNPREPARED_JOIN
    first = index["points"].get((id(prior), 0))
    response = checker.bracket(later.point.sweep.command)[1]
    order = index["order"].get(id(last))
    if first is None or response is None or order is None or order < PIPELINE_CREDITS:
        return joined
    selected_after = index["starts"][order - PIPELINE_CREDITS]
    if max(response, first.t0) + NEXT_FOR_J <= selected_after:
        joined = last.t0 + QUEUED_JOIN
    return joined


def waiting_context(checker, placed, position, end, index):
    """A record of another point, played after the gap, whose context
    surely takes part in the selection from the 15th cycle before the end
    of the point ahead of the gap. A point within a linear sweep is taken
    as ready from the first sample of the point before it, and takes part
    13 cycles later. The first point of a surely queued sweep follows the
    bounds of queued_join. Only linear sweeps count, because list reads may
    hold a point back, and only rings that can never fill before it."""
    previous = placed[position]
    deadline = end - NEXT_START_LEAD
    for later in placed[position + 1:]:
        point = later.point
        sweep = point.sweep
        if sweep is None or sweep.descriptor.list_mode:
            continue
        if point.index == 0:
            prior = queued_prior(later)
            if prior is None:
                continue
            joined = queued_join(checker, later, prior, index)
        else:
            before = index["points"].get((id(sweep), point.index - 1))
            joined = None
            if before is not None and before.t0 <= previous.t0:
                joined = before.t0 + JOIN_DELAY
        if joined is None or joined > deadline:
            continue
        ring = sweep.ring
        if ring.tail_written:
            continue
        if bisect.bisect_right(index["rings"].get(id(ring), []), later.t0) > ring.size - 1:
            continue
        return later
    return None


def placement_index(placed):
    """Records by sweep and point index, the starts of every ring's points,
    and the place of every record in the order of play."""
    points, rings, order = {}, {}, {}
    for position, record in enumerate(placed):
        order[id(record)] = position
        sweep = record.point.sweep
        if sweep is None:
            continue
        points[(id(sweep), record.point.index)] = record
        rings.setdefault(id(sweep.ring), []).append(record.t0)
    return {"points": points, "rings": rings, "order": order, "starts": [r.t0 for r in placed]}


# =============================================================================
# Gaps between points
# =============================================================================
def check_point_gaps(checker, epoch, state, records):
    """Section 4.1 of the Interface Specification on the DAC trace of one
    instance: 64 cycles from start to start, a start after the last sample,
    zero samples between points, the ramp down of every cut point, and with
    a ready context and a claim that cannot lose, the next start within four
    cycles of the last sample."""
    trace = checker.dac.get(state.inst)
    placed = sorted((r for r in records if r.point is not None and r.t0 is not None), key=lambda r: r.t0)
    if trace is None or not placed:
        return
    figures = checker.figures.setdefault("gaps", {})
    halted = any(not r.okay for r in records)
    limits = [4 * (r.t0 - a.t0) for a, r in zip(placed, placed[1:])] + [len(trace.samples)]

    # Last sample of every point, from the fit of its ramp down where cut
    for record, limit in zip(placed, limits):
        point = record.point
        record.last_sample = point.settle + point.dwell + point.ramp - 1
        if not record.aborted:
            continue
        cut, worst = fit_cut(trace, record, limit)
        where = f"inst {state.inst} record line {record.line} (ctx {point.ctx} index {point.index})"
        if cut is None and worst == 0.0:
            record.last_sample = None
            continue
        if cut is None or worst > DAC_TOLERANCE:
            fit = f"best fit at sample {cut}, {worst:.1f} LSB off" if cut is not None else "no cut sample fits"
            checker.fail(f"{where}: cut point started in cycle {record.t0} does not ramp down over "
                         f"R = {point.ramp} samples from any sample up to the end of its dwell ({fit})")
            record.last_sample = None
            continue
        record.last_sample = cut + point.ramp - 1
        phase = "ramp up" if cut < point.ramp else "settle" if cut < point.settle else "dwell"
        cuts = checker.figures.setdefault("cuts", {})
        cuts[phase] = cuts.get(phase, 0) + 1

    # Start rules and quiet samples between every two points
    bounded = []
    hidden_from = None
    for position, (a, b) in enumerate(zip(placed, placed[1:])):
        where = (f"inst {state.inst} record lines {a.line} and {b.line} (ctx {a.point.ctx} index "
                 f"{a.point.index}, then ctx {b.point.ctx} index {b.point.index})")
        if b.t0 < a.t0 + MIN_START_GAP:
            checker.fail(f"{where}: starts {b.t0 - a.t0} cycles apart, in cycles {a.t0} and {b.t0}, "
                         f"fewer than {MIN_START_GAP}")
        if a.last_sample is None:
            continue
        end = a.t0 + a.last_sample // 4
        if b.t0 <= end:
            checker.fail(f"{where}: next point starts in cycle {b.t0}, not after the last sample of "
                         f"the previous one in cycle {end}")
            continue
        first = 4 * (a.t0 - trace.first) + a.last_sample + 1
        stop = 4 * (b.t0 - trace.first)
        present = np.repeat(trace.present[(first // 4):(stop + 3) // 4], 4)[first % 4:first % 4 + stop - first]
        loud = np.flatnonzero((trace.samples[first:stop] != 0) & present)
        if loud.size:
            cycle = trace.first + (first + int(loud[0])) // 4
            if halted:
                checker.notes.append(f"point gaps: {where}, nonzero samples from cycle {cycle} between them, "
                                     f"taken as a point dropped after a halt")
                hidden_from = cycle if hidden_from is None else min(hidden_from, cycle)
                continue
            checker.fail(f"{where}: DAC sample {trace.samples[first + int(loud[0])]:.0f} in cycle {cycle}, "
                         f"between the last sample of one point (cycle {end}) and the start of the next "
                         f"(cycle {b.t0}), must be zero")
            continue
        if trace.covers(end, b.t0):
            bounded.append((position, a, b, end, where))

    # Four cycles, with a ready context, one instance and no abort. After a
    # halt, a dropped point leaves no record but may hold a credit, so only
    # gaps before the first unrecorded point in the trace count, with one
    # credit kept for a point dropped in its first near-zero samples.
    if checker.model.instances != 1:
        return
    spans = enable_low_spans(checker, epoch, state.inst, placed)
    spans += abort_spans(checker, state)
    guards = guard_spans(checker, epoch, state.inst)
    index = placement_index(placed)

    # First points of queued sweeps, by the bound they take part under
    for record in placed:
        prior = queued_prior(record) if record.point.index == 0 else None
        if prior is None:
            continue
        joined = queued_join(checker, record, prior, index)
        if joined is None:
            continue
        last = index["points"][(id(prior), len(prior.points) - 1)]
        key = "queued_prepared" if joined - last.t0 == QUEUED_JOIN else "queued_unprepared"
        checker.figures[key] = checker.figures.get(key, 0) + 1

    credits = PIPELINE_CREDITS - 1 if halted else PIPELINE_CREDITS
    starts = np.array([r.t0 for r in placed])
    answers = np.array([r.cycle for r in placed])
    for position, a, b, end, where in bounded:
        if overlaps(spans, a.t0, b.t0) or (hidden_from is not None and b.t0 >= hidden_from):
            continue
        if overlaps(guards, end - NEXT_START_LEAD - JOIN_DELAY, b.t0):
            continue

        # Points started by the end whose record was not yet answered at the
        # previous start may hold credits, and one must be left
        flying = int(np.count_nonzero((starts <= end) & (answers >= a.t0)))
        ready = waiting_context(checker, placed, position, end, index) if flying < credits else None
        if ready is None:
            continue
        gap = b.t0 - end
        key = (a.point.ramp, a.last_sample % 4)
        low, high, count = figures.get(key, (gap, gap, 0))
        figures[key] = (min(low, gap), max(high, gap), count + 1)
        largest = checker.figures.get("largest_gap")
        if largest is None or gap > largest[0]:
            checker.figures["largest_gap"] = (gap, f"{where}, next point in cycle {b.t0} after the last sample "
                                                   f"in cycle {end} at R {a.point.ramp}, ctx {ready.point.ctx} "
                                                   f"point {ready.point.index} taking part")
        if gap > NEXT_START_LIMIT:
            checker.fail(f"{where}: next point starts in cycle {b.t0}, {gap} cycles after the last sample "
                         f"of the previous one (cycle {end}, R {a.point.ramp}, S + D "
                         f"{a.point.settle + a.point.dwell}), while point {ready.point.index} of ctx "
                         f"{ready.point.ctx} took part from cycle {end - NEXT_START_LEAD}, more than "
                         f"{NEXT_START_LIMIT}")


def report(checker):
    """Closing lines with the gaps measured and the cut points fitted."""
    gaps = checker.figures.get("gaps", {})
    for (ramp, lane), (low, high, count) in sorted(gaps.items()):
        checker.notes.append(f"point gaps: R {ramp}, last sample in lane {lane}: {low} to {high} "
                             f"cycles after the last sample over {count} gaps with a context taking part")
    largest = checker.figures.get("largest_gap")
    if largest is not None:
        checker.notes.append(f"point gaps: largest {largest[0]} cycles, {largest[1]}")
    prepared = checker.figures.get("queued_prepared", 0)
    unprepared = checker.figures.get("queued_unprepared", 0)
    if prepared or unprepared:
        checker.notes.append(f"point gaps: first points of queued sweeps, {prepared} shown next for J cycles "
                             f"(23-cycle bound), {unprepared} not shown (1,071-cycle bound)")
    cuts = checker.figures.get("cuts", {})
    if cuts:
        counts = ", ".join(f"{cuts[p]} in the {p}" for p in ("ramp up", "settle", "dwell") if p in cuts)
        checker.notes.append(f"cut points: ramp downs fitted, {counts}")
