# =============================================================================
# fair_checks.py
# Weighted share and deferral measured from the record order
# =============================================================================

import os

import tnx_model as tm

WINDOW         = 256
SHARE_LIMIT    = 2.0
DEFERRAL_LIMIT = 3


# =============================================================================
# Sideband trace
# =============================================================================
def parse_sideband(checker):
    """Sideband lines per (epoch, instance), or None when the trace is missing."""
    path = os.path.join(checker.out_dir, "sideband.log")
    if not os.path.exists(path):
        return None
    reset_cycles = [cycle for cycle, _ in checker.resets]
    lines = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if len(words) != 8:
                checker.fail(f"sideband.log line {number} unparsed")
                return None
            cycle, inst = int(words[0]), int(words[1])
            values = (int(words[2]), int(words[3], 16), int(words[4], 16),
                      int(words[5]), int(words[6], 16), int(words[7], 16))
            resets = sum(1 for r in reset_cycles if r <= cycle)
            epoch = checker.record_epoch(resets)
            lines.setdefault((epoch, inst), []).append((cycle,) + values)
    return lines


def tone_events(lines):
    """Point starts (cycle, word) and ended claims (rise, fall, word) of one instance."""
    starts, claims = [], []
    active, claim = None, None
    for cycle, claim_valid, claim_word, _, active_valid, active_word, active_guard in lines:
        tone = (active_word, active_guard) if active_valid else None
        if tone is not None and tone != active:
            starts.append((cycle, active_word))
        active = tone
        if claim_valid and claim is None:
            claim = (cycle, claim_word)
        elif not claim_valid and claim is not None:
            claims.append((claim[0], cycle, claim[1]))
            claim = None
    return starts, claims


# =============================================================================
# Record order of one instance
# =============================================================================
def play_order(checker, epoch, inst, where):
    """Records of the instance in the order written, with the weight of every context."""
    order = [r for e, r in checker.records
             if checker.record_epoch(e) == epoch.index and r.inst == inst and r.beats == 4]
    if not order:
        return None, None, None
    if any(r.point is None for r in order):
        checker.fail(f"{where}: epoch {epoch.index} inst {inst} has records outside the model's points")
        return None, None, None
    state = epoch.instances[inst]
    weights, last = {}, {}
    for ctx, context in enumerate(state.contexts):
        points = [p for g in context.groups for p in g.points]
        if not points:
            continue
        if context.aborts:
            checker.fail(f"{where}: ctx {ctx} is aborted, so its backlog is not known")
            return None, None, None
        mine = [k for k, r in enumerate(order) if r.ctx == ctx]
        if len(mine) != len(points):
            checker.fail(f"{where}: inst {inst} ctx {ctx} wrote {len(mine)} of {len(points)} records")
            return None, None, None
        found = {p.sweep.descriptor.weight for p in points}
        if len(found) != 1:
            checker.fail(f"{where}: inst {inst} ctx {ctx} changes its weight, which the measurement "
                         f"does not follow")
            return None, None, None
        weights[ctx] = found.pop()
        last[ctx] = mine[-1]
    return order, weights, last


# =============================================================================
# Weighted share over windows of 256 points
# =============================================================================
def backlog_end(order, ctx):
    """Position of the first record of the context after which its backlog
    is not known, the last point of a sweep with no sweep queued behind it
    for sure. A sweep queued at the selection of that point starts with it,
    and its first point is taken as ready then."""
    end = None
    for position, record in enumerate(order):
        if record.ctx != ctx:
            continue
        end = position
        point = record.point
        if not point.last:
            continue
        group = getattr(record, "group", None)
        sweeps = group.sweeps if group is not None else [point.sweep]
        following = next((k + 1 for k, s in enumerate(sweeps) if s is point.sweep), len(sweeps))
        if following >= len(sweeps) or not sweeps[following].queued_sure \
                or sweeps[following].descriptor.list_mode:
            return position
    return end


def fairness(checker, number, words):
    """#@ fairness INST: every context within two points of 256 w / W in every backlogged window."""
    inst = int(words[0], 0)
    where = f"line {number}"
    measured = 0
    for epoch in checker.model.epochs:
        order, weights, last = play_order(checker, epoch, inst, where)
        if order is None:
            continue
        span = min(backlog_end(order, ctx) for ctx in weights) + 1
        total = sum(weights.values())
        windows = span - WINDOW + 1
        if windows <= 0:
            checker.fail(f"{where}: epoch {epoch.index} inst {inst} has only {span} points with every "
                         f"context backlogged, fewer than {WINDOW}")
            continue
        prefix = {c: [0] for c in weights}
        for record in order[:span]:
            for c in weights:
                prefix[c].append(prefix[c][-1] + (record.ctx == c))
        worst = (0.0, None, None, 0)
        for ctx, w in sorted(weights.items()):
            share = WINDOW * w / total
            for start in range(windows):
                count = prefix[ctx][start + WINDOW] - prefix[ctx][start]
                deviation = count - share
                if abs(deviation) > abs(worst[0]):
                    worst = (deviation, ctx, start, count)
        deviation, ctx, start, count = worst
        measured += windows
        text = (f"fairness inst {inst} epoch {epoch.index}: weights "
                f"{' '.join(str(weights[c]) for c in sorted(weights))} (W {total}), {span} points with every "
                f"context backlogged, {windows} windows of {WINDOW}, worst deviation {deviation:+.2f} points")
        if ctx is not None:
            text += (f" (ctx {ctx}, {count} points against {WINDOW * weights[ctx] / total:.2f}, "
                     f"window from point {start})")
        checker.notes.append(text)
        checker.figures["share_deviation"] = max(checker.figures.get("share_deviation", 0.0), abs(deviation))
        if abs(deviation) > SHARE_LIMIT:
            checker.fail(f"{where}: inst {inst} ctx {ctx} (weight {weights[ctx]} of {total}) served {count} "
                         f"points in the window from point {start}, share {WINDOW * weights[ctx] / total:.2f}, "
                         f"limit {SHARE_LIMIT}")
    if measured == 0:
        checker.fail(f"{where}: no records of inst {inst} to measure")


# =============================================================================
# Deferral in points
# =============================================================================
def passed_over(order, weights, last):
    """For each selection, the backlogged contexts that it passed over.

    The rank is taken on the deficits as they stand, and the credit and the
    charge of the selection follow it. The clamp is twice the weights of the
    sweeps still running after the selection, so a sweep whose last point
    this is no longer counts. A context is passed over when it was the
    candidate or held a larger deficit than the selected context. One that
    only ties with it and has the lower index is listed apart.
    """
    deficit = {c: 0 for c in weights}
    passed, tied = [], []
    for position, record in enumerate(order):
        backlog = [c for c in sorted(weights) if last[c] >= position]
        total = sum(weights[c] for c in backlog)
        for c in deficit:
            if c not in backlog:
                deficit[c] = 0
        rank = sorted(backlog, key=lambda c: (-deficit[c], c))
        selected = record.ctx
        passed.append([c for c in rank if c != selected
                       and (c == rank[0] or deficit[c] > deficit[selected])])
        tied.append([c for c in rank if c != selected and c not in passed[-1] and deficit[c] == deficit[selected]
                     and c < selected])
        for c in backlog:
            deficit[c] += weights[c]
        deficit[selected] -= total
        clamp = 2 * sum(weights[c] for c in weights if last[c] > position)
        for c in backlog:
            deficit[c] = max(-clamp, min(clamp, deficit[c]))
    return passed, tied


def head_point(order, position, ctx):
    return next(k for k in range(position, len(order)) if order[k].ctx == ctx)


def deferral(checker, number, words):
    """#@ deferral INST: no point passed over for its conflict by more than three other points."""
    inst = int(words[0], 0)
    where = f"line {number}"
    sideband = parse_sideband(checker)
    if sideband is None:
        checker.fail(f"{where}: sideband.log is missing, so lost claims cannot be seen")
        return
    measured = 0
    for epoch in checker.model.epochs:
        order, weights, last = play_order(checker, epoch, inst, where)
        if order is None:
            continue
        starts, claims = tone_events(sideband.get((epoch.index, inst), []))
        if len(starts) != len(order):
            checker.fail(f"{where}: epoch {epoch.index} inst {inst}: {len(starts)} point starts on the "
                         f"sideband, {len(order)} records")
            continue
        words_played = [tm.tone_word(r.fcw) for r in order]
        mismatch = [k for k, (_, word) in enumerate(starts) if word != words_played[k]]
        if mismatch:
            k = mismatch[0]
            checker.fail(f"{where}: inst {inst} point start {k} at cycle {starts[k][0]} plays word "
                         f"0x{starts[k][1]:08x}, record line {order[k].line} has 0x{words_played[k]:08x}")
            continue

        # Pass-overs in the round robin, one event per selection of another point
        events = [set() for _ in order]
        candidate = [None] * len(order)
        ties = [0] * len(order)
        passed, tied = passed_over(order, weights, last)
        tie_events = [set() for _ in order]
        for position in range(len(passed)):
            for ctx in passed[position]:
                head = head_point(order, position, ctx)
                events[head].add(position)
            if passed[position]:
                head = head_point(order, position, passed[position][0])
                if candidate[head] is None:
                    candidate[head] = position
            for ctx in tied[position]:
                head = head_point(order, position, ctx)
                ties[head] += 1
                tie_events[head].add(position)

        # Lost claims: the claim fell and its tone never became active under it
        lost = [0] * len(order)
        start_cycles = [cycle for cycle, _ in starts]
        for rise, fall, word in claims:
            if any(rise <= cycle <= fall and w == word for cycle, w in starts):
                continue
            later = [k for k in range(len(order)) if start_cycles[k] > rise and words_played[k] == word]
            if not later:
                continue
            head = later[0]
            replaced = next(k for k in range(len(order)) if start_cycles[k] > rise)
            lost[head] += 1
            if replaced < head:
                events[head].add(replaced)

        worst, worst_at, worst_wait, worst_with_ties, deferred, unflagged = 0, None, 0, 0, 0, []
        for k, record in enumerate(order):
            flagged = bool(record.flags & tm.PF_DEFERRED)
            deferred += flagged
            if (lost[k] or candidate[k] is not None) and not flagged:
                unflagged.append(k)
            if not events[k]:
                continue
            count = len(events[k])
            worst_wait = max(worst_wait, k - min(events[k]))
            worst_with_ties = max(worst_with_ties, len(events[k] | tie_events[k]))
            if count > worst:
                worst, worst_at = count, k
            if count > DEFERRAL_LIMIT:
                checker.fail(f"{where}: inst {inst} ctx {record.ctx} point {record.index} (record line "
                             f"{record.line}) passed over by {count} points, points {sorted(events[k])} of "
                             f"the instance, played as point {k}, weights "
                             f"{' '.join(str(weights[c]) for c in sorted(weights))}")
        for k in unflagged[:4]:
            reason = "lost its claim" if lost[k] else (
                f"was the candidate at point {candidate[k]} of the instance, which went to ctx "
                f"{order[candidate[k]].ctx}, weights {' '.join(str(weights[c]) for c in sorted(weights))},")
            checker.fail(f"{where}: inst {inst} ctx {order[k].ctx} point {order[k].index} (record line "
                         f"{order[k].line}) {reason} but has no deferred flag")
        measured += len(order)
        text = (f"deferral inst {inst} epoch {epoch.index}: {len(order)} points, {deferred} with the deferred "
                f"flag, {sum(1 for e in events if e)} passed over, {sum(lost)} lost claims, "
                f"worst deferral {worst} points")
        if worst_at is not None:
            record = order[worst_at]
            text += f" (ctx {record.ctx} point {record.index}, played as point {worst_at})"
        text += (f", longest wait {worst_wait} points, {sum(ties)} passed on a tie, worst {worst_with_ties} "
                 f"points with ties counted")
        checker.notes.append(text)
        checker.figures["worst_deferral"] = max(checker.figures.get("worst_deferral", 0), worst)
    if measured == 0:
        checker.fail(f"{where}: no records of inst {inst} to measure")


DIRECTIVES = {"fairness": (fairness, 1), "deferral": (deferral, 1)}
