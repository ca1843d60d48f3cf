#!/usr/bin/env python3
# =============================================================================
# gen_quad_cases.py
# Writes the four-instance top-level case files
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_cases  # noqa: E402
import guard_table  # noqa: E402
import tnx_model as tm  # noqa: E402

# -----------------------------------------------------------------------------
# Layout and levels
# -----------------------------------------------------------------------------
RING_REGION    = 0x1000_0000
INST_STRIDE    = 0x0400_0000
CTX_STRIDE     = 0x0010_0000
FULL_SCALE_TAP = 2047.0 * 8192.0 / (2048.0 * tm.DAC_AMPLITUDE)
LATENCY        = 64

ISOLATION_DWELL  = 65536
ISOLATION_SETTLE = 2048
ISOLATION_RAMP   = 1024
ISOLATION_POINTS = 4
ISOLATION_LIMIT  = 0.05
ISOLATION_F0     = 310.0


def mhz(value):
    return tm.hz_to_fcw(value * 1e6)


def bins(count, dwell):
    """Tuning-word offset of a number of window bins."""
    return count * (tm.FCW_MOD // dwell)


def level(dbfs):
    return FULL_SCALE_TAP * 10 ** (dbfs / 20.0)


# =============================================================================
# Case writer for four instances
# =============================================================================
class QuadCase(gen_cases.Case):
    def __init__(self, name, title, seed, timeout):
        super().__init__(name, title)
        self.lines.insert(0, "ninst 4")
        self.current = 0
        self.add(f"seed {seed}")
        self.add(f"timeout {timeout}")
        self.add("reset")

    def inst(self, index):
        if index != self.current:
            self.add(f"inst {index}")
            self.current = index

    def globals(self, inst, ramp_log2=4, latency=LATENCY, guard_min=None, guard_bins=None):
        self.inst(inst)
        self.wr(tm.REG_RAMP, ramp_log2, comment=f"R = {1 << ramp_log2}")
        self.wr(tm.REG_LATENCY, latency, comment=f"LAT = {latency}")
        if guard_min is not None:
            self.wr(tm.REG_GUARD_MIN, guard_min, comment="guard minimum")
        if guard_bins is not None:
            self.wr(tm.REG_GUARD_BINS, guard_bins, comment="guard bins")

    def rings(self, inst, contexts, size_log2=12):
        self.inst(inst)
        for ctx in contexts:
            self.ring(ctx, size_log2, RING_REGION + INST_STRIDE * inst + CTX_STRIDE * ctx)

    def start(self, inst, on=True):
        self.inst(inst)
        self.enable(on)

    def send(self, inst, ctx, **fields):
        self.inst(inst)
        if fields.get("kind", tm.KIND_RL) == tm.KIND_RL:
            fields["mask"] = 1 << inst
        self.submit(ctx, **fields)

    def stop(self, inst, ctx):
        self.inst(inst)
        self.abort(ctx)

    def report(self, inst, contexts):
        self.inst(inst)
        for ctx in contexts:
            self.counters(ctx)

    def wait_idle(self, inst, contexts, timeout):
        self.inst(inst)
        for ctx in contexts:
            self.idle(ctx, timeout)


def own_pair_plant(case, pairs, incident=0.8, reflection=0.3):
    for pair in pairs:
        case.fir(pair, 2 * pair, LATENCY, [incident, 0.04, -0.02])
        case.fir(pair, 2 * pair + 1, LATENCY, [reflection, -0.06, 0.03])


# =============================================================================
# Same word claimed in one cycle
# =============================================================================
def same_word():
    case = QuadCase("quad_same_word", "two instances claim one word in the same cycle", 401, 200000)
    blocker, near_low, near_high, contested = mhz(400), mhz(380), mhz(420), mhz(100)
    case.add("#@ tie 0 1 0 1")
    own_pair_plant(case, (0, 1, 2))
    for inst in range(3):
        case.globals(inst, guard_min=tm.tone_word(mhz(40)) if inst == 2 else None)
        case.rings(inst, (0,))
    case.add("trace dac on")
    case.add("trace adc on")

    case.blank("instance 2 holds 400 MHz with a 40 MHz guard")
    case.start(2)
    case.send(2, 0, f_start=blocker, points=1, dwell=65536, settle=4096, phase=0x1000)
    case.add("wait 400")

    case.blank("380 and 420 MHz wait for it, then both play 100 MHz next")
    for inst, near in ((0, near_low), (1, near_high)):
        case.start(inst)
        case.send(inst, 0, f_start=near, f_stop=contested, points=2, dwell=4096, settle=256, phase=0x2345)
    case.add("waitrec 2 0 1 100000")
    case.add("waitrec 0 0 2 20000")
    case.add("waitrec 1 0 2 20000")
    case.add("trace adc off")
    case.add("trace dac off")
    for inst in range(3):
        case.report(inst, (0,))
    return case.write()


# =============================================================================
# Guards that differ between instances (DR-6)
# =============================================================================
def guard_settings():
    case = QuadCase("quad_guards", "different dwells and guard settings, no conflicting tones together",
                    402, 1500000)
    rng = random.Random(402)
    own_pair_plant(case, range(4))
    settings = [dict(guard_bins=8), dict(guard_bins=1), dict(guard_min=tm.tone_word(mhz(2)), guard_bins=4),
                dict(guard_bins=16)]
    for inst in range(4):
        case.globals(inst, **settings[inst])
        case.rings(inst, range(3))
    case.add("trace dac on")

    case.blank("instance 1 (1 bin) claims 3 bins from instance 0 (8 bins)")
    base = mhz(200)
    case.start(0)
    case.send(0, 0, f_start=base, f_stop=base, points=6, dwell=4096, settle=256)
    case.start(1)
    case.send(1, 0, f_start=base + bins(3, 4096), f_stop=base + bins(3, 4096), points=6, dwell=4096, settle=256)
    case.add("waitrec 0 0 6 100000")
    case.add("waitrec 1 0 6 100000")

    case.blank("every instance sweeps one 10 MHz band with its own dwells")
    case.start(2)
    case.start(3)
    expected = {}
    for inst in range(4):
        for ctx in (1, 2):
            dwell = rng.choice((256, 1024, 4096, 16384))
            f0 = mhz(300 + rng.uniform(0, 10))
            f1 = mhz(300 + rng.uniform(0, 10))
            points = rng.randrange(6, 14)
            case.send(inst, ctx, f_start=f0, f_stop=f1, points=points, dwell=dwell,
                      settle=rng.choice((64, 256, 512)), weight=rng.randrange(1, 16), phase=rng.randrange(65536))
            expected[(inst, ctx)] = points
    for (inst, ctx), points in sorted(expected.items()):
        case.add(f"waitrec {inst} {ctx} {points} 1000000")
    case.add("trace dac off")
    for inst in range(4):
        case.report(inst, range(3))
    return case.write()


# =============================================================================
# Guard settings rewritten while a claim is up
# =============================================================================
def guard_read(case, inst, register, value, comment=None):
    case.inst(inst)
    case.add(f"rd 0x{register:04x} 0x{value:08x}", comment)


def guard_rewrite(case, inst, register, old, new):
    """A guard setting write bracketed by reads, with no point of the instance in flight."""
    case.inst(inst)
    case.add(f"rd 0x{tm.REG_STATUS:04x} 0x0 0x1", "no point in flight")
    guard_read(case, inst, register, old)
    case.wr(register, new, comment="guard minimum" if register == tm.REG_GUARD_MIN else "guard bins")
    guard_read(case, inst, register, new)


def guard_claims():
    case = QuadCase("quad_guard_claims", "guard settings rewritten while claims wait behind a neighbour",
                    409, 600000)
    case.add("#@ claimguards 0")
    case.add("#@ claimguards 1")
    own_pair_plant(case, (0, 1))
    for inst in (0, 1):
        case.globals(inst)
        case.rings(inst, range(3))
    case.add("trace dac on")
    case.add("trace sideband on")

    blocker = mhz(400)
    case.blank("instance 1 holds 400 MHz for about 16,900 cycles")
    case.start(1)
    case.send(1, 0, f_start=blocker, points=1, dwell=65536, settle=1024, phase=0x0400)
    case.add("wait 400")
    case.blank("instance 0 waits 1 MHz away with an urgent claim (guard 8 bins), and GUARD_BINS drops to 2")
    case.start(0)
    case.send(0, 0, f_start=blocker + mhz(1), f_stop=blocker + mhz(5), points=5, dwell=4096, settle=256,
              phase=0x1000)
    case.add("wait 2000")
    case.inst(1)
    case.wr(tm.REG_GUARD_MIN, 0x7FFFFFFF, "slverr", comment="instance 1 has its point in flight")
    guard_rewrite(case, 0, tm.REG_GUARD_BINS, 8, 2)
    case.add("waitrec 1 0 1 100000")
    case.add("waitrec 0 0 5 100000")

    blocker = mhz(600)
    case.blank("the same at 600 MHz with D = 1024, and GUARD_MIN of about 5.3 MHz above 2 bins")
    case.send(1, 1, f_start=blocker, points=1, dwell=65536, settle=1024, phase=0x0800)
    case.add("wait 400")
    case.send(0, 1, f_start=blocker + mhz(1), f_stop=blocker + mhz(4), points=4, dwell=1024, settle=256,
              phase=0x2000)
    case.add("wait 2000")
    guard_rewrite(case, 0, tm.REG_GUARD_MIN, 0, 0x00C00000)
    case.add("waitrec 1 1 1 100000")
    case.add("waitrec 0 1 4 100000")

    blocker = mhz(200)
    case.blank("instance 1 waits 2 MHz from instance 0 with D = 2048, GUARD_BINS drops to 1 and GUARD_MIN rises "
               "to 1.3 MHz")
    case.send(0, 2, f_start=blocker, points=1, dwell=65536, settle=1024, phase=0x0C00)
    case.add("wait 400")
    case.send(1, 2, f_start=blocker + mhz(2), f_stop=blocker + mhz(5), points=4, dwell=2048, settle=256,
              phase=0x3000)
    case.add("wait 2000")
    case.inst(0)
    case.wr(tm.REG_GUARD_BINS, 16, "slverr", comment="instance 0 has its point in flight")
    guard_rewrite(case, 1, tm.REG_GUARD_BINS, 8, 1)
    case.add("wait 100")
    guard_rewrite(case, 1, tm.REG_GUARD_MIN, 0, 0x00300000)
    case.add("waitrec 0 2 1 100000")
    case.add("waitrec 1 2 4 100000")
    case.add("trace sideband off")
    case.add("trace dac off")
    for inst in (0, 1):
        case.report(inst, range(3))
    return case.write()


# =============================================================================
# Deferral bound (DR-8)
# =============================================================================
def served_context():
    case = QuadCase("quad_dr8_served", "a context just served meets a very long neighbour point", 403, 400000)
    conflicting = mhz(500)
    case.add("#@ passover 0 0 4")
    case.add("#@ deferred 0 0 1 1")
    own_pair_plant(case, (0, 1))
    case.globals(0)
    case.rings(0, range(4))
    case.globals(1)
    case.rings(1, (0,))
    case.add("trace dac on")

    case.blank("instance 1 plays 500 MHz for about 66,000 cycles")
    case.start(1)
    case.send(1, 0, f_start=conflicting, points=1, dwell=262144, settle=1024, phase=0x0400)
    case.add("wait 400")

    case.blank("instance 0, four contexts of weight 1; point 1 of context 0 conflicts")
    case.start(0)
    for ctx in (1, 2, 3):
        case.send(0, ctx, f_start=mhz(40 * ctx), f_stop=mhz(40 * ctx + 30), points=30, dwell=256, settle=64)
    case.send(0, 0, f_start=mhz(150), f_stop=conflicting, points=2, dwell=256, settle=64)
    case.add("waitrec 1 0 1 200000")
    for ctx in range(4):
        case.add(f"waitrec 0 {ctx} {2 if ctx == 0 else 30} 100000")
    case.add("trace dac off")
    case.report(0, range(4))
    case.report(1, (0,))
    return case.write()


def continuous_neighbour():
    case = QuadCase("quad_dr8_continuous", "a single-context instance against a continuous neighbour",
                    404, 400000)
    tone = mhz(600)
    case.add("#@ passover 0 0 1")
    case.add("#@ passover 1 0 1")
    own_pair_plant(case, (0, 1))
    for inst in (0, 1):
        case.globals(inst)
        case.rings(inst, (0,))
    case.add("trace dac on")

    case.blank("instance 1 monitors 600 MHz without a gap")
    case.start(1)
    case.send(1, 0, f_start=tone, f_stop=tone, points=40, dwell=1024, settle=256, phase=0x0100)
    case.add("wait 600")

    case.blank("instance 0 has one context 2 bins away")
    case.start(0)
    case.send(0, 0, f_start=tone + bins(2, 1024), f_stop=tone + bins(2, 1024), points=12, dwell=1024,
              settle=256, phase=0x0200)
    case.add("waitrec 0 0 12 200000")
    case.add("waitrec 1 0 40 200000")
    case.add("trace dac off")
    case.report(0, (0,))
    case.report(1, (0,))
    return case.write()


# =============================================================================
# Abort race of two urgent claims (DR-9)
# =============================================================================
def abort_race():
    case = QuadCase("quad_abort_race", "urgent claim replaced by an abort while a neighbour claims", 405,
                    600000)
    rng = random.Random(405)
    held, neighbour = mhz(250), mhz(700)
    replacement = neighbour + bins(1, 256)
    repeats = 24
    neighbour_points = 400
    own_pair_plant(case, (0, 1, 2))
    for inst in range(3):
        case.globals(inst)
    case.rings(0, (0,))
    case.rings(1, (0, 4))
    case.rings(2, (0,))
    case.add("trace dac on")

    case.blank("instance 2 holds 250 MHz for the whole case")
    case.start(2)
    case.send(2, 0, f_start=held, points=1, dwell=1048576, settle=1048576, phase=0x0800)
    case.add("wait 400")

    case.blank("instance 0 plays 700 MHz back to back, one claim every 84 cycles")
    case.start(0)
    case.send(0, 0, f_start=neighbour, f_stop=neighbour, points=neighbour_points, dwell=256, settle=64)
    case.start(1)

    for repeat in range(repeats):
        offset = (7 * repeat + rng.randrange(7)) % 84
        case.blank(f"repeat {repeat}: context 0 urgent at 250 MHz, abort {offset} cycles after context 4 queues")
        case.send(1, 0, f_start=held, points=1, dwell=256, settle=64)
        case.add("wait 40")
        case.send(1, 4, f_start=replacement, points=1, dwell=256, settle=64, phase=0x0100 * repeat)
        case.add(f"wait {offset}")
        case.stop(1, 0)
        case.add(f"waitrec 1 4 {repeat + 1} 20000")

    case.blank("completion")
    case.add(f"waitrec 0 0 {neighbour_points} 200000")
    case.stop(2, 0)
    case.wait_idle(2, (0,), 300000)
    case.add("trace dac off")
    case.report(0, (0,))
    case.report(1, (0, 4))
    return case.write()


# =============================================================================
# Isolation (DR-7)
# =============================================================================
def isolation(name, title, neighbour_on, ramp_case):
    case = QuadCase(name, title, 406 if ramp_case else 407, 600000)
    if neighbour_on:
        base = name.replace("quad_iso_", "quad_iso_base_")
        case.add(f"#@ isolation {base} 0 0 2 {ISOLATION_LIMIT}")
    f0 = mhz(ISOLATION_F0)
    ramp_log2 = ISOLATION_RAMP.bit_length() - 1 if ramp_case else 4
    guard = guard_table.guard_for_ramp(ISOLATION_RAMP) if ramp_case else None

    case.blank("NEXT of pair 1 at -60 dB against a -1 dBFS incident, neighbour near full scale on stream 3")
    case.add("noise 0.5")
    case.fir(0, 0, LATENCY, [level(-1.0)])
    case.fir(0, 1, LATENCY, [level(-10.0)])
    case.fir(0, 3, LATENCY, [level(-61.0)])
    case.fir(1, 2, LATENCY, [level(-6.0)])
    case.fir(1, 3, LATENCY, [level(-1.5)])
    for inst in (0, 1):
        case.globals(inst, ramp_log2=ramp_log2, guard_min=guard,
                     guard_bins=0 if ramp_case and inst == 1 else None)
        case.rings(inst, (0,))
    case.add("trace dac on")

    if ramp_case:
        offset = guard << 16
        case.blank(f"neighbour at the guard minimum ({guard} words), ramping on and off through every capture")
        neighbour = dict(f_start=f0 + offset, f_stop=f0 + offset, points=60, dwell=4096, settle=1024,
                         phase=0x3000)
    else:
        case.blank("steady neighbour 8 bins away, on before the first and after the last capture")
        neighbour = dict(f_start=f0 + bins(8, ISOLATION_DWELL), points=1, dwell=1048576, settle=65536,
                         phase=0x3000)
    case.inst(1)
    case.enable(neighbour_on)
    case.send(1, 0, **neighbour)
    case.add("wait 2000")

    case.start(0)
    case.send(0, 0, kind=tm.KIND_NEXT, mask=0b0010, f_start=f0, f_stop=f0, points=ISOLATION_POINTS,
              dwell=ISOLATION_DWELL, settle=ISOLATION_SETTLE, phase=0x1357)
    case.add(f"waitrec 0 0 {ISOLATION_POINTS} 300000")
    case.stop(1, 0)
    case.wait_idle(1, (0,), 20000)
    case.add("trace dac off")
    case.report(0, (0,))
    return case.write()


# =============================================================================
# Bit identity across instances
# =============================================================================
IDENTITY_SWEEP = dict(f_start=mhz(10), f_stop=mhz(700), points=20, dwell=1024, settle=256, weight=3,
                      phase=0x4000)


def identity(name, others):
    title = "context 3 of instance 0 " + ("with three busy neighbours" if others else "with idle neighbours")
    case = QuadCase(name, title, 408, 800000)
    rng = random.Random(408)
    if others:
        case.add("#@ identical quad_ident_alone 0 3")
    case.fir(0, 0, LATENCY, [0.8, 0.1, -0.05])
    case.fir(0, 1, LATENCY, [0.3, -0.1, 0.05])
    case.fir(0, 3, LATENCY, [0.02, 0.01])
    case.fir(0, 5, LATENCY, [0.006])
    case.fir(0, 7, LATENCY, [0.002, -0.001])
    for pair in (1, 2, 3):
        case.fir(pair, 2 * pair, LATENCY, [0.7, 0.05])
    # One bin of guard keeps the 720 MHz neighbours clear of the 700 MHz top
    # of the sweep under test, so no point is ever deferred and its deferred
    # flag cannot differ between the two runs
    for inst in range(4):
        case.globals(inst, guard_bins=1)
    case.rings(0, (3,))
    for inst in (1, 2, 3):
        case.rings(inst, range(8))
    case.add("trace dac on")

    case.blank("neighbours interleave sweeps between 720 and 800 MHz" if others else "neighbours idle")
    expected = {}
    for inst in (1, 2, 3):
        case.start(inst, others)
        for ctx in range(8):
            low, high = mhz(720 + 10 * ctx), mhz(725 + 10 * ctx)
            points = rng.randrange(5, 16)
            case.send(inst, ctx, f_start=rng.choice((low, high)), f_stop=rng.choice((low, high)), points=points,
                      dwell=rng.choice((256, 512, 1024)), settle=rng.choice((64, 256)),
                      weight=rng.randrange(1, 16), phase=rng.randrange(65536))
            expected[(inst, ctx)] = points

    case.blank("the context under test")
    case.start(0)
    case.send(0, 3, **IDENTITY_SWEEP)
    case.add("waitrec 0 3 20 200000")
    if others:
        for (inst, ctx), points in sorted(expected.items()):
            case.add(f"waitrec {inst} {ctx} {points} 400000")
    case.add("trace dac off")
    case.report(0, (3,))
    return case.write()


GENERATORS = [same_word, guard_settings, guard_claims, served_context, continuous_neighbour, abort_race,
              lambda: isolation("quad_iso_base_steady", "isolation reference, neighbour idle", False, False),
              lambda: isolation("quad_iso_steady", "steady neighbour 8 bins away", True, False),
              lambda: isolation("quad_iso_base_ramp", "isolation reference for the ramping neighbour",
                                False, True),
              lambda: isolation("quad_iso_ramp", "neighbour ramping just outside the guard minimum", True, True),
              lambda: identity("quad_ident_alone", False),
              lambda: identity("quad_ident_mix", True)]


def main():
    os.makedirs(gen_cases.CASE_DIR, exist_ok=True)
    for generator in GENERATORS:
        print(os.path.relpath(generator()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
