#!/usr/bin/env python3
# =============================================================================
# check_dtf.py
# Checks a distance-to-fault bench trace against the model
# =============================================================================

import bisect
import math
import os
import sys
from collections import deque
from dataclasses import dataclass, field

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dtf_model as dm  # noqa: E402

END_BOUND       = 64
START_BOUND     = 64
THROUGHPUT_MAX  = 100000
MAX_LISTED      = 30
PAGE            = 4096
QUEUE_DEPTH     = 2
NEVER           = 1 << 62
IRQ_DONE        = 0x1
IRQ_ERROR       = 0x2
IRQ_ABORTED     = 0x4
IRQ_FIELDS      = 0x7
BUSY_KINDS      = ("read", "rburst", "wburst", "write")


# =============================================================================
# Case expectations
# =============================================================================
@dataclass
class Expectations:
    ends: dict = field(default_factory=dict)
    discards: set = field(default_factory=set)
    either: dict = field(default_factory=dict)
    throughput: bool = False
    addr_w: int = 40
    meets: int = 0
    busy: dict = field(default_factory=dict)
    same: list = field(default_factory=list)


def case_commands(path):
    """Case lines as (line number, words) in run order, loops unrolled."""
    lines = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split("#", 1)[0].split()
            if words:
                lines.append((number, words))
    commands, _ = unroll(path, lines, 0, None)
    return commands


def unroll(path, lines, index, opener):
    commands = []
    while index < len(lines):
        number, words = lines[index]
        if words[0] == "repeat":
            if len(words) != 2:
                raise SystemExit(f"{path}:{number}: malformed repeat")
            body, index = unroll(path, lines, index + 1, number)
            commands.extend(body * int(words[1], 0))
            continue
        if words[0] == "endrepeat":
            if opener is None:
                raise SystemExit(f"{path}:{number}: endrepeat without repeat")
            return commands, index + 1
        if words[0] == "end":
            if opener is not None:
                raise SystemExit(f"{path}:{number}: case end inside the repeat of line {opener}")
            return commands, len(lines)
        commands.append((number, words))
        index += 1
    if opener is not None:
        raise SystemExit(f"{path}:{opener}: repeat without endrepeat")
    return commands, index


def read_case(path):
    expect = Expectations()
    epoch = 0
    for number, words in case_commands(path):
        if words[0] in ("reset", "resetwr", "resetrd", "resetcut"):
            epoch += 1
        if words[0] == "addrw":
            expect.addr_w = int(words[1], 0)
        if words[0] != "expect":
            continue
        if words[1] == "end" and len(words) == 4:
            expect.ends[(epoch, int(words[2], 0))] = int(words[3], 0)
        elif words[1] == "either" and len(words) >= 5:
            expect.either[(epoch, int(words[2], 0))] = {int(w, 0) for w in words[3:]}
        elif words[1] == "discard" and len(words) == 3:
            expect.discards.add((epoch, int(words[2], 0)))
        elif words[1] == "throughput" and len(words) == 2:
            expect.throughput = True
        elif words[1] == "meets" and len(words) == 3:
            expect.meets = int(words[2], 0)
        elif words[1] == "busy" and len(words) == 3 and words[2] in BUSY_KINDS:
            expect.busy.setdefault(epoch + 1, set()).add(words[2])
        elif words[1] == "same" and len(words) == 4:
            expect.same.append((epoch, int(words[2], 0), int(words[3], 0)))
        else:
            raise SystemExit(f"{path}:{number}: unknown expectation '{' '.join(words)}'")
    return expect


# =============================================================================
# Trace
# =============================================================================
@dataclass
class Read:
    cycle: int
    addr: int
    length: int
    size: int
    burst: int
    ident: int
    cache: int
    prot: int
    rise: int
    epoch: int
    beats: list = field(default_factory=list)


@dataclass
class Write:
    cycle: int
    addr: int
    length: int
    size: int
    burst: int
    ident: int
    cache: int
    prot: int
    rise: int
    epoch: int
    beats: list = field(default_factory=list)
    resp: int = None
    resp_cycle: int = None


@dataclass
class JobRun:
    epoch: int
    number: int
    accept: int
    response: int
    job: dm.Job
    memory: dict
    results: list = None
    end_marker: int = None
    reads: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    abort_at: float = math.inf
    end_low: int = 0
    end_high: int = NEVER


@dataclass
class Submit:
    epoch: int
    cycle: int
    accept: int
    resp: int
    static: int
    run: JobRun = None
    codes: set = None


class Checker:
    def __init__(self, case_path, out_dir):
        self.case_path = case_path
        self.out_dir = out_dir
        self.expect = read_case(case_path)
        self.errors = []
        self.figures = []
        self.memory = {}
        self.staging = dm.Staging()
        self.irq_enable = 0
        self.epoch = -1
        self.job_count = 0
        self.jobs = []
        self.epoch_jobs = []
        self.numbered = {}
        self.snapshot = {}
        self.memory_changed = False
        self.aborts = []
        self.resets = []
        self.rises = []
        self.end_cycle = None
        self.submits = []
        self.submit_err_reads = []
        self.irq_clears = []
        self.enable_writes = []
        self.irq_reads = []
        self.reads = []
        self.writes = []
        self.open_reads = deque()
        self.open_writes = deque()
        self.w_pending = []
        self.b_pending = deque()
        self.finished = False
        self.pending_results = None
        self.dumps = []
        self.irq_changes = []
        self.code_reads = []
        self.value_reads = []
        self.history = {}
        self.submit_accepts = {}
        self.lite_accepts = {}
        self.reset_busy = {}
        self.ignored = {"wstrb": 0, "awprot": 0, "arprot": 0, "bid": 0, "rid": 0}

    def error(self, text):
        self.errors.append(text)

    # -------------------------------------------------------------------------
    # Trace parsing
    # -------------------------------------------------------------------------
    def parse(self):
        path = os.path.join(self.out_dir, "trace.log")
        if not os.path.exists(path):
            self.error(f"no trace at {path}")
            return
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                words = text.split()
                if not words:
                    continue
                try:
                    self.event(words)
                except (ValueError, IndexError) as problem:
                    self.error(f"trace line {number} unparsed ({problem}): {text.strip()}")
        if not self.finished:
            self.error("trace ends without the bench's closing line")
        if not self.resets or self.resets[0] > 1:
            self.error("trace does not open with the reset")

    def event(self, words):
        tag, cycle = words[0], int(words[1])
        if self.epoch < 0 and tag != "X":
            raise ValueError("event before the opening reset")
        if tag == "X":
            if words[2] == "0":
                if self.epoch >= 0:
                    self.note_busy(self.epoch + 1, cycle)
                self.epoch += 1
                self.resets.append(cycle)
                self.rises.append(None)
                self.epoch_jobs.append([])
                self.job_count = 0
                self.staging = dm.Staging()
                self.irq_enable = 0
                self.open_reads = deque()
                self.open_writes = deque()
                self.w_pending = []
                self.b_pending = deque()
            elif self.rises[self.epoch] is None:
                self.rises[self.epoch] = cycle
        elif tag == "M":
            self.memory[int(words[2], 16)] = int(words[3], 16)
            self.memory_changed = True
        elif tag == "D":
            self.dumps.append((int(words[2], 16), int(words[3], 16)))
        elif tag == "LW":
            if len(words) > 7:
                self.ignored["wstrb"] += int(words[6], 16) != 0xF
                self.ignored["awprot"] += int(words[7]) != 0
            self.lite_accepts.setdefault(self.epoch, ([], []))[0].append(int(words[5]))
            self.register_write(cycle, int(words[2], 16), int(words[3], 16), int(words[4]),
                                int(words[5]))
        elif tag == "LR":
            if len(words) > 6:
                self.ignored["arprot"] += int(words[6]) != 0
            self.lite_accepts.setdefault(self.epoch, ([], []))[1].append(int(words[5]))
            self.register_read(cycle, int(words[2], 16), int(words[3], 16), int(words[4]),
                               int(words[5]))
        elif tag == "E":
            self.pending_results = (cycle, int(words[2]), [])
        elif tag == "AR":
            read = Read(cycle, int(words[2], 16), *[int(w) for w in words[3:10]], epoch=self.epoch)
            self.reads.append(read)
            self.open_reads.append(read)
        elif tag == "R":
            if not self.open_reads:
                self.error(f"cycle {cycle}: read beat without a request")
                return
            read = self.open_reads[0]
            read.beats.append((cycle, int(words[2]), int(words[3])))
            if len(words) > 4:
                self.ignored["rid"] += int(words[4]) != 0
            if int(words[3]) != (len(read.beats) == read.length + 1):
                self.error(f"cycle {cycle}: RLAST {words[3]} on beat {len(read.beats)} of "
                           f"{read.length + 1} (memory model)")
            if len(read.beats) == read.length + 1:
                self.open_reads.popleft()
        elif tag == "AW":
            write = Write(cycle, int(words[2], 16), *[int(w) for w in words[3:10]], epoch=self.epoch)
            self.writes.append(write)
            self.open_writes.append(write)
            self.b_pending.append(write)
        elif tag == "W":
            if not self.open_writes:
                self.error(f"cycle {cycle}: write beat without an accepted AW")
                return
            write = self.open_writes[0]
            write.beats.append((cycle, int(words[2], 16), int(words[3], 16), int(words[4])))
            if int(words[4]):
                self.open_writes.popleft()
        elif tag == "B":
            if not self.b_pending:
                self.error(f"cycle {cycle}: write response without a burst")
                return
            write = self.b_pending.popleft()
            write.resp, write.resp_cycle = int(words[2]), cycle
            if len(words) > 3:
                self.ignored["bid"] += int(words[3]) != 0
            if write.resp == 0:
                self.apply_write(write)
        elif tag == "I":
            self.irq_changes.append((cycle, int(words[2])))
        elif tag == "F":
            self.finished = True
            self.end_cycle = cycle
        else:
            raise ValueError(f"unknown tag {tag}")

    def apply_write(self, write):
        self.memory_changed = True
        for index, (_, data, strobe, _) in enumerate(write.beats):
            line = write.addr + 16 * index
            for half in range(2):
                mask = (strobe >> (8 * half)) & 0xFF
                if not mask:
                    continue
                value = self.memory.get(line + 8 * half, 0)
                word = (data >> (64 * half)) & ((1 << 64) - 1)
                for byte in range(8):
                    if mask >> byte & 1:
                        value = (value & ~(0xFF << (8 * byte))) | (word & (0xFF << (8 * byte)))
                self.memory[line + 8 * half] = value

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def register_write(self, cycle, address, data, resp, accept):
        offset = address & 0xFFC
        access = dm.REGISTER_MAP.get(offset, (None, 0))[0]
        if offset == dm.REG_CTRL:
            if data & 1:
                static = dm.static_submit_code(self.staging.values, data)
                run = None
                if resp == 0:
                    if static:
                        self.error(f"cycle {cycle}: submit accepted although check {static} applies")
                    run = self.add_job(cycle, accept)
                self.submits.append(Submit(self.epoch, cycle, accept, resp, static, run))
            elif resp != 0:
                self.error(f"cycle {cycle}: CTRL write {data:08x} answered {resp}")
            if data & 2 and resp == 0 or data & 3 == 3:
                self.aborts.append((self.epoch, accept))
            return
        expected = 0 if access in ("RW", "W1C") else 2
        if resp != expected:
            self.error(f"cycle {cycle}: write {address:03x} = {data:08x} answered {resp}, "
                       f"expected {expected}")
        if resp == 0:
            self.staging.write(offset, data)
            if offset in dm.STAGING:
                self.history.setdefault((self.epoch, offset), []).append(
                    (accept, self.staging.read(offset)))
            if offset == dm.REG_IRQ_ENABLE:
                self.irq_enable = data & IRQ_FIELDS
                self.enable_writes.append((self.epoch, accept, data & IRQ_FIELDS))
            if offset == dm.REG_IRQ_STATUS:
                self.irq_clears.append((self.epoch, accept, data & IRQ_FIELDS))

    def add_job(self, cycle, accept):
        """Copy of the staging registers and of memory at an accepted submit."""
        number = self.job_count & 0xFFFF
        job = dm.Job.from_staging(self.staging.values, number, self.expect.addr_w)
        if self.memory_changed:
            self.snapshot = dict(self.memory)
            self.memory_changed = False
        run = JobRun(self.epoch, number, accept, cycle, job, self.snapshot)
        self.submit_accepts.setdefault(self.epoch, []).append(accept)
        self.jobs.append(run)
        self.epoch_jobs[self.epoch].append(run)
        self.numbered.setdefault((self.epoch, number), []).append(run)
        self.job_count += 1
        return run

    def numbered_before(self, epoch, number, cycle):
        """Latest job of that number accepted before the cycle."""
        runs = self.numbered.get((epoch, number), [])
        index = bisect.bisect_left([run.accept for run in runs], cycle) - 1
        return runs[index] if index >= 0 else None

    def register_read(self, cycle, address, data, resp, accept):
        offset = address & 0xFFC
        if self.pending_results is not None:
            marker, number, values = self.pending_results
            if offset == dm.RESULT_REGS[len(values)]:
                values.append(data)
                if len(values) == len(dm.RESULT_REGS):
                    self.attach_results(marker, number, values)
                    self.pending_results = None
        if offset not in dm.REGISTER_MAP:
            if data != 0 or resp != 2:
                self.error(f"cycle {cycle}: unmapped read {address:03x} gave {data:08x} resp {resp}")
            return
        if resp != 0:
            self.error(f"cycle {cycle}: read {address:03x} answered {resp}")
        wanted = None
        if offset == dm.REG_ID:
            wanted = dm.ID_VALUE
        elif offset == dm.REG_CTRL:
            wanted = 0
        elif offset in dm.STAGING or offset in (dm.REG_IRQ_ENABLE, dm.REG_JOB_COUNT):
            self.value_reads.append((self.epoch, cycle, accept, offset, data))
        elif offset == dm.REG_SUBMIT_ERR:
            self.submit_err_reads.append((self.epoch, cycle, accept, data))
            return
        elif offset == dm.REG_STATUS:
            self.check_status(cycle, data)
        elif offset == dm.REG_IRQ_STATUS:
            if data & ~IRQ_FIELDS:
                self.error(f"cycle {cycle}: IRQ_STATUS {data:08x} has bits outside its fields")
            self.irq_reads.append((self.epoch, cycle, accept, data))
        if wanted is not None and data != wanted:
            self.error(f"cycle {cycle}: read {address:03x} gave {data:08x}, expected {wanted:08x}")
        if offset == dm.REG_RESULT_CODE:
            if data & 0xFFF8 or data & 0x7 > dm.END_WRITE:
                self.error(f"cycle {cycle}: RESULT_CODE {data:08x}")
            self.code_reads.append((self.epoch, cycle, accept, data))
        if offset in dm.RESULT_REGS and not self.epoch_jobs[self.epoch]:
            if data != 0:
                self.error(f"cycle {cycle}: result {address:03x} reads {data:08x} before any job")
        if offset == dm.REG_STATUS and not self.epoch_jobs[self.epoch] and data:
            self.error(f"cycle {cycle}: STATUS {data:08x} before any submit")

    def check_status(self, cycle, data):
        """Field rules of STATUS, and passes that only rise within a job."""
        running, waiting, stage = data & 1, data >> 1 & 1, data >> 4 & 0x7
        if data & ~0x73 or stage > 5 or (waiting and not running) or (running != (stage != 0)):
            self.error(f"cycle {cycle}: STATUS {data:08x}")
        last = getattr(self, "last_status", None)
        if last is not None and last[0] == self.epoch and stage < last[1] and stage not in (0, 1):
            self.error(f"cycle {cycle}: STATUS pass {stage} after pass {last[1]}")
        self.last_status = (self.epoch, stage)

    def attach_results(self, marker, number, values):
        """Results belong to the latest job of their number, because the
        queue holds two jobs and job numbers repeat only after 65,536."""
        run = self.numbered_before(self.epoch, number, marker)
        if run is None or run.results is not None:
            self.error(f"cycle {marker}: results of job {number}, which was not submitted or was "
                       f"already reported")
            return
        run.results = values
        run.end_marker = marker

    def note_busy(self, epoch, cycle):
        """Memory traffic that a reset cuts, from the transfers before it."""
        busy = {
            "read": sum(read.length + 1 - len(read.beats) for read in self.open_reads),
            "rburst": int(bool(self.open_reads) and 0 < len(self.open_reads[0].beats)),
            "wburst": len(self.open_writes[0].beats) if self.open_writes else 0,
            "write": sum(1 for write in self.b_pending if write.beats and write.beats[-1][3]),
        }
        self.reset_busy[epoch] = (cycle, busy)

    def check_values(self):
        """Staging registers, IRQ_ENABLE and JOB_COUNT as they were in the
        cycle in which each read was accepted. A write or submit accepted in
        that same cycle is not yet seen."""
        enable_history = {}
        for epoch, accept, value in self.enable_writes:
            enable_history.setdefault((epoch, dm.REG_IRQ_ENABLE), []).append((accept, value))
        for epoch, cycle, accept, offset, data in self.value_reads:
            if offset == dm.REG_JOB_COUNT:
                accepts = self.submit_accepts.get(epoch, [])
                wanted = bisect.bisect_left(accepts, accept) & 0xFFFF
            else:
                if offset == dm.REG_IRQ_ENABLE:
                    history, reset = enable_history.get((epoch, offset), []), 0
                else:
                    history, reset = self.history.get((epoch, offset), []), dm.STAGING[offset][1]
                index = bisect.bisect_left([when for when, _ in history], accept) - 1
                wanted = history[index][1] if index >= 0 else reset
            if data != wanted:
                self.error(f"cycle {cycle}: read {offset:03x} accepted at cycle {accept} gave "
                           f"{data:08x}, expected {wanted:08x}")

    def check_ports(self):
        """Reads and writes accepted in one cycle, the traffic cut by each
        reset, and the ignored fields that the bench drove."""
        meets = 0
        for writes, reads in self.lite_accepts.values():
            meets += len(set(writes) & set(reads))
        if meets or self.expect.meets:
            self.figures.append(f"figure register reads and writes accepted in one cycle {meets}")
        if meets < self.expect.meets:
            self.error(f"{meets} register reads and writes met in one cycle, the case asks for "
                       f"{self.expect.meets}")
        for epoch in sorted(self.reset_busy):
            cycle, busy = self.reset_busy[epoch]
            self.figures.append(
                f"figure reset {epoch} at cycle {cycle} read_beats_outstanding {busy['read']} "
                f"read_burst_split {busy['rburst']} write_beats_of_open_burst {busy['wburst']} "
                f"write_responses_outstanding {busy['write']}")
        for epoch, kinds in sorted(self.expect.busy.items()):
            if epoch not in self.reset_busy:
                self.error(f"reset {epoch} named by an expect busy line never came")
                continue
            cycle, busy = self.reset_busy[epoch]
            for kind in sorted(kinds):
                if not busy[kind]:
                    self.error(f"reset {epoch} at cycle {cycle} cut no {kind} traffic")
        if any(self.ignored.values()):
            self.figures.append("figure ignored fields driven " + " ".join(
                f"{name} {count}" for name, count in self.ignored.items()))

    def check_same(self):
        """Jobs that the case ran twice with the same staging and input must
        give the same entries and results."""
        for epoch, first, second in self.expect.same:
            runs = []
            for number in (first, second):
                found = self.numbered.get((epoch, number), [])
                runs.append(found[-1] if found else None)
            if None in runs or any(run.results is None for run in runs):
                self.error(f"expect same {first} {second}: a job has no results")
                continue
            one, two = runs
            if one.results[1:7] != two.results[1:7]:
                self.error(f"jobs {first} and {second}: results "
                           f"{' '.join(f'{v:x}' for v in one.results[1:7])} and "
                           f"{' '.join(f'{v:x}' for v in two.results[1:7])} differ")
            if getattr(one, "entries", None) != getattr(two, "entries", None):
                differ = sorted(m for m in set(one.entries) | set(two.entries)
                                if one.entries.get(m) != two.entries.get(m))
                self.error(f"jobs {first} and {second}: {len(differ)} output entries differ, "
                           f"first at bin {differ[0] if differ else None}")

    def error_bound(self, run, ref):
        """Entries that a read-error job may have prepared: those of the beats
        up to and including its first error beat. Later beats are dropped."""
        responses = [resp for read in run.reads for _, resp, _ in read.beats]
        failing = next((index for index, resp in enumerate(responses) if resp != 0), None)
        if failing is None:
            return ref.subst, ref.clip
        job = run.job
        beat, previous_line, previous_index = -1, None, None
        subst = clip = 0
        for k in range(job.n):
            index = job.start + k
            if job.ring:
                index %= 1 << job.ring
            line = dm.entry_address(job, k) >> 4
            if job.stride != 8 or previous_index is None or index != previous_index + 1 \
                    or line != previous_line:
                beat += 1
            previous_line, previous_index = line, index
            if beat > failing:
                break
            subst += int(ref.inp.substituted[k])
            clip += int(ref.inp.clipped[k])
        return subst, clip

    # -------------------------------------------------------------------------
    # Attribution of memory transactions to jobs
    # -------------------------------------------------------------------------
    def cut_time(self, run):
        """Earliest cause that stops a job's requests, from the trace."""
        cut = math.inf
        code = self.expected_end(run)
        either = self.expect.either.get((run.epoch, run.number), set())
        if code == dm.END_ABORTED or dm.END_ABORTED in either:
            run.abort_at = self.abort_after(run.epoch, run.accept)
            cut = min(cut, run.abort_at)
        if run.epoch + 1 < len(self.resets):
            cut = min(cut, self.resets[run.epoch + 1])
        return cut

    def abort_after(self, epoch, cycle):
        """First abort accepted at or after the cycle, within the epoch."""
        index = bisect.bisect_left(self.aborts, (epoch, cycle))
        if index < len(self.aborts) and self.aborts[index][0] == epoch:
            return self.aborts[index][1]
        return math.inf

    def expected_end(self, run):
        return self.expect.ends.get((run.epoch, run.number))

    def attribute(self):
        self.aborts.sort()
        for epoch in range(len(self.resets)):
            runs = [run for run in self.epoch_jobs[epoch]
                    if (epoch, run.number) not in self.expect.discards]
            reads = deque(read for read in self.reads if read.epoch == epoch)
            writes = deque(write for write in self.writes if write.epoch == epoch)
            for index, run in enumerate(runs):
                run.cut = self.cut_time(run)
                following = runs[index + 1].accept if index + 1 < len(runs) else math.inf
                if run.epoch + 1 < len(self.resets):
                    following = min(following, self.resets[run.epoch + 1])
                self.take_reads(run, reads, following)
                self.take_writes(run, writes, following)
            for read in reads:
                self.error(f"cycle {read.cycle}: read {read.addr:x} len {read.length} size {read.size} "
                           f"belongs to no job")
            for write in writes:
                self.error(f"cycle {write.cycle}: write burst {write.addr:x} len {write.length} "
                           f"belongs to no job")

    def late(self, run, request, stop, following, kind):
        """A request first valid after its job's cut, yet before the next job
        was submitted. An error beat, an error response or an abort write
        acts in the cycle it is accepted, so only a request already valid in
        that cycle may follow it."""
        if request.rise <= stop:
            return False
        if request.rise > following:
            return True
        self.error(f"job {run.number}: {kind} at cycle {request.cycle} addr {request.addr:x}, "
                   f"valid from cycle {request.rise}, after the abort or error at cycle {stop}")
        return False

    def take_reads(self, run, reads, following):
        job = run.job
        run.read_error_at = math.inf
        run.reads_complete = False
        if job.stride == 8:
            segments = [list(segment) for segment in dm.read_segments(job)]
            total = sum(len(segment) for segment in segments)
        else:
            singles = dm.read_singles(job)
            total = len(singles)
        done = 0
        while reads:
            read = reads[0]
            if done == total:
                break
            if self.late(run, read, min(run.cut, run.read_error_at), following, "read"):
                break
            if job.stride == 8:
                segment = segments[0]
                beats = read.length + 1
                wanted = [line << 4 for line in segment[:beats]]
                good = (read.size == 4 and read.addr == wanted[0] and beats <= len(segment)
                        and (read.addr % PAGE) + 16 * beats <= PAGE and beats <= 16)
                if good:
                    del segment[:beats]
                    if not segment:
                        segments.pop(0)
            else:
                good = read.size == 3 and read.length == 0 and read.addr == singles[done]
                beats = 1
            if not good:
                expected = (f"line {segments[0][0] << 4:x}, {len(segments[0])} left in its run"
                            if job.stride == 8 else f"entry at {singles[done]:x}")
                self.error(f"job {run.number}: read at cycle {read.cycle} addr {read.addr:x} "
                           f"len {read.length} size {read.size}, expected {expected}")
                reads.popleft()
                break
            done += beats
            run.reads.append(reads.popleft())
            for cycle, resp, _ in read.beats:
                if resp != 0:
                    run.read_error_at = min(run.read_error_at, cycle)
        run.reads_complete = done == total
        run.read_beats_wanted = total

    def take_writes(self, run, writes, following):
        job = run.job
        plan = dm.write_bursts(job)
        run.write_error_at = math.inf
        for address, beats, first, entries in plan:
            if not writes:
                break
            write = writes[0]
            stop = min(run.cut, run.write_error_at, run.read_error_at)
            if self.late(run, write, stop, following, "write burst"):
                break
            if write.addr != address or write.length != beats - 1:
                self.error(f"job {run.number}: write burst at cycle {write.cycle} addr {write.addr:x} "
                           f"len {write.length}, expected {address:x} len {beats - 1}")
                writes.popleft()
                break
            run.writes.append((writes.popleft(), first, entries))
            if write.resp is not None and write.resp != 0:
                run.write_error_at = min(run.write_error_at, write.resp_cycle)

    # -------------------------------------------------------------------------
    # Per-job checks
    # -------------------------------------------------------------------------
    def check_job(self, run, previous):
        job = run.job
        name = f"job {run.number}" + (f" (after reset {run.epoch})" if run.epoch else "")
        reset_cut = run.epoch + 1 < len(self.resets)

        # End code from the trace
        expected = self.expected_end(run)
        derived = dm.END_DONE
        if run.read_error_at < math.inf:
            derived = dm.END_READ
        elif run.write_error_at < math.inf:
            derived = dm.END_WRITE
        if expected is None:
            expected = derived
        allowed = self.expect.either.get((run.epoch, run.number), {expected})

        if run.results is None:
            if reset_cut:
                return
            self.error(f"{name}: never reported an end")
            return
        code_word = run.results[0]
        code = code_word & 0x7
        if code_word >> 16 != run.number or code_word & 0xFFF8:
            self.error(f"{name}: RESULT_CODE {code_word:08x}")
        if code not in allowed:
            self.error(f"{name}: ended {dm.END_NAMES.get(code, code)}, expected "
                       f"{' or '.join(dm.END_NAMES.get(c, str(c)) for c in sorted(allowed))}")
        for read in run.reads:
            for attribute, value in (("burst", 1), ("ident", 0), ("cache", 3), ("prot", 0)):
                if getattr(read, attribute) != value:
                    self.error(f"{name}: read at cycle {read.cycle} has {attribute} "
                               f"{getattr(read, attribute)}")
        peak, peak_mag, first, subst, clip, written, cycles = run.results[1:]

        # Writes
        entries = {}
        okay_entries = 0
        last_response = max([beat[0] for read in run.reads for beat in read.beats], default=run.accept)
        for write, first_entry, count in run.writes:
            for attribute, value in (("burst", 1), ("ident", 0), ("cache", 3), ("prot", 0), ("size", 4)):
                if getattr(write, attribute) != value:
                    self.error(f"{name}: write at cycle {write.cycle} has {attribute} "
                               f"{getattr(write, attribute)}")
            if len(write.beats) != write.length + 1:
                self.error(f"{name}: burst {write.addr:x} sent {len(write.beats)} beats")
            for index, (_, data, strobe, last) in enumerate(write.beats):
                low = first_entry + 2 * index
                odd_tail = low + 1 >= job.m
                wanted_strobe = 0x00FF if odd_tail else 0xFFFF
                if strobe != wanted_strobe:
                    self.error(f"{name}: beat {index} of burst {write.addr:x} has WSTRB {strobe:04x}")
                if odd_tail and data >> 64:
                    self.error(f"{name}: odd tail beat carries {data >> 64:016x} in WDATA[127:64]")
                if last != (index == write.length):
                    self.error(f"{name}: WLAST {last} on beat {index} of burst {write.addr:x}")
                if low < job.m:
                    entries[low] = data & ((1 << 64) - 1)
                if low + 1 < job.m:
                    entries[low + 1] = data >> 64
            if write.resp is None:
                if not reset_cut:
                    self.error(f"{name}: burst {write.addr:x} got no response")
            else:
                last_response = max(last_response, write.resp_cycle)
                if write.resp == 0:
                    okay_entries += count

        # Counts and fields
        if written != okay_entries:
            self.error(f"{name}: RESULT_WRITTEN {written}, bursts with OKAY hold {okay_entries}")
        if code == dm.END_DONE and (not run.reads_complete or len(run.writes) != len(dm.write_bursts(job))):
            self.error(f"{name}: done after {len(run.writes)} of {len(dm.write_bursts(job))} bursts, "
                       f"reads complete {run.reads_complete}")
        if code == dm.END_READ and run.writes:
            self.error(f"{name}: read error job wrote {len(run.writes)} bursts")
        if code != dm.END_DONE and (peak or peak_mag or first != 1 << 31):
            self.error(f"{name}: peak fields {peak:08x} {peak_mag:08x} {first:08x} after end {code}")

        # Reference
        ref = dm.evaluate(job, lambda address: run.memory.get(address, 0))
        if ref.czt_error > dm.CZT_AGREEMENT:
            self.error(f"{name}: model disagrees with the chirp-Z evaluation by {ref.czt_error:.2e} P")
        if code in (dm.END_DONE, dm.END_WRITE):
            if subst != ref.subst or clip != ref.clip:
                self.error(f"{name}: RESULT_SUBST {subst} CLIP {clip}, expected {ref.subst} {ref.clip}")
        elif subst > ref.subst or clip > ref.clip:
            self.error(f"{name}: RESULT_SUBST {subst} CLIP {clip} above the full counts "
                       f"{ref.subst} {ref.clip}")
        if code == dm.END_READ:
            most_subst, most_clip = self.error_bound(run, ref)
            if subst > most_subst or clip > most_clip:
                self.error(f"{name}: RESULT_SUBST {subst} CLIP {clip}, but the beats up to the "
                           f"first read error hold only {most_subst} and {most_clip}")

        run.entries = entries
        accuracy = dm.check_entries(ref, entries)
        if code == dm.END_DONE and len(entries) == job.m:
            dm.check_results(ref, entries, peak, peak_mag, first, accuracy)
        for text in accuracy.failures[:MAX_LISTED]:
            self.error(text)
        if len(accuracy.failures) > MAX_LISTED:
            self.error(f"{name}: {len(accuracy.failures) - MAX_LISTED} more accuracy failures")

        # Cycle count against the port view
        start_low = max(run.accept, previous[0]) if previous else run.accept
        start_high = max(run.response, (previous[0] + END_BOUND) if previous else 0) + START_BOUND
        cause = run.cut if run.cut < math.inf else 0
        end_low = last_response
        end_high = max(last_response, cause) + END_BOUND
        if not start_low <= start_high or not end_low - start_high <= cycles <= end_high - start_low:
            self.error(f"{name}: RESULT_CYCLES {cycles} outside {end_low - start_high}.."
                       f"{end_high - start_low} from the ports")

        floor_db = accuracy.worst_error_db
        self.figures.append(
            f"figure {name} end {code} N {job.n} M {job.m} L {job.length} window {job.window} "
            f"bins {accuracy.bins} band {accuracy.band_bins} mag {accuracy.worst_mag_db:+.4f}dB@"
            f"{accuracy.worst_mag_bin} phase {accuracy.worst_phase_deg:+.4f}deg@"
            f"{accuracy.worst_phase_bin} error {floor_db:.1f}dBP outside_band "
            f"{accuracy.worst_floor_db:.1f}dBP floor_use "
            f"{accuracy.worst_floor_ratio:.3f}@{accuracy.worst_floor_bin} peak "
            f"{accuracy.peak_error_db:.4f}dB flags_undecided {accuracy.band_flags} "
            f"flags_decided_outside_band {accuracy.floor_flags} czt "
            f"{ref.czt_error:.1e} cycles {cycles}")

        if self.expect.throughput and code == dm.END_DONE:
            port = last_response - run.response
            self.figures.append(f"figure throughput {name} submit_response_to_last_write_response "
                                f"{port} result_cycles {cycles} limit {THROUGHPUT_MAX}")
            if min(port, cycles) > THROUGHPUT_MAX:
                self.error(f"{name}: {port} cycles from the submit response to the last write "
                           f"response and RESULT_CYCLES {cycles}, both above {THROUGHPUT_MAX}")
        return last_response

    # -------------------------------------------------------------------------
    # End cycles seen from the ports
    # -------------------------------------------------------------------------
    def live_jobs(self, epoch):
        return [run for run in self.epoch_jobs[epoch]
                if (epoch, run.number) not in self.expect.discards]

    def can_end(self, run):
        """Whether a job that reported no end had everything it waits for."""
        if any(len(read.beats) != read.length + 1 for read in run.reads):
            return False
        if any(write.resp is None for write, _, _ in run.writes):
            return False
        stopped = min(run.abort_at, run.read_error_at, run.write_error_at) < math.inf
        return stopped or (run.reads_complete and len(run.writes) == len(dm.write_bursts(run.job)))

    def end_windows(self):
        """Bounds on each job's end cycle: after its last response and its
        cause, within the end bound of them, before the next job's first
        request, and on the right side of every RESULT_CODE read."""
        for epoch in range(len(self.resets)):
            runs = self.live_jobs(epoch)
            place = {id(run): index for index, run in enumerate(runs)}
            for run in runs:
                responses = [beat[0] for read in run.reads for beat in read.beats]
                responses += [write.resp_cycle for write, _, _ in run.writes if write.resp is not None]
                last = max(responses, default=run.accept)
                causes = [cause for cause in (run.abort_at, run.read_error_at, run.write_error_at)
                          if cause < math.inf]
                run.end_low = max(run.accept, last)
                if run.abort_at < math.inf and self.end_codes(run) == {dm.END_ABORTED}:
                    run.end_low = max(run.end_low, run.abort_at)
                run.end_high = max([last] + causes) + END_BOUND
                if run.results is None and not self.can_end(run):
                    run.end_low = run.end_high = NEVER
            for index in range(len(runs) - 1):
                rises = [request.rise for request in runs[index + 1].reads]
                rises += [write.rise for write, _, _ in runs[index + 1].writes]
                if rises:
                    runs[index].end_high = min(runs[index].end_high, min(rises))
            for code_epoch, _, accept, data in self.code_reads:
                if code_epoch != epoch or not runs:
                    continue
                following = 0
                if data:
                    shown = self.numbered_before(epoch, data >> 16, accept)
                    if shown is None or id(shown) not in place:
                        continue
                    shown.end_high = min(shown.end_high, accept - 1)
                    following = place[id(shown)] + 1
                if following < len(runs):
                    runs[following].end_low = max(runs[following].end_low, accept)
            for index in range(1, len(runs)):
                runs[index].end_low = max(runs[index].end_low, runs[index - 1].end_low)
            for index in range(len(runs) - 2, -1, -1):
                runs[index].end_high = min(runs[index].end_high, runs[index + 1].end_high)
            for run in runs:
                if run.end_low > run.end_high and run.end_low < NEVER:
                    self.error(f"job {run.number} accepted at cycle {run.accept}: no end cycle fits "
                               f"its responses, the end bound, the next job's requests and the "
                               f"RESULT_CODE reads ({run.end_low} > {run.end_high})")

    # -------------------------------------------------------------------------
    # Queue
    # -------------------------------------------------------------------------
    def check_queue(self):
        """Refusal for a full queue only when two jobs may be queued, and
        acceptance only when one place may be free."""
        for epoch in range(len(self.resets)):
            jobs = self.epoch_jobs[epoch]
            accepts = [run.accept for run in jobs]
            for submit in (entry for entry in self.submits if entry.epoch == epoch):
                sure, maybe = 0, 0
                index = bisect.bisect_left(accepts, submit.accept) - 1
                while index >= 0:
                    run = jobs[index]
                    index -= 1
                    if (epoch, run.number) in self.expect.discards:
                        if self.abort_after(epoch, run.accept) >= submit.accept:
                            sure += 1
                            maybe += 1
                        continue
                    if run.end_high < submit.accept:
                        break
                    maybe += 1
                    if run.end_low >= submit.accept:
                        sure += 1
                where = f"cycle {submit.cycle}: submit accepted at cycle {submit.accept}"
                if submit.resp == 0:
                    submit.codes = {dm.ERR_NONE}
                    if sure >= QUEUE_DEPTH:
                        self.error(f"{where} answered OKAY with {sure} jobs queued")
                else:
                    submit.codes = set()
                    if maybe >= QUEUE_DEPTH:
                        submit.codes.add(dm.ERR_FULL)
                    if sure < QUEUE_DEPTH and submit.static:
                        submit.codes.add(submit.static)
                    if not submit.codes:
                        self.error(f"{where} refused with room in the queue ({maybe} jobs at most) "
                                   f"and no failing check")
                if sure > QUEUE_DEPTH:
                    self.error(f"{where} finds {sure} jobs that cannot have ended")

        # SUBMIT_ERR shows the code of the last submit accepted before the read
        order = [(submit.epoch, submit.accept) for submit in self.submits]
        for epoch, cycle, accept, data in self.submit_err_reads:
            index = bisect.bisect_left(order, (epoch, accept)) - 1
            before = self.submits[index] if index >= 0 and order[index][0] == epoch else None
            allowed = before.codes if before is not None else {dm.ERR_NONE}
            if data not in allowed:
                self.error(f"cycle {cycle}: SUBMIT_ERR {data} not in {sorted(allowed)}")

    # -------------------------------------------------------------------------
    # Interrupt
    # -------------------------------------------------------------------------
    def end_codes(self, run):
        """End codes that a job may have reported, from its results, the
        case's expectations or the trace."""
        if run.results is not None:
            return {run.results[0] & 0x7}
        if (run.epoch, run.number) in self.expect.either:
            return set(self.expect.either[(run.epoch, run.number)])
        if self.expected_end(run) is not None:
            return {self.expected_end(run)}
        codes = {dm.END_READ if run.read_error_at < math.inf
                 else dm.END_WRITE if run.write_error_at < math.inf else dm.END_DONE}
        if self.abort_after(run.epoch, run.accept) <= run.end_high:
            codes.add(dm.END_ABORTED)
        return codes

    def end_bits(self, run):
        """IRQ_STATUS bits that a job's end sets for sure and may set."""
        codes = self.end_codes(run)
        bits = []
        for code in codes:
            bits.append({dm.END_DONE: IRQ_DONE if run.job.irq_on_done else 0,
                         dm.END_ABORTED: IRQ_ABORTED, dm.END_READ: IRQ_ERROR,
                         dm.END_WRITE: IRQ_ERROR}.get(code, 0))
        sure = IRQ_FIELDS
        for value in bits:
            sure &= value
        maybe = 0
        for value in bits:
            maybe |= value
        return sure, maybe

    def check_interrupts(self):
        """IRQ_STATUS from the job ends and the clears, against every read of
        it and every level of irq. An end whose cycle the ports bound only to
        a window leaves its bit open inside that window."""
        change_cycles = [cycle for cycle, _ in self.irq_changes]
        levels = [level for _, level in self.irq_changes]

        def irq_at(cycle):
            index = bisect.bisect_right(change_cycles, cycle) - 1
            return levels[index] if index >= 0 else 0

        for epoch in range(len(self.resets)):
            rise = self.rises[epoch]
            close = self.resets[epoch + 1] if epoch + 1 < len(self.resets) else self.end_cycle
            if rise is None or close is None:
                continue
            held = {self.resets[epoch] + 1}
            held.update(cycle for cycle in change_cycles if self.resets[epoch] < cycle < rise)
            for cycle in sorted(point for point in held if point < rise):
                if irq_at(cycle):
                    self.error(f"cycle {cycle}: irq high in reset")

            runs = [run for run in self.live_jobs(epoch) if run.end_low < NEVER]
            lows = [run.end_low for run in runs]
            highs = [run.end_high for run in runs]
            sure_sum = [[0] for _ in range(3)]
            maybe_sum = [[0] for _ in range(3)]
            for run in runs:
                sure, maybe = self.end_bits(run)
                for bit in range(3):
                    sure_sum[bit].append(sure_sum[bit][-1] + (sure >> bit & 1))
                    maybe_sum[bit].append(maybe_sum[bit][-1] + (maybe >> bit & 1))
            clears = [[accept for clear_epoch, accept, mask in self.irq_clears
                       if clear_epoch == epoch and mask >> bit & 1] for bit in range(3)]
            enables = [(accept, value) for enable_epoch, accept, value in self.enable_writes
                       if enable_epoch == epoch]
            enable_cycles = [accept for accept, _ in enables]

            def status(cycle):
                """Bits set for sure, and bits that may be set, at a cycle."""
                sure, maybe = 0, 0
                for bit in range(3):
                    index = bisect.bisect_left(clears[bit], cycle) - 1
                    cleared = clears[bit][index] if index >= 0 else -1
                    first = bisect.bisect_left(highs, cleared)
                    last = bisect.bisect_left(lows, cycle)
                    if first < last and maybe_sum[bit][last] > maybe_sum[bit][first]:
                        maybe |= 1 << bit
                    first = bisect.bisect_left(lows, cleared)
                    last = bisect.bisect_left(highs, cycle)
                    if first < last and sure_sum[bit][last] > sure_sum[bit][first]:
                        sure |= 1 << bit
                return sure, maybe | sure

            def enable(cycle):
                index = bisect.bisect_left(enable_cycles, cycle) - 1
                return enables[index][1] if index >= 0 else 0

            for read_epoch, cycle, accept, data in self.irq_reads:
                if read_epoch != epoch:
                    continue
                sure, maybe = status(accept)
                if data & ~maybe & IRQ_FIELDS or sure & ~data:
                    self.error(f"cycle {cycle}: IRQ_STATUS {data:x}, the job ends and clears give "
                               f"{sure:x} set and {(maybe & ~sure):x} open")
                if irq_at(accept) != bool(data & enable(accept)):
                    self.error(f"cycle {cycle}: irq {irq_at(accept)} with IRQ_STATUS {data:x} and "
                               f"IRQ_ENABLE {enable(accept):x}")

            points = {rise}
            points.update(cycle for cycle in change_cycles if rise <= cycle <= close)
            points.update(run.end_low + 1 for run in runs)
            points.update(run.end_high + 1 for run in runs)
            points.update(accept + 1 for bit in range(3) for accept in clears[bit])
            points.update(accept + 1 for accept in enable_cycles)
            reported = 0
            for cycle in sorted(point for point in points if rise <= point <= close):
                sure, maybe = status(cycle)
                mask = enable(cycle)
                level = irq_at(cycle)
                if level == bool(sure & mask) or (level and maybe & mask):
                    continue
                reported += 1
                if reported <= MAX_LISTED:
                    self.error(f"cycle {cycle}: irq {level}, IRQ_STATUS from the job ends and "
                               f"clears {sure:x} set and {(maybe & ~sure):x} open, IRQ_ENABLE "
                               f"{mask:x}")
            if reported > MAX_LISTED:
                self.error(f"{reported - MAX_LISTED} more irq levels against the model")

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    def run(self):
        self.parse()
        if self.pending_results is not None:
            self.error(f"results of job {self.pending_results[1]} incomplete in the trace")
        self.attribute()
        for epoch in range(len(self.resets)):
            previous = None
            for run in self.epoch_jobs[epoch]:
                if (epoch, run.number) in self.expect.discards:
                    if run.results is not None:
                        self.error(f"job {run.number}: discarded job reported an end")
                    continue
                last = self.check_job(run, previous)
                if last is not None:
                    previous = (last,)
        self.end_windows()
        self.check_queue()
        self.check_interrupts()
        self.check_values()
        self.check_ports()
        self.check_same()

        # Every RESULT_CODE read shows no end yet or the end of a reported job
        ends = {}
        for run in self.jobs:
            if run.results:
                ends.setdefault(run.epoch, set()).add(run.results[0])
        for epoch, cycle, _, data in self.code_reads:
            if data != 0 and data not in ends.get(epoch, set()):
                self.error(f"cycle {cycle}: RESULT_CODE {data:08x} matches no reported job end")
        for address, value in self.dumps:
            low = self.memory.get(address, 0)
            high = self.memory.get(address + 8, 0)
            if value != (high << 64 | low):
                self.error(f"memory dump at {address:x} reads {value:032x}, expected "
                           f"{high:016x}{low:016x}")
        for (epoch, number) in list(self.expect.ends) + list(self.expect.discards):
            if (epoch, number) not in self.numbered:
                self.error(f"expectation names job {number} after reset {epoch}, never accepted")

        for line in self.figures:
            print(line)
        for text in self.errors[:200]:
            print(f"error {text}")
        print(f"{len(self.jobs)} jobs, {len(self.reads)} reads, {len(self.writes)} write bursts, "
              f"{len(self.errors)} errors")
        print("PASS" if not self.errors else "FAIL")
        return 0 if not self.errors else 1


def main():
    if len(sys.argv) != 3:
        print("usage: check_dtf.py CASE OUT_DIR")
        print("FAIL")
        return 2
    return Checker(sys.argv[1], sys.argv[2]).run()


if __name__ == "__main__":
    sys.exit(main())
