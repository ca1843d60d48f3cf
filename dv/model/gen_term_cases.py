#!/usr/bin/env python3
# =============================================================================
# gen_term_cases.py
# Writes the calibration cases with terms of unlike exponents
# =============================================================================

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tnx_calflow as cf  # noqa: E402
import tnx_model as tm  # noqa: E402
from gen_cases import Case  # noqa: E402
from gen_cal_cases import (calibration_grid, calibration_load, calibration_status,  # noqa: E402
                           calibration_swap, calibration_wait, frequency_list, memory_image,
                           random_unit)

# -----------------------------------------------------------------------------
# Case layout
# -----------------------------------------------------------------------------
CAL_TABLE   = 0x0600_0000
LIST_BASE   = 0x0800_0000
LIST_PITCH  = 0x0000_1000
LATENCY     = 64
DWELL       = 1024
SETTLE      = 128
NOISE       = 0.5

# Grid of the six- and eight-point tables
GRID_F0     = 0x1000_0000_0000
GRID_STEP   = 0x100_0000_0000

# The step is a power of two, so the position of F is (F - f0) / 2^32
# less a part in 2^32. Half a position step above a grid position gives
# exactly that position.
POSITION    = 1 << 32

RL_CTX      = 0
NEXT_CTX    = 1
NEXT_MASK   = 0b1110
NEXT_PAIR   = 1


# =============================================================================
# Terms as stored
# =============================================================================
def term_word(re, im, exponent):
    """38-bit term word from its fields, as written, with no normalization."""
    assert -32768 <= re <= 32767 and -32768 <= im <= 32767 and -32 <= exponent <= 31
    word = (re & 0xFFFF) | ((im & 0xFFFF) << 16) | ((exponent & 0x3F) << 32)
    assert tm.decode_term(word) == complex(re, im) * 2.0 ** exponent
    return word


def point_words(words):
    return sum(w << (64 * t) for t, w in enumerate(words))


def ordinary_point(rng):
    """Seven random terms of the usual size, stored normalized."""
    terms = [0.08 * random_unit(rng), 0.15 * random_unit(rng),
             rng.uniform(0.7, 1.3) * np.exp(1j * rng.uniform(-np.pi, np.pi))]
    terms += [rng.uniform(0.5, 1.5) * np.exp(1j * rng.uniform(-np.pi, np.pi)) for _ in range(4)]
    return [cf.encode_term(complex(t)) for t in terms]


def significant_term(rng, bits):
    """A term of magnitude 2^-6 to 2^3 whose larger mantissa has the given
    number of significant bits, with the exponent to match."""
    while True:
        magnitude = 2.0 ** rng.uniform(-6.0, 3.0)
        angle = rng.uniform(-np.pi, np.pi)
        exponent = int(np.floor(np.log2(magnitude))) - bits + 1
        re = int(round(magnitude * np.cos(angle) / 2.0 ** exponent))
        im = int(round(magnitude * np.sin(angle) / 2.0 ** exponent))
        if max(abs(re), abs(im)).bit_length() == bits and -32 <= exponent <= 31:
            return term_word(re, im, exponent)


def position_word(k, fraction):
    return GRID_F0 + (256 * k + fraction) * POSITION + POSITION // 2


# =============================================================================
# Case steps
# =============================================================================
def common(case, seed):
    case.setup(seed=seed, timeout=600000, latency=LATENCY, noise=NOISE)
    case.fir(0, 0, LATENCY, [0.8, 0.06, -0.02])
    case.fir(0, 1, LATENCY, [0.3, -0.11, 0.05, 0.02])
    case.fir(0, 3, LATENCY, [0.4, 0.05, -0.01])
    case.fir(0, 5, LATENCY, [0.25, -0.03])
    case.fir(0, 7, LATENCY, [0.15, 0.02, 0.01])
    case.ring(RL_CTX)
    case.ring(NEXT_CTX)
    case.enable()


def load_table(case, blocks, points, valid_mask, label):
    """Loads the blocks into the inactive bank with the given grid points and
    swaps it in. A table shorter than the grid leaves its last points unwritten."""
    case.blank(label)
    memory_image(case, cf.table_lines(CAL_TABLE, blocks))
    calibration_grid(case, CAL_TABLE, GRID_F0, GRID_STEP, points)
    calibration_load(case)
    calibration_wait(case)
    calibration_status(case, valid_mask, valid_mask | 0x08)
    calibration_swap(case)


def sweep_pair(case, words, list_address, done):
    """RL on the own pair and NEXT on pairs 1 to 3 at the same tuning words."""
    frequency_list(case, list_address, words)
    case.submit(RL_CTX, list_address=list_address, points=len(words), dwell=DWELL, settle=SETTLE,
                phase=0x1357)
    case.submit(NEXT_CTX, kind=tm.KIND_NEXT, mask=NEXT_MASK, list_address=list_address, points=len(words),
                dwell=DWELL, settle=SETTLE, phase=0x2468)
    done += len(words)
    case.add(f"waitrec 0 {RL_CTX} {done} 300000")
    case.add(f"waitrec 0 {NEXT_CTX} {done} 300000")
    case.idle(RL_CTX, 20000)
    case.idle(NEXT_CTX, 20000)
    return done


def around_point_four(rng):
    """Tuning words between grid points 3 and 5, at the edges of both
    intervals, and the first word whose position is point 4 exactly."""
    words = [position_word(k, f) for k in (3, 4) for f in (0, 1, 2, 10, 64, 128, 192, 254, 255)]
    words += [GRID_F0 + 4 * GRID_STEP]
    words += [rng.randrange(position_word(3, 0), position_word(5, 0)) for _ in range(8)]
    return sorted(set(words))


# =============================================================================
# Zero terms at grid point 4
# =============================================================================
def zero_point_case(name, title, seed, exponents):
    """Every term of grid point 4 is zero with a large or small exponent,
    one table per exponent set, the other points ordinary."""
    case = Case(name, title)
    rng = random.Random(seed)
    common(case, seed)
    done = 0
    for round_index, exponent_set in enumerate(exponents):
        blocks = []
        for k in range(6):
            if k == 4:
                blocks.append(point_words([term_word(0, 0, e) for e in exponent_set]))
            else:
                blocks.append(point_words(ordinary_point(rng)))
        valid = 0x04 if round_index == 0 else 0x06
        label = "grid point 4 stored as zero with exponents " + ", ".join(str(e) for e in exponent_set)
        load_table(case, blocks, 6, valid, label)
        done = sweep_pair(case, around_point_four(rng), LIST_BASE + LIST_PITCH * round_index, done)
    for ctx in (RL_CTX, NEXT_CTX):
        case.counters(ctx)
    return case.write()


def cal_terms_zero_e29():
    return zero_point_case("cal_terms_zero_e29", "zero terms with exponent 29 between ordinary ones",
                           401, [[29] * 7])


def cal_terms_zero_e28():
    return zero_point_case("cal_terms_zero_e28", "zero terms with exponent 28 between ordinary ones",
                           402, [[28] * 7])


def cal_terms_zero_e1_5():
    sets = [[e] * 7 for e in range(1, 6)] + [[1, 2, 3, 4, 5, 1, 3]]
    return zero_point_case("cal_terms_zero_e1_5", "zero terms with exponents 1 to 5 between ordinary ones",
                           403, sets)


# =============================================================================
# Table shorter than the grid
# =============================================================================
def cal_terms_short():
    case = Case("cal_terms_short", "grid of six points with four written, the rest read as zero")
    rng = random.Random(404)
    common(case, 404)
    blocks = [point_words(ordinary_point(rng)) for _ in range(4)]
    load_table(case, blocks, 6, 0x04, "four points written, points 4 and 5 read as zero words")
    words = around_point_four(rng)
    words += [position_word(2, f) for f in (0, 77, 200)]
    sweep_pair(case, sorted(set(words)), LIST_BASE, 0)
    for ctx in (RL_CTX, NEXT_CTX):
        case.counters(ctx)
    return case.write()


# =============================================================================
# Mantissas of 1 to 15 significant bits
# =============================================================================
NEXT_PAIR_TERM = 3 + NEXT_PAIR


def cal_terms_unnorm():
    case = Case("cal_terms_unnorm", "terms of 2^-6 to 2^3 with mantissas of 1 to 15 significant bits")
    rng = random.Random(405)
    common(case, 405)
    table = []
    for k in range(8):
        table.append([significant_term(rng, rng.randint(1, 15)) for _ in range(cf.TERMS)])
    table[6][NEXT_PAIR_TERM] = term_word(-32768, 32767, -22)
    table[7][NEXT_PAIR_TERM] = term_word(5, -7, -5)
    load_table(case, [point_words(t) for t in table], 8, 0x04, "eight points of unnormalized terms")

    words = [position_word(6, 10)]
    words += [position_word(k, f) for k in range(7) for f in (0, 3, 128, 250)]
    words += [rng.randrange(position_word(0, 0), position_word(7, 0)) for _ in range(12)]
    sweep_pair(case, sorted(set(words)), LIST_BASE, 0)
    for ctx in (RL_CTX, NEXT_CTX):
        case.counters(ctx)
    return case.write()


# =============================================================================
# Main
# =============================================================================
GENERATORS = [cal_terms_zero_e29, cal_terms_zero_e28, cal_terms_zero_e1_5, cal_terms_short,
              cal_terms_unnorm]


def main():
    for generator in GENERATORS:
        print(os.path.relpath(generator()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
