#!/usr/bin/env python3
# =============================================================================
# gen_gap_cases.py
# Writes the next-start cases under random sweep starts
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tnx_model as tm  # noqa: E402
from gen_cases import Case, ctx_reg  # noqa: E402

# -----------------------------------------------------------------------------
# Case layout
# -----------------------------------------------------------------------------
SWEEPS       = 40
SUBMIT_WAITS = range(0, 151)
POINTS       = range(1, 4)
BASE_FCW     = 0x400_0000_0000
SPAN_FCW     = 0x1_0000_0000
PHASE_STEP   = 0x2000
POINT_DWELL  = 256
POINT_SETTLE = 64
RING_LOG2    = 8
MASK_OWN     = 1
QUEUE_SWEEPS = 5
QUEUE_POINTS = 24
QUEUE_DWELLS = (256, 257, 258, 259, 260)


def staging(case, ctx, points):
    """Descriptor words 0 to 6 of the context's sweep. They stay staged, so
    every later DESC7 write submits the same sweep again."""
    f_start = BASE_FCW * (ctx + 1)
    f_stop = f_start + SPAN_FCW
    word0 = tm.KIND_RL | (MASK_OWN << 8) | (1 << 24)
    words = [word0, PHASE_STEP * ctx | (points << 16), f_start & 0xFFFFFFFF, f_start >> 32,
             f_stop & 0xFFFFFFFF, f_stop >> 32, POINT_DWELL]
    for i, word in enumerate(words):
        case.wr(ctx_reg(ctx, 4 * i), word)


# =============================================================================
# Cases
# =============================================================================
def random_starts(name, seed, ramp_log2):
    ramp = 1 << ramp_log2
    case = Case(name, f"next point start while sweeps start at random times, R {ramp}")
    case.setup(seed=seed, timeout=600000, ramp_log2=ramp_log2)
    rng = random.Random(seed)
    points = [rng.choice(POINTS) for _ in range(tm.CONTEXTS)]
    waits = [rng.choice(SUBMIT_WAITS) for _ in range(SWEEPS)]
    for ctx in range(tm.CONTEXTS):
        case.ring(ctx, size_log2=RING_LOG2)
    case.add("trace dac on")
    case.enable()

    case.blank("staging words, points per context " + " ".join(str(p) for p in points))
    for ctx in range(tm.CONTEXTS):
        staging(case, ctx, points[ctx])

    # Each submit follows the previous DESC7 response after its drawn wait
    case.blank(f"{SWEEPS} sweeps in turn to contexts 0 to 7")
    submits = [0] * tm.CONTEXTS
    for n, wait in enumerate(waits):
        ctx = n % tm.CONTEXTS
        submits[ctx] += 1
        case.wr(ctx_reg(ctx, tm.CR_DESC7), POINT_SETTLE, comment=f"ctx {ctx} sweep {submits[ctx]}")
        case.add(f"wait {wait}")

    case.blank("completion")
    for ctx in range(tm.CONTEXTS):
        case.add(f"waitrec 0 {ctx} {submits[ctx] * points[ctx]} 200000")
    case.add(f"poll 0x{tm.REG_STATUS:04x} 0x00000000 0x00000001 20000", "no point in flight")
    case.add("trace dac off")
    return case.write()


def prepared_queue(name, seed, ramp_log2):
    ramp = 1 << ramp_log2
    case = Case(name, f"next point start across queued sweeps that meet the J condition, R {ramp}")
    case.setup(seed=seed, timeout=600000, ramp_log2=ramp_log2)
    case.ring(0, size_log2=RING_LOG2)
    case.add("trace dac on")

    # Sweeps of 24 points keep each queued head next for more than J cycles
    # before its start, also on the lower bound the record checker can show.
    case.blank(f"{QUEUE_SWEEPS} sweeps of {QUEUE_POINTS} points on ctx 0, the first running and "
               f"the others queued with the enable low")
    for n, dwell in enumerate(QUEUE_DWELLS[:QUEUE_SWEEPS]):
        f_start = BASE_FCW * (n + 1)
        case.submit(0, f_start=f_start, f_stop=f_start + SPAN_FCW, points=QUEUE_POINTS, dwell=dwell,
                    settle=max(POINT_SETTLE, ramp), phase=PHASE_STEP * n,
                    comment=f"sweep {n + 1}, D {dwell}")
        if n == 0:
            case.add(f"poll 0x{ctx_reg(0, tm.CR_STATUS):04x} 0x1 0xF 2000", "first sweep running")
    queued = QUEUE_SWEEPS - 1
    case.add(f"rd 0x{ctx_reg(0, tm.CR_STATUS):04x} 0x{(queued << 1) | 1:x} 0xF", "the others queued")
    case.enable()
    case.add(f"rdlog 0x{ctx_reg(0, tm.CR_STATUS):04x}", "bounds the enable write")

    case.blank("completion")
    case.add(f"waitrec 0 0 {QUEUE_SWEEPS * QUEUE_POINTS} 200000")
    case.add(f"poll 0x{ctx_reg(0, tm.CR_STATUS):04x} 0x0 0xF 20000")
    case.add("trace dac off")
    return case.write()


GENERATORS = [
    lambda: random_starts("ctl_gap_random_r16_a", 921, 4),
    lambda: random_starts("ctl_gap_random_r16_b", 922, 4),
    lambda: random_starts("ctl_gap_random_r16_c", 923, 4),
    lambda: random_starts("ctl_gap_random_r16_d", 924, 4),
    lambda: random_starts("ctl_gap_random_r16_e", 925, 4),
    lambda: random_starts("ctl_gap_random_r32", 932, 5),
    lambda: random_starts("ctl_gap_random_r64", 964, 6),
    lambda: prepared_queue("ctl_gap_prepared_r16", 941, 4),
    lambda: prepared_queue("ctl_gap_prepared_r32", 942, 5),
]


def main():
    for generator in GENERATORS:
        print(os.path.relpath(generator()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
