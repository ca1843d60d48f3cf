#!/usr/bin/env python3
# =============================================================================
# gen_meet_cases.py
# Writes the counter clear cases timed against their events
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tnx_calflow as cf  # noqa: E402
import tnx_model as tm  # noqa: E402
from gen_cases import Case, ctx_reg, mhz  # noqa: E402
from gen_cal_cases import (calibration_grid, calibration_load, calibration_swap,  # noqa: E402
                           calibration_wait, identity_terms, limit_load, limit_wait, memory_image)
from gen_quad_cases import QuadCase, own_pair_plant  # noqa: E402

# -----------------------------------------------------------------------------
# Case layout
# -----------------------------------------------------------------------------
CAL_TABLE    = 0x0600_0000
LIMIT_TABLE  = 0x0700_0000
LIMIT_LINE   = 2
LIMIT_LEVEL  = 2048
LATENCY      = 64
POINT_DWELL  = 256
POINT_SETTLE = 64
WEIGHT       = 1 << 24
MASK_OWN     = 1 << 8
LIMIT_ON     = 1 << 14

# Clears and reads of POINTS_DONE around the record response in cycle Y.
# The register block takes a clear two cycles after its AW and W and counts
# the response in Y + 1, so a clear taken before Y keeps the record.
POINTS_OFFSETS  = (-3, -2, -1, 0, 1)
POINTS_REPEATS  = (-1, -1, 0)

# WORST_MARGIN reads and clears counted from the first DAC word of the
# point, and reads counted from a clear. The span holds the margin update
# of the point, about 200 cycles after its first DAC word, with room on
# either side, so a design with other pipeline latency still meets it.
WORST_OFFSETS   = range(175, 226)
WORST_LEADS     = range(-2, 7)


def staging(case, ctx, word0, fcw):
    """Descriptor words 0 to 6 of a one-point sweep; a DESC7 write submits."""
    words = [word0, 1 << 16, fcw & 0xFFFFFFFF, fcw >> 32, fcw & 0xFFFFFFFF, fcw >> 32, POINT_DWELL]
    for i, word in enumerate(words):
        case.wr(ctx_reg(ctx, 4 * i), word)


def submit(case, ctx):
    case.wr(ctx_reg(ctx, tm.CR_DESC7), POINT_SETTLE, comment=f"ctx {ctx}: one point")


def settle_down(case, ctx, records=None):
    """The context is idle once its last point is selected, so a case that
    needs the record written waits for it as well."""
    if records is not None:
        case.add(f"waitrec 0 {ctx} {records} 20000")
    case.idle(ctx, 20000)
    case.add("wait 20")


# =============================================================================
# POINTS_DONE
# =============================================================================
def ctl_clear_points_meet():
    case = Case("ctl_clear_points_meet", "POINTS_DONE clears taken beside the response of a record")
    case.setup(seed=73, timeout=400000, latency=LATENCY)
    for ctx in (0, 5):
        case.ring(ctx, size_log2=8)
    case.enable()
    staging(case, 0, WEIGHT | MASK_OWN, mhz(100))
    staging(case, 5, WEIGHT | MASK_OWN, mhz(330))
    points_done = {ctx: ctx_reg(ctx, tm.CR_POINTS_DONE) for ctx in (0, 5)}

    trials = [(0, offset) for offset in POINTS_OFFSETS + POINTS_REPEATS]
    trials += [(5, offset) for offset in POINTS_OFFSETS]
    for ctx, offset in trials:
        kept = offset < 0
        case.blank(f"ctx {ctx}: clear taken at Y {offset:+d}, the record "
                   + ("counts after it" if kept else "is cleared"))
        case.wr(points_done[ctx], 0)
        case.add(f"rd 0x{points_done[ctx]:04x} 0x0")
        submit(case, ctx)
        case.add(f"bwr {ctx} {offset} 0x{points_done[ctx]:04x} 0x0")
        settle_down(case, ctx)
        case.add(f"rd 0x{points_done[ctx]:04x} 0x{int(kept):x}")

    return case.write()


# =============================================================================
# WORST_MARGIN
# =============================================================================
def ctl_clear_worst_meet():
    case = Case("ctl_clear_worst_meet", "WORST_MARGIN clears taken beside the margin update of a point")
    case.setup(seed=79, timeout=900000, latency=LATENCY)
    case.fir(0, 0, LATENCY, [0.8, 0.05, -0.02])
    case.fir(0, 1, LATENCY, [0.3, -0.06, 0.02])

    case.blank("identity terms over the whole band and a flat limit line")
    table = [identity_terms(), identity_terms()]
    memory_image(case, cf.table_lines(CAL_TABLE, [cf.point_block(t) for t in table]))
    memory_image(case, cf.limit_lines(LIMIT_TABLE, [LIMIT_LEVEL] * 128))
    calibration_grid(case, CAL_TABLE, 0, tm.FCW_MAX, len(table))
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    limit_load(case, LIMIT_LINE, LIMIT_TABLE)
    limit_wait(case)
    case.ring(0, size_log2=10)
    case.enable()
    staging(case, 0, WEIGHT | MASK_OWN | LIMIT_ON | (LIMIT_LINE << 16), mhz(120))
    worst = ctx_reg(0, tm.CR_WORST_MARGIN)

    # Each read of the first pass finds the margin of its point in place,
    # and a read paired with a clear of it follows
    records = 0
    leads = list(WORST_LEADS)
    case.blank("reads that find the cycle of the margin update, and of a clear")
    for n, offset in enumerate(WORST_OFFSETS):
        records += 1
        case.wr(worst, 0)
        submit(case, 0)
        case.add(f"dacrd {offset} 0x{worst:04x}")
        settle_down(case, 0, records)
        case.add(f"rdlog 0x{worst:04x}")
        if n < len(leads):
            case.add(f"wrrd {leads[n]} 0x{worst:04x} 0x0 0x{worst:04x}")

    case.blank("clears taken across the margin update")
    for offset in WORST_OFFSETS:
        records += 1
        case.wr(worst, 0)
        submit(case, 0)
        case.add(f"dacwr {offset} 0x{worst:04x} 0x0")
        settle_down(case, 0, records)
        case.add(f"rdlog 0x{worst:04x}")
    case.lines.append("#@ worstmeet 0 0")
    return case.write()


# =============================================================================
# OVERFLOWS
# =============================================================================
# The head point of a context whose ring is full counts once in OVERFLOWS.
# Its submit and the clear are both timed from the first DAC word of a long
# point on ctx 0, so that the clear can be placed at any cycle near the count.
OVERFLOW_SUBMIT  = 1
OVERFLOW_OFFSETS = range(1, 121)
OVERFLOW_DWELL   = 1024

# Clears of a counted point with a read LEAD cycles after the clear's AW and
# W find the first read that sees a clear. The other clears each carry a
# read one cycle after their AW and W. It lands in the cycle in which the
# clear acts as long as the write response rises four cycles after AW and W,
# as it does in timed.log, and the checker fails a trial whose read lands
# elsewhere.
OVERFLOW_LEADS   = range(-2, 7)
OVERFLOW_WAITS   = range(1, 121)
OVERFLOW_BESIDE  = 1


def fill_ring(case, ctx, frequency):
    case.ring(ctx, size_log2=4)
    case.submit(ctx, points=15, f_start=frequency, f_stop=frequency, dwell=POINT_DWELL,
                settle=POINT_SETTLE, comment=f"ctx {ctx}: fifteen points fill its ring")
    case.add(f"waitrec 0 {ctx} 15 200000")
    case.idle(ctx, 20000)


def ctl_clear_overflows_meet():
    case = Case("ctl_clear_overflows_meet", "OVERFLOWS clears taken beside the count of a head point")
    case.setup(seed=83, timeout=900000, latency=LATENCY)
    case.ring(0, size_log2=10)
    case.enable()
    fill_ring(case, 2, mhz(200))
    fill_ring(case, 3, mhz(260))
    overflows = {ctx: ctx_reg(ctx, tm.CR_OVERFLOWS) for ctx in (2, 3)}

    case.blank("ctx 3 keeps a head point waiting on its full ring")
    staging(case, 3, WEIGHT | MASK_OWN, mhz(260))
    submit(case, 3)
    case.add("wait 200")
    case.add(f"rdlog 0x{overflows[3]:04x}")

    words = [WEIGHT | MASK_OWN, 1 << 16, mhz(100) & 0xFFFFFFFF, mhz(100) >> 32,
             mhz(100) & 0xFFFFFFFF, mhz(100) >> 32, OVERFLOW_DWELL]
    for i, word in enumerate(words):
        case.wr(ctx_reg(0, 4 * i), word)
    staging(case, 2, WEIGHT | MASK_OWN, mhz(200))

    own = overflows[2]
    trials = [("dacrd", 2, offset) for offset in OVERFLOW_OFFSETS]
    trials += [("dacwr", 2, offset) for offset in OVERFLOW_OFFSETS]
    trials += [("dacwr", 3, offset) for offset in OVERFLOW_OFFSETS]
    trials += [("seen", 2, lead) for lead in OVERFLOW_LEADS]
    trials += [("beside", 2, wait) for wait in OVERFLOW_WAITS]
    for kind, target, offset in trials:
        if kind == "dacrd":
            case.blank(f"read at + {offset} from the submit of ctx 2")
        elif kind == "dacwr":
            case.blank(f"clear of ctx {target} at + {offset} from the submit of ctx 2")
        elif kind == "seen":
            case.blank(f"clear of the counted point, read at {offset:+d} from the clear")
        else:
            case.blank(f"clear after a wait of {offset}, read in the cycle in which it acts")
        case.wr(overflows[2], 0)
        submit(case, 0)
        case.add(f"dacwr {OVERFLOW_SUBMIT} 0x{ctx_reg(2, tm.CR_DESC7):04x} 0x{POINT_SETTLE:x}")
        if kind == "dacrd":
            case.add(f"dacrd {offset} 0x{own:04x}")
        elif kind == "dacwr":
            case.add(f"dacwr {offset} 0x{overflows[target]:04x} 0x0")
        elif kind == "seen":
            case.add("wait 200")
            case.add(f"rdlog 0x{own:04x}")
            case.add(f"wrrd {offset} 0x{own:04x} 0x0 0x{own:04x}")
        else:
            case.add(f"wait {offset}")
            case.add(f"wrrd {OVERFLOW_BESIDE} 0x{own:04x} 0x0 0x{own:04x}")
        case.add("wait 100")
        case.abort(2, bracket=False)
        settle_down(case, 0)
        case.add(f"rdlog 0x{overflows[2]:04x}")
        case.add(f"rdlog 0x{overflows[3]:04x}")
    case.lines.append("#@ overmeet 0 2 3")
    return case.write()


# =============================================================================
# DEFERRALS
# =============================================================================
# Instance 1 holds a long point at BLOCKER_MHZ. On instance 0, ctx 2 plays two
# points far from it, and ctx 1 is submitted one cycle after the first DAC
# word of the first. At the selection of the second point ctx 1 is the
# candidate by its weight but conflicts, so ctx 2 plays instead and ctx 1
# counts one deferral. It is aborted during the second point, before the
# next selection would make it urgent.
BLOCKER_MHZ     = 400.0
BLOCKER_DWELL   = 1 << 20
BLOCKER_SETTLE  = 1 << 20
DEFERRED_MHZ    = 405.0
DEFERRED_DWELL  = 512
DEFERRED_WEIGHT = 4
PLAYED_MHZ      = (100.0, 110.0)
PLAYED_DWELL    = 1024

# The count falls near the end of the first point of ctx 2, about 267
# cycles after the submit of ctx 1. The timed read or clear after the submit,
# and the wait, count from the end of the submit's access, about ten cycles
# after it is taken. Each span puts the count near its middle with 40 cycles
# on either side.
DEFER_OFFSETS   = range(216, 297)
DEFER_LEADS     = range(-2, 7)
DEFER_WAITS     = range(215, 296)
DEFER_BESIDE    = 1
DEFER_SEEN_WAIT = 330
DEFER_ABORT     = 40


def ctl_clear_deferrals_meet():
    case = QuadCase("ctl_clear_deferrals_meet", "DEFERRALS clears taken beside the deferral of a head point",
                    89, 1200000)
    own_pair_plant(case, (0, 1))
    for inst in (0, 1):
        case.globals(inst, ramp_log2=4, latency=LATENCY)
    case.rings(0, (1, 2), size_log2=10)
    case.rings(1, (0,), size_log2=4)
    case.add("trace dac on")
    for inst in (0, 1):
        case.start(inst)

    case.blank(f"instance 1 holds {BLOCKER_MHZ:g} MHz for the whole case")
    case.send(1, 0, f_start=mhz(BLOCKER_MHZ), points=1, dwell=BLOCKER_DWELL, settle=BLOCKER_SETTLE)
    case.add(f"waitdac 1 0x{mhz(BLOCKER_MHZ):x} 0 100 20000")

    case.blank("staging of the deferred and the played sweeps")
    case.inst(0)
    tone = mhz(DEFERRED_MHZ)
    deferred = [DEFERRED_WEIGHT << 24 | MASK_OWN, 1 << 16, tone & 0xFFFFFFFF, tone >> 32,
                tone & 0xFFFFFFFF, tone >> 32, DEFERRED_DWELL]
    low, high = (mhz(f) for f in PLAYED_MHZ)
    played = [WEIGHT | MASK_OWN, 2 << 16, low & 0xFFFFFFFF, low >> 32, high & 0xFFFFFFFF, high >> 32, PLAYED_DWELL]
    for ctx, words in ((1, deferred), (2, played)):
        for i, word in enumerate(words):
            case.wr(ctx_reg(ctx, 4 * i), word)

    own = ctx_reg(1, tm.CR_DEFERRALS)
    others = {"played": ctx_reg(2, tm.CR_DEFERRALS), "overflows": ctx_reg(1, tm.CR_OVERFLOWS)}
    trials = [("dacrd", own, offset) for offset in DEFER_OFFSETS]
    trials += [("dacwr", own, offset) for offset in DEFER_OFFSETS]
    trials += [("dacwr", others["played"], offset) for offset in DEFER_OFFSETS]
    trials += [("dacwr", others["overflows"], offset) for offset in DEFER_OFFSETS]
    trials += [("seen", own, lead) for lead in DEFER_LEADS]
    trials += [("beside", own, wait) for wait in DEFER_WAITS]
    records = 0
    for kind, target, offset in trials:
        if kind == "dacrd":
            case.blank(f"read at + {offset} after the submit of ctx 1")
        elif kind == "dacwr":
            case.blank(f"clear of 0x{target:04x} at + {offset} after the submit of ctx 1")
        elif kind == "seen":
            case.blank(f"clear of the counted deferral, read at {offset:+d} from the clear")
        else:
            case.blank(f"clear after a wait of {offset}, read in the cycle in which it acts")
        records += 2
        case.wr(own, 0)
        case.wr(ctx_reg(2, tm.CR_DESC7), POINT_SETTLE, comment="ctx 2: two points")
        case.add(f"dacwr 1 0x{ctx_reg(1, tm.CR_DESC7):04x} 0x{POINT_SETTLE:x}")
        if kind == "dacrd":
            case.add(f"dacrd {offset} 0x{own:04x}")
        elif kind == "dacwr":
            case.add(f"dacwr {offset} 0x{target:04x} 0x0")
        elif kind == "seen":
            case.add(f"wait {DEFER_SEEN_WAIT}")
            case.add(f"rdlog 0x{own:04x}")
            case.add(f"wrrd {offset} 0x{own:04x} 0x0 0x{own:04x}")
        else:
            case.add(f"wait {offset}")
            case.add(f"wrrd {DEFER_BESIDE} 0x{own:04x} 0x0 0x{own:04x}")
        case.add(f"wait {DEFER_ABORT}")
        case.abort(1, bracket=False)
        settle_down(case, 2, records)
        for address in (own, *others.values()):
            case.add(f"rdlog 0x{address:04x}")

    case.blank("instance 1 lets go")
    case.stop(1, 0)
    case.idle(0, 20000)
    case.lines.append("#@ defermeet 0 1 2")
    return case.write()


# =============================================================================
# Main
# =============================================================================
GENERATORS = [ctl_clear_points_meet, ctl_clear_worst_meet, ctl_clear_overflows_meet, ctl_clear_deferrals_meet]


def main():
    for generator in GENERATORS:
        print(os.path.relpath(generator()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
