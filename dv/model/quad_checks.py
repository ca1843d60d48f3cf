# =============================================================================
# quad_checks.py
# Cross-instance checks on the DAC trace and records
# =============================================================================

import math
import os

import numpy as np

import fair_checks
import tnx_model as tm

ZERO_RUN_CYCLES = 4
PASSOVER_LIMIT  = 3
DEFERRAL_LIMIT  = 3


# =============================================================================
# Point spans on the DAC
# =============================================================================
def point_cycles(point):
    return (point.settle + point.dwell + point.ramp + 3) // 4


def span(checker, record, next_start=None):
    """First and last DAC cycle of a located record."""
    last = record.t0 + point_cycles(record.point) - 1
    if not record.aborted:
        return record.t0, last

    # The instance's next point can follow a cut one with no quiet run
    # between them, and the cut point has ended by then
    if next_start is not None:
        last = min(last, next_start - 1)

    # A cut point ends where its ramp down has left the DAC
    trace = checker.dac.get(record.inst)
    begin = record.t0 - trace.first
    stop = min(last - trace.first + 1, trace.cycles)
    words = np.abs(trace.samples[4 * begin:4 * stop]).reshape(-1, 4).max(axis=1)
    quiet = 0
    for offset, level in enumerate(words):
        quiet = quiet + 1 if level == 0 else 0
        if quiet == ZERO_RUN_CYCLES:
            return record.t0, record.t0 + offset - ZERO_RUN_CYCLES
    return record.t0, last


def tone(record):
    # A point whose claim may have risen before a guard write could carry
    # either guard, and the smaller one is taken
    return tm.tone_word(record.point.fcw), min(record.point.guard_candidates())


def conflict(a, b):
    return tm.tones_conflict(*tone(a), *tone(b))


def ramp_down_start(record):
    point = record.point
    return record.t0 + (point.settle + point.dwell) // 4


def located(checker, epoch_index):
    played = []
    for epoch_count, record in checker.records:
        if checker.record_epoch(epoch_count) != epoch_index:
            continue
        if record.point is not None and getattr(record, "t0", None) is not None:
            played.append(record)
    return sorted(played, key=lambda r: (r.t0, r.inst))


# =============================================================================
# Conflicting tones never active together
# =============================================================================
def check_tone_overlap(checker, epoch):
    played = located(checker, epoch.index)
    following = {}
    for record in reversed(played):
        record.next_start = following.get(record.inst)
        following[record.inst] = record.t0
    spans = sorted(((span(checker, r, r.next_start), r) for r in played), key=lambda item: item[0])
    pairs = 0
    for i, ((first_a, last_a), a) in enumerate(spans):
        for (first_b, last_b), b in spans[i + 1:]:
            if first_b > last_a:
                break
            if a.inst == b.inst or not conflict(a, b):
                continue
            pairs += 1
            checker.fail(f"epoch {epoch.index}: inst {a.inst} record line {a.line} (F 0x{a.point.fcw:012x}, "
                         f"cycles {first_a} to {last_a}) and inst {b.inst} record line {b.line} "
                         f"(F 0x{b.point.fcw:012x}, cycles {first_b} to {last_b}) conflict and overlap on the DAC")
    conflicting = sum(1 for i, (_, a) in enumerate(spans) for _, b in spans[i + 1:]
                      if a.inst != b.inst and conflict(a, b))
    checker.figures["conflict_pairs"] = checker.figures.get("conflict_pairs", 0) + conflicting
    checker.figures["overlaps"] = checker.figures.get("overlaps", 0) + pairs


# =============================================================================
# Deferral counters against the records
# =============================================================================
def deferral_ceiling(checker, epoch, inst, ctx, cycle, context):
    """Largest DEFERRALS value the records allow at a read, or None if unknown."""
    played = [r for r in located(checker, epoch.index) if r.inst == inst and r.ctx == ctx]
    if not checker.dac.get(inst):
        return None
    if any(getattr(r, "t0", None) is None for r in checker.records_of(epoch.index, inst, ctx)):
        return None
    selected = [r for r in played if r.t0 <= cycle]
    deferred = sum(1 for r in selected if r.flags & tm.PF_DEFERRED)
    waiting = len(selected) < len(checker.records_of(epoch.index, inst, ctx)) or context_unfinished(context, played)
    aborts = sum(1 for a in context.aborts if checker.event_cycle(a) is None or checker.event_cycle(a) <= cycle)
    return DEFERRAL_LIMIT * (deferred + int(waiting) + aborts)


def context_unfinished(context, played):
    expected = sum(len(g.points) for g in context.groups)
    return len(played) < expected


# =============================================================================
# Directives
# =============================================================================
def tie(checker, number, words):
    """#@ tie INST_A INST_B CTX INDEX: same word claimed in one cycle, lower index first."""
    inst_a, inst_b, ctx, index = (int(w, 0) for w in words)
    where = f"line {number}"
    found = {}
    for epoch_count, record in checker.records:
        if record.point is None or record.ctx != ctx or record.inst not in (inst_a, inst_b):
            continue
        if record.index in (index - 1, index):
            found[(record.inst, record.index)] = record
    needed = [(i, k) for i in (inst_a, inst_b) for k in (index - 1, index)]
    missing = [key for key in needed if key not in found or getattr(found[key], "t0", None) is None]
    if missing:
        checker.fail(f"{where}: points {missing} not found in the records and the dac trace")
        return
    before_a, before_b = found[(inst_a, index - 1)], found[(inst_b, index - 1)]
    if before_a.t0 != before_b.t0 or point_cycles(before_a.point) != point_cycles(before_b.point):
        checker.fail(f"{where}: the preceding points started in cycles {before_a.t0} and {before_b.t0} "
                     f"with lengths {point_cycles(before_a.point)} and {point_cycles(before_b.point)}, "
                     f"so the claims of point {index} were not raised in one cycle")
        return
    low, high = (found[(inst_a, index)], found[(inst_b, index)])
    if inst_b < inst_a:
        low, high = high, low
    if not conflict(low, high):
        checker.fail(f"{where}: the contested points do not conflict")
        return
    low_span, high_span = span(checker, low), span(checker, high)
    if low.t0 >= high.t0:
        checker.fail(f"{where}: inst {high.inst} started cycle {high.t0}, before or with inst {low.inst} "
                     f"at cycle {low.t0}, although both claimed in one cycle and {low.inst} is the lower index")
    elif high_span[0] <= low_span[1]:
        checker.fail(f"{where}: inst {high.inst} started cycle {high.t0} while inst {low.inst} played "
                     f"until cycle {low_span[1]}")
    if high.flags & tm.PF_DEFERRED == 0:
        checker.fail(f"{where}: inst {high.inst} lost its claim but its record has no deferred flag")
    checker.notes.append(f"tie: claims raised in cycle-aligned points at {before_a.t0}, inst {low.inst} "
                         f"played from {low.t0}, inst {high.inst} from {high.t0}")


def passover(checker, number, words):
    """#@ passover INST CTX CONTEXTS: the bound on points played ahead of a waiting point."""
    inst, ctx, contexts = (int(w, 0) for w in words)
    where = f"line {number}"
    worst_own, worst_foreign, checked = 0, 0, 0
    for epoch in checker.model.epochs:
        played = located(checker, epoch.index)
        mine = [r for r in played if r.inst == inst and r.ctx == ctx]
        own_instance = [r for r in played if r.inst == inst]
        if len(mine) < len(checker.records_of(epoch.index, inst, ctx)):
            checker.fail(f"{where}: epoch {epoch.index} has records of inst {inst} ctx {ctx} outside the dac trace")
            continue
        for i, record in enumerate(mine):
            position = own_instance.index(record)
            if position == 0:
                ready = record.t0 - 1
            else:
                ready = ramp_down_start(own_instance[position - 1])
            foreign = [r for r in played if r.inst != inst and ready < r.t0 < record.t0 and conflict(r, record)]
            worst_foreign = max(worst_foreign, len(foreign))
            if len(foreign) > PASSOVER_LIMIT:
                checker.fail(f"{where}: inst {inst} record line {record.line} waited from cycle {ready} to "
                             f"{record.t0} while {len(foreign)} conflicting points of other instances started")
            if i > 0:
                between = [r for r in own_instance if mine[i - 1].t0 < r.t0 < record.t0]
                bound = contexts - 1 + PASSOVER_LIMIT
                worst_own = max(worst_own, len(between))
                if len(between) > bound:
                    checker.fail(f"{where}: inst {inst} ctx {ctx} record line {record.line}: {len(between)} "
                                 f"points of its instance played since its previous point, bound {bound}")
            checked += 1
    if checked == 0:
        checker.fail(f"{where}: no located records of inst {inst} ctx {ctx}")
    checker.notes.append(f"passover inst {inst} ctx {ctx}: {checked} points, at most {worst_own} own-instance "
                         f"points between two of its points, at most {worst_foreign} conflicting foreign starts "
                         f"while waiting")


def isolation(checker, number, words):
    """#@ isolation REFERENCE INST CTX CHANNEL LIMIT_DB: magnitude shift against a run without the neighbour."""
    name, inst, ctx, channel, limit = words[0], int(words[1], 0), int(words[2], 0), int(words[3], 0), float(words[4])
    where = f"line {number}"
    import check_case
    other = os.path.join(os.path.dirname(os.path.normpath(checker.out_dir)), name, "records.log")
    if not os.path.exists(other):
        checker.fail(f"{where}: reference run {other} is missing")
        return
    theirs = [r for _, r in check_case.parse_records(other)[0] if r.inst == inst and r.beats == 4 and r.ctx == ctx]
    ours = [r for _, r in checker.records if r.inst == inst and r.beats == 4 and r.ctx == ctx]
    if not ours or len(theirs) != len(ours):
        checker.fail(f"{where}: {len(ours)} records of inst {inst} ctx {ctx}, {len(theirs)} in {name}")
        return
    shifts, windows = [], []
    for mine, reference in zip(ours, theirs):
        if (mine.fcw, mine.index) != (reference.fcw, reference.index):
            checker.fail(f"{where}: record line {mine.line} is not the point of the reference record")
            return
        if mine.aborted or reference.aborted:
            checker.fail(f"{where}: aborted record in the comparison")
            return
        shift = (mine.channels[channel][0] - reference.channels[channel][0]) / 1024.0
        shifts.append(shift)
        window = window_shift(checker, mine, channel)
        if window is not None:
            windows.append(window)
    worst = max(shifts, key=abs)
    text = (f"isolation: {len(shifts)} points of inst {inst} ctx {ctx} ch {channel} against {name}, "
            f"record shift max {worst:+.4f} dB mean {np.mean(shifts):+.4f} dB (limit {limit} dB)")
    if windows:
        text += f", unquantized neighbour shift max {max(windows, key=abs):+.5f} dB"
    checker.notes.append(text)
    checker.figures["isolation_db"] = max(checker.figures.get("isolation_db", 0.0), abs(worst))
    if abs(worst) > limit:
        checker.fail(f"{where}: inst {inst} ctx {ctx} ch {channel} moved {worst:+.4f} dB against {name}, "
                     f"limit {limit} dB")


# =============================================================================
# Neighbour contribution without the ADC
# =============================================================================
def window_shift(checker, record, channel):
    """Shift of a channel from the other instances' DAC words through the plant, unquantized."""
    if getattr(record, "t0", None) is None or not checker.dac:
        return None
    point = record.point
    plant = checker.model.plant
    start = 4 * record.t0 + point.latency + point.settle
    streams = tm.channel_streams(record.inst)
    own, everything = [], []
    for stream in streams:
        parts = {}
        for (pair, s), path in plant.paths.items():
            if s != stream:
                continue
            trace = checker.dac.get(pair)
            if trace is None:
                return None
            begin = start - path.delay - (len(path.taps) - 1) - 4 * trace.first
            end = start + point.dwell - path.delay - 4 * trace.first
            if begin < 0 or end > 4 * trace.cycles:
                return None
            words = trace.samples[begin:end]
            filtered = np.convolve(words, 0.25 * path.taps, mode="valid")[:point.dwell]
            parts[pair] = parts.get(pair, 0.0) + filtered
        signal_own = parts.get(record.inst, np.zeros(point.dwell))
        signal_all = sum(parts.values()) if parts else np.zeros(point.dwell)
        own.append(tm.demodulate(signal_own, point))
        everything.append(tm.demodulate(signal_all, point))
    predictor = tm.PointPredictor(plant, record.inst)
    function = predictor.channel_function(point, channel, point.sweep.banks[0])[0]
    alone, together = function(own), function(everything)
    if alone[0] == 0 or alone[1] == 0 or together[0] == 0 or together[1] == 0:
        return None
    return 20.0 * math.log10(abs(together[0] / together[1]) / abs(alone[0] / alone[1]))


def deferred(checker, number, words):
    """#@ deferred INST CTX INDEX FLAG: the deferred flag of one point."""
    inst, ctx, index, flag = (int(w, 0) for w in words)
    found = [r for _, r in checker.records if r.point is not None and r.inst == inst and r.ctx == ctx
             and r.index == index]
    if not found:
        checker.fail(f"line {number}: no record of inst {inst} ctx {ctx} point {index}")
        return
    for record in found:
        if bool(record.flags & tm.PF_DEFERRED) != bool(flag):
            checker.fail(f"line {number}: inst {inst} ctx {ctx} point {index} (record line {record.line}) "
                         f"deferred flag {int(not flag)}, expected {flag}")


# =============================================================================
# Guards of claims and active tones against the settings in force
# =============================================================================
GUARD_RESET = {tm.REG_GUARD_MIN: 0, tm.REG_GUARD_BINS: 8}
GUARD_FIELD = {tm.REG_GUARD_MIN: 0xFFFFFFFF, tm.REG_GUARD_BINS: 0xFF}


def guard_writes(checker, epoch, inst):
    """Accepted guard setting writes of one epoch as (address, low, high, value)."""
    later = [e.command for e in checker.model.epochs if e.command > epoch.command]
    end = min(later) if later else len(checker.model.commands)
    writes = []
    for command in checker.model.commands[epoch.command + 1:end]:
        if command.op != "wr" or command.inst != inst:
            continue
        address = tm.parse_number(command.args[0]) & ~3
        if address not in GUARD_RESET:
            continue
        if len(command.args) > 2 and command.args[2].lower() == "slverr":
            continue
        low, high = checker.bracket(command.index)
        value = tm.parse_number(command.args[1]) & GUARD_FIELD[address]
        writes.append((address, low, high, value, command))
    return writes


def settings_at(writes, address, cycle):
    """Values a setting may hold for a claim that rises in the cycle."""
    values = {GUARD_RESET[address]}
    for written, low, high, value, _ in writes:
        if written != address:
            continue
        if high is None or cycle <= low:
            continue
        if cycle > high:
            values = {value}
        else:
            values = values | {value}
    return values


def sideband_spans(lines):
    """Claims as [rise, fall, word, guard] and active tones as [start, end, word, guard]."""
    claims, tones = [], []
    claim, tone = None, None
    for cycle, claim_valid, claim_word, claim_guard, active_valid, active_word, active_guard in lines:
        now = (claim_word, claim_guard) if claim_valid else None
        if claim is not None and now != (claim[2], claim[3]):
            claim[1] = cycle
            claim = None
        if now is not None and claim is None:
            claim = [cycle, None, claim_word, claim_guard]
            claims.append(claim)
        now = (active_word, active_guard) if active_valid else None
        if tone is not None and now != (tone[2], tone[3]):
            tone[1] = cycle
            tone = None
        if now is not None and tone is None:
            tone = [cycle, None, active_word, active_guard]
            tones.append(tone)
    return claims, tones


def claim_guards(checker, number, words):
    """#@ claimguards INST: every claim and active tone carries the guard of the settings when claimed."""
    inst = int(words[0], 0)
    where = f"line {number}"
    sideband = fair_checks.parse_sideband(checker)
    if sideband is None:
        checker.fail(f"{where}: sideband.log is missing, so the guards cannot be seen")
        return
    counts = {"claims": 0, "either": 0, "tones": 0, "met": 0, "changed": 0, "kept": 0}
    for epoch in checker.model.epochs:
        lines = sideband.get((epoch.index, inst), [])
        points = [p for g in epoch.instances[inst].contexts for group in g.groups for p in group.points] \
            if inst < len(epoch.instances) else []
        dwells = {}
        for point in points:
            dwells.setdefault(tm.tone_word(point.fcw), set()).add(point.dwell)
        writes = guard_writes(checker, epoch, inst)
        claims, tones = sideband_spans(lines)

        # Every claim against the settings in force when it rose
        previous = None
        for rise, fall, word, guard in claims:
            if word not in dwells:
                checker.fail(f"{where}: inst {inst} claims {word:08x} in cycle {rise}, the word of no point")
                continue
            minimum = settings_at(writes, tm.REG_GUARD_MIN, rise)
            bins = settings_at(writes, tm.REG_GUARD_BINS, rise)
            allowed = {tm.tone_guard(m, b, d) for m in minimum for b in bins for d in dwells[word]}
            counts["claims"] += 1
            if len(minimum) > 1 or len(bins) > 1:
                counts["either"] += 1
            if guard not in allowed:
                checker.fail(f"{where}: inst {inst} claim {word:08x} rose in cycle {rise} with guard "
                             f"{guard:08x}, settings allow {' '.join(f'{a:08x}' for a in sorted(allowed))}")

            # A claim shows a write took effect when the settings of the claim before it give another guard
            if previous is not None:
                before = {tm.tone_guard(m, b, d) for m in settings_at(writes, tm.REG_GUARD_MIN, previous)
                          for b in settings_at(writes, tm.REG_GUARD_BINS, previous) for d in dwells[word]}
                if guard not in before:
                    counts["changed"] += 1
            previous = rise

        # Every active tone keeps the guard of the claim that it followed
        for start, end, word, guard in tones:
            claimed = [c for c in claims if c[2] == word and c[0] <= start]
            counts["tones"] += 1
            if not claimed:
                checker.fail(f"{where}: inst {inst} tone {word:08x} active in cycle {start} without a claim")
            elif claimed[-1][3] != guard:
                checker.fail(f"{where}: inst {inst} tone {word:08x} active from cycle {start} with guard "
                             f"{guard:08x}, its claim of cycle {claimed[-1][0]} had {claimed[-1][3]:08x}")
            elif any(low >= claimed[-1][0] and high is not None and (end is None or high <= end)
                     and settings_at(writes, a, high + 1) != settings_at(writes, a, claimed[-1][0])
                     for a, low, high, _, _ in writes):
                counts["kept"] += 1

        # Writes that met a claim which was up
        for address, low, high, value, command in writes:
            if high is not None and any(c[0] <= low and c[1] is not None and high < c[1] for c in claims):
                counts["met"] += 1

    checker.notes.append(f"claimguards inst {inst}: {counts['claims']} claims and {counts['tones']} active "
                         f"tones checked, {counts['met']} guard writes met a claim that was up, "
                         f"{counts['changed']} claims under changed settings, {counts['kept']} tones kept "
                         f"the guard of their claim across a write, {counts['either']} claims rose between "
                         f"the reads around a write and were accepted with either setting")
    if counts["met"] == 0 or counts["changed"] == 0:
        checker.fail(f"{where}: inst {inst} needs a guard write while a claim is up and a claim under the "
                     f"new settings ({counts['met']} and {counts['changed']})")


DIRECTIVES = {"tie": (tie, 4), "passover": (passover, 3), "isolation": (isolation, 5),
              "deferred": (deferred, 4), "claimguards": (claim_guards, 1)}
