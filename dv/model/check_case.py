#!/usr/bin/env python3
# =============================================================================
# check_case.py
# Compares a simulation's records with the reference model
# =============================================================================

import math
import os
import sys
from dataclasses import dataclass, field
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cal_checks  # noqa: E402
import counter_checks  # noqa: E402
import fair_checks  # noqa: E402
import irq_checks  # noqa: E402
import quad_checks  # noqa: E402
import queue_checks  # noqa: E402
import timeline_checks  # noqa: E402
import tnx_model as tm  # noqa: E402

DAC_TOLERANCE     = 2.0
LOCATE_TOLERANCE  = 3.0
PREFIX_LEVEL      = 4 * LOCATE_TOLERANCE
DEMOD_MAG_DB      = 0.02
DEMOD_PHASE_DEG   = 0.1
ABORT_GUARD       = 16
READ_SLACK        = 32
SEARCH_CHUNK      = 1024
MIN_START_GAP     = 64
START_BOUND       = 1147
HALT_TAIL         = 12
PIPELINE_CREDITS  = 8
HEADER_RESERVED   = 0x8CF8
CLEAR_GUARD       = 8
MAX_LISTED        = 40
LIST_READ_ID      = 1
STATUS_HALTED     = 0x10


# =============================================================================
# Log parsing
# =============================================================================
@dataclass
class Record:
    inst: int
    cycle: int
    addr: int
    beats: int
    okay: bool
    data: list
    line: int
    value: int = 0
    seq: int = 0
    fcw: int = 0
    index: int = 0
    ctx: int = 0
    kind: int = 0
    standard: int = 0
    flags: int = 0
    channels: list = field(default_factory=list)
    tail: int = 0
    point: object = None
    t0: object = None

    @property
    def aborted(self):
        return bool(self.flags & tm.PF_ABORTED)

    def decode(self):
        value = 0
        for b, beat in enumerate(self.data):
            value |= int(beat, 16) << (128 * b)
        self.value = value
        self.seq = value & 0xFFFFFFFF
        self.fcw = (value >> 32) & (tm.FCW_MOD - 1)
        self.index = (value >> 80) & 0xFFFF
        self.ctx = (value >> 96) & 7
        self.kind = (value >> 104) & 3
        self.standard = (value >> 108) & 7
        self.flags = (value >> 112) & 0xFFFF
        self.channels = []
        for ch in range(tm.CHANNELS):
            entry = (value >> (128 + 64 * ch)) & ((1 << 64) - 1)
            self.channels.append((tm.signed(entry, 20), (entry >> 20) & 0xFFFF,
                                  tm.signed(entry >> 36, 20), (entry >> 56) & 0xFF))
        self.tail = value >> 448


class CheckFailure(Exception):
    pass


def parse_response(token):
    token = token.lower()
    if token in ("okay", "ok", "0", "00"):
        return True
    if token in ("slverr", "decerr", "exokay", "2", "3", "1", "10", "11", "01"):
        return False
    raise CheckFailure(f"unparsed response '{token}'")


def parse_records(path):
    records, resets = [], []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if words[0] == "X":
                resets.append((int(words[1], 0), number))
                continue
            if words[0] != "W" or len(words) < 7:
                raise CheckFailure(f"records.log line {number} unparsed")
            beats = int(words[4], 0)
            data = words[6:]
            if len(data) != beats or any(len(d) != 32 for d in data):
                raise CheckFailure(f"records.log line {number}: beat count or width wrong")
            record = Record(int(words[1], 0), int(words[2], 0), int(words[3], 16), beats,
                            parse_response(words[5]), data, number)
            if beats == 4:
                record.decode()
            records.append((len(resets), record))
    return records, resets


def parse_errors(path):
    """Read beats that the memory model answered with an error response."""
    beats = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if words[0] != "R" or len(words) != 6 or parse_response(words[5]):
                raise CheckFailure(f"errors.log line {number} unparsed")
            beats.append((int(words[1], 0), int(words[2], 0), int(words[3], 0), int(words[4], 16)))
    return beats


def parse_regs(path):
    reads = []
    if not os.path.exists(path):
        return reads
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if words[0] != "R" or len(words) < 6:
                raise CheckFailure(f"regs.log line {number} unparsed")
            reads.append((int(words[1], 0), int(words[2], 0), int(words[3], 16),
                          int(words[4], 16), parse_response(words[5])))
    return reads


def parse_point_waits(path):
    """Point starts found by waitdac, as (inst, first sample cycle, return cycle, F, P)."""
    waits = []
    if not os.path.exists(path):
        raise CheckFailure(f"missing {path}, needed for waitdac")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if words[0] != "P" or len(words) != 6:
                raise CheckFailure(f"points.log line {number} unparsed")
            waits.append((int(words[1]), int(words[2]), int(words[3]), int(words[4], 16), int(words[5], 16)))
    return waits


class DenseTrace:
    """Samples of a trace on an absolute cycle grid with a presence mask."""

    def __init__(self, first, last, width):
        self.first = first
        self.cycles = last - first + 1
        self.present = np.zeros(self.cycles, dtype=bool)
        self.width = width

    def covers(self, first_cycle, last_cycle):
        if first_cycle < self.first or last_cycle >= self.first + self.cycles:
            return False
        return bool(np.all(self.present[first_cycle - self.first:last_cycle - self.first + 1]))


def parse_dac(path):
    rows = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if len(words) != 6:
                raise CheckFailure(f"dac.log line {number} unparsed")
            values = [int(w, 0) for w in words]
            rows.setdefault(values[1], []).append((values[0], values[2:]))
    traces = {}
    for inst, lines in rows.items():
        cycles = np.array([c for c, _ in lines])
        trace = DenseTrace(int(cycles.min()), int(cycles.max()), 4)
        trace.samples = np.zeros(4 * trace.cycles)
        for cycle, samples in lines:
            offset = cycle - trace.first
            trace.present[offset] = True
            trace.samples[4 * offset:4 * offset + 4] = samples
        traces[inst] = trace
    return traces


def parse_adc(path):
    lines = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if len(words) != 34:
                raise CheckFailure(f"adc.log line {number} unparsed")
            lines.append((int(words[0], 0), [int(w, 0) for w in words[1:33]], int(words[33], 16)))
    if not lines:
        raise CheckFailure("adc.log is empty")
    cycles = [c for c, _, _ in lines]
    trace = DenseTrace(min(cycles), max(cycles), 32)
    trace.samples = np.zeros((8, 4 * trace.cycles))
    trace.ovr = np.zeros((8, trace.cycles), dtype=bool)
    for cycle, samples, ovr in lines:
        offset = cycle - trace.first
        trace.present[offset] = True
        block = np.array(samples, dtype=float).reshape(8, 4)
        trace.samples[:, 4 * offset:4 * offset + 4] = block
        for s in range(8):
            trace.ovr[s, offset] = bool((ovr >> s) & 1)
    return trace


# =============================================================================
# Checker
# =============================================================================
class Checker:
    def __init__(self, case_path, out_dir):
        self.case_path = case_path
        self.out_dir = out_dir
        self.failures = []
        self.notes = []
        self.margin_cache = {}
        self.halt_gaps = []
        self.room_checked = 0
        self.figures = {"mag_err_db": 0.0, "phase_err_deg": 0.0, "mag_ratio": 0.0,
                        "phase_ratio": 0.0, "demod_mag_db": 0.0, "demod_phase_deg": 0.0,
                        "dac_err_lsb": 0.0, "records": 0, "values_checked": 0,
                        "demod_checked": 0, "aborted": 0}

    def fail(self, text):
        self.failures.append(text)

    # -------------------------------------------------------------------------
    # Top level
    # -------------------------------------------------------------------------
    def run(self):
        self.reads = parse_regs(os.path.join(self.out_dir, "regs.log"))
        self.model = tm.CaseModel(self.case_path, self.reads)
        for text in self.model.errors:
            self.fail(f"case: {text}")
        records_path = os.path.join(self.out_dir, "records.log")
        if not os.path.exists(records_path):
            raise CheckFailure(f"missing {records_path}")
        self.records, self.resets = parse_records(records_path)
        dac_path = os.path.join(self.out_dir, "dac.log")
        adc_path = os.path.join(self.out_dir, "adc.log")
        self.dac = parse_dac(dac_path) if os.path.exists(dac_path) else {}
        self.adc = parse_adc(adc_path) if os.path.exists(adc_path) else None
        if self.model.traces["dac"] and not self.dac:
            self.fail("case enables the dac trace but dac.log is missing or empty")
        if self.model.traces["adc"] and self.adc is None:
            self.fail("case enables the adc trace but adc.log is missing")

        self.map_timeline()
        counter_checks.load_timed(self)
        self.resolve_counted_errors()
        self.forced_streams = {tm.parse_number(c.args[0]) for c in self.model.ovr_commands}
        for record_epoch, record in self.records:
            if record.beats != 4:
                self.fail(f"records.log line {record.line}: burst of {record.beats} beats")
        self.figures["records"] = len(self.records)

        for epoch in self.model.epochs:
            epoch_records = [r for e, r in self.records if self.record_epoch(e) == epoch.index]
            for state in epoch.instances:
                inst_records = [r for r in epoch_records if r.inst == state.inst and r.beats == 4]
                for ctx in range(tm.CONTEXTS):
                    self.check_context(epoch, state, ctx, [r for r in inst_records if r.ctx == ctx])
                self.resolve_settings(epoch, state, inst_records)
                self.check_traces(epoch, state, inst_records)
                timeline_checks.check_point_gaps(self, epoch, state, inst_records)
                self.check_halt_gaps(epoch, state, inst_records)
                predictor = tm.PointPredictor(self.model.plant, state.inst)
                for record in inst_records:
                    if record.point is not None:
                        label = f"epoch {epoch.index} inst {state.inst} ctx {record.ctx}"
                        self.check_record(label, state, predictor, record)
                self.bind_sweeps(epoch, state, inst_records)
                for record in inst_records:
                    if getattr(record, "accumulators", None) is not None:
                        self.check_demodulation(state, record)
        for e, r in self.records:
            if r.inst >= self.model.instances:
                self.fail(f"records.log line {r.line}: instance {r.inst} not present")
        if self.model.instances > 1 and self.dac:
            for epoch in self.model.epochs:
                quad_checks.check_tone_overlap(self, epoch)
        if self.room_checked:
            self.notes.append(f"ring room: {self.room_checked} records checked against the tails written")
        self.check_counters()
        self.check_halt_status()
        self.check_interrupts()
        irq_checks.check_irq_falls(self)
        timeline_checks.report(self)
        self.check_start_bound()
        queue_checks.check_queued_status(self)
        for number, words in self.model.directives:
            self.directive(number, words)

    # -------------------------------------------------------------------------
    # Command timeline from reads and resets
    # -------------------------------------------------------------------------
    def map_timeline(self):
        commands = self.model.commands
        reset_commands = [c for c in commands if c.op in ("reset", "resetwr", "resetrd")]
        if len(self.resets) == len(reset_commands) + 1:
            self.power_on_reset = True
        elif len(self.resets) == len(reset_commands):
            self.power_on_reset = False
        else:
            raise CheckFailure(f"{len(self.resets)} reset lines for {len(reset_commands)} reset commands")
        events = []
        reset_lines = self.resets[1:] if self.power_on_reset else self.resets
        self.reset_cycles = {}
        for command, (cycle, _) in zip(reset_commands, reset_lines):
            events.append((command.index, cycle))
            self.reset_cycles[command.index] = cycle

        # A waitdac returns in the cycle that points.log gives, and the reads
        # after it are taken later
        waits = [c for c in commands if c.op == "waitdac"]
        self.point_waits = parse_point_waits(os.path.join(self.out_dir, "points.log")) if waits else []
        if len(self.point_waits) != len(waits):
            raise CheckFailure(f"points.log holds {len(self.point_waits)} lines for {len(waits)} waitdac commands")
        for command, (inst, t0, cycle, fcw, phase) in zip(waits, self.point_waits):
            if inst != tm.parse_number(command.args[0]) or fcw != tm.parse_number(command.args[1]) & (tm.FCW_MOD - 1):
                raise CheckFailure(f"points.log line for line {command.line} names another point")
            events.append((command.index, cycle))

        position = 0
        self.read_command = {}
        for command in commands:
            if command.op == "topup":
                mask = tm.parse_number(command.args[0])
                for ctx in [c for c in range(tm.CONTEXTS) if mask >> c & 1]:
                    if position >= len(self.reads):
                        raise CheckFailure(f"regs.log ends before the reads of line {command.line}")
                    inst, cycle, raddr, data, okay = self.reads[position]
                    if raddr != tm.context_register(ctx, tm.CR_STATUS) or inst != command.inst:
                        raise CheckFailure(f"regs.log read {position + 1} does not match line {command.line}")
                    self.read_command[position] = command.index
                    events.append((command.index, cycle))
                    position += 1
                continue
            if command.op in ("rd", "rdlog", "resetrd", "poll", "rdwr", "dacrd", "wrrd"):
                addr_arg = command.args[{"resetrd": 1, "rdwr": 2, "dacrd": 1, "wrrd": 3}.get(command.op, 0)]
                addr = tm.parse_number(addr_arg)
                while True:
                    if position >= len(self.reads):
                        raise CheckFailure(f"regs.log ends before the read of line {command.line}")
                    inst, cycle, raddr, data, okay = self.reads[position]
                    if raddr != addr or inst != command.inst:
                        raise CheckFailure(f"regs.log read {position + 1} does not match line {command.line}")
                    self.read_command[position] = command.index
                    events.append((command.index, cycle))
                    position += 1
                    if command.op != "poll":
                        break
                    expected, mask = tm.parse_number(command.args[1]), tm.parse_number(command.args[2])
                    if data & mask == expected & mask:
                        break

                    # A poll that timed out ends where the reads of its address end
                    if position >= len(self.reads) or self.reads[position][2] != addr:
                        self.fail(f"poll of line {command.line} ended without its value")
                        break
        if position != len(self.reads):
            raise CheckFailure("regs.log holds reads the case did not issue")
        events.sort()
        self.events = events

    def resolve_counted_errors(self):
        """A counted error fails whichever burst or list read comes Nth, so
        the logs tell where it landed. A context keeps the cut of a counted
        record write error only if one of its records failed. A list sweep
        under a counted read error ends at the first entry of the first line
        of its list that a logged error beat holds. Without one it must
        complete, unless an error window overlaps its list."""
        failed = {(self.record_epoch(e), r.inst, r.ctx) for e, r in self.records if not r.okay and r.beats == 4}
        for epoch in self.model.epochs:
            for state in epoch.instances:
                for context in state.contexts:
                    if (epoch.index, state.inst, context.ctx) in failed:
                        continue
                    for group in context.groups:
                        while tm.COUNTED_WRITE_CUT in group.cut_reasons:
                            group.cut_reasons.remove(tm.COUNTED_WRITE_CUT)

        counted = [(epoch, state, sweep) for epoch in self.model.epochs for state in epoch.instances
                   for context in state.contexts for sweep in context.sweeps if sweep.counted_read_error]
        if not counted:
            return
        path = os.path.join(self.out_dir, "errors.log")
        if not os.path.exists(path):
            raise CheckFailure(f"missing {path}, needed for a counted list read error")
        hits = {}
        for inst, cycle, ident, address in parse_errors(path):
            if ident != LIST_READ_ID:
                continue
            epoch_index = self.record_epoch(sum(1 for reset_cycle, _ in self.resets if reset_cycle <= cycle))
            owners = [sweep for epoch, state, sweep in counted
                      if epoch.index == epoch_index and state.inst == inst
                      and self.bracket(sweep.command)[0] <= cycle
                      and any((sweep.descriptor.list_address + 8 * i) & ~15 == address
                              for i in range(sweep.descriptor.points))]
            if owners:
                hits.setdefault(id(owners[-1]), set()).add(address)
        for epoch, state, sweep in counted:
            lines = hits.get(id(sweep), set())
            address = sweep.descriptor.list_address
            stop = next((i for i in range(len(sweep.points)) if (address + 8 * i) & ~15 in lines), None)
            span = (address & ~15, (address + 8 * sweep.descriptor.points + 15) & ~15)
            sweep.cut_possible = any(tm.ranges_overlap(*span, low, high) for low, high in self.model.read_errors)
            if stop is not None:
                sweep.error = tm.ERR_LIST_READ
                del sweep.points[stop:]
                for point in sweep.points[-1:]:
                    point.last_uncertain = True
                self.notes.append(f"counted read error: list sweep of line {self.model.commands[sweep.command].line} "
                                  f"ends before entry {stop}")
            else:
                self.notes.append(f"counted read error: list sweep of line {self.model.commands[sweep.command].line} "
                                  f"met no error and must complete")
            for group in state.contexts[sweep.ctx].groups:
                if any(s is sweep for s in group.sweeps) and not any(s.cut_possible for s in group.sweeps):
                    while "list read error" in group.cut_reasons:
                        group.cut_reasons.remove("list read error")

    def bracket(self, command_index):
        """Cycles of the last logged event before and the first after a command."""
        before = [c for i, c in self.events if i < command_index]
        after = [c for i, c in self.events if i > command_index]
        low = max(before) if before else (self.resets[0][0] if self.resets else 0)
        high = min(after) if after else None
        return low, high

    def record_epoch(self, reset_count):
        return reset_count - 1 if self.power_on_reset and reset_count > 0 else reset_count

    # -------------------------------------------------------------------------
    # Matching of a context's records with its groups
    # -------------------------------------------------------------------------
    def check_context(self, epoch, state, ctx, observed):
        context = state.contexts[ctx]
        groups = context.groups
        expected_points = [[p for p in g.points] for g in groups]

        def matches(record, point):
            return (record.fcw == point.fcw and record.index == point.index
                    and record.kind == point.kind and record.standard == point.standard)

        sys.setrecursionlimit(10000)
        memo = {}

        def solve(g, pos):
            if g == len(groups):
                return [] if pos == len(observed) else None
            key = (g, pos)
            if key in memo:
                return memo[key]
            group, points = groups[g], expected_points[g]
            # Records the writer took before an error response follow the
            # failed one in the same group, so the scan goes on past it
            longest = 0
            ends_early = False
            while longest < len(points) and pos + longest < len(observed):
                record = observed[pos + longest]
                if not matches(record, points[longest]):
                    break
                longest += 1
                if not record.okay:
                    ends_early = True
                if record.aborted:
                    ends_early = True
                    break
            result = None
            if group.cut_allowed:
                for k in range(longest, -1, -1):
                    if ends_early and k == longest:
                        last = observed[pos + k - 1]
                        if last.aborted and group.abort_command is None:
                            continue
                    tail = solve(g + 1, pos + k)
                    if tail is not None:
                        result = [(g, k)] + tail
                        break
            elif longest == len(points) and not ends_early:
                tail = solve(g + 1, pos + longest)
                if tail is not None:
                    result = [(g, longest)] + tail
            memo[key] = result
            return result

        parse = solve(0, 0)
        label = f"epoch {epoch.index} inst {state.inst} ctx {ctx}"
        if parse is None:
            self.explain_mismatch(label, groups, expected_points, observed)
            return
        pos = 0
        for g, k in parse:
            for j in range(k):
                observed[pos + j].point = expected_points[g][j]
                observed[pos + j].group = groups[g]
            pos += k

        self.check_sequence(label, observed)
        self.check_rings(label, context, observed)
        self.check_ring_room(label, context, observed)
        self.check_halt_tails(label, context, observed)

    def explain_mismatch(self, label, groups, expected_points, observed):
        flat = [p for points in expected_points for p in points]
        for i, record in enumerate(observed):
            if i >= len(flat):
                self.fail(f"{label}: unexpected record line {record.line} (F 0x{record.fcw:012x} index {record.index})")
                return
            p = flat[i]
            if (record.fcw, record.index, record.kind, record.standard) != (p.fcw, p.index, p.kind, p.standard):
                self.fail(f"{label}: record line {record.line} has F 0x{record.fcw:012x} index {record.index} "
                          f"kind {record.kind} std {record.standard}, expected F 0x{p.fcw:012x} index {p.index} "
                          f"kind {p.kind} std {p.standard} (or a legal cut)")
                return
        complete = [g for g in groups if not g.cut_allowed]
        self.fail(f"{label}: {len(observed)} records, {len(flat)} expected; "
                  f"{len(complete)} of {len(groups)} groups must complete")

    def check_sequence(self, label, observed):
        """Numbers follow one another, also in the records after a failed
        one on its ring. The numbers that the halt consumed show as one gap
        before the first record on a later ring, whose size check_halt_gaps
        checks once the points are placed in the DAC trace."""
        expected = 0
        halted_ring = None
        previous = None
        for record in observed:
            ring = record.point.sweep.ring
            gap_allowed = halted_ring is not None and ring is not halted_ring
            if record.seq != expected and not (gap_allowed and record.seq > expected):
                self.fail(f"{label}: record line {record.line} sequence {record.seq}, expected {expected}")
                return
            if gap_allowed:
                self.halt_gaps.append((label, previous, record, halted_ring))
            expected = record.seq + 1
            if gap_allowed:
                halted_ring = None
            if not record.okay and halted_ring is None:
                halted_ring = ring
            previous = record

    def check_rings(self, label, context, observed):
        """Every record takes the next slot of its ring, also one that fails
        and the records written after it."""
        written = {}
        for record in observed:
            ring = record.point.sweep.ring
            h = written.get(ring.ident, 0)
            address = ring.base + 64 * (h % ring.size)
            if record.addr != address:
                self.fail(f"{label}: record line {record.line} at 0x{record.addr:x}, expected 0x{address:x}")
                return
            written[ring.ident] = h + 1
            if not ring.tail_written and written[ring.ident] > ring.size - 1:
                self.fail(f"{label}: more than {ring.size - 1} records in a ring whose tail never moved")
                return

    def check_ring_room(self, label, context, observed):
        """No record takes a slot that the tail left unread. Record n of a
        ring needs room for n + 1 records when it is selected, which lies
        between the submit of its sweep and its response. A tail counts if it
        may have been the one in force at some cycle of that span, at the
        largest room that any head it may have seen allows."""
        for ring in context.rings:
            mine = [r for r in observed if r.point.sweep.ring is ring]
            if not mine or not ring.tail_written:
                continue
            moved = self.head_records(observed, ring)

            # Tails in force as (earliest effect, latest effect, room)
            states = [(None, None, ring.size - 1)]
            for command, tail in ring.tails:
                low, high = self.bracket(command)
                first = sum(1 for r in moved if r.cycle < low)
                last = sum(1 for r in moved if high is None or r.cycle <= high)
                fill = max(head + (tail - 1 - head) % ring.size for head in range(first, last + 1))
                states.append((low, high, fill))

            self.room_checked += len(mine)
            for n, record in enumerate(mine):
                since = self.bracket(record.point.sweep.command)[0]
                rooms = []
                for k, (low, _, fill) in enumerate(states):
                    replaced = states[k + 1][1] if k + 1 < len(states) else None
                    begin = since if low is None else max(since, low)
                    end = record.cycle if replaced is None else min(record.cycle, replaced)
                    if begin < end:
                        rooms.append(fill)
                if rooms and n >= max(rooms):
                    self.fail(f"{label}: record line {record.line} is record {n + 1} of its ring, but "
                              f"the tails in force between its submit and its response leave room "
                              f"for {max(rooms)}, so it overwrites a slot not yet read")
                    break

    def check_halt_tails(self, label, context, observed):
        """After a failed record, at most HALT_TAIL records of its ring, none
        answered after the submit of a later sweep of the context. Their
        numbering is checked by check_sequence."""
        for i, failed in enumerate(observed):
            if failed.okay:
                continue
            ring = failed.point.sweep.ring
            if any(not r.okay and r.point.sweep.ring is ring for r in observed[:i]):
                continue
            tail = [r for r in observed[i + 1:] if r.point.sweep.ring is ring]
            where = f"{label}: record line {failed.line} (sequence {failed.seq}) failed"
            self.notes.append(f"halt: {label} sequence {failed.seq} failed, {len(tail)} records "
                              f"written after it on its ring")
            if len(tail) > HALT_TAIL:
                self.fail(f"{where}, and {len(tail)} records followed it on the halted ring, "
                          f"at most {HALT_TAIL} allowed")
            later = [s.command for s in context.sweeps if s.ring is not ring and s.command > ring.command]
            if later:
                submit = min(later)
                high = self.bracket(submit)[1]
                late = [r for r in tail if high is not None and r.cycle > high]
                if late:
                    line = self.model.commands[submit].line
                    self.fail(f"{where}, and record line {late[0].line} was answered in cycle {late[0].cycle}, "
                              f"after the submit of line {line}, which completed by cycle {high}")

    def check_halt_gaps(self, epoch, state, records):
        """Every record dropped after a halt consumes one sequence number, so
        the gap before the first record on a restarted ring equals the points
        of the context that played after the last written record. With the
        DAC trace around the halt those points are placed in it, following
        the last written one in order. Without it the gap is only bounded by
        the eight pipeline credits and the points left on the halted ring."""
        mine = {id(r) for r in records}
        gaps = [g for g in self.halt_gaps if id(g[1]) in mine]
        self.halt_gaps = [g for g in self.halt_gaps if id(g[1]) not in mine]
        trace = self.dac.get(state.inst)
        for label, last, following, ring in gaps:
            gap = following.seq - last.seq - 1
            context = state.contexts[last.ctx]
            failed = next((r for r in records if r.ctx == last.ctx and not r.okay and r.point is not None
                           and r.point.sweep.ring is ring), last)
            runs = self.points_after(context, ring, last.point)
            ceiling = min(PIPELINE_CREDITS, sum(len(points) for points, _ in runs))
            where = (f"{label}: record line {following.line} (sequence {following.seq}) follows record "
                     f"line {last.line} (sequence {last.seq}) of the halted ring")
            played = None
            if (trace is not None and last.t0 is not None and following.t0 is not None
                    and trace.covers(last.t0, following.t0)):
                played, unexplained = self.dropped_played(trace, records, runs, last, following, failed)
            if played is None:
                self.notes.append(f"halt gap: {label} sequence gap {gap} before record line {following.line}, "
                                  f"bounded by 0 to {ceiling} without the DAC trace around the halt")
                if gap > ceiling:
                    self.fail(f"{where}: {gap} numbers skipped, at most {ceiling} points can have played "
                              f"after the last written record")
                continue
            allowed = {played, played + 1} if unexplained else {played}
            self.notes.append(f"halt gap: {label} sequence gap {gap} before record line {following.line}, "
                              f"{played} points played after the last written record"
                              + (" and one more may be hidden in a short cut" if unexplained else ""))
            if gap not in allowed:
                self.fail(f"{where}: {gap} numbers skipped, but {played} points of the context played after "
                          f"the last written record, each of which consumes one")

    @staticmethod
    def points_after(context, ring, point):
        """Points of a ring that may play after a point, as runs of
        (points, aborted): the rest of its group, then each later group."""
        runs = []
        seen = False
        for group in context.groups:
            points = [p for s in group.sweeps if s.ring is ring for p in s.points]
            if seen:
                runs.append((points, group.abort_command is not None))
            else:
                position = next((i for i, p in enumerate(points) if p is point), None)
                if position is not None:
                    seen = True
                    runs.append((points[position + 1:], group.abort_command is not None))
        return runs

    def dropped_played(self, trace, records, runs, last, following, failed):
        """Points placed in the DAC trace after the last written record and
        before the first record on the new ring, in order. A run ends at its
        first point not found, and the next run counts only after an abort.
        Returns the count and whether a nonzero DAC word that no placed point
        explains remains, as a point cut at its first samples leaves."""
        known = {r.t0 for r in records if r.t0 is not None}
        covered = [(r.t0, r.t0 + (r.point.settle + r.point.dwell + r.point.ramp + 3) // 4)
                   for r in records if r.t0 is not None and r.point is not None]
        stop = following.t0
        previous = last.t0
        count = 0
        for points, aborted in runs:
            for point in points:
                options = self.setting_options(point, failed.cycle) or [point.latest]
                point.use(options[-1])
                probe = SimpleNamespace(point=point, aborted=True, cycle=stop)

                # A near-zero prefix also fits the ramp start of any other
                # point, so a short cut is left to the unexplained words
                start = previous + MIN_START_GAP
                found = None
                while True:
                    found = self.locate(trace, probe, start, last_resort=False)
                    if found is None or found not in known:
                        break
                    start = found + 1
                if found is None:
                    break
                count += 1
                previous = found
                covered.append((found, found + (point.settle + point.dwell + point.ramp + 3) // 4))
            else:
                continue
            if not aborted:
                break
        begin = previous + 1
        active = np.zeros(max(0, stop - begin), dtype=bool)
        for first, end in covered:
            low, high = max(first, begin), min(end, stop)
            if low < high:
                active[low - begin:high - begin] = True
        words = trace.samples[4 * (begin - trace.first):4 * (stop - trace.first)].reshape(-1, 4)
        unexplained = bool(np.any(np.any(words != 0, axis=1) & ~active)) if len(words) else False
        return count, unexplained

    def head_records(self, records, ring):
        """OKAY records of a ring that moved its head, those before its first failure."""
        moved = []
        for record in records:
            if record.point.sweep.ring is not ring:
                continue
            if not record.okay:
                break
            moved.append(record)
        return moved

    # -------------------------------------------------------------------------
    # Global settings a point played with
    # -------------------------------------------------------------------------
    def setting_options(self, point, cycle):
        """Settings versions a point may have played with, given a cycle by
        which it was surely selected and not before which it could have left
        flight: its record's response, or the halt that dropped its record.
        An accepted RAMP, LATENCY or guard write found no point in flight, so
        it precedes the selection exactly when it precedes that cycle. The
        write lies between the logged events around it."""
        settings = point.sweep.settings
        low_version, high_version = point.earliest, point.latest
        for version in range(point.earliest + 1, point.latest + 1):
            low, high = self.bracket(settings[version].command)
            if high is not None and high <= cycle:
                low_version = version
            elif low >= cycle:
                high_version = version - 1
                break
        if high_version < low_version:
            return None
        return list(range(low_version, high_version + 1))

    def resolve_settings(self, epoch, state, records):
        for record in records:
            point = record.point
            if point is None or point.sweep is None:
                continue
            options = self.setting_options(point, record.cycle)
            if options is None:
                line = self.model.commands[point.sweep.settings[point.earliest].command].line
                self.fail(f"epoch {epoch.index} inst {state.inst} record line {record.line} (ctx {point.ctx} "
                          f"index {point.index}) answered in cycle {record.cycle}, before the settings write "
                          f"of line {line}, but its sweep could not play before that write")
                options = [point.earliest]
            point.options = options
            point.use(options[-1])
            if len(options) > 1:
                self.notes.append(f"settings: record line {record.line} answered between the reads around "
                                  f"a settings write, {len(options)} versions tried")

    # -------------------------------------------------------------------------
    # One record against its point
    # -------------------------------------------------------------------------
    def check_record(self, label, state, predictor, record):
        point = record.point
        where = f"{label} record line {record.line} (index {point.index})"
        flags = record.flags
        if record.tail != 0:
            self.fail(f"{where}: bytes 56 to 63 are not zero")
        if flags & ~0x1F:
            self.fail(f"{where}: reserved point flags 0x{flags:04x}")
        if (record.value >> 96) & HEADER_RESERVED:
            self.fail(f"{where}: reserved header bits of bytes 12 and 13 set "
                      f"(0x{(record.value >> 96) & 0xFFFF:04x})")
        if self.model.instances == 1 and flags & tm.PF_DEFERRED:
            self.fail(f"{where}: deferred with no other instance")
        deferred = bool(flags & tm.PF_DEFERRED)
        for ch, (_, _, _, chflags) in enumerate(record.channels):
            if bool(chflags & tm.CHF_DEFERRED) != deferred:
                self.fail(f"{where}: channel {ch} deferred flag differs from the header")
            if bool(chflags & tm.CHF_ABORTED) != record.aborted:
                self.fail(f"{where}: channel {ch} aborted flag differs from the header")
            if chflags & 0x80:
                self.fail(f"{where}: channel {ch} reserved flag set")
        last = bool(flags & tm.PF_LAST)
        if not point.last_uncertain and last != point.last:
            state = "cut " if record.aborted else ""
            self.fail(f"{where}: last flag {int(last)} on a {state}point, expected {int(point.last)}")

        if record.aborted:
            self.figures["aborted"] += 1
            for ch, (mag, phs, margin, chflags) in enumerate(record.channels):
                if mag or phs or margin:
                    self.fail(f"{where}: aborted record with nonzero channel {ch}")
                if not chflags & tm.CHF_NOLIMIT:
                    self.fail(f"{where}: aborted channel {ch} without the no-limit flag")
                if chflags & (tm.CHF_OVR | tm.CHF_ZERO):
                    self.fail(f"{where}: aborted channel {ch} with overrange or zero flag")
            return

        limit = point.sweep.limit
        record.fits = []
        for bank in point.sweep.banks:
            expectations = predictor.predict(point, bank, limit)
            errors, figures = self.compare_channels(where, record, expectations)
            record.fits.append((errors, figures, expectations))

    # -------------------------------------------------------------------------
    # One bank for every record of a sweep
    # -------------------------------------------------------------------------
    def bind_sweeps(self, epoch, state, records):
        sweeps = {}
        for record in records:
            if getattr(record, "fits", None):
                sweeps.setdefault(id(record.point.sweep), (record.point.sweep, []))[1].append(record)
        for sweep, mine in sweeps.values():
            fitting = [sum(1 for r in mine if not r.fits[b][0]) for b in range(len(sweep.banks))]
            choice = max(range(len(sweep.banks)), key=lambda b: (fitting[b], -b))
            if fitting[choice] < len(mine) and len(sweep.banks) > 1:
                line = self.model.commands[sweep.command].line
                counts = ", ".join(str(n) for n in fitting)
                self.fail(f"epoch {epoch.index} inst {state.inst} ctx {sweep.ctx}: the {len(mine)} records "
                          f"of the sweep submitted at line {line} fit no single bank of its start window "
                          f"(its candidate banks in order fit {counts})")
            sweep.bound = sweep.banks[choice]
            for record in mine:
                errors, figures, expectations = record.fits[choice]
                for text in errors:
                    self.fail(text)
                if not errors:
                    for key in ("mag_err_db", "phase_err_deg", "mag_ratio", "phase_ratio"):
                        self.figures[key] = max(self.figures[key], figures[key])
                    self.figures["values_checked"] += figures["checked"]
                record.expectations = expectations

    def compare_channels(self, where, record, expectations):
        errors = []
        figures = {"mag_err_db": 0.0, "phase_err_deg": 0.0, "mag_ratio": 0.0, "phase_ratio": 0.0, "checked": 0}
        any_uncorrected = any(e.uncorrected for e in expectations)
        any_clamped = any(e.clamped for e in expectations)
        if bool(record.flags & tm.PF_UNCORR) != any_uncorrected:
            errors.append(f"{where}: header uncorrected flag {int(not any_uncorrected)}")
        if bool(record.flags & tm.PF_CLAMPED) != any_clamped:
            errors.append(f"{where}: header clamped flag {int(not any_clamped)}")
        for ch, expectation in enumerate(expectations):
            mag, phs, margin, chflags = record.channels[ch]
            name = f"{where} ch {ch}"
            zero = bool(chflags & tm.CHF_ZERO)
            if bool(chflags & tm.CHF_UNCORR) != expectation.uncorrected:
                errors.append(f"{name}: uncorrected flag {int(not expectation.uncorrected)}")
            if bool(chflags & tm.CHF_CLAMPED) != expectation.clamped:
                errors.append(f"{name}: clamped flag {int(not expectation.clamped)}")
            forced = tm.channel_streams(record.inst)[ch] in self.forced_streams
            if expectation.overrange is not None and not forced and not self.overrange_known(record, ch):
                if bool(chflags & tm.CHF_OVR) != expectation.overrange:
                    errors.append(f"{name}: overrange flag {int(not expectation.overrange)} from the plant level")
            if expectation.expect_zero is True:
                if not zero or mag != tm.MAG_MIN or phs != 0:
                    errors.append(f"{name}: expected the zero result, got mag {mag} phase {phs} flags 0x{chflags:02x}")
            elif expectation.expect_zero is False and zero:
                errors.append(f"{name}: zero flag on a nonzero channel")
            if zero and (mag != tm.MAG_MIN or phs != 0):
                errors.append(f"{name}: zero flag with mag {mag} phase {phs}")

            if expectation.corrected and expectation.limit is not None:
                wanted = tm.saturate(expectation.limit - mag, 20)
                if margin != wanted or chflags & tm.CHF_NOLIMIT:
                    errors.append(f"{name}: margin {margin} flags 0x{chflags:02x}, expected {wanted} with a limit")
            elif margin != 0 or not chflags & tm.CHF_NOLIMIT:
                errors.append(f"{name}: margin {margin} flags 0x{chflags:02x}, expected 0 with no-limit")

            if zero or not expectation.check_value or expectation.value == 0:
                continue
            if self.overranged(record, 0) or self.overranged(record, ch):
                continue
            mag_err, phase_err = value_error(mag, phs, expectation.value)
            figures["checked"] += 1
            figures["mag_err_db"] = max(figures["mag_err_db"], abs(mag_err))
            figures["phase_err_deg"] = max(figures["phase_err_deg"], abs(phase_err))
            figures["mag_ratio"] = max(figures["mag_ratio"], abs(mag_err) / expectation.mag_tolerance_db)
            figures["phase_ratio"] = max(figures["phase_ratio"], abs(phase_err) / expectation.phase_tolerance_deg)
            if abs(mag_err) > expectation.mag_tolerance_db or abs(phase_err) > expectation.phase_tolerance_deg:
                expected_db = 20 * math.log10(abs(expectation.value))
                expected_deg = math.degrees(math.atan2(expectation.value.imag, expectation.value.real))
                errors.append(f"{name}: {mag / 1024:.4f} dB {phs * 360 / 65536:.3f} deg, truth "
                              f"{expected_db:.4f} dB {expected_deg:.3f} deg, tolerance "
                              f"{expectation.mag_tolerance_db:.4f} dB {expectation.phase_tolerance_deg:.3f} deg")
        return errors, figures

    def overranged(self, record, ch):
        """A flagged overrange that the trace confirms makes the samples unfit for the truth."""
        return self.overrange_known(record, ch) and bool(record.channels[ch][3] & tm.CHF_OVR)

    def overrange_known(self, record, ch):
        return getattr(record, "ovr_known", {}).get(ch, False)

    # -------------------------------------------------------------------------
    # Converter traces
    # -------------------------------------------------------------------------
    def check_traces(self, epoch, state, records):
        trace = self.dac.get(state.inst)
        played = [r for r in records if r.point is not None]
        if trace is None or not played:
            if self.adc is not None and played and self.model.traces["adc"]:
                self.fail(f"inst {state.inst}: adc trace needs the dac trace to locate the points")
            return
        # A later epoch's points are searched from its reset on, so that an
        # earlier point with the same start is never taken for one of them
        previous = None
        first = max(trace.first, self.reset_cycles.get(epoch.command, trace.first))
        for record in played:
            start = first if previous is None else previous + MIN_START_GAP
            point = record.point
            options = point.options or [point.latest]
            record.t0 = None
            for version in reversed(options):
                point.use(version)
                record.t0 = self.locate(trace, record, start)
                if record.t0 is not None:
                    point.options = [version]
                    break
            if record.t0 is None:
                point.use(options[-1])
                covered = min(trace.first + trace.cycles, record.cycle) - 1
                self.fail(f"inst {state.inst} record line {record.line}: point not found in the dac trace "
                          f"(searched from cycle {start} to {covered})")
                return
            previous = record.t0
        for i, record in enumerate(played):
            if not record.aborted:
                self.check_waveform(trace, record)
        self.check_abort_windows(state, played)
        if self.adc is not None:
            for record in played:
                self.check_capture(state, record)

    def locate(self, trace, record, start, last_resort=True):
        """Cycle of the point's first sample, searched from start up to the
        record's response, which follows the start of its point. A cut point
        may show only a short part of its start, so for it every prefix
        length that is not lost in the tolerance is tried and the earliest
        fit is taken, the longer prefix at equal cycles. An identical point
        played later is then never taken for it. Without last_resort a point
        that shows no prefix above the tolerance is not placed."""
        point = record.point
        total = point.settle + point.dwell + point.ramp
        full = min(total, point.ramp + 48)
        lengths = [full]
        if record.aborted:
            length = full // 2
            while length >= 4:
                lengths.append(length)
                length //= 2
        stop = min(record.cycle, trace.first + trace.cycles)
        best = None
        for length in lengths:
            template = tm.ideal_dac(point, np.arange(length))
            if length != full and np.max(np.abs(template)) < PREFIX_LEVEL:
                continue
            hit = self.first_fit(trace, template, start, stop if best is None else best)
            if hit is not None and (best is None or hit < best):
                best = hit

        # A point cut within its first near-zero ramp samples leaves no prefix
        # above the tolerance, and the shortest prefixes are then the last resort.
        # Such a prefix also fits a silent DAC, so a fit that shows some sample
        # is taken first, and a silent one only where none does.
        if best is None and record.aborted and last_resort:
            for audible in (True, False):
                for length in (16, 8, 4):
                    template = tm.ideal_dac(point, np.arange(min(total, length)))
                    best = self.first_fit(trace, template, start, stop, audible)
                    if best is not None:
                        return best
        return best

    @staticmethod
    def first_fit(trace, template, start, stop, audible=False):
        """First cycle in [start, stop) at which the trace fits the template,
        with a sample that is not zero if audible is set."""
        length = len(template)
        cycle = max(start, trace.first)
        last = min(stop - 1, trace.first + trace.cycles - (length + 3) // 4)
        while cycle <= last:
            end = min(last + 1, cycle + SEARCH_CHUNK)
            begin = 4 * (cycle - trace.first)
            span = trace.samples[begin:4 * (end - trace.first) + length]
            if len(span) < length:
                return None
            windows = np.lib.stride_tricks.sliding_window_view(span, length)[::4][:end - cycle]
            good = np.all(np.abs(windows - template) <= LOCATE_TOLERANCE, axis=1)
            present = trace.present[cycle - trace.first:end - trace.first]
            good &= present[:len(good)]
            if audible:
                good &= np.any(windows != 0, axis=1)
            hits = np.flatnonzero(good)
            if hits.size:
                # A weak or constant tone (F = 0) also matches a few
                # cycles early within the tolerance, so the run of
                # matching cycles is searched for the best fit
                first = int(hits[0])
                run_end = first
                while run_end + 1 < len(good) and good[run_end + 1]:
                    run_end += 1
                errors = np.sum((windows[first:run_end + 1] - template) ** 2, axis=1)
                return cycle + first + int(np.argmin(errors))
            cycle = end
        return None

    def check_waveform(self, trace, record):
        point = record.point
        total = point.settle + point.dwell + point.ramp
        cycles = (total + 3) // 4
        if not trace.covers(record.t0, record.t0 + cycles - 1):
            return
        begin = 4 * (record.t0 - trace.first)
        actual = trace.samples[begin:begin + 4 * cycles]
        ideal = tm.ideal_dac(point, np.arange(4 * cycles))
        error = np.abs(actual - ideal)
        worst = float(np.max(error[:total]))
        self.figures["dac_err_lsb"] = max(self.figures["dac_err_lsb"], worst)
        if worst > DAC_TOLERANCE:
            n = int(np.argmax(error[:total]))
            self.fail(f"record line {record.line}: DAC sample {n} of the point is {actual[n]:.0f}, "
                      f"model {ideal[n]:.1f} (T0 {record.t0})")
        if np.any(actual[total:] != 0):
            self.fail(f"record line {record.line}: DAC samples after the point's last sample are not zero")

    def check_abort_windows(self, state, played):
        for record in played:
            group = getattr(record, "group", None)
            if group is None or group.abort_command is None:
                continue
            low, high = self.bracket(group.abort_command)
            point = record.point
            last_dwell = record.t0 + (point.settle + point.dwell - 1) // 4
            where = f"inst {state.inst} record line {record.line} (ctx {point.ctx} index {point.index})"
            if high is not None and record.t0 > high + ABORT_GUARD:
                self.fail(f"{where}: started in cycle {record.t0}, more than {ABORT_GUARD} cycles after "
                          f"the abort of its context had completed by cycle {high}, so it should have "
                          f"been withdrawn")
                continue
            if high is not None and record.t0 > high and not record.aborted:
                self.fail(f"{where}: started in cycle {record.t0} after the abort of its context had "
                          f"completed by cycle {high}, so it must be withdrawn or cut")
                continue
            if record.aborted:
                if low > last_dwell:
                    self.fail(f"{where}: cut by an abort issued after cycle {low}, "
                              f"but its last dwell sample left the DAC in cycle {last_dwell}")
                continue
            if high is None:
                continue
            if record.t0 <= low and high < last_dwell - ABORT_GUARD:
                self.fail(f"{where}: abort completed by cycle {high}, more than {ABORT_GUARD} cycles before "
                          f"the last dwell sample (cycle {last_dwell}), but the point was not cut")

    def check_capture(self, state, record):
        point = record.point
        trace = self.adc
        start = 4 * record.t0 + point.latency + point.settle
        first_cycle, last_cycle = start // 4, (start + point.dwell - 1) // 4
        if not trace.covers(first_cycle, last_cycle):
            return
        streams = tm.channel_streams(state.inst)
        record.ovr_known = {}
        for ch, stream in enumerate(streams):
            bits = trace.ovr[stream, first_cycle - trace.first:last_cycle - trace.first + 1]
            inner = bits.copy()
            if start % 4:
                inner[0] = False
            if (start + point.dwell) % 4:
                inner[-1] = False
            flag = bool(record.channels[ch][3] & tm.CHF_OVR)
            if record.aborted:
                continue
            record.ovr_known[ch] = True
            if inner.any() and not flag:
                self.fail(f"record line {record.line} ch {ch}: stream {stream} overrange inside the capture "
                          f"window (cycles {first_cycle} to {last_cycle}) but no flag")
            if not bits.any() and flag:
                self.fail(f"record line {record.line} ch {ch}: overrange flag without overrange in the capture window")
        if record.aborted:
            return
        offset = start - 4 * trace.first
        record.accumulators = [tm.demodulate(trace.samples[s, offset:offset + point.dwell], point)
                               for s in streams]

    def check_demodulation(self, state, record):
        point = record.point
        accumulators = record.accumulators
        streams = tm.channel_streams(state.inst)
        predictor = tm.PointPredictor(self.model.plant, state.inst)
        bank = point.sweep.bound
        plant = self.model.plant
        for ch in range(tm.CHANNELS):
            mag, phs, _, chflags = record.channels[ch]

            # Another instance's tone off the point's frequency reaches such a
            # channel only as window leakage, which the accuracy target excludes.
            if any(plant.foreign_dominated(state.inst, streams[c]) for c in {0, ch}):
                continue
            function = predictor.channel_function(point, ch, bank)[0]
            num, den = function(accumulators)
            if num == 0 or den == 0:
                if not chflags & tm.CHF_ZERO:
                    self.fail(f"record line {record.line} ch {ch}: NumPy demodulation is zero but no zero flag")
                continue
            if chflags & tm.CHF_ZERO:
                self.fail(f"record line {record.line} ch {ch}: zero flag on a nonzero demodulation")
                continue
            mag_err, phase_err = value_error(mag, phs, num / den)
            self.figures["demod_mag_db"] = max(self.figures["demod_mag_db"], abs(mag_err))
            self.figures["demod_phase_deg"] = max(self.figures["demod_phase_deg"], abs(phase_err))
            self.figures["demod_checked"] += 1
            if abs(mag_err) > DEMOD_MAG_DB or abs(phase_err) > DEMOD_PHASE_DEG:
                self.fail(f"record line {record.line} ch {ch}: {mag_err:+.4f} dB {phase_err:+.4f} deg "
                          f"against the NumPy demodulation of the captured samples")

    # -------------------------------------------------------------------------
    # Counters read by the case
    # -------------------------------------------------------------------------
    def check_counters(self):
        okay_by_ctx = {}
        for epoch_count, record in self.records:
            if record.beats == 4 and record.point is not None:
                key = (self.record_epoch(epoch_count), record.inst, record.ctx)
                okay_by_ctx.setdefault(key, []).append(record)
        commands = self.model.commands
        for position, (inst, cycle, addr, data, okay) in enumerate(self.reads):
            ctx, offset = tm.decode_context_address(addr)
            if ctx is None or offset not in (tm.CR_POINTS_DONE, tm.CR_DEFERRALS, tm.CR_OVERFLOWS,
                                             tm.CR_WORST_MARGIN, tm.CR_RING_HEAD):
                continue
            command_index = self.read_command[position]
            epoch = self.epoch_of_command(command_index)
            context = epoch.instances[inst].contexts[ctx]
            records = okay_by_ctx.get((epoch.index, inst, ctx), [])
            # A read paired with a clear of its own counter may see either side
            # of it, and the timed checks judge it
            if command_index in context.counter_clears.get(offset, []):
                continue
            clears = [c for c in context.counter_clears.get(offset, []) if c < command_index]
            floor_low, floor_high = (self.bracket(clears[-1]) if clears
                                     else (self.epoch_start(epoch), self.epoch_start(epoch)))
            floor_high = floor_high if floor_high is not None else floor_low
            sure = [r for r in records if floor_high < r.cycle <= cycle - READ_SLACK]
            maybe = [r for r in records if floor_low <= r.cycle <= cycle]
            name = f"read of 0x{addr:04x} at cycle {cycle} (line {commands[command_index].line})"
            if offset == tm.CR_POINTS_DONE:
                sure, maybe = counter_checks.points_window(self, records, clears[-1] if clears else None,
                                                           floor_low, floor_high, cycle - READ_SLACK, cycle)
                low = sum(1 for r in sure if r.okay)
                high = sum(1 for r in maybe if r.okay)
                if not low <= data <= high:
                    self.fail(f"{name}: POINTS_DONE {data}, records with OKAY {low} to {high}")
            elif offset == tm.CR_DEFERRALS:
                low = sum(1 for r in sure if r.flags & tm.PF_DEFERRED)
                high = None
                if not clears:
                    high = quad_checks.deferral_ceiling(self, epoch, inst, ctx, cycle, context)
                if self.model.instances == 1 and data != 0:
                    self.fail(f"{name}: DEFERRALS {data} with no other instance")
                elif data < low:
                    self.fail(f"{name}: DEFERRALS {data} below the {low} deferred records")
                elif high is not None and data > high:
                    self.fail(f"{name}: DEFERRALS {data} above {high}, three per deferred point selected "
                              f"by the read, per waiting head and per abort")
            elif offset == tm.CR_OVERFLOWS:
                self.check_overflows(name, context, data, records, cycle, command_index, bool(clears))
            elif offset == tm.CR_WORST_MARGIN:
                self.check_worst(name, data, epoch, inst, ctx, floor_low, floor_high, cycle)
            elif offset == tm.CR_RING_HEAD:
                ring = self.ring_at(context, command_index)
                mine = self.head_records(records, ring)
                low = sum(1 for r in mine if r.cycle <= cycle - READ_SLACK)
                high = sum(1 for r in mine if r.cycle <= cycle)
                allowed = {h % ring.size for h in range(low, high + 1)}
                if data & 0xFFFF not in allowed:
                    self.fail(f"{name}: RING_HEAD {data}, expected one of {sorted(allowed)}")

    # -------------------------------------------------------------------------
    # Halted bit read by the case
    # -------------------------------------------------------------------------
    def check_halt_status(self):
        """STATUS[4] of every STATUS read. It must be set once a record of the
        ring in force has been answered with an error READ_SLACK cycles before
        the read, and clear while no record of that ring has failed by the
        read. A ring write clears it, so only the ring in force counts."""
        checked = 0
        for position, (inst, cycle, addr, data, okay) in enumerate(self.reads):
            ctx, offset = tm.decode_context_address(addr)
            if ctx is None or offset != tm.CR_STATUS or not okay:
                continue
            command_index = self.read_command[position]
            epoch = self.epoch_of_command(command_index)
            ring = self.ring_at(epoch.instances[inst].contexts[ctx], command_index)
            failed = [r.cycle for r in self.records_of(epoch.index, inst, ctx)
                      if not r.okay and r.point.sweep.ring is ring]
            first = min(failed) if failed else None
            halted = bool(data & STATUS_HALTED)
            name = (f"inst {inst} read of 0x{addr:04x} at cycle {cycle} "
                    f"(line {self.model.commands[command_index].line})")
            checked += 1
            if first is not None and first <= cycle - READ_SLACK and not halted:
                self.fail(f"{name}: halted bit clear, but a record of the ring failed in cycle {first}")
            elif (first is None or first > cycle) and halted:
                self.fail(f"{name}: halted bit set, but no record of the ring in force has failed")
        if checked:
            self.notes.append(f"halt status: {checked} STATUS reads checked against the record responses")

    # -------------------------------------------------------------------------
    # Interrupt status read by the case
    # -------------------------------------------------------------------------
    def check_interrupts(self):
        """Done and error bits of the contexts in every IRQ_STATUS read. An
        event answered READ_SLACK cycles before the read and after the last
        clear of its bit took effect must show. A done bit needs the last
        record of a sweep with its interrupt bit, answered OKAY after the
        clear may have taken effect."""
        clears = {}
        for command, data in tm.okay_writes(self.model.commands, tm.REG_IRQ_STATUS):
            clears.setdefault(command.inst, []).append((command.index, data))

        checked = 0
        for position, (inst, cycle, addr, data, okay) in enumerate(self.reads):
            if addr & ~3 != tm.REG_IRQ_STATUS or not okay:
                continue
            command_index = self.read_command[position]
            epoch = max((e for e in self.model.epochs if e.command <= command_index), key=lambda e: e.command)
            start = self.epoch_start(epoch)
            name = f"read of IRQ_STATUS at cycle {cycle} (line {self.model.commands[command_index].line})"
            checked += 1
            for ctx in range(tm.CONTEXTS):
                observed = [r for e, r in self.records if self.record_epoch(e) == epoch.index
                            and r.inst == inst and r.beats == 4 and r.ctx == ctx]
                for bit, kind in ((1 << ctx, "done"), (1 << (8 + ctx), "error")):
                    mine = [c for c, value in clears.get(inst, [])
                            if epoch.command < c < command_index and value & bit]
                    low, high = self.bracket(mine[-1]) if mine else (start, start)
                    high = high if high is not None else low
                    if kind == "done":
                        sure = [r for r in observed if self.sets_done(r, observed)
                                and high < r.cycle <= cycle - READ_SLACK]
                        maybe = [r for r in observed if self.may_set_done(r)
                                 and low - CLEAR_GUARD <= r.cycle <= cycle]
                    else:
                        sure = [r for r in observed if not r.okay and high < r.cycle <= cycle - READ_SLACK]
                        maybe = None
                        ended = self.list_error_ended(epoch, inst, ctx, observed, high, cycle - READ_SLACK)
                        if ended is not None and not data & bit:
                            self.fail(f"inst {inst} {name}: error bit of ctx {ctx} clear, but the list sweep "
                                      f"submitted at line {ended[0]} ended with code {ended[1]} by cycle "
                                      f"{ended[2]}")
                    if sure and not data & bit:
                        self.fail(f"inst {inst} {name}: {kind} bit of ctx {ctx} clear, but record line "
                                  f"{sure[0].line} answered in cycle {sure[0].cycle} should have set it")
                    if maybe is not None and data & bit and not maybe:
                        self.fail(f"inst {inst} {name}: {kind} bit of ctx {ctx} set without the last "
                                  f"record of a sweep with its interrupt bit answered OKAY since "
                                  f"cycle {low}")
        if checked:
            self.notes.append(f"interrupts: {checked} IRQ_STATUS reads checked against the records")

    def list_error_ended(self, epoch, inst, ctx, observed, floor, by):
        """A list sweep of the context that the model ends with a list entry
        or list read error, submitted after the floor and shown ended by
        cycle by. A record of a later sweep of its group shows the end, since
        an abort would have discarded that sweep too. A STATUS read that
        found the context idle shows it unless an abort may precede the read.
        Groups that a reset, halt, full ring or low enable may cut are left
        out. Returns (line, code, cycle) of the first such sweep."""
        context = epoch.instances[inst].contexts[ctx]
        for group in context.groups:
            if any(reason != "aborted" for reason in group.cut_reasons):
                continue
            abort_low = self.bracket(group.abort_command)[0] if group.abort_command is not None else None
            for sweep in group.sweeps:
                if sweep.error not in (tm.ERR_LIST_ENTRY, tm.ERR_LIST_READ):
                    continue
                low, high = self.bracket(sweep.command)
                if low < floor or high is None:
                    continue
                later = [r.cycle for r in observed if r.point is not None and r.group is group
                         and r.point.sweep.command > sweep.command and r.cycle <= by]
                idle = [c for i, c, a, d, ok in self.reads
                        if i == inst and ok and a & ~3 == tm.context_register(ctx, tm.CR_STATUS)
                        and d & 0xF == 0 and high <= c <= by and (abort_low is None or c < abort_low)]
                if later or idle:
                    line = self.model.commands[sweep.command].line
                    return line, sweep.error, min(later + idle)
        return None

    @staticmethod
    def sets_done(record, observed):
        """The last record of a sweep with its interrupt bit, answered OKAY
        on a ring that had not failed before it."""
        point = record.point
        if point is None or not record.okay or not point.last or point.last_uncertain:
            return False
        if not point.sweep.descriptor.irq:
            return False
        ring = point.sweep.ring
        before = observed[:observed.index(record)]
        return not any(not r.okay and r.point is not None and r.point.sweep.ring is ring for r in before)

    @staticmethod
    def may_set_done(record):
        """An OKAY record that may end a sweep with its interrupt bit."""
        if not record.okay:
            return False
        point = record.point
        if point is None:
            return True
        return bool(point.sweep.descriptor.irq) and (point.last or bool(record.flags & tm.PF_LAST))

    # -------------------------------------------------------------------------
    # Sweep start after a submit to an idle context
    # -------------------------------------------------------------------------
    def check_start_bound(self):
        """A STATUS read taken more than START_BOUND cycles after the response
        of a submit to an idle context no longer counts that descriptor as
        queued. The response lies before the first logged event after the
        submit, and the read is taken after the last event before it."""
        positions = {}
        for position, command_index in self.read_command.items():
            positions.setdefault(command_index, []).append(position)
        idle, armed = {}, {}
        last_event = self.resets[0][0] if self.resets else 0
        checked = 0
        for command in self.model.commands:
            op, args = command.op, command.args
            if op in ("reset", "resetwr", "resetrd"):
                idle, armed = {}, {}
                last_event = self.reset_cycles.get(command.index, last_event)
                continue
            if op == "wr":
                ctx, offset = tm.decode_context_address(tm.parse_number(args[0]) & ~3)
                okay = len(args) < 3 or args[2].lower() == "okay"
                key = (command.inst, ctx)
                if ctx is None or not okay:
                    continue
                if offset == tm.CR_DESC7:
                    for entry in armed.get(key, []):
                        entry[1] += 1
                    if idle.get(key, True):
                        armed.setdefault(key, []).append([command.index, 0])
                    idle[key] = False
                elif offset == tm.CR_CTRL and tm.parse_number(args[1]) & 1:
                    idle[key] = True
                continue
            for position in sorted(positions.get(command.index, [])):
                inst, cycle, addr, data, okay = self.reads[position]
                ctx, offset = tm.decode_context_address(addr & ~3)
                if ctx is not None and offset == tm.CR_STATUS and okay:
                    key = (inst, ctx)
                    for entry in list(armed.get(key, [])):
                        high = self.bracket(entry[0])[1]
                        if high is None or last_event < high + START_BOUND:
                            continue
                        armed[key].remove(entry)
                        checked += 1
                        queued = (data >> 1) & 7
                        if queued > entry[1]:
                            line = self.model.commands[entry[0]].line
                            self.fail(f"inst {inst} ctx {ctx}: STATUS read at cycle {cycle} shows {queued} queued, "
                                      f"but the sweep submitted at line {line} to the idle context should have "
                                      f"started within {START_BOUND} cycles of its response, before cycle "
                                      f"{high + START_BOUND}, leaving at most {entry[1]} later submits queued")
                    if data & 0xF == 0:
                        idle[key] = True
                    if op == "topup" and data & STATUS_HALTED == 0 and (data >> 1) & 7 < tm.parse_number(args[1]):
                        for entry in armed.get(key, []):
                            entry[1] += 1
                        if idle.get(key, True):
                            armed.setdefault(key, []).append([command.index, 0])
                        idle[key] = False
                last_event = cycle
        if checked:
            self.notes.append(f"start bound: {checked} STATUS reads taken over {START_BOUND} cycles after "
                              f"a submit to an idle context")

    def check_overflows(self, name, context, data, records, cycle, command_index, cleared):
        ceiling = 0
        for ring in context.rings:
            if ring.command >= command_index:
                continue
            mine = self.head_records(records, ring)
            tails = [t for t in ring.tails if t[0] < command_index]

            # A tail write can leave the ring full at any head it may have seen
            heads = []
            for tail_command, _ in tails:
                low, high = self.bracket(tail_command)
                heads.append((sum(1 for r in mine if r.cycle < low),
                              sum(1 for r in mine if high is None or r.cycle <= high)))
            limits = ring.fill_limits(heads)

            ends = [c for c, _ in limits[1:]] + [command_index]
            fills = False
            for (_, fill), end in zip(limits, ends):
                submitted = sum(len(s.points) for g in context.groups for s in g.sweeps
                                if s.ring is ring and s.command < end)
                fills = fills or submitted > fill
            if not fills:
                continue
            ceiling += sum(len(s.points) for g in context.groups for s in g.sweeps
                           if s.ring is ring and s.command < command_index)

            settled = [r for r in mine if r.cycle <= cycle - READ_SLACK]
            if not tails and len(settled) == ring.size - 1 and not cleared and data == 0:
                self.fail(f"{name}: ring of {ring.size} filled with points pending but OVERFLOWS is 0")
        if ceiling == 0 and data != 0:
            self.fail(f"{name}: OVERFLOWS {data} although the ring never fills, "
                      f"with the tail as written")
        elif data > ceiling:
            self.fail(f"{name}: OVERFLOWS {data} above {ceiling}, one per point that can find its ring full")

    # -------------------------------------------------------------------------
    # WORST_MARGIN candidates
    # -------------------------------------------------------------------------
    def margin_candidates(self, epoch, inst, ctx):
        """Every non-aborted limited point of a context as (earliest, latest,
        low, high, certain): the cycles between which its values may have been
        computed (latest None when unbounded), the range of its smallest
        channel margin, and whether the point surely produced values. Records
        count whatever their response, and points dropped after a halt are
        predicted by the model."""
        key = (epoch.index, inst, ctx)
        if key in self.margin_cache:
            return self.margin_cache[key]
        context = epoch.instances[inst].contexts[ctx]
        observed = self.records_of(epoch.index, inst, ctx)
        candidates = []
        earliest = {}
        running = None
        for record in observed:
            low = self.bracket(record.point.sweep.command)[0] + 1
            if record.t0 is not None and not record.aborted:
                point = record.point
                low = max(low, (4 * record.t0 + point.latency + point.settle + point.dwell - 1) // 4)
            running = low if running is None else max(running, low)
            earliest[id(record)] = running
            if record.aborted:
                continue
            margins = [m for (_, _, m, f) in record.channels if not f & tm.CHF_NOLIMIT]
            if margins:
                candidates.append((running, record.cycle, min(margins), min(margins), True))

        # Points whose records reach the writer after the halt are dropped.
        # A later record of the context bounds their values in time, and its
        # sequence gap gives their number, the last of them perhaps cut.
        for ring in context.rings:
            mine = [r for r in observed if r.point.sweep.ring is ring]
            if not any(not r.okay for r in mine):
                continue
            last = mine[-1]
            points = [p for g in context.groups for s in g.sweeps if s.ring is ring for p in s.points]
            position = next((i for i, p in enumerate(points) if p is last.point), None)
            if position is None:
                self.fail(f"record line {last.line}: point not found among its ring's points")
                continue
            dropped = points[position + 1:position + 1 + PIPELINE_CREDITS]
            later = observed[observed.index(last) + 1:]
            count, latest = len(dropped), None
            if later:
                count = min(count, max(0, later[0].seq - last.seq - 1))
                latest = later[0].cycle
            # A dropped point was selected before the halt and left flight after it
            failed = next(r for r in mine if not r.okay)
            for j, point in enumerate(dropped[:count]):
                options = self.setting_options(point, failed.cycle) or [point.latest]
                point.use(options[-1])
                low, high = self.predicted_margin(inst, point)
                if low is None:
                    continue
                certain = latest is not None and j < count - 1
                candidates.append((earliest[id(last)], latest, low, high, certain))
        self.margin_cache[key] = candidates
        return candidates

    def predicted_margin(self, inst, point):
        """Range of the smallest margin of a point whose record is not seen,
        over the candidate banks of its sweep, or None without a limited channel."""
        sweep = point.sweep
        banks = [sweep.bound] if sweep.bound is not None else sweep.banks
        predictor = tm.PointPredictor(self.model.plant, inst)
        lows, highs = [], []
        for bank in banks:
            limited = []
            for ch, expectation in enumerate(predictor.predict(point, bank, sweep.limit)):
                if not expectation.corrected or expectation.limit is None:
                    continue
                forced = any(tm.channel_streams(inst)[c] in self.forced_streams for c in {0, ch})
                if expectation.expect_zero is True:
                    mag_low = mag_high = tm.MAG_MIN
                elif (expectation.expect_zero is None or not expectation.check_value or forced
                      or expectation.overrange is not False or expectation.value == 0):
                    mag_low, mag_high = tm.MAG_MIN, tm.MAG_MAX
                else:
                    level = 20.0 * math.log10(abs(expectation.value))
                    mag_low = max(tm.MAG_MIN, math.floor((level - expectation.mag_tolerance_db) * 1024.0))
                    mag_high = min(tm.MAG_MAX, math.ceil((level + expectation.mag_tolerance_db) * 1024.0))
                limited.append((tm.saturate(expectation.limit - mag_high, 20),
                                tm.saturate(expectation.limit - mag_low, 20)))
            if not limited:
                lows.append(tm.MARGIN_MAX)
                highs.append(tm.MARGIN_MAX)
                continue
            lows.append(min(low for low, _ in limited))
            highs.append(min(high for _, high in limited))
        if min(lows) == tm.MARGIN_MAX:
            return None, None
        return min(lows), max(highs)

    def check_worst(self, name, data, epoch, inst, ctx, floor_low, floor_high, cycle):
        """Points surely computed between the clear and the read bound the
        value from above, and those possibly computed in that window from below."""
        sure, maybe = [tm.MARGIN_MAX], [tm.MARGIN_MAX]
        for earliest, latest, low, high, certain in self.margin_candidates(epoch, inst, ctx):
            if certain and earliest > floor_high and latest <= cycle - READ_SLACK:
                sure.append(high)
            if earliest <= cycle and (latest is None or latest >= floor_low):
                maybe.append(low)
        value = tm.signed(data, 32)
        if not min(maybe) <= value <= min(sure):
            self.fail(f"{name}: WORST_MARGIN {value}, expected {min(maybe)} to {min(sure)}")

    def records_of(self, epoch_index, inst, ctx):
        return [r for e, r in self.records if self.record_epoch(e) == epoch_index and r.inst == inst
                and r.beats == 4 and r.ctx == ctx and r.point is not None]

    def event_cycle(self, command_index):
        return self.bracket(command_index)[1]

    def epoch_of_command(self, command_index):
        chosen = self.model.epochs[0]
        for epoch in self.model.epochs:
            if epoch.command < command_index:
                chosen = epoch
        return chosen

    def epoch_start(self, epoch):
        if epoch.command < 0:
            return self.resets[0][0] if self.power_on_reset else 0
        return self.bracket(epoch.command)[0]

    def ring_at(self, context, command_index):
        chosen = context.rings[0]
        for ring in context.rings:
            if ring.command < command_index:
                chosen = ring
        return chosen

    # -------------------------------------------------------------------------
    # Directives
    # -------------------------------------------------------------------------
    def directive(self, number, words):
        if not words:
            return
        if words[0] == "identical" and len(words) == 4:
            other = os.path.join(os.path.dirname(os.path.normpath(self.out_dir)), words[1], "records.log")
            if not os.path.exists(other):
                self.fail(f"line {number}: reference run {other} is missing")
                return
            inst, ctx = int(words[2], 0), int(words[3], 0)
            theirs = [r.data for _, r in parse_records(other)[0] if r.inst == inst and r.beats == 4 and r.ctx == ctx]
            ours = [r.data for _, r in self.records if r.inst == inst and r.beats == 4 and r.ctx == ctx]
            if not ours:
                self.fail(f"line {number}: no records of ctx {ctx} to compare")
            if len(theirs) != len(ours):
                self.fail(f"line {number}: {len(ours)} records of ctx {ctx}, {len(theirs)} in {words[1]}")
            for i, (a, b) in enumerate(zip(ours, theirs)):
                if a != b:
                    self.fail(f"line {number}: record {i} of ctx {ctx} differs from {words[1]}")
                    break
            self.notes.append(f"identity: {len(ours)} records of ctx {ctx} compared with {words[1]}")
        elif words[0] in quad_checks.DIRECTIVES:
            handler, count = quad_checks.DIRECTIVES[words[0]]
            if len(words) - 1 != count:
                self.fail(f"line {number}: directive {words[0]} takes {count} arguments")
                return
            handler(self, number, words[1:])
        elif words[0] in fair_checks.DIRECTIVES:
            handler, count = fair_checks.DIRECTIVES[words[0]]
            if len(words) - 1 != count:
                self.fail(f"line {number}: directive {words[0]} takes {count} arguments")
                return
            handler(self, number, words[1:])
        elif words[0] in counter_checks.DIRECTIVES:
            handler, count = counter_checks.DIRECTIVES[words[0]]
            if len(words) - 1 != count:
                self.fail(f"line {number}: directive {words[0]} takes {count} arguments")
                return
            handler(self, number, words[1:])
        elif words[0] in cal_checks.DIRECTIVES:
            cal_checks.DIRECTIVES[words[0]](self, number, words[1:])
        else:
            self.fail(f"line {number}: unknown directive {' '.join(words)}")


def value_error(mag, phs, value):
    mag_db = mag / 1024.0
    expected_db = 20.0 * math.log10(abs(value))
    turn = phs / 65536.0 - math.atan2(value.imag, value.real) / (2 * math.pi)
    turn -= round(turn)
    return mag_db - expected_db, turn * 360.0


# =============================================================================
# Main
# =============================================================================
def main(argv):
    if len(argv) != 3:
        print("FAIL usage: check_case.py <case.cmd> <output folder>")
        return 2
    checker = Checker(argv[1], argv[2])
    try:
        checker.run()
    except CheckFailure as failure:
        checker.fail(str(failure))
    except (OSError, ValueError, IndexError, KeyError) as failure:
        checker.fail(f"checker could not run: {type(failure).__name__}: {failure}")
    f = checker.figures
    print(f"records {f['records']} aborted {f['aborted']} channel values {f['values_checked']} "
          f"demodulated {f['demod_checked']}")
    print(f"truth error max {f['mag_err_db']:.4f} dB {f['phase_err_deg']:.4f} deg "
          f"(worst fraction of tolerance {f['mag_ratio']:.2f} / {f['phase_ratio']:.2f})")
    if f["demod_checked"]:
        print(f"demodulation error max {f['demod_mag_db']:.4f} dB {f['demod_phase_deg']:.4f} deg "
              f"(limit {DEMOD_MAG_DB} dB {DEMOD_PHASE_DEG} deg)")
    if "conflict_pairs" in f:
        print(f"conflicting point pairs on different instances {f['conflict_pairs']}, "
              f"overlapping on the DAC {f['overlaps']}")
    if f["dac_err_lsb"]:
        print(f"dac error max {f['dac_err_lsb']:.2f} LSB (limit {DAC_TOLERANCE})")
    for note in checker.notes:
        print(note)
    for text in checker.failures[:MAX_LISTED]:
        print(f"  {text}")
    if len(checker.failures) > MAX_LISTED:
        print(f"  ... {len(checker.failures) - MAX_LISTED} more")
    if checker.failures:
        more = f" (+{len(checker.failures) - 1} more)" if len(checker.failures) > 1 else ""
        print(f"FAIL {checker.failures[0]}{more}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
