# =============================================================================
# counter_checks.py
# Counter clears and reads taken in known cycles
# =============================================================================

import os
from dataclasses import dataclass

import tnx_model as tm

# -----------------------------------------------------------------------------
# Register port cycles
# -----------------------------------------------------------------------------
# A write is accepted two cycles before its response rises, and a counter
# clear acts one cycle after its acceptance. A read is taken by the register
# block two cycles after its address. A record response taken by the
# master in cycle Y counts in POINTS_DONE in cycle Y + 2. An event in the
# cycle in which the clear acts is counted after the clear.
CLEAR_ACTS   = -1
POINTS_COUNT = 2
READ_TAKEN   = 2

TIMED_KINDS = {"bwr": "BW", "dacwr": "DW", "dacrd": "DR", "wrrd": "PR"}
TIMED_ADDRESS = {"bwr": 2, "dacwr": 1, "dacrd": 1, "wrrd": 3}


@dataclass
class TimedAccess:
    kind: str
    inst: int
    reference: int
    taken: int
    rise: int
    addr: int
    data: int
    okay: bool

    @property
    def write(self):
        return self.kind in ("BW", "DW")

    @property
    def acts(self):
        """Cycle in which a clear acts on its counter."""
        return self.rise + CLEAR_ACTS

    @property
    def offset(self):
        """A write from its response rise, a read from its address take,
        each counted from the reference."""
        return (self.rise if self.write else self.taken) - self.reference


# =============================================================================
# Log
# =============================================================================
def load_timed(checker):
    """Gives every timed command of the case its line of timed.log."""
    checker.timed = {}
    commands = [c for c in checker.model.commands if c.op in TIMED_KINDS]
    path = os.path.join(checker.out_dir, "timed.log")
    lines = []
    if os.path.exists(path):
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                words = raw.split()
                if not words:
                    continue
                if len(words) != 8 or words[0] not in TIMED_KINDS.values():
                    checker.fail(f"timed.log line {number} unparsed")
                    return
                lines.append(TimedAccess(words[0], int(words[1]), int(words[2]), int(words[3]),
                                         int(words[4]), int(words[5], 16), int(words[6], 16),
                                         words[7] == "0"))
    elif commands:
        checker.fail("the case has timed accesses but timed.log is missing")
        return
    if len(lines) != len(commands):
        checker.fail(f"timed.log holds {len(lines)} accesses for {len(commands)} timed commands")
        return
    for command, access in zip(commands, lines):
        addr = tm.parse_number(command.args[TIMED_ADDRESS[command.op]]) & ~3
        if access.kind != TIMED_KINDS[command.op] or access.inst != command.inst or access.addr != addr:
            checker.fail(f"timed.log access {access.kind} at {access.addr:04x} does not match line {command.line}")
            return
        checker.timed[command.index] = access


# =============================================================================
# POINTS_DONE
# =============================================================================
def points_window(checker, records, clear_index, floor_low, floor_high, sure_to, maybe_to):
    """Records that surely and possibly count in a POINTS_DONE read. A timed
    clear keeps exactly the responses that count in or after the cycle in
    which it acts."""
    sure_from, maybe_from = floor_high + 1, floor_low
    clear = checker.timed.get(clear_index) if clear_index is not None else None
    if clear is not None and clear.write:
        sure_from = maybe_from = clear.acts - POINTS_COUNT
    sure = [r for r in records if sure_from <= r.cycle <= sure_to]
    maybe = [r for r in records if maybe_from <= r.cycle <= maybe_to]
    return sure, maybe


# =============================================================================
# WORST_MARGIN against the margin of a point
# =============================================================================
def first_record_after(records, cycle):
    return next((r for r in records if r.cycle > cycle), None)


def record_margin(record):
    margins = [m for (_, _, m, f) in record.channels if not f & tm.CHF_NOLIMIT]
    return min(margins) if margins else None


def switch_offset(checker, number, what, trials):
    """The smallest offset at which a trial sees its change, where every
    trial below it must not and a trial one below it must exist."""
    seen = sorted(o for o, s in trials if s)
    unseen = sorted(o for o, s in trials if not s)
    if not seen or not unseen:
        checker.fail(f"line {number}: the {what} never see the change, or always see it")
        return None
    if unseen[-1] >= seen[0]:
        checker.fail(f"line {number}: a {what[:-1]} at offset {unseen[-1]} misses the change that one at "
                     f"offset {seen[0]} sees")
        return None
    if unseen[-1] != seen[0] - 1:
        checker.fail(f"line {number}: the {what} leave offsets {unseen[-1]} to {seen[0]} untried")
        return None
    return seen[0]


def worst_meet_directive(checker, number, args):
    """WORST_MARGIN of a context is read a known number of cycles after the
    first DAC word of its point, which places the margin update in the
    register port's reads, and read a known number of cycles after the
    response of a clear rose, which places the clear there. Clears timed
    from the DAC word must then keep the margin exactly when they act in or
    before the cycle of the update, and one of them must meet it."""
    inst, ctx = int(args[0], 0), int(args[1], 0)
    address = tm.context_register(ctx, tm.CR_WORST_MARGIN)
    records = sorted((r for _, r in checker.records if r.inst == inst and r.beats == 4 and r.ctx == ctx
                      and r.point is not None), key=lambda r: r.cycle)
    plain_reads = sorted((checker.read_command[p], data) for p, (i, _, a, data, _) in enumerate(checker.reads)
                         if i == inst and a == address and checker.read_command[p] not in checker.timed)
    probes, pairs, clears = [], [], []
    for index, access in sorted(checker.timed.items()):
        command = checker.model.commands[index]
        if access.inst != inst or access.addr != address:
            continue
        if access.kind == "PR":
            record = next((r for r in reversed(records) if r.cycle < access.reference), None)
        elif access.kind in ("DR", "DW"):
            record = first_record_after(records, access.reference)
        else:
            continue
        margin = record_margin(record) if record is not None else None
        if margin is None:
            checker.fail(f"line {command.line}: no limited record of ctx {ctx} for the timed access")
            continue
        if access.kind == "DW":
            later = [data for i, data in plain_reads if i > index]
            if not later:
                checker.fail(f"line {command.line}: no read of WORST_MARGIN after the clear")
                continue
            value = tm.signed(later[0], 32)
        else:
            value = tm.signed(access.data, 32)
        if value not in (margin, tm.MARGIN_MAX):
            checker.fail(f"line {command.line}: WORST_MARGIN {value}, neither the point's margin {margin} "
                         f"nor 0x{tm.MARGIN_MAX:x}")
            continue
        if access.kind == "DR":
            probes.append((access.offset, value == margin))
        elif access.kind == "PR":
            pairs.append((access.offset, value == tm.MARGIN_MAX))
        else:
            clears.append((access.offset, value == margin, command.line))

    if not probes or not pairs or not clears:
        checker.fail(f"line {number}: worstmeet needs reads after the DAC word, reads after a clear and "
                     f"clears after the DAC word, all of WORST_MARGIN of ctx {ctx}")
        return
    update_read = switch_offset(checker, number, "reads after the DAC word", probes)
    clear_read = switch_offset(checker, number, "reads after a clear", pairs)
    if update_read is None or clear_read is None:
        return

    # Whatever the read latency, a clear whose response rises clear_read
    # cycles before the first read that sees it acts in the cycle of an
    # update that the same read sees first
    meet = update_read - clear_read
    for offset, kept, line in clears:
        if kept != (offset <= meet):
            outcome = "kept" if kept else "cleared"
            checker.fail(f"line {line}: clear with its response up at DAC start + {offset}, the margin "
                         f"update met by a clear at + {meet}: the margin was {outcome}")
    if not any(offset == meet for offset, _, _ in clears):
        checker.fail(f"line {number}: no clear meets the margin update (DAC start + {meet})")
    checker.notes.append(f"worstmeet: margin first seen by a read taken at DAC start + {update_read}, a clear "
                         f"by a read taken {clear_read:+d} cycles from its response rise, so a clear whose "
                         f"response rises at + {meet} meets the update; {len(clears)} clears with responses "
                         f"from + {min(o for o, _, _ in clears)} to + {max(o for o, _, _ in clears)} checked")


# =============================================================================
# OVERFLOWS and DEFERRALS against the count of a head point
# =============================================================================
def count_meet(checker, number, tag, inst, ctx, offset, others):
    """Each trial submits one point to the context, then reads or clears a
    counter a known number of cycles after the submit. Reads of the
    context's own counter from the submit place the count, and reads from a
    clear of the counted point place the clear, so a clear of the own
    counter must keep the count exactly when it is first seen by the same
    read as the count or by an earlier one. A clear with a read taken in its
    own acting cycle must keep the count exactly when that read does not see
    it yet. A clear of any other counter must leave the count alone."""
    name = {tm.CR_OVERFLOWS: "OVERFLOWS", tm.CR_DEFERRALS: "DEFERRALS"}[offset]
    own = tm.context_register(ctx, offset)
    submit_address = tm.context_register(ctx, tm.CR_DESC7)
    counters = (own, *others)
    plain = sorted((checker.read_command[p], a, data) for p, (i, _, a, data, _) in enumerate(checker.reads)
                   if i == inst and a in counters and checker.read_command[p] not in checker.timed)

    trials, submit = [], None
    for index, access in sorted(checker.timed.items()):
        if access.inst != inst:
            continue
        if access.kind == "DW" and access.addr == submit_address:
            submit = (index, access)
        elif submit is not None and access.addr in counters:
            trials.append((index, submit[0], submit[1], access))
            submit = None

    def line_of(index):
        return checker.model.commands[index].line

    def final_reads(index):
        return {a: data for i, a, data in reversed(plain) if i > index}

    # Paired clears and reads of the own counter
    seen_pairs, beside = [], []
    for index, submit_index, submit, access in trials:
        if access.kind != "PR":
            continue
        written = tm.parse_number(checker.model.commands[index].args[1]) & ~3
        if written != own or access.addr != own:
            checker.fail(f"line {line_of(index)}: {tag} pairs clear and read only {name} of ctx {ctx}")
            continue
        before = [data for i, a, data in plain if submit_index < i < index and a == own]
        if before:
            if before[-1] == 0:
                checker.fail(f"line {line_of(index)}: the point was not counted before the clear")
                continue
            seen_pairs.append((access.taken - access.reference, access.data == 0))
        else:
            beside.append((index, submit, access))

    probes = [(a.taken - s.taken, a.data != 0) for _, _, s, a in trials if a.kind == "DR" and a.addr == own]
    if not probes or not seen_pairs:
        checker.fail(f"line {number}: {tag} needs reads timed from a submit and reads timed from a clear "
                     f"of a counted point")
        return
    first_seen = switch_offset(checker, number, "reads after the submit", probes)
    clear_seen = switch_offset(checker, number, "reads after a clear", seen_pairs)
    if first_seen is None or clear_seen is None:
        return
    if clear_seen != CLEAR_ACTS + 1 - READ_TAKEN:
        checker.fail(f"line {number}: a clear is first seen by a read taken {clear_seen:+d} cycles from its "
                     f"response rise, the register timing gives {CLEAR_ACTS + 1 - READ_TAKEN:+d}")

    # Offsets count the read that first sees the clear against the read
    # that first sees the count, so they hold whatever the read latency
    spans = {address: set() for address in counters}
    for index, _, submit, access in trials:
        if access.kind != "DW":
            continue
        later = final_reads(index)
        if any(address not in later for address in counters):
            checker.fail(f"line {line_of(index)}: no read of every {tag} counter after the clear")
            continue
        clear_at = (access.rise + clear_seen) - (submit.taken + first_seen)
        spans[access.addr].add(clear_at)
        if access.addr == own:
            expected_own = 1 if clear_at <= 0 else 0
        else:
            expected_own = 1
            if later[access.addr] != 0:
                checker.fail(f"line {line_of(index)}: 0x{access.addr:04x} reads {later[access.addr]} after "
                             f"its clear")
        if later[own] != expected_own:
            checker.fail(f"line {line_of(index)}: clear of 0x{access.addr:04x} acting in cycle {access.acts}, "
                         f"count of ctx {ctx} first seen by a read taken in cycle {submit.taken + first_seen} "
                         f"(clear at {clear_at:+d}): ctx {ctx} {name} {later[own]}, expected {expected_own}")
    for address, offsets in spans.items():
        missing = [o for o in range(-3, 4) if o not in offsets]
        if missing:
            checker.fail(f"line {number}: no clear of 0x{address:04x} at {missing} from the count")

    # A read one before the first that sees the clear returns the counter of
    # the cycle in which the clear acts, which holds the count only when the
    # count came earlier. A paired access is logged as its read, with the
    # rise of the clear's response as its reference.
    beside_span = set()
    for index, submit, access in beside:
        clear_rise = access.reference
        lead = access.taken - clear_rise
        if lead != clear_seen - 1:
            checker.fail(f"line {line_of(index)}: read taken {lead:+d} cycles from the clear's response rise, "
                         f"not in the cycle in which the clear acts ({clear_seen - 1:+d})")
            continue
        later = final_reads(index)
        if own not in later:
            checker.fail(f"line {line_of(index)}: no read of {name} of ctx {ctx} after the clear")
            continue
        counted_before = access.data != 0
        acts = clear_rise + CLEAR_ACTS
        clear_at = (clear_rise + clear_seen) - (submit.taken + first_seen)
        beside_span.add(clear_at)
        expected_own = 0 if counted_before else 1
        if later[own] != expected_own:
            state = "held the count" if counted_before else "did not hold the count yet"
            checker.fail(f"line {line_of(index)}: clear of 0x{own:04x} acting in cycle {acts} (clear at "
                         f"{clear_at:+d}), whose read in that cycle {state}: ctx {ctx} {name} {later[own]}, "
                         f"expected {expected_own}")
    missing = [o for o in range(-3, 4) if o not in beside_span]
    if missing:
        checker.fail(f"line {number}: no clear with a read in its acting cycle at {missing} from the count")

    def span(offsets):
        return f"{min(offsets)} to {max(offsets)}" if offsets else "none"

    cleared = ", ".join(f"{span(spans[address])} of 0x{address:04x}" for address in counters)
    checker.notes.append(f"{tag}: count of ctx {ctx} first seen by a read taken {first_seen} cycles after "
                         f"the submit and a clear by a read taken {clear_seen:+d} cycles from its response "
                         f"rise; clears from {cleared}, and {span(beside_span)} with a read in the acting "
                         f"cycle checked")


def over_meet_directive(checker, number, args):
    """A head point that waits on a full ring, with a clear of the other
    context's OVERFLOWS beside it."""
    inst, ctx, other = (int(a, 0) for a in args)
    count_meet(checker, number, "overmeet", inst, ctx, tm.CR_OVERFLOWS,
               [tm.context_register(other, tm.CR_OVERFLOWS)])


def defer_meet_directive(checker, number, args):
    """A head point passed over for a conflict, with clears of the DEFERRALS
    of the context played in its place and of its own OVERFLOWS beside it.
    The two counts share one path in the context unit."""
    inst, ctx, other = (int(a, 0) for a in args)
    count_meet(checker, number, "defermeet", inst, ctx, tm.CR_DEFERRALS,
               [tm.context_register(other, tm.CR_DEFERRALS), tm.context_register(ctx, tm.CR_OVERFLOWS)])


DIRECTIVES = {"worstmeet": (worst_meet_directive, 2), "overmeet": (over_meet_directive, 3),
              "defermeet": (defer_meet_directive, 3)}
