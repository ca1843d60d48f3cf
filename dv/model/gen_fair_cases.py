#!/usr/bin/env python3
# =============================================================================
# gen_fair_cases.py
# Writes the fairness and deferral top-level case files
# =============================================================================

import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_cases  # noqa: E402
import gen_quad_cases as quad  # noqa: E402
import tnx_model as tm  # noqa: E402

# -----------------------------------------------------------------------------
# Shortest point and band layout
# -----------------------------------------------------------------------------
SETTLE       = 64
DWELL        = 256
RAMP_LOG2    = 4
CONTEXTS     = 8
BAND_LOW     = 12.0
BAND_PITCH   = 97.0
BAND_WIDTH   = 88.0
SPARE_POINTS = 12

# A sweep's first point is ready some time after its submit, which the
# specification does not bound, so the enable waits for all eight.
READY_WAIT   = 2000
FAIR_SPAN    = 1024
DEFER_SPAN   = 480


def mhz(value):
    return tm.hz_to_fcw(value * 1e6)


class FairCase(quad.QuadCase):
    def __init__(self, name, title, seed, timeout, instances):
        gen_cases.Case.__init__(self, name, title)
        if instances > 1:
            self.lines.insert(0, f"ninst {instances}")
        self.current = 0
        self.add(f"seed {seed}")
        self.add(f"timeout {timeout}")
        self.add("reset")


def band(ctx, rng):
    """Linear sweep over the context's own band, in a random direction."""
    low = mhz(BAND_LOW + BAND_PITCH * ctx)
    high = mhz(BAND_LOW + BAND_PITCH * ctx + BAND_WIDTH)
    return (low, high) if rng.random() < 0.5 else (high, low)


def shares(weights, span):
    """Points per context so that every context stays backlogged over the span."""
    total = sum(weights)
    return [math.ceil(span * w / total) + SPARE_POINTS for w in weights]


def eight_contexts(case, inst, weights, span, rng):
    points = shares(weights, span)
    for ctx in range(CONTEXTS):
        f_start, f_stop = band(ctx, rng)
        case.send(inst, ctx, f_start=f_start, f_stop=f_stop, points=points[ctx], dwell=DWELL,
                  settle=SETTLE, weight=weights[ctx], phase=rng.randrange(65536))
    return points


# =============================================================================
# Fairness on one instance
# =============================================================================
def fairness(name, title, seed, weights, stress=False):
    timeout = 140 * (FAIR_SPAN + CONTEXTS * SPARE_POINTS) + 50000
    case = FairCase(name, title, seed, timeout, 1)
    rng = random.Random(seed)
    case.add("#@ fairness 0")
    case.add("#@ deferral 0")
    quad.own_pair_plant(case, (0,))
    case.globals(0, ramp_log2=RAMP_LOG2)
    case.rings(0, range(CONTEXTS))
    if stress:
        case.add("axilat 2 24")
        case.add("axibp w 20")
        case.add("axibp b 20")
    case.add("trace sideband on")

    case.blank(f"weights {' '.join(str(w) for w in weights)}, every sweep queued before the enable")
    points = eight_contexts(case, 0, weights, FAIR_SPAN, rng)
    case.add(f"wait {READY_WAIT}", "first points ready")
    case.start(0)
    for ctx in range(CONTEXTS):
        case.add(f"waitrec 0 {ctx} {points[ctx]} {timeout}")
    case.add("trace sideband off")
    case.report(0, range(CONTEXTS))
    return case.write()


# =============================================================================
# Fairness with queued sweeps topped up
# =============================================================================
# Every context repeats one sweep of two to four points, with three or four
# more queued behind it, and topup submits it again wherever a STATUS read
# shows fewer than four queued. A queued sweep starts with the selection of
# the last point ahead of it, so every context stays backlogged across its
# sweep boundaries.
TOPUP_ROUNDS = 1300
TOPUP_WAIT   = 50


def topped_up(name, title, seed, weights):
    timeout = 110 * TOPUP_ROUNDS + 100000
    case = FairCase(name, title, seed, timeout, 1)
    rng = random.Random(seed)
    case.add("#@ fairness 0")
    case.add("#@ deferral 0")
    quad.own_pair_plant(case, (0,))
    case.globals(0, ramp_log2=RAMP_LOG2)
    case.rings(0, range(CONTEXTS))
    case.add("trace sideband on")

    case.blank(f"weights {' '.join(str(w) for w in weights)}, a sweep running and three or four queued "
               f"before the enable")
    for ctx in range(CONTEXTS):
        f_start, f_stop = band(ctx, rng)
        case.send(0, ctx, f_start=f_start, f_stop=f_stop, points=rng.randrange(2, 5), dwell=DWELL,
                  settle=SETTLE, weight=weights[ctx], phase=rng.randrange(65536))
        case.add(f"poll 0x{gen_cases.ctx_reg(ctx, tm.CR_STATUS):04x} 0x1 0xf 2000", "first sweep running")
        for _ in range(rng.randrange(3, 5)):
            case.wr(gen_cases.ctx_reg(ctx, tm.CR_DESC7), SETTLE)
    case.add(f"wait {READY_WAIT}", "first points ready")
    case.start(0)

    case.blank(f"top up every {TOPUP_WAIT} cycles")
    for _ in range(TOPUP_ROUNDS):
        case.add(f"topup 0x{(1 << CONTEXTS) - 1:02x} {tm.QUEUE_DEPTH}")
        case.add(f"wait {TOPUP_WAIT}")
    case.wait_idle(0, range(CONTEXTS), 100000)
    case.add(f"wait {READY_WAIT}", "last records answered")
    case.add("trace sideband off")
    case.report(0, range(CONTEXTS))
    return case.write()


# =============================================================================
# Deferral on four instances
# =============================================================================
# Every instance plays points of D = 256, whose guard (eight bins, 56.25 MHz)
# is the larger of any pair, so a neighbour blocks about 112 MHz of the eight
# bands. The neighbours sweep across the bands at three point lengths, and the
# long points of the third hold a band for about twelve short points.
NEIGHBOUR_SWEEPS = (
    (20.0, 780.0, 256, SETTLE),
    (780.0, 20.0, 1024, 256),
    (100.0, 700.0, 4096, SETTLE),
)


def neighbour_points(dwell, settle, cycles):
    length = (settle + dwell + (1 << RAMP_LOG2) + 3) // 4
    return max(4, cycles // length)


def deferral(name, title, seed, measured, weights):
    case = FairCase(name, title, seed, 1200000, 4)
    rng = random.Random(seed)
    neighbours = [inst for inst in range(4) if inst != measured]
    for inst in range(4):
        case.add(f"#@ deferral {inst}")
    quad.own_pair_plant(case, range(4))
    for inst in range(4):
        case.globals(inst, ramp_log2=RAMP_LOG2)
    case.rings(measured, range(CONTEXTS))
    for inst in neighbours:
        case.rings(inst, (0,))
    case.add("trace sideband on")
    case.add("trace dac on")

    case.blank(f"neighbours sweep across the bands of instance {measured}")
    span_cycles = 90 * (DEFER_SPAN + CONTEXTS * SPARE_POINTS)
    expected = []
    for inst, (low, high, dwell, settle) in zip(neighbours, NEIGHBOUR_SWEEPS):
        count = neighbour_points(dwell, settle, span_cycles)
        case.send(inst, 0, f_start=mhz(low), f_stop=mhz(high), points=count, dwell=dwell, settle=settle,
                  weight=rng.randrange(1, 16), phase=rng.randrange(65536))
        expected.append((inst, 0, count))

    case.blank(f"instance {measured}, weights {' '.join(str(w) for w in weights)}")
    points = eight_contexts(case, measured, weights, DEFER_SPAN, rng)
    expected += [(measured, ctx, count) for ctx, count in enumerate(points)]
    case.add(f"wait {READY_WAIT}", "first points ready")
    for inst in neighbours:
        case.start(inst)
    case.start(measured)
    for inst, ctx, count in expected:
        case.add(f"waitrec {inst} {ctx} {count} 1000000")
    case.add("trace dac off")
    case.add("trace sideband off")
    case.report(measured, range(CONTEXTS))
    for inst in neighbours:
        case.report(inst, (0,))
    return case.write()


def random_weights(seed, choices=range(1, 16)):
    rng = random.Random(seed)
    return [rng.choice(list(choices)) for _ in range(CONTEXTS)]


GENERATORS = [
    lambda: fairness("fair_weights_a", "eight backlogged contexts under random weights", 701,
                     random_weights(701)),
    lambda: fairness("fair_weights_b", "random weights with W and B backpressure", 702,
                     random_weights(702), stress=True),
    lambda: fairness("fair_weights_c", "random weights of 1 and 15 only", 703,
                     random_weights(703, (1, 15))),
    lambda: topped_up("fair_queued_topup", "random weights with queued sweeps topped up", 704,
                      random_weights(704)),
    lambda: deferral("fair_defer_equal", "equal weights against three conflicting neighbours", 711, 0,
                     [4] * CONTEXTS),
    lambda: deferral("fair_defer_weights", "random weights against three conflicting neighbours", 712, 0,
                     random_weights(712)),
    lambda: deferral("fair_defer_high", "instance 3 under random weights against three neighbours", 713, 3,
                     random_weights(713)),
]


def main():
    os.makedirs(gen_cases.CASE_DIR, exist_ok=True)
    for generator in GENERATORS:
        print(os.path.relpath(generator()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
