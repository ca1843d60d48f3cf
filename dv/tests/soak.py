#!/usr/bin/env python3
# =============================================================================
# soak.py
# Random soak case for the engine at the top level
# =============================================================================

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
import gen_cal_cases  # noqa: E402
import gen_cases  # noqa: E402
import tnx_model as tm  # noqa: E402

# -----------------------------------------------------------------------------
# Memory layout
# -----------------------------------------------------------------------------
RING_REGION  = 0x1000_0000
RING_INST    = 0x0200_0000
RING_CTX     = 0x0040_0000
RING_EPOCH   = 0x0008_0000
LIST_REGION  = 0x0800_0000
LIST_INST    = 0x0010_0000
LIMIT_TABLE  = 0x0700_0000
LIMIT_FAULTY = 0x0710_0000
CAL_TABLE    = 0x0600_0000
CAL_STRIDE   = 0x0002_0000

# Register that the model does not name
REG_LIM_INUSE = 0x0090

# -----------------------------------------------------------------------------
# Budget and limits
# -----------------------------------------------------------------------------
BUDGET_ONE   = 1_000_000
BUDGET_FOUR  = 180_000
POINT_FLOOR  = 64
POINT_EXTRA  = 12
RING_SIZES   = (10, 11, 12)
FILL_SIZES   = (4, 5)
LIMIT_LINES  = (2, 9)
MAX_ROUNDS   = 12
LOAD_POLL    = 40_000
SETTLE_WAIT  = 2_000
EPOCHS       = 8
MAX_RESETS   = 3
ADC_ROUNDS   = 3
HOLD_CHANCE  = 0.8
FAIL_CHANCE  = 0.3
SALVO_STEPS  = {1: (4, 9), 4: (24, 34)}
RESET_CYCLES = (16, 16, 16, 1, 2, 5, 64, 200)
LOAD_LONG    = 200

# Waits on the design take the watchdog limit, which is known only at the end
POLL_MARK    = "@LIMIT@"

# Guard minimum by ramp length, one neighbour edge per capture
GUARD_MIN_TABLE = {16: 0x43310000, 32: 0x29A50000, 64: 0x1C230000, 128: 0x106B0000,
                   256: 0x0B0B0000, 512: 0x06920000, 1024: 0x03C40000}


def mhz(value):
    return tm.hz_to_fcw(value * 1e6)


# =============================================================================
# Case writer
# =============================================================================
class SoakCase(gen_cases.Case):
    def __init__(self, name, title, ninst):
        super().__init__(name, title)
        if ninst > 1:
            self.lines.insert(0, f"ninst {ninst}")
        self.current = 0

    def inst(self, index):
        if index != self.current:
            self.add(f"inst {index}")
            self.current = index

    def save(self, path):
        self.add("end")
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


# =============================================================================
# Per-instance and per-context state of the generator
# =============================================================================
class Ring:
    def __init__(self, inst, ctx, size_log2, epoch):
        self.base = RING_REGION + RING_INST * inst + RING_CTX * ctx + RING_EPOCH * (epoch % EPOCHS)
        self.size_log2 = size_log2
        self.points = 0

    @property
    def size(self):
        return 1 << self.size_log2


class Context:
    def __init__(self, inst, ctx, size_log2, fill):
        self.inst = inst
        self.ctx = ctx
        self.epoch = 0
        self.fill = fill
        self.ring = Ring(inst, ctx, size_log2, 0)
        self.halted = False
        self.consumed = 0
        self.starts = set()

    # Move a start frequency the context has used before to a fresh one.
    # The record checker matches records to points by frequency and index,
    # and it can give a record to the wrong sweep when two cut sweeps of a
    # context start on the same frequency.
    def unique_start(self, fcw):
        while fcw in self.starts:
            fcw = mhz(random.Random(fcw + len(self.starts)).uniform(0.1, 799.9))
        self.starts.add(fcw)
        return fcw


class Instance:
    def __init__(self, index, rng):
        self.index = index
        self.ramp_log2 = 4
        self.latency = 64
        self.lines = set()
        self.active_bank = 0
        self.valid_banks = set()
        fill_ctx = rng.randrange(tm.CONTEXTS)
        self.contexts = [Context(index, c, rng.choice(FILL_SIZES) if c == fill_ctx else rng.choice(RING_SIZES),
                                 c == fill_ctx) for c in range(tm.CONTEXTS)]
        self.list_cursor = LIST_REGION + LIST_INST * index
        self.cycles = 0
        self.reserve = 0
        self.named_lines = set()
        self.bank_in_use = False
        self.held = set()

    def restart(self):
        self.ramp_log2 = 4
        self.latency = 0
        self.lines = set()
        self.active_bank = 0
        self.valid_banks = set()
        self.named_lines = set()
        self.bank_in_use = False
        self.held = set()

    @property
    def ramp(self):
        return 1 << self.ramp_log2


# =============================================================================
# Generator
# =============================================================================
class Soak:
    def __init__(self, seed, ninst, scale=1.0):
        self.seed = seed
        self.rng = random.Random(seed)
        rng = self.rng
        self.ninst = ninst if ninst else (4 if rng.random() < 0.35 else 1)
        self.budget = scale * (BUDGET_FOUR if self.ninst > 1 else BUDGET_ONE)
        self.instances = [Instance(i, rng) for i in range(self.ninst)]
        self.case = SoakCase(f"soak_seed{seed}", f"random soak, seed {seed}, {self.ninst} instance"
                             + ("s" if self.ninst > 1 else ""), self.ninst)
        self.trace_dac = self.ninst > 1 or rng.random() < 0.4
        self.limit_memory = set()
        self.poll_limit = POLL_MARK
        self.read_error_set = False
        self.resets = 0
        self.adc_round = rng.randrange(ADC_ROUNDS) if self.trace_dac else None

    # -------------------------------------------------------------------------
    # Settings
    # -------------------------------------------------------------------------
    def plant(self, inst):
        case, state = self.case, self.instances[inst]
        delay = max(8, state.latency)
        if self.ninst == 1:
            gen_cases.standard_plant(case, delay, reflection=0.25)
        else:
            case.fir(inst, 2 * inst, delay, [0.8, 0.04, -0.02])
            case.fir(inst, 2 * inst + 1, delay, [0.3, -0.06, 0.03])

    def globals(self, inst):
        case, rng, state = self.case, self.rng, self.instances[inst]
        case.inst(inst)
        state.ramp_log2 = rng.choice((4, 4, 4, 5, 6, 7, 8, 9, 10))
        state.latency = rng.choice((64, rng.randrange(8, 1024)))
        case.wr(tm.REG_RAMP, state.ramp_log2, comment=f"R = {state.ramp}")
        case.wr(tm.REG_LATENCY, state.latency, comment=f"LAT = {state.latency}")
        if self.ninst > 1:
            guard = rng.choice((0, GUARD_MIN_TABLE[state.ramp], tm.tone_word(mhz(rng.uniform(0.5, 30)))))
        else:
            guard = rng.choice((0, rng.randrange(1 << 32)))
        case.wr(tm.REG_GUARD_MIN, guard, comment="guard minimum")
        case.wr(tm.REG_GUARD_BINS, rng.randrange(256), comment="guard bins")
        self.plant(inst)

    def limit_line(self, inst, line, comment=None, wait=True, address=None):
        case, rng = self.case, self.rng
        case.inst(inst)
        if address is None:
            address = LIMIT_TABLE + 0x200 * line + 0x2000 * rng.randrange(4)
        if address not in self.limit_memory:
            case.blank(f"limit line at 0x{address:x}")
            for beat in range(32):
                words = [rng.randrange(-30 * 1024, 10 * 1024) & 0xFFFFF for _ in range(4)]
                value = sum(w << (32 * i) for i, w in enumerate(words))
                case.add(f"mem 0x{address + 16 * beat:x} {value:032x}")
            self.limit_memory.add(address)
        case.wr(tm.REG_LIM_ADDR_LO, address & 0xFFFFFFFF)
        case.wr(tm.REG_LIM_ADDR_HI, address >> 32)
        case.wr(tm.REG_LIM_CTRL, 0x100 | line, comment=comment or f"load line {line}")
        if wait:
            case.add(f"poll 0x{tm.REG_LIM_STATUS:04x} 0x{1 << line:x} 0x{(1 << line) | 0x10000:x} {LOAD_POLL}",
                     f"line {line} valid")
        self.instances[inst].lines.add(line)

    def calibration(self, inst, comment=None, points=None, wait=True, refusals=False):
        case, rng, state = self.case, self.rng, self.instances[inst]
        case.inst(inst)
        points = points or rng.choice((2, 3, 16, 64, 200))
        f0 = rng.choice((0, mhz(rng.uniform(0, 100))))
        top = mhz(rng.uniform(500, 900))
        step = max(1, (top - f0) // (points - 1))
        address = CAL_TABLE + CAL_STRIDE * rng.randrange(8)

        case.blank(f"calibration table of {points} points at 0x{address:x}")
        gen_cases.calibration_entries(case, rng, address, points)
        target = 1 - state.active_bank
        gen_cal_cases.calibration_grid(case, address, f0, step, points)
        case.wr(tm.REG_CAL_CTRL, 1, comment=comment or f"load bank {target}")

        # A table of 64 points takes at least 256 read beats, far longer
        # than the writes below, so each of them meets the running load
        if refusals and points >= 64:
            case.wr(tm.REG_CAL_CTRL, 2, "slverr", comment="swap during the load")
            case.wr(tm.REG_CAL_CTRL, 1, "slverr", comment="second load during the load")
            if rng.random() < 0.5:
                case.wr(tm.REG_CAL_CTRL, 3, "slverr", comment="load and swap in one write")
            case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x{8 | state.active_bank:x} 0x9", "load running, no swap")
        state.valid_banks.discard(target)
        if not wait:
            return
        valid = 1 << (1 + target)
        case.add(f"poll 0x{tm.REG_CAL_STATUS:04x} 0x{valid:x} 0x{valid | 8:x} {LOAD_POLL}", f"bank {target} valid")
        state.valid_banks.add(target)

    def swap(self, inst):
        state = self.instances[inst]
        self.case.inst(inst)
        self.case.wr(tm.REG_CAL_CTRL, 2, comment="swap banks")
        state.active_bank = 1 - state.active_bank
        state.bank_in_use = True

    def program_ring(self, context):
        case = self.case
        case.inst(context.inst)
        ring = context.ring
        case.wr(tm.context_register(context.ctx, tm.CR_RING_BASE_LO), ring.base & 0xFFFFFFFF)
        case.wr(tm.context_register(context.ctx, tm.CR_RING_BASE_HI), ring.base >> 32)
        case.wr(tm.context_register(context.ctx, tm.CR_RING_SIZE), ring.size_log2,
                comment=f"ctx {context.ctx}, {ring.size} records")
        context.consumed = 0

    def restart_ring(self, context, size_log2=None):
        context.epoch += 1
        size_log2 = size_log2 if size_log2 else context.ring.size_log2
        context.ring = Ring(context.inst, context.ctx, size_log2, context.epoch)
        context.halted = False
        self.program_ring(context)

    # -------------------------------------------------------------------------
    # Descriptors
    # -------------------------------------------------------------------------
    def timing(self, state):
        rng = self.rng
        dwell = rng.choice((256, 256, 257, 300, 512, 1024, 1024, 2049, 4096, 4099, 8192,
                            rng.randrange(256, 20000)))
        if rng.random() < 0.03:
            dwell = rng.choice((32768, 65536))
        floor = max(tm.SETTLE_MIN, state.ramp)
        settle = rng.choice((floor, floor + rng.randrange(1, 64), floor + rng.randrange(64, 2048)))
        return dwell, settle

    def point_cycles(self, state, dwell, settle):
        return max(POINT_FLOOR, (settle + dwell + state.ramp + 3) // 4) + POINT_EXTRA

    def sweep(self, context, allow_errors, volley=False, points=None, dwell=None, limit=None):
        """One accepted submit; returns the number of records it can write."""
        rng, case = self.rng, self.case
        state = self.instances[context.inst]
        inst = context.inst
        kind = rng.choice((tm.KIND_RL, tm.KIND_NEXT))
        own = 1 << inst
        if kind == tm.KIND_RL:
            mask = own
        else:
            mask = rng.choice([m for m in range(1, 16) if not m & own])
        standard = rng.choice((0, 0, 0, 0, 1, 2, 3, 4))
        drawn, settle = self.timing(state)
        if dwell is None:
            dwell = max(drawn, rng.randrange(2048, 12000)) if volley else drawn
        if limit is None and state.lines and rng.random() < 0.35:
            limit = rng.choice(sorted(state.lines))
        if limit is not None:
            state.named_lines.add(limit)
        common = dict(kind=kind, mask=mask, standard=standard, dwell=dwell, settle=settle,
                      weight=rng.randrange(1, 16), phase=rng.randrange(65536), limit_line=limit,
                      irq=rng.randrange(2))
        per_point = self.point_cycles(state, dwell, settle)
        case.inst(inst)
        # Long dwells get few points, so one sweep never takes the budget
        most = 3 if dwell > 16384 else None
        if rng.random() < 0.25 and not volley and points is None:
            count = min(rng.randrange(1, 17), most or 16)
            bad_entry = allow_errors and rng.random() < 0.15
            read_error = allow_errors and not bad_entry and rng.random() < 0.1

            # The memory model holds one read error window, so a second
            # one in a round would lift the first before its list is read
            read_error = read_error and not self.read_error_set
            address = state.list_cursor
            for i in range(count):
                fcw = rng.choice((mhz(rng.uniform(0.1, 799.9)), 0, tm.FCW_MAX, rng.randrange(tm.FCW_MAX + 1)))
                if i == 0:
                    fcw = context.unique_start(fcw)
                if bad_entry and i == count - 1:
                    fcw = rng.randrange(tm.FCW_MAX + 1, tm.FCW_MOD)
                case.add(f"mem64 0x{address + 8 * i:x} {(rng.randrange(65536) << 48) | fcw:016x}")
            if read_error:
                low = (address + 8 * rng.randrange(count)) & ~15
                case.add(f"axierr rd 0x{low:x} 0x{low + 16:x}")
                self.read_error_set = True
            state.list_cursor += 16 * ((count + 1) // 2) + 64
            case.submit(context.ctx, list_address=address, points=count,
                        comment=f"inst {inst} ctx {context.ctx}: list of {count}", **common)
            records = count if not (bad_entry or read_error) else None
        else:
            length = rng.choice((1, 2, 3, 5, 8, 17, rng.randrange(1, 60)))
            if volley:
                length = rng.randrange(1, 5)
                common["weight"] = rng.randrange(8, 16)
            points = points or min(length, most or length)
            f_start = rng.choice((mhz(rng.uniform(0.1, 800)), 0, tm.FCW_MAX, rng.randrange(tm.FCW_MAX + 1)))
            f_start = context.unique_start(f_start)
            f_stop = rng.choice((mhz(rng.uniform(0.1, 800)), f_start, rng.randrange(tm.FCW_MAX + 1)))
            case.submit(context.ctx, f_start=f_start, f_stop=f_stop, points=points,
                        comment=f"inst {inst} ctx {context.ctx}: {points} points", **common)
            records = points
        count = records if records is not None else 16
        state.cycles += count * per_point
        return records

    def rejected(self, context):
        """A submit that fails one of the descriptor checks."""
        rng, case = self.rng, self.case
        state = self.instances[context.inst]
        own = 1 << context.inst
        fields = dict(kind=tm.KIND_RL, mask=own, f_start=mhz(100), f_stop=mhz(200), points=3,
                      dwell=1024, settle=max(tm.SETTLE_MIN, state.ramp))
        choice = rng.randrange(9)
        if choice == 0:
            fields["kind"] = rng.choice((2, 3))
            reason = "kind"
        elif choice == 1:
            fields["standard"] = rng.randrange(5, 8)
            reason = "standard"
        elif choice == 2:
            fields["points"] = 0
            reason = "no points"
        elif choice == 3:
            fields["dwell"] = rng.choice((0, 255, tm.DWELL_MAX + 1, 0x1FFFFF))
            reason = "dwell"
        elif choice == 4:
            fields["settle"] = rng.choice((0, 63, max(tm.SETTLE_MIN, state.ramp) - 1, tm.SETTLE_MAX + 1))
            reason = "settle"
        elif choice == 5:
            fields["weight"] = 0
            reason = "weight"
        elif choice == 6:
            fields["f_stop"] = rng.randrange(tm.FCW_MAX + 1, tm.FCW_MOD)
            reason = "frequency"
        elif choice == 7:
            fields["list_address"] = LIST_REGION + 8
            reason = "list alignment"
        else:
            fields["kind"] = rng.choice((tm.KIND_RL, tm.KIND_NEXT))
            fields["mask"] = rng.choice([m for m in range(16) if m != own]) if fields["kind"] == tm.KIND_RL \
                else rng.choice([m for m in range(16) if m == 0 or m & own])
            reason = "mask"
        fields.setdefault("weight", rng.randrange(1, 16))
        if fields["weight"] == 0 and choice != 5:
            fields["weight"] = 1
        self.case.inst(context.inst)
        case.submit(context.ctx, response="slverr", comment=f"rejected: {reason}", **fields)

    # -------------------------------------------------------------------------
    # Round
    # -------------------------------------------------------------------------
    def round(self, number):
        rng, case = self.rng, self.case
        case.blank(f"round {number}")
        self.read_error_set = False
        write_error = False
        victim = None
        for state in self.instances:
            state.named_lines = set()
            state.bank_in_use = False
            state.held = set()

        # Record write error on one context's ring
        if rng.random() < 0.25:
            state = rng.choice(self.instances)
            choices = [c for c in state.contexts if not c.fill]
            victim = rng.choice(choices)
            ring = victim.ring
            case.add(f"axierr wr 0x{ring.base:x} 0x{ring.base + 64 * ring.size:x}",
                     f"ring of inst {victim.inst} ctx {victim.ctx}")
            write_error = True

        # Submits
        fills = []
        for state in self.instances:
            for context in state.contexts:
                count = rng.choice((0, 0, 1, 1, 2, 3, 4) if self.ninst == 1 else (0, 0, 1, 1, 2))
                if context is victim:
                    count = max(1, count)
                total = 0
                for _ in range(count):
                    records = self.sweep(context, allow_errors=not (context.fill or context is victim))
                    if context.fill:
                        total += records
                    else:
                        context.ring.points += records if records is not None else 16
                if context.fill and total:
                    fills.append((context, total))
                if rng.random() < 0.06:
                    self.rejected(context)

        adc = number == self.adc_round
        if adc:
            case.add("trace adc on")

        # Events while the sweeps run
        events = rng.randrange(6, 18)
        reset_at = None
        if self.resets < MAX_RESETS and rng.random() < 0.25:
            reset_at = rng.randrange(1, 8)

        # Every seed resets once, at the end of its first round with four
        # instances (which run only one to three rounds) or of its second
        elif self.resets == 0 and number == (0 if self.ninst > 1 else 1):
            reset_at = events - 1
        volleys = {rng.randrange(8) for _ in range(rng.randrange(1, 4) if self.ninst == 1 else rng.randrange(2, 6))}
        salvos = set(rng.sample(range(min(events - 1, 8)), 1 if self.ninst == 1 else 2))

        # Four instances run one to three rounds, so each round holds both
        holds = {rng.randrange(1, 9) for _ in range(rng.randrange(1, 3))} if rng.random() < HOLD_CHANCE else set()
        if self.ninst > 1:
            holds = set(rng.sample(range(1, min(events - 1, 9)), 2))
        fault = rng.randrange(1, 9) if rng.random() < FAIL_CHANCE else None
        cleared = []
        for event in range(events):
            if event == reset_at:
                if not any(e < event for e in salvos):
                    self.salvo(victim)
                case.add(f"wait {rng.randrange(50, 6000)}")
                self.load_before_reset()
                self.reset()
                if adc:
                    case.add("trace adc off")
                return
            if event in volleys:
                self.volley(victim)
            if event in salvos:
                self.salvo(victim)
            state = rng.choice(self.instances)
            if event in holds:
                case.add(f"wait {rng.randrange(20, 4000)}")
                if (rng.random() < 0.5) if self.ninst == 1 else event == min(holds):
                    self.bank_hold(state, victim)
                else:
                    self.line_hold(state, victim)
                continue
            if event == fault and not self.read_error_set:
                case.add(f"wait {rng.randrange(20, 4000)}")
                self.line_fault(state, victim)
                continue
            draw = rng.random()
            case.add(f"wait {rng.randrange(20, 4000)}")
            if draw < 0.45:
                context = rng.choice([c for c in state.contexts if not c.fill and c is not victim])
                case.inst(state.index)
                case.abort(context.ctx, bracket=rng.random() < 0.5)
            elif draw < 0.52:
                case.inst(state.index)
                case.enable(False)
                case.add(f"wait {rng.randrange(10, 3000)}")
                case.enable(True)
            elif draw < 0.58 and len(state.valid_banks) == 2:
                self.swap(state.index)
            elif draw < 0.64 and not state.bank_in_use:
                self.calibration(state.index, comment="load the inactive bank while sweeps run", refusals=True)
            elif draw < 0.70:
                free = [line for line in LIMIT_LINES + (5,) if line not in state.named_lines]
                if free:
                    self.limit_line(state.index, rng.choice(free), comment="load a line no descriptor names")
            elif draw < 0.84:
                cleared.append(self.clear_counters(state, victim))
            elif draw < 0.92:
                case.inst(state.index)
                context = rng.choice(state.contexts)
                for offset in (tm.CR_POINTS_DONE, tm.CR_OVERFLOWS, tm.CR_RING_HEAD, tm.CR_WORST_MARGIN):
                    case.add(f"rdlog 0x{tm.context_register(context.ctx, offset):04x}")
            else:
                case.inst(state.index)
                context = rng.choice(state.contexts)
                case.add(f"rdlog 0x{tm.context_register(context.ctx, tm.CR_STATUS):04x}")
        if adc:
            case.add("trace adc off")

        # Drain of the small rings by tail writes
        for context, total in fills:
            target = context.consumed + total
            while context.consumed < target:
                reach = min(target, context.consumed + context.ring.size - 1)
                case.add(f"waitrec {context.inst} {context.ctx} {reach} {self.poll_limit}")
                if rng.random() < 0.3:
                    case.add(f"wait {rng.randrange(100, 3000)}", "ring full")
                case.inst(context.inst)
                case.wr(tm.context_register(context.ctx, tm.CR_RING_TAIL), reach % context.ring.size)
                context.consumed = reach

        # Halt of the victim
        if victim is not None:
            case.inst(victim.inst)
            status = tm.context_register(victim.ctx, tm.CR_STATUS)
            case.add(f"poll 0x{status:04x} 0x10 0x1f {self.poll_limit}", f"ctx {victim.ctx} halted")
            victim.halted = True
            state = self.instances[victim.inst]
            case.submit(victim.ctx, kind=tm.KIND_RL, mask=1 << victim.inst, f_start=mhz(100), points=1,
                        dwell=1024, settle=max(tm.SETTLE_MIN, state.ramp), weight=1, response="slverr",
                        comment="rejected: ring halted")
            case.add(f"rd 0x{status:04x} 0x{tm.ERR_REC_WRITE << 8 | 0x10:08x} 0x0000ff1f", "code 14, halted")

        self.settle_all()
        if write_error or self.read_error_set:
            case.add("axierr off")

        # Every sweep end releases its bank and line, and the held ones load
        for state in self.instances:
            if not state.held:
                continue
            case.inst(state.index)
            case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x0 0x38", "no bank in use")
            case.add(f"rd 0x{REG_LIM_INUSE:04x} 0x0 0xffff", "no line in use")
            if "bank" in state.held:
                self.calibration(state.index, comment="load the bank the sweep held")
            for line in sorted(h for h in state.held if h != "bank"):
                self.limit_line(state.index, line, comment=f"load line {line} after its sweep ended")

        # Counters cleared in the round, read once every point is written
        for inst, ctx in sorted(set(cleared)):
            case.inst(inst)
            self.read_counters(ctx)

        # Rings that are written again
        for state in self.instances:
            for context in state.contexts:
                if context.halted:
                    self.restart_ring(context)
                elif not context.fill and (context.ring.points > context.ring.size // 2 or rng.random() < 0.05):
                    self.restart_ring(context, rng.choice(RING_SIZES))

    def volley(self, victim):
        """Repeated submit and abort of one context, so aborts meet points in flight."""
        rng, case = self.rng, self.case
        state = rng.choice(self.instances)
        context = rng.choice([c for c in state.contexts if not c.fill and c is not victim])
        case.blank(f"aborts of inst {state.index} ctx {context.ctx} while its points play")
        case.inst(state.index)

        # The first abort empties the queue, so no submit below finds it full
        case.abort(context.ctx, bracket=True)
        for _ in range(rng.randrange(6, 15)):
            cycles_before = state.cycles
            records = self.sweep(context, allow_errors=False, volley=True)
            context.ring.points += records

            # Most of these points are cut or withdrawn, so they count a
            # quarter towards the budget and in full towards the watchdog
            span = max(64, state.cycles - cycles_before)
            state.cycles -= 3 * span // 4
            state.reserve += 3 * span // 4

            # A new point can wait behind others in the pipeline
            case.add(f"wait {rng.randrange(8, 2 * span // records)}")
            case.inst(state.index)
            case.abort(context.ctx, bracket=rng.random() < 0.8)

    def salvo(self, victim):
        """Aborts on every instance together, each timed into its own long point."""
        rng, case = self.rng, self.case
        picks = []
        for state in self.instances:
            choices = [c for c in state.contexts if not c.fill and c is not victim]
            picks.append(rng.choice(choices))
        case.blank("abort salvo on " + ", ".join(f"inst {c.inst} ctx {c.ctx}" for c in picks))
        for context in picks:
            case.inst(context.inst)
            case.abort(context.ctx, bracket=False)
        low, high = SALVO_STEPS[self.ninst]
        for _ in range(rng.randrange(low, high + 1)):
            longest = 0
            for context in picks:
                state = self.instances[context.inst]
                dwell = rng.randrange(8192, 24000)
                cycles_before = state.cycles
                context.ring.points += self.sweep(context, allow_errors=False, volley=True,
                                                  points=rng.randrange(1, 4), dwell=dwell)
                span = state.cycles - cycles_before
                state.cycles -= span
                longest = max(longest, self.point_cycles(state, dwell, 64))

            # The wait lets a point of another context ahead of the salvo
            # finish and ends mostly inside the salvo's own first point
            wait = rng.randrange(longest // 4, longest + longest // 4)
            case.add(f"wait {wait}")
            for context in picks:
                case.inst(context.inst)
                case.abort(context.ctx, bracket=rng.random() < 0.5)
            for state in self.instances:
                state.cycles += wait // 2
                state.reserve += wait

    def bank_hold(self, state, victim):
        """A load refused because a running sweep holds the inactive bank."""
        rng, case = self.rng, self.case
        context = rng.choice([c for c in state.contexts if not c.fill and c is not victim])
        held = state.active_bank
        case.blank(f"inst {state.index} ctx {context.ctx} holds bank {held} across a swap")
        case.inst(state.index)
        case.abort(context.ctx, bracket=True)
        case.idle(context.ctx, self.poll_limit)

        # The model binds a sweep submitted to an idle context before any
        # later swap, and the design starts it up to 1,147 cycles after the
        # submit, so every earlier submit must have started before the swap
        case.add("wait 1200")
        points = rng.randrange(2, 6)
        address = CAL_TABLE + CAL_STRIDE * rng.randrange(8)
        f0 = rng.choice((0, mhz(rng.uniform(0, 100))))
        gen_cal_cases.calibration_grid(case, address, f0, max(1, (mhz(800) - f0) // 63), 64)
        context.ring.points += self.sweep(context, allow_errors=False, points=points,
                                          dwell=rng.randrange(4096, 16384))
        status = tm.context_register(context.ctx, tm.CR_STATUS)
        case.add(f"poll 0x{status:04x} 0x1 0xf {self.poll_limit}", f"ctx {context.ctx} started on bank {held}")
        self.swap(state.index)

        # The first point alone plays for over 1,000 cycles, so the bank is
        # still held when the load is written
        case.wr(tm.REG_CAL_CTRL, 1, "slverr", comment=f"bank {held} is in use")
        use = 1 << (4 + held)
        case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x{use | (1 - held):x} 0x{use | 1:x}", f"bank {held} in use")
        if rng.random() < 0.5:
            case.add(f"wait {rng.randrange(0, 3000)}")
            case.abort(context.ctx, bracket=rng.random() < 0.5)
        state.held.add("bank")

    def line_hold(self, state, victim):
        """A limit load refused because an accepted descriptor names the line."""
        rng, case = self.rng, self.case
        free = sorted(state.lines - state.named_lines)
        if free:
            line = rng.choice(free)
        else:
            line = rng.choice(sorted(set(range(16)) - state.named_lines))
            self.limit_line(state.index, line, comment=f"load line {line} for the hold")
        context = rng.choice([c for c in state.contexts if not c.fill and c is not victim])
        case.blank(f"inst {state.index} ctx {context.ctx} names line {line} during a load")
        case.inst(state.index)
        case.abort(context.ctx, bracket=True)
        context.ring.points += self.sweep(context, allow_errors=False, points=rng.randrange(1, 6),
                                          dwell=rng.randrange(4096, 16384), limit=line)
        case.inst(state.index)
        case.wr(tm.REG_LIM_CTRL, 0x100 | line, "slverr", comment=f"line {line} is in use")
        case.add(f"rd 0x{REG_LIM_INUSE:04x} 0x{1 << line:x} 0x{1 << line:x}", f"line {line} in use")
        if rng.random() < 0.5:
            case.add(f"wait {rng.randrange(0, 3000)}")
            case.abort(context.ctx, bracket=rng.random() < 0.5)
        state.held.add(line)

    def line_fault(self, state, victim):
        """A line left invalid by a read error, then a submit naming it."""
        rng, case = self.rng, self.case
        free = sorted(set(range(16)) - state.named_lines)
        line = rng.choice(free)
        context = rng.choice([c for c in state.contexts if not c.fill and c is not victim])
        address = LIMIT_FAULTY + 0x200 * line
        case.blank(f"inst {state.index}: line {line} loaded from a failing read")
        case.add(f"axierr rd 0x{address:x} 0x{address + 0x200:x}")
        self.read_error_set = True
        self.limit_line(state.index, line, comment="load that fails", wait=False, address=address)
        state.lines.discard(line)
        failed = 1 << 17
        case.add(f"poll 0x{tm.REG_LIM_STATUS:04x} 0x{failed:x} 0x{failed | 0x10000 | (1 << line):x} "
                 f"{LOAD_POLL}", f"line {line} invalid")

        # Code 11 comes after the queue check, so the queue is emptied first
        case.abort(context.ctx, bracket=False)
        settle = max(tm.SETTLE_MIN, state.ramp)
        case.submit(context.ctx, kind=tm.KIND_RL, mask=1 << state.index, f_start=mhz(100), points=1,
                    dwell=1024, settle=settle, weight=1, limit_line=line, response="slverr",
                    comment="rejected: limit line not valid")
        status = tm.context_register(context.ctx, tm.CR_STATUS)
        case.add(f"rd 0x{status:04x} 0x{tm.ERR_LINE_BUSY << 8:08x} 0x0000ff00", "code 11")

    def clear_counters(self, state, victim):
        """Counter clears of one context; STATUS only where no halt is awaited."""
        rng, case = self.rng, self.case
        context = rng.choice(state.contexts)
        case.inst(state.index)
        offsets = [o for o in tm.COUNTER_OFFSETS if rng.random() < 0.6] or [tm.CR_POINTS_DONE]
        for offset in offsets:
            case.wr(tm.context_register(context.ctx, offset), rng.randrange(1 << 32), comment="clear")
        if context is not victim and rng.random() < 0.3:
            case.wr(tm.context_register(context.ctx, tm.CR_STATUS), 0, comment="clear the error code")
        if rng.random() < 0.5:
            case.add(f"wait {rng.randrange(0, 2000)}")
            self.read_counters(context.ctx)
        return state.index, context.ctx

    def read_counters(self, ctx):
        for offset in tm.COUNTER_OFFSETS + (tm.CR_RING_HEAD,):
            self.case.add(f"rdlog 0x{tm.context_register(ctx, offset):04x}")

    # -------------------------------------------------------------------------
    # Reset in mid-traffic
    # -------------------------------------------------------------------------
    def reset(self):
        rng, case = self.rng, self.case
        self.resets += 1
        cycles = rng.choice(RESET_CYCLES)
        first = self.case.current
        guard_bins = {}
        draw = rng.random()
        if draw < 0.3:
            case.add(f"resetrd {cycles} 0x{tm.REG_STATUS:04x} 0x{first << 4:08x} 0x00000037",
                     "reset, then a read in its first cycle")
        elif draw < 0.6:
            guard_bins[first] = rng.randrange(256)
            case.add(f"resetwr {cycles} 0x{tm.REG_GUARD_BINS:04x} 0x{guard_bins[first]:08x}",
                     "reset, then a write in its first cycle")
        else:
            case.add(f"reset {cycles}", "reset while points fly")
        case.add("axierr off")
        self.read_error_set = False

        # Reset values
        for state in self.instances:
            state.restart()
            case.inst(state.index)
            case.add(f"rd 0x{tm.REG_STATUS:04x} 0x{state.index << 4:08x} 0x00000037", "reset state")
            for addr, value in ((tm.REG_CTRL, 0), (tm.REG_RAMP, 4), (tm.REG_LATENCY, 0), (tm.REG_GUARD_MIN, 0),
                                (tm.REG_GUARD_BINS, guard_bins.get(state.index, 8)), (tm.REG_IRQ_STATUS, 0),
                                (tm.REG_IRQ_ENABLE, 0), (tm.REG_CAL_STATUS, 0), (tm.REG_LIM_STATUS, 0),
                                (REG_LIM_INUSE, 0)):
                case.add(f"rd 0x{addr:04x} 0x{value:08x}")
            context = rng.choice(state.contexts)
            for offset, value in ((tm.CR_RING_BASE_LO, 0), (tm.CR_RING_SIZE, 4), (tm.CR_RING_HEAD, 0),
                                  (tm.CR_RING_TAIL, 0), (tm.CR_STATUS, 0), (tm.CR_POINTS_DONE, 0),
                                  (tm.CR_DEFERRALS, 0), (tm.CR_OVERFLOWS, 0), (tm.CR_WORST_MARGIN, tm.MARGIN_MAX)):
                case.add(f"rd 0x{tm.context_register(context.ctx, offset):04x} 0x{value:08x}")

        # Settings, rings, tables and enable again
        case.blank("set up again after the reset")
        for state in self.instances:
            self.globals(state.index)
            case.wr(tm.REG_IRQ_ENABLE, rng.randrange(1 << 20))
            for context in state.contexts:
                context.consumed = 0
                self.restart_ring(context)
                context.ring.points = 0
            for line in LIMIT_LINES:
                if rng.random() < 0.7:
                    self.limit_line(state.index, line)
            if rng.random() < 0.5:
                self.calibration(state.index)
                if rng.random() < 0.8:
                    self.swap(state.index)
        for state in self.instances:
            case.inst(state.index)
            case.enable()

    def load_before_reset(self):
        """A calibration or limit load that the reset meets while it runs."""
        rng, case = self.rng, self.case
        state = rng.choice(self.instances)
        draw = rng.random()
        if draw < 0.4 and not state.bank_in_use:
            self.calibration(state.index, comment="load that the reset cuts", points=LOAD_LONG, wait=False)
            case.add(f"rd 0x{tm.REG_STATUS:04x} 0x2 0x2", "calibration load running")
            case.add(f"wait {rng.randrange(1, 400)}")
        elif draw < 0.8:
            free = [line for line in range(16) if line not in state.named_lines]

            # A line takes 32 read beats, so a reset within 16 cycles of the
            # write response meets its load
            self.limit_line(state.index, rng.choice(free), comment="load that the reset cuts", wait=False)
            case.add(f"wait {rng.randrange(1, 16)}")

    def settle_all(self):
        case = self.case
        for state in self.instances:
            case.inst(state.index)
            for context in state.contexts:
                case.idle(context.ctx, self.poll_limit)
            case.add(f"poll 0x{tm.REG_STATUS:04x} 0x0 0x1 {self.poll_limit}", "no point in flight")

            # STATUS[0] falls before the last record's write response, and
            # a ring write is refused until that response, so wait it out
            # (soak_ring_write_status keeps the case).
            case.add(f"wait {SETTLE_WAIT}")

    def between_rounds(self):
        rng, case = self.rng, self.case
        for state in self.instances:
            draw = rng.random()
            if draw < 0.2:
                case.blank(f"new settings for instance {state.index}")
                self.globals(state.index)
            elif draw < 0.3:
                self.calibration(state.index)
                if rng.random() < 0.7:
                    self.swap(state.index)
            elif draw < 0.4:
                self.limit_line(state.index, rng.choice(LIMIT_LINES))

    # -------------------------------------------------------------------------
    # Whole case
    # -------------------------------------------------------------------------
    def generate(self):
        rng, case = self.rng, self.case
        case.add(f"seed {self.seed}")
        timeout_line = len(case.lines)
        case.add("timeout 0")
        case.add("reset")
        case.add("noise 0.5")
        case.add("axilat " + " ".join(str(v) for v in sorted((rng.randrange(1, 20), rng.randrange(1, 80)))))
        for channel in ("aw", "w", "b", "ar", "r"):
            case.add(f"axibp {channel} {rng.choice((0, rng.randrange(5, 50), rng.randrange(50, 90)))}")

        case.blank("settings and rings")
        for state in self.instances:
            self.globals(state.index)
            case.wr(tm.REG_IRQ_ENABLE, rng.randrange(1 << 20))
            for context in state.contexts:
                self.program_ring(context)
            for line in LIMIT_LINES:
                if rng.random() < 0.7:
                    self.limit_line(state.index, line)
            if rng.random() < 0.5:
                self.calibration(state.index)
                if rng.random() < 0.8:
                    self.swap(state.index)
        if self.trace_dac:
            case.add("trace dac on")
        for state in self.instances:
            case.inst(state.index)
            case.enable()

        rounds = 0
        while rounds < MAX_ROUNDS and max(s.cycles for s in self.instances) < self.budget:
            if rounds:
                self.between_rounds()
            self.round(rounds)
            rounds += 1
        if self.trace_dac:
            case.add("trace dac off")
        case.blank("counters")
        for state in self.instances:
            case.inst(state.index)
            for context in state.contexts:
                self.read_counters(context.ctx)

        longest = max(s.cycles for s in self.instances)
        timeout = 4 * max(s.cycles + s.reserve for s in self.instances) + 400_000
        case.lines[timeout_line] = f"timeout {timeout}"
        case.lines = [line.replace(POLL_MARK, str(timeout)) for line in case.lines]
        return rounds, longest


def main():
    parser = argparse.ArgumentParser(description="Write one random soak case")
    parser.add_argument("seed", type=int)
    parser.add_argument("output")
    parser.add_argument("--ninst", type=int, choices=(1, 4))
    parser.add_argument("--scale", type=float, default=1.0, help="share of the normal busy-cycle budget")
    args = parser.parse_args()
    soak = Soak(args.seed, args.ninst, args.scale)
    rounds, cycles = soak.generate()
    soak.case.save(args.output)
    print(f"{args.output}: {soak.ninst} instance(s), {rounds} rounds, about {cycles} busy cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
