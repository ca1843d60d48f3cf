# =============================================================================
# queue_checks.py
# Queued descriptors of STATUS reads against sweep starts
# =============================================================================

import bisect

import tnx_model as tm


# =============================================================================
# Point starts known from the logs
# =============================================================================
def first_samples(checker):
    """Cycle of the first DAC sample of every point placed in the trace or
    found by a waitdac, by the identity of the model's point."""
    starts = {}
    for _, record in checker.records:
        if record.point is not None and record.t0 is not None:
            starts[id(record.point)] = record.t0
    waits = [c for c in checker.model.commands if c.op == "waitdac"]
    for command, (_, t0, _, _, _) in zip(waits, checker.point_waits):
        point = getattr(command, "found_point", None)
        if point is not None:
            starts.setdefault(id(point), t0)
    return starts


def queued_behind(sweep, group):
    """The sweep ahead of a sweep that was surely queued when the last
    point of that one was selected, or None."""
    sweeps = group.sweeps
    position = next((k for k, s in enumerate(sweeps) if s is sweep), 0)
    if position == 0 or not sweep.queued_sure:
        return None
    prior = sweeps[position - 1]
    if prior.error or not prior.points or not prior.points[-1].last:
        return None
    return prior


def newest_started(context, starts, low):
    """Index in the context's sweeps of the newest sweep that surely started
    before cycle low. A sweep has started once one of its points is on the
    DAC, and a queued sweep once the last point of the sweep ahead of it is
    on the DAC, because its start is that point's selection (Interface
    Specification, sections 5.3 and 8.3)."""
    newest = None
    for group in context.groups:
        for sweep in group.sweeps:
            shown = any(starts.get(id(p), low + 1) <= low for p in sweep.points)
            prior = queued_behind(sweep, group)
            if prior is not None and starts.get(id(prior.points[-1]), low + 1) <= low:
                shown = True
            if shown:
                newest = next(k for k, s in enumerate(context.sweeps) if s is sweep)
    return newest


# =============================================================================
# STATUS reads
# =============================================================================
def check_queued_status(checker):
    """The queued count of a STATUS read must not exceed the accepted
    submits of the context that follow its newest surely started sweep and
    came before the read. The read is taken after the last logged event
    before it."""
    starts = first_samples(checker)
    if not starts:
        return
    cycles = sorted(cycle for _, cycle in checker.events)
    checked = 0
    for position, command_index in sorted(checker.read_command.items()):
        inst, cycle, addr, data, okay = checker.reads[position]
        ctx, offset = tm.decode_context_address(addr & ~3)
        if ctx is None or offset != tm.CR_STATUS or not okay:
            continue
        before = bisect.bisect_left(cycles, cycle)
        if before == 0:
            continue
        low = cycles[before - 1]
        epoch = checker.epoch_of_command(command_index)
        if inst >= len(epoch.instances):
            continue
        context = epoch.instances[inst].contexts[ctx]
        newest = newest_started(context, starts, low)
        if newest is None:
            continue
        started = context.sweeps[newest]
        if any(started.command < abort < command_index for abort in context.aborts):
            continue
        later = [s for s in context.sweeps[newest + 1:] if s.command < command_index]
        queued = (data >> 1) & 7
        checked += 1
        if queued > len(later):
            line = checker.model.commands[started.command].line
            checker.fail(f"inst {inst} ctx {ctx}: STATUS read at cycle {cycle} shows {queued} queued, but the "
                         f"sweep submitted at line {line} had started before cycle {low}, leaving at most "
                         f"{len(later)} later submits queued")
    if checked:
        checker.notes.append(f"queued starts: {checked} STATUS reads taken after a sweep was seen to start")
