#!/usr/bin/env python3
# =============================================================================
# gen_cal_cases.py
# Writes the calibration, limit and abort-burst case files
# =============================================================================

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tnx_calflow as cf  # noqa: E402
import tnx_model as tm  # noqa: E402
from gen_cases import Case, ctx_reg, mhz  # noqa: E402

# -----------------------------------------------------------------------------
# Memory map of the cases
# -----------------------------------------------------------------------------
CAL_TABLE_A = 0x0600_0000
CAL_TABLE_B = 0x0610_0000
CAL_TABLE_C = 0x0620_0000
LIMIT_BASE  = 0x0700_0000
LIMIT_PITCH = 0x0000_1000
LIST_BASE   = 0x0800_0000
LIST_PITCH  = 0x0000_1000

LATENCY     = 64
RAMP_LOG2   = 4

REG_LIM_INUSE = 0x0090

CAL_STATUS_ACTIVE  = 0x01
CAL_STATUS_VALID0  = 0x02
CAL_STATUS_VALID1  = 0x04
CAL_STATUS_RUNNING = 0x08
CAL_STATUS_INUSE0  = 0x10
CAL_STATUS_INUSE1  = 0x20

IRQ_CAL_DONE  = 1 << 16
IRQ_CAL_ERROR = 1 << 17
IRQ_LIM_DONE  = 1 << 18
IRQ_LIM_ERROR = 1 << 19

LIM_STATUS_RUNNING = 1 << 16
LIM_STATUS_FAILED  = 1 << 17


# =============================================================================
# Case helpers
# =============================================================================
def memory_image(case, lines):
    for address, value in lines:
        case.add(f"mem 0x{address:x} {value:032x}")


def calibration_grid(case, address, f0, step, points):
    case.wr(tm.REG_CAL_ADDR_LO, address & 0xFFFFFFFF)
    case.wr(tm.REG_CAL_ADDR_HI, address >> 32)
    case.wr(tm.REG_CAL_F0_LO, f0 & 0xFFFFFFFF)
    case.wr(tm.REG_CAL_F0_HI, f0 >> 32)
    case.wr(tm.REG_CAL_STEP_LO, step & 0xFFFFFFFF)
    case.wr(tm.REG_CAL_STEP_HI, step >> 32)
    case.wr(tm.REG_CAL_POINTS, points)


def calibration_load(case, response=None, comment="load the inactive bank"):
    case.wr(tm.REG_CAL_CTRL, 1, response, comment=comment)


def calibration_wait(case, timeout=100000):
    case.add(f"poll 0x{tm.REG_CAL_STATUS:04x} 0x0 0x{CAL_STATUS_RUNNING:x} {timeout}", "load finished")


def calibration_swap(case, response=None):
    case.wr(tm.REG_CAL_CTRL, 2, response, comment="swap banks")


def calibration_status(case, expected, mask):
    case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x{expected:02x} 0x{mask:02x}")


def limit_load(case, line, address, response=None):
    case.wr(tm.REG_LIM_ADDR_LO, address & 0xFFFFFFFF)
    case.wr(tm.REG_LIM_ADDR_HI, address >> 32)
    case.wr(tm.REG_LIM_CTRL, 0x100 | line, response, comment=f"load limit line {line}")


def limit_wait(case, timeout=100000):
    case.add(f"poll 0x{tm.REG_LIM_STATUS:04x} 0x0 0x{LIM_STATUS_RUNNING:x} {timeout}", "limit load finished")


def status_code(case, ctx, code):
    case.add(f"rd 0x{ctx_reg(ctx, tm.CR_STATUS):04x} 0x{code << 8:04x} 0xff00", f"error code {code}")


def frequency_list(case, address, words):
    for i, fcw in enumerate(words):
        case.add(f"mem64 0x{address + 8 * i:x} {fcw:016x}")


def taps_text(taps):
    return " ".join(f"{t:.9g}" for t in taps)


def fir_taps(case, pair, stream, delay, taps):
    case.add(f"fir {pair} {stream} {delay} {taps_text(taps)}")


def directive(case, text):
    case.lines.append(f"#@ {text}")


def uniform_grid(first, last, points):
    step = (last - first) // (points - 1)
    return first, step, [first + k * step for k in range(points)]


def random_unit(rng):
    while True:
        value = complex(rng.uniform(-1, 1), rng.uniform(-1, 1))
        if abs(value) <= 1.0:
            return value


def identity_terms():
    return [0j, 0j, 1 + 0j, 1 + 0j, 1 + 0j, 1 + 0j, 1 + 0j]


def smooth_table(points, rng):
    """Terms that drift slowly over the grid, for cases that need a valid bank."""
    anchors = [[complex(rng.uniform(-0.04, 0.04), rng.uniform(-0.04, 0.04)),
                complex(rng.uniform(-0.08, 0.08), rng.uniform(-0.08, 0.08)),
                complex(rng.uniform(0.85, 1.15), rng.uniform(-0.15, 0.15))]
               + [complex(rng.uniform(0.7, 1.3), rng.uniform(-0.3, 0.3)) for _ in range(4)]
               for _ in range(4)]
    table = []
    for k in range(points):
        position = 3.0 * k / max(1, points - 1)
        i = min(int(position), 2)
        fraction = position - i
        table.append([anchors[i][t] + (anchors[i + 1][t] - anchors[i][t]) * fraction for t in range(cf.TERMS)])
    return table


def common_setup(case, seed, timeout, noise, latency=LATENCY, ramp_log2=RAMP_LOG2):
    case.setup(seed=seed, timeout=timeout, ramp_log2=ramp_log2, latency=latency, noise=noise)


def standard_plant(case, delay=LATENCY):
    case.fir(0, 0, delay, [0.8, 0.06, -0.02])
    case.fir(0, 1, delay, [0.3, -0.11, 0.05, 0.02])
    case.fir(0, 3, delay, [0.05, 0.012, -0.004])
    case.fir(0, 5, delay, [0.02, -0.005])
    case.fir(0, 7, delay, [0.008, 0.003])


# =============================================================================
# Calibration flow, return loss
# =============================================================================
RL_BRIDGE = cf.Bridge(incident=[0.5, 0.04, -0.015],
                      directivity=[0.035, -0.012, 0.006],
                      source_match=[0.09, -0.03, 0.012],
                      tracking=[0.86, 0.07, -0.035, 0.01])
RL_STANDARDS = {1: [1.0], 2: [-1.0], 3: [0.0]}
RL_TERMINATION = [0.0, 0.0, 0.0, 0.21, 0.06, -0.025, 0.01]
FLOW_DWELL  = 2048
FLOW_SETTLE = 256


def flow_grid():
    return uniform_grid(mhz(10), mhz(790), 33)


def rl_plant_for(case, reflection):
    fir_taps(case, 0, 1, LATENCY, RL_BRIDGE.reflected(reflection))


def predicted_standard(plant_paths, fcw, channel, kind, standard, mask):
    plant = tm.Plant()
    for (pair, stream), taps in plant_paths.items():
        plant.set_path(pair, stream, LATENCY, taps)
    return cf.predicted_ratio(plant, fcw, channel, FLOW_DWELL, FLOW_SETTLE, 1 << RAMP_LOG2, LATENCY,
                              kind=kind, standard=standard, mask=mask)


def rl_flow_table(grid):
    """Error terms solved from the model's prediction of the standard records."""
    table = []
    for fcw in grid:
        ratios = {}
        for standard, reflection in RL_STANDARDS.items():
            paths = {(0, 0): RL_BRIDGE.incident, (0, 1): RL_BRIDGE.reflected(reflection)}
            ratios[standard] = cf.record_rounded(predicted_standard(paths, fcw, 1, tm.KIND_RL, standard, 1))
        ed, es, et = cf.one_port_terms(ratios[1], ratios[2], ratios[3])
        table.append([ed, es, et, 1 + 0j, 1 + 0j, 1 + 0j, 1 + 0j])
    return table


def cal_flow_rl():
    case = Case("cal_flow_rl", "open, short and load measured, terms loaded, termination corrected")
    rng = random.Random(301)
    common_setup(case, seed=301, timeout=600000, noise=0.6)
    f0, step, grid = flow_grid()
    for name, taps in (("incident", RL_BRIDGE.incident), ("directivity", RL_BRIDGE.directivity),
                       ("match", RL_BRIDGE.source_match), ("tracking", RL_BRIDGE.tracking)):
        directive(case, f"bridge {name} {taps_text(taps)}")
    directive(case, f"termination dut {taps_text(RL_TERMINATION)}")
    directive(case, "calflow rl 0 0 dut")
    fir_taps(case, 0, 0, LATENCY, RL_BRIDGE.incident)
    case.fir(0, 3, LATENCY, [0.02, 0.006])
    case.fir(0, 5, LATENCY, [0.008, -0.003])
    case.fir(0, 7, LATENCY, [0.003, 0.001])
    case.ring(0)
    case.enable()

    sweep = dict(f_start=grid[0], f_stop=grid[-1], points=len(grid), dwell=FLOW_DWELL, settle=FLOW_SETTLE)
    done = 0
    for standard, name in ((1, "open"), (2, "short"), (3, "load")):
        case.blank(f"{name} standard on the bridge")
        rl_plant_for(case, RL_STANDARDS[standard])
        case.submit(0, standard=standard, phase=0x1000 * standard, **sweep)
        done += len(grid)
        case.add(f"waitrec 0 0 {done} 200000")

    case.blank("error terms of every grid point into bank 1")
    memory_image(case, cf.table_lines(CAL_TABLE_A, [cf.point_block(t) for t in rl_flow_table(grid)]))
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_status(case, CAL_STATUS_VALID1, CAL_STATUS_VALID1 | CAL_STATUS_ACTIVE)
    calibration_swap(case)
    calibration_status(case, CAL_STATUS_VALID1 | CAL_STATUS_ACTIVE, 0x07)

    case.blank("termination on the grid and half way between grid points")
    rl_plant_for(case, RL_TERMINATION)
    fine = dict(sweep, points=2 * len(grid) - 1)
    case.submit(0, phase=0x2345, **fine)
    done += fine["points"]
    case.add(f"waitrec 0 0 {done} 300000")

    case.blank("termination at random frequencies inside the grid")
    words = sorted(rng.randrange(grid[0], grid[-1]) for _ in range(16))
    frequency_list(case, LIST_BASE, words)
    case.submit(0, list_address=LIST_BASE, points=len(words), dwell=FLOW_DWELL, settle=FLOW_SETTLE,
                phase=0x6789)
    done += len(words)
    case.add(f"waitrec 0 0 {done} 100000")
    case.counters(0)
    return case.write()


# =============================================================================
# Calibration flow, NEXT through normalization
# =============================================================================
NEXT_INCIDENT = [0.6, -0.03, 0.01]
NEXT_THROUGH = {1: [0.7, 0.1, -0.04], 2: [0.8, -0.06], 3: [0.65, 0.05, 0.03, -0.01]}
NEXT_COUPLING = {1: [0.0, 0.03, -0.012, 0.005], 2: [0.01, 0.006, -0.003, 0.001], 3: [0.0, 0.0, 0.0035, -0.002]}
NEXT_REFLECTION = [0.2, -0.05]


def next_paths(coupled):
    paths = {(0, 0): np.asarray(NEXT_INCIDENT)}
    for pair, through in NEXT_THROUGH.items():
        chain = [NEXT_INCIDENT, through] + ([NEXT_COUPLING[pair]] if coupled else [])
        paths[(0, 2 * pair + 1)] = cf.trim(cf.convolve(*chain))
    return paths


def next_flow_table(grid):
    table = []
    paths = next_paths(False)
    for fcw in grid:
        terms = identity_terms()
        for pair in NEXT_THROUGH:
            ratio = predicted_standard(paths, fcw, 1 + pair, tm.KIND_NEXT, 4, 0b1110)
            terms[3 + pair] = cf.record_rounded(ratio)
        table.append(terms)
    return table


def cal_flow_next():
    case = Case("cal_flow_next", "through measured on each pair, NEXT normalized by it")
    rng = random.Random(302)
    common_setup(case, seed=302, timeout=500000, noise=0.6)
    f0, step, grid = flow_grid()
    directive(case, f"bridge incident {taps_text(NEXT_INCIDENT)}")
    for pair in NEXT_THROUGH:
        directive(case, f"through {pair} {taps_text(NEXT_THROUGH[pair])}")
        directive(case, f"coupling {pair} {taps_text(NEXT_COUPLING[pair])}")
    directive(case, "calflow next 0 1")
    fir_taps(case, 0, 0, LATENCY, NEXT_INCIDENT)
    fir_taps(case, 0, 1, LATENCY, cf.convolve(NEXT_INCIDENT, NEXT_REFLECTION))
    case.ring(1)
    case.enable()

    sweep = dict(kind=tm.KIND_NEXT, mask=0b1110, f_start=grid[0], f_stop=grid[-1], points=len(grid),
                 dwell=FLOW_DWELL, settle=FLOW_SETTLE)
    case.blank("through standard on pairs 1 to 3")
    for (pair, stream), taps in next_paths(False).items():
        if stream:
            fir_taps(case, pair, stream, LATENCY, taps)
    case.submit(1, standard=4, phase=0x0C00, **sweep)
    done = len(grid)
    case.add(f"waitrec 0 1 {done} 200000")

    case.blank("through terms of every grid point into bank 1")
    memory_image(case, cf.table_lines(CAL_TABLE_A, [cf.point_block(t) for t in next_flow_table(grid)]))
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    calibration_status(case, CAL_STATUS_VALID1 | CAL_STATUS_ACTIVE, 0x05)

    case.blank("coupled pairs on the grid and half way between grid points")
    for (pair, stream), taps in next_paths(True).items():
        if stream:
            fir_taps(case, pair, stream, LATENCY, taps)
    case.submit(1, phase=0x4321, **dict(sweep, points=2 * len(grid) - 1))
    done += 2 * len(grid) - 1
    case.add(f"waitrec 0 1 {done} 300000")

    case.blank("coupled pairs at random frequencies inside the grid")
    words = sorted(rng.randrange(grid[0], grid[-1]) for _ in range(16))
    frequency_list(case, LIST_BASE, words)
    case.submit(1, kind=tm.KIND_NEXT, mask=0b1110, list_address=LIST_BASE, points=len(words),
                dwell=FLOW_DWELL, settle=FLOW_SETTLE, phase=0x0101)
    done += len(words)
    case.add(f"waitrec 0 1 {done} 100000")
    case.counters(1)
    return case.write()


# =============================================================================
# Realistic grid of 1,024 points
# =============================================================================
def cal_grid_1024():
    case = Case("cal_grid_1024", "1,024-point grid from 1 to 800 MHz, interpolation and clamping")
    rng = random.Random(303)
    common_setup(case, seed=303, timeout=400000, noise=0.5)
    standard_plant(case)
    f0, step, grid = uniform_grid(mhz(1), mhz(800), 1024)

    # Neighbouring grid points differ by tens of percent, so a wrong grid
    # index or a fraction short of 8 bits moves a result by well over 0.02 dB.
    table = []
    for _ in grid:
        table.append([0.08 * random_unit(rng), 0.15 * random_unit(rng),
                      rng.uniform(0.7, 1.3) * np.exp(1j * rng.uniform(-np.pi, np.pi))]
                     + [rng.uniform(0.5, 1.5) * np.exp(1j * rng.uniform(-np.pi, np.pi)) for _ in range(4)])
    case.blank("bank 1 with 1,024 grid points")
    memory_image(case, cf.table_lines(CAL_TABLE_A, [cf.point_block(t) for t in table]))
    for ctx in (0, 1, 2):
        case.ring(ctx)
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_status(case, CAL_STATUS_VALID1, CAL_STATUS_VALID1 | CAL_STATUS_RUNNING)
    calibration_swap(case)
    case.enable()

    last = grid[-1]
    words = [rng.randrange(grid[k], grid[k + 1]) for k in sorted(rng.sample(range(1023), 24))]
    words += [grid[k] for k in (0, 1, 511, 1022)]
    words += [last, f0 - 1, f0 // 2, 12345]
    if last < tm.FCW_MAX:
        words += [last + 1, tm.FCW_MAX]
    case.blank("return loss between grid points, on them, below f0 and beyond the last")
    frequency_list(case, LIST_BASE, words)
    case.submit(0, list_address=LIST_BASE, points=len(words), dwell=1024, settle=256, phase=0x1357)
    case.blank("NEXT on pairs 1 to 3 at the same frequencies")
    case.submit(1, kind=tm.KIND_NEXT, mask=0b1110, list_address=LIST_BASE, points=len(words),
                dwell=1024, settle=256, phase=0x2468, weight=2)
    case.blank("fine steps across two grid intervals")
    case.submit(2, f_start=grid[500], f_stop=grid[502], points=41, dwell=1024, settle=256, phase=0x0F0F)
    case.add(f"waitrec 0 0 {len(words)} 300000")
    case.add(f"waitrec 0 1 {len(words)} 300000")
    case.add("waitrec 0 2 41 300000")
    for ctx in (0, 1, 2):
        case.idle(ctx, 20000)
    case.add("wait 400")

    # A tuning word less than about step/256 above the last grid point still
    # gives position (points - 2, 255/256), so clamping at the top needs a
    # grid that ends well below 800 MHz.
    case.blank("bank 0 with 1,024 points from 1 to 700 MHz, points beyond it")
    short_f0, short_step, short_grid = uniform_grid(mhz(1), mhz(700), 1024)
    memory_image(case, cf.table_lines(CAL_TABLE_B, [cf.point_block(t) for t in reversed(table)]))
    calibration_grid(case, CAL_TABLE_B, short_f0, short_step, len(short_grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    calibration_status(case, CAL_STATUS_VALID0 | CAL_STATUS_VALID1, 0x07)
    top = short_grid[-1]
    beyond = [short_grid[-2] + short_step // 3, top, top + short_step // 2, top + short_step,
              mhz(750), mhz(799.9), tm.FCW_MAX, short_f0 - 1]
    frequency_list(case, LIST_BASE + LIST_PITCH, beyond)
    case.submit(0, list_address=LIST_BASE + LIST_PITCH, points=len(beyond), dwell=1024, settle=256,
                phase=0x7531)
    case.submit(1, kind=tm.KIND_NEXT, mask=0b1110, list_address=LIST_BASE + LIST_PITCH, points=len(beyond),
                dwell=1024, settle=256, phase=0x8642)
    case.add(f"waitrec 0 0 {len(words) + len(beyond)} 300000")
    case.add(f"waitrec 0 1 {len(words) + len(beyond)} 300000")
    for ctx in (0, 1, 2):
        case.counters(ctx)
    return case.write()


def cal_clamp_edge():
    case = Case("cal_clamp_edge", "tuning words just above the last grid point")
    rng = random.Random(310)
    common_setup(case, seed=310, timeout=200000, noise=0.5)
    standard_plant(case)
    f0, step, grid = uniform_grid(mhz(1), mhz(700), 1024)
    table = smooth_table(len(grid), rng)
    memory_image(case, cf.table_lines(CAL_TABLE_A, [cf.point_block(t) for t in table]))
    case.ring(0)
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    case.enable()

    # Up to about step/256 above the last point the position is
    # (points - 2, 255/256), then (points - 1, 0), both unflagged. Further up
    # the fraction at points - 1 is nonzero and the point is clamped.
    top = grid[-1]
    words = [top, top + 1, top + step // 512, top + step // 256 + 1000, top + step // 128, top + step // 16]
    frequency_list(case, LIST_BASE, words)
    case.submit(0, list_address=LIST_BASE, points=len(words), dwell=1024, settle=256, phase=0x2222)
    case.add(f"waitrec 0 0 {len(words)} 100000")
    case.counters(0)
    return case.write()


# =============================================================================
# Limit lines and margins
# =============================================================================
def breakpoint_word(g):
    return (1 << (32 + g // 8)) + (g % 8) * (1 << (32 + g // 8 - 3))


def cal_limits():
    case = Case("cal_limits", "limit interpolation, margins and worst margin on four lines")
    rng = random.Random(304)
    common_setup(case, seed=304, timeout=500000, noise=0.5)
    standard_plant(case)
    f0, step, grid = uniform_grid(mhz(1), mhz(800), 64)
    table = smooth_table(len(grid), rng)
    table = [t[:3] + [t[3] * 0.02, t[4], t[5], t[6]] for t in table]

    lines = {
        0: [rng.randrange(-30 * 1024, 0) for _ in range(128)],
        3: [(-1) ** g * rng.randrange(0, 200000) - 50000 for g in range(128)],
        9: [524287 if g % 2 else -524288 for g in range(128)],
        15: [rng.randrange(-524288, 524288) for _ in range(128)],
    }
    case.blank("limit lines, line 15 with junk above bit 19")
    for line, values in lines.items():
        junk = [rng.randrange(4096) for _ in range(128)] if line == 15 else None
        memory_image(case, cf.limit_lines(LIMIT_BASE + LIMIT_PITCH * line, values, junk))
    case.blank("bank 1, smooth terms, through term of pair 1 at -34 dB")
    memory_image(case, cf.table_lines(CAL_TABLE_A, [cf.point_block(t) for t in table]))
    for ctx in range(4):
        case.ring(ctx)
    for line in lines:
        limit_load(case, line, LIMIT_BASE + LIMIT_PITCH * line)
        limit_wait(case)
    valid = sum(1 << line for line in lines)
    case.add(f"rd 0x{tm.REG_LIM_STATUS:04x} 0x{valid:x} 0x{LIM_STATUS_FAILED | 0xFFFF:x}")
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    case.enable()

    # Below the first breakpoint, on breakpoints, and at random fractions
    # between them, up to the last breakpoint below 800 MHz
    words = [1000, (1 << 31) + 12345, (1 << 32) - 1, 1 << 32, breakpoint_word(1) + 77]
    top = max(g for g in range(128) if breakpoint_word(g) <= tm.FCW_MAX)
    for g in sorted(rng.sample(range(top), 20)):
        words.append(rng.randrange(breakpoint_word(g), breakpoint_word(g + 1)))
    words += [breakpoint_word(g) for g in (8, 57, 96, 104, 112, top)]
    words += [mhz(400) + 1, tm.FCW_MAX]
    frequency_list(case, LIST_BASE, words)

    case.blank("return loss on line 3, steps of either sign")
    case.submit(0, list_address=LIST_BASE, points=len(words), dwell=512, settle=256, limit_line=3,
                phase=0x0C0C)
    case.add(f"rd 0x{REG_LIM_INUSE:04x} 0x8 0x8", "line 3 in use")
    case.blank("NEXT on line 9, margins saturate either way")
    case.submit(1, kind=tm.KIND_NEXT, mask=0b1110, list_address=LIST_BASE, points=len(words),
                dwell=512, settle=256, limit_line=9, phase=0x3333, weight=3)
    case.blank("linear return loss on line 15")
    case.submit(2, f_start=mhz(0.5), f_stop=mhz(799), points=57, dwell=512, settle=256, limit_line=15)
    case.blank("NEXT on pair 2 only, line 0")
    case.submit(3, kind=tm.KIND_NEXT, mask=0b0100, f_start=mhz(799.5), f_stop=mhz(0.02), points=45,
                dwell=512, settle=256, limit_line=0, phase=0xF00D)
    for ctx, count in ((0, len(words)), (1, len(words)), (2, 57), (3, 45)):
        case.add(f"waitrec 0 {ctx} {count} 300000")
    for ctx in range(4):
        case.idle(ctx, 20000)
        case.add(f"rdlog 0x{ctx_reg(ctx, tm.CR_WORST_MARGIN):04x}")

    case.blank("clear the worst margin, then a second sweep on line 3")
    case.wr(ctx_reg(0, tm.CR_WORST_MARGIN), 0)
    case.add(f"rd 0x{ctx_reg(0, tm.CR_WORST_MARGIN):04x} 0x7ffff")
    case.submit(0, f_start=mhz(100), f_stop=mhz(700), points=13, dwell=512, settle=256, limit_line=3)
    case.add(f"waitrec 0 0 {len(words) + 13} 100000")
    case.idle(0, 20000)
    case.add(f"rdlog 0x{ctx_reg(0, tm.CR_WORST_MARGIN):04x}")
    case.add(f"rd 0x{REG_LIM_INUSE:04x} 0x0 0x{valid:x}", "no line in use")
    for ctx in range(4):
        case.counters(ctx)
    return case.write()


# =============================================================================
# Table swap while another context runs
# =============================================================================
SWAP_SWEEP = dict(f_start=mhz(15), f_stop=mhz(780), points=30, dwell=1024, settle=256, weight=2,
                  phase=0x5A5A)


def swap_common(case, rng):
    case.setup(seed=305, timeout=600000, ramp_log2=RAMP_LOG2, latency=LATENCY)
    standard_plant(case)
    f0, step, grid = uniform_grid(mhz(1), mhz(800), 64)
    for address in (CAL_TABLE_A, CAL_TABLE_B, CAL_TABLE_C):
        memory_image(case, cf.table_lines(address, [cf.point_block(t) for t in smooth_table(len(grid), rng)]))
    case.ring(2)
    case.ring(5)
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    case.enable()
    return f0, step, grid


def cal_swap_alone():
    case = Case("cal_swap_alone", "context 5 alone on bank 1, reference run for cal_swap_live")
    swap_common(case, random.Random(305))
    case.submit(5, **SWAP_SWEEP)
    case.add("waitrec 0 5 30 200000")
    case.counters(5)
    return case.write()


def cal_swap_live():
    case = Case("cal_swap_live", "loads and swaps between sweeps of context 2 while context 5 runs")
    directive(case, "identical cal_swap_alone 0 5")
    directive(case, "bound 0 2 5")
    f0, step, grid = swap_common(case, random.Random(305))
    sweep = dict(f_start=mhz(300), f_stop=mhz(20), points=6, dwell=512, settle=128, weight=5)

    case.blank("context 2 on bank 1 beside context 5")
    case.submit(2, phase=0x1111, **sweep)
    case.submit(5, **SWAP_SWEEP)
    case.add("waitrec 0 2 6 100000")
    case.idle(2, 20000)

    case.blank("bank 0 loaded and swapped in while context 5 holds bank 1")
    case.wr(tm.REG_CAL_ADDR_LO, CAL_TABLE_B)
    calibration_load(case)
    calibration_wait(case)
    calibration_status(case, CAL_STATUS_VALID0 | CAL_STATUS_VALID1 | CAL_STATUS_ACTIVE | CAL_STATUS_INUSE1,
                      0x3F)
    calibration_swap(case)
    case.submit(2, phase=0x2222, **sweep)
    case.add("waitrec 0 2 7 100000")
    calibration_status(case, CAL_STATUS_INUSE0 | CAL_STATUS_INUSE1, 0x31)
    calibration_load(case, "slverr", comment="bank 1 still bound to context 5")

    case.blank("bank 1 reloaded once context 5 has finished")
    case.add("waitrec 0 5 30 300000")
    case.idle(5, 20000)
    case.add("wait 600")
    case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x00 0x20", "bank 1 released")
    case.wr(tm.REG_CAL_ADDR_LO, CAL_TABLE_C)
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    case.add("waitrec 0 2 12 100000")
    case.idle(2, 20000)
    case.submit(2, phase=0x3333, **sweep)
    case.add("waitrec 0 2 18 100000")
    case.counters(2)
    case.counters(5)
    return case.write()


# =============================================================================
# Swap and load between a claim and its take
# =============================================================================
RAMPDOWN_WAIT = 16284


def cal_bind_rampdown():
    case = Case("cal_bind_rampdown",
                "swap and load of the other bank while a started sweep waits out a ramp-down at R = 1024")
    directive(case, "bound 0 2")
    directive(case, f"claimwindow 0 2 0 0x{tm.REG_CAL_CTRL:04x}")
    rng = random.Random(305)
    case.setup(seed=307, timeout=400000, ramp_log2=10, latency=LATENCY)
    standard_plant(case)
    f0, step, grid = uniform_grid(mhz(1), mhz(800), 64)
    for address in (CAL_TABLE_A, CAL_TABLE_B):
        memory_image(case, cf.table_lines(address, [cf.point_block(t) for t in smooth_table(len(grid), rng)]))
    case.ring(2)
    case.ring(3)
    case.add("trace sideband on")

    case.blank("table A into bank 1, table B into bank 0, bank 0 active")
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    case.wr(tm.REG_CAL_ADDR_LO, CAL_TABLE_B)
    calibration_load(case)
    calibration_wait(case)
    calibration_swap(case)
    case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x{CAL_STATUS_VALID0 | CAL_STATUS_VALID1:02x} 0x0f",
             "both valid, bank 0 active")
    case.enable()

    tone = mhz(300)
    case.blank("one long point of context 3 on bank 0")
    case.submit(3, f_start=tone, f_stop=tone, points=1, dwell=65536, settle=1024, weight=5, phase=0x1111)
    case.add("wait 400")

    case.blank("a sweep of context 2 on bank 1, waiting behind the long point")
    calibration_swap(case)
    case.submit(2, f_start=tone, f_stop=mhz(20), points=6, dwell=4096, settle=1024, weight=5, phase=0x2222)
    case.add("wait 50")
    in_use = CAL_STATUS_INUSE0 | CAL_STATUS_INUSE1
    case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x{CAL_STATUS_ACTIVE | in_use:02x} 0x31", "bank 1 active, both in use")

    # The claim of point 0 rises about 16,200 cycles after this read and is
    # up for about 255 cycles. The wait puts the bracketed writes near the
    # middle of that span, and claimwindow fails the case when they miss it.
    case.blank("swap and load of bank 1 while point 0 of context 2 is claimed and not yet taken")
    case.add(f"wait {RAMPDOWN_WAIT}")
    case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x{CAL_STATUS_ACTIVE | in_use:02x} 0x31", "bank 1 still active")
    calibration_swap(case)
    calibration_load(case, "slverr", comment="bank 1 bound to the started sweep")
    case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x{in_use:02x} 0x31", "bank 0 active, both in use")
    case.add("waitrec 0 2 6 200000")
    case.idle(2, 20000)
    case.idle(3, 20000)
    case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x{CAL_STATUS_VALID0 | CAL_STATUS_VALID1:02x} 0x3f",
             "bank 0 active, nothing in use")
    case.add(f"rdlog 0x{ctx_reg(2, tm.CR_POINTS_DONE):04x}")
    case.add(f"rdlog 0x{ctx_reg(2, tm.CR_DEFERRALS):04x}")
    case.add(f"rdlog 0x{ctx_reg(2, tm.CR_RING_HEAD):04x}")
    return case.write()


# =============================================================================
# Bank and line release, refusals
# =============================================================================
def cal_dr5_release():
    case = Case("cal_dr5_release", "bank release on every sweep end, refused swaps, loads and submits")
    directive(case, "bound 0 0 1 2 3 4 5 6")
    rng = random.Random(306)
    common_setup(case, seed=306, timeout=900000, noise=0.5)
    standard_plant(case)
    f0, step, grid = uniform_grid(mhz(1), mhz(800), 64)
    for address in (CAL_TABLE_A, CAL_TABLE_B):
        memory_image(case, cf.table_lines(address, [cf.point_block(t) for t in smooth_table(len(grid), rng)]))
    for line in (5, 7):
        memory_image(case, cf.limit_lines(LIMIT_BASE + LIMIT_PITCH * line,
                                          [rng.randrange(-20000, 20000) for _ in range(128)]))
    for ctx in range(7):
        case.ring(ctx)
    long_sweep = dict(f_start=mhz(50), f_stop=mhz(750), dwell=4096, settle=256)

    case.blank("bank 1 from table A, active")
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    calibration_status(case, CAL_STATUS_VALID1, 0x07)
    calibration_swap(case)
    calibration_status(case, CAL_STATUS_VALID1 | CAL_STATUS_ACTIVE, 0x07)
    case.enable()

    def bound_then_refused(ctx):
        calibration_swap(case)
        calibration_status(case, CAL_STATUS_INUSE1, CAL_STATUS_INUSE1 | CAL_STATUS_ACTIVE)
        calibration_load(case, "slverr", comment="bank 1 bound to a running sweep")

    def reload_and_swap(table):
        case.add(f"rd 0x{tm.REG_CAL_STATUS:04x} 0x00 0x30", "no bank in use")
        case.wr(tm.REG_CAL_ADDR_LO, table)
        calibration_load(case)
        calibration_wait(case)
        calibration_status(case, CAL_STATUS_VALID1, CAL_STATUS_VALID1 | CAL_STATUS_ACTIVE)
        calibration_swap(case)

    case.blank("route 1: the sweep ends with its last point")
    case.submit(0, points=5, phase=0x0100, **long_sweep)
    case.add("waitrec 0 0 1 50000")
    bound_then_refused(0)
    case.add("waitrec 0 0 5 50000")
    case.idle(0, 20000)
    case.add("wait 400")
    reload_and_swap(CAL_TABLE_B)

    case.blank("route 2: the sweep is aborted with points in flight")
    case.submit(1, points=20, phase=0x0200, **long_sweep)
    case.add("waitrec 0 1 2 50000")
    bound_then_refused(1)
    case.abort(1)
    case.idle(1, 20000)
    case.add("wait 2500")
    reload_and_swap(CAL_TABLE_A)

    case.blank("route 3: the sweep is aborted with no point in flight")
    case.submit(2, points=20, phase=0x0300, **long_sweep)
    case.add("waitrec 0 2 1 50000")
    case.enable(False)
    case.add("wait 3000", "the point in flight completes")
    case.add(f"rd 0x{tm.REG_STATUS:04x} 0x0 0x1", "no point in flight")
    bound_then_refused(2)
    case.abort(2)
    case.idle(2, 20000)
    case.add("wait 50")
    reload_and_swap(CAL_TABLE_B)
    case.enable()

    case.blank("route 4: a list entry above 800 MHz ends the sweep")
    words = [mhz(111), mhz(222), mhz(333), tm.FCW_MAX + 1, mhz(444)]
    frequency_list(case, LIST_BASE, words)
    case.submit(3, list_address=LIST_BASE, points=len(words), dwell=4096, settle=256, phase=0x0400)
    case.add("waitrec 0 3 1 50000")
    bound_then_refused(3)
    case.add("waitrec 0 3 3 50000")
    case.idle(3, 20000)
    status_code(case, 3, tm.ERR_LIST_ENTRY)
    case.add("wait 400")
    reload_and_swap(CAL_TABLE_A)

    case.blank("route 5: an error response on a record write halts the context")
    ring4 = 0x1000_0000 + 0x0100_0000 * 4
    case.add(f"axierr wr 0x{ring4 + 128:x} 0x{ring4 + 192:x}")
    case.submit(4, points=10, phase=0x0500, **long_sweep)
    case.add("waitrec 0 4 1 50000")
    bound_then_refused(4)
    case.add(f"poll 0x{ctx_reg(4, tm.CR_STATUS):04x} 0x10 0x11 50000", "halted, sweep discarded")
    status_code(case, 4, tm.ERR_REC_WRITE)
    case.add("wait 2500")
    case.add("axierr off")
    reload_and_swap(CAL_TABLE_B)

    case.blank("route 6: a read error on the list ends the sweep")
    list6 = LIST_BASE + LIST_PITCH
    words = [mhz(150 + 40 * i) for i in range(6)]
    frequency_list(case, list6, words)
    case.add(f"axierr rd 0x{list6 + 32:x} 0x{list6 + 48:x}")
    case.submit(5, list_address=list6, points=len(words), dwell=4096, settle=256, phase=0x0600)
    case.add("waitrec 0 5 1 50000")
    bound_then_refused(5)
    case.add("waitrec 0 5 4 50000")
    case.idle(5, 20000)
    status_code(case, 5, tm.ERR_LIST_READ)
    case.add("axierr off")
    case.add("wait 400")
    reload_and_swap(CAL_TABLE_A)

    case.blank("loads while a load runs, and bad grids")
    case.add("axilat 150 250")
    case.wr(tm.REG_IRQ_STATUS, 0xFFFFFFFF)
    case.wr(tm.REG_CAL_ADDR_LO, CAL_TABLE_B)
    calibration_load(case)
    calibration_status(case, CAL_STATUS_RUNNING, CAL_STATUS_RUNNING)
    case.add(f"rd 0x{tm.REG_STATUS:04x} 0x2 0x2", "calibration load running")
    calibration_swap(case, "slverr")
    case.wr(tm.REG_CAL_CTRL, 3, "slverr", comment="load and swap together")
    calibration_load(case, "slverr", comment="second load while one runs")
    calibration_wait(case)
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x{IRQ_CAL_DONE:x} 0x{IRQ_CAL_DONE | IRQ_CAL_ERROR:x}")
    case.wr(tm.REG_IRQ_STATUS, IRQ_CAL_DONE)
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x0 0x{IRQ_CAL_DONE:x}")
    case.wr(tm.REG_CAL_POINTS, 1)
    calibration_load(case, "slverr", comment="one grid point")
    case.wr(tm.REG_CAL_POINTS, 1025)
    calibration_load(case, "slverr", comment="1,025 grid points")
    case.wr(tm.REG_CAL_POINTS, len(grid))
    case.wr(tm.REG_CAL_STEP_LO, 0)
    case.wr(tm.REG_CAL_STEP_HI, 0)
    calibration_load(case, "slverr", comment="step zero")
    case.wr(tm.REG_CAL_STEP_LO, step & 0xFFFFFFFF)
    case.wr(tm.REG_CAL_STEP_HI, step >> 32)
    calibration_swap(case)

    case.blank("a submit naming a line under load, and a load of a line in use")
    limit_load(case, 5, LIMIT_BASE + LIMIT_PITCH * 5)
    case.add(f"rd 0x{tm.REG_LIM_STATUS:04x} 0x{LIM_STATUS_RUNNING:x} 0x{LIM_STATUS_RUNNING | 0x20:x}")
    case.submit(6, points=4, limit_line=5, response="slverr", comment="line 5 loading", **long_sweep)
    status_code(case, 6, tm.ERR_LINE_BUSY)
    limit_load(case, 7, LIMIT_BASE + LIMIT_PITCH * 7, "slverr")
    limit_wait(case)
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x{IRQ_LIM_DONE:x} 0x{IRQ_LIM_DONE | IRQ_LIM_ERROR:x}")
    limit_load(case, 7, LIMIT_BASE + LIMIT_PITCH * 7)
    limit_wait(case)
    case.add("axilat 0 8")
    case.add(f"rd 0x{tm.REG_LIM_STATUS:04x} 0xa0 0x{LIM_STATUS_FAILED | 0xA0:x}")
    case.wr(ctx_reg(6, tm.CR_STATUS), 0)
    case.submit(6, points=4, limit_line=5, phase=0x0700, **long_sweep)
    case.submit(6, points=3, limit_line=7, phase=0x0800, **long_sweep)
    case.add("waitrec 0 6 1 50000")
    case.add(f"rd 0x{REG_LIM_INUSE:04x} 0xa0 0xa0", "lines 5 and 7 in use")
    limit_load(case, 5, LIMIT_BASE + LIMIT_PITCH * 5, "slverr")
    limit_load(case, 7, LIMIT_BASE + LIMIT_PITCH * 7, "slverr")
    case.add("waitrec 0 6 7 100000")
    case.idle(6, 20000)
    case.add("wait 400")
    case.add(f"rd 0x{REG_LIM_INUSE:04x} 0x0 0xa0", "lines released")
    limit_load(case, 5, LIMIT_BASE + LIMIT_PITCH * 5)
    limit_wait(case)

    # OVERFLOWS of the halted context 4 is read in cal_halt_overflows
    for ctx in range(7):
        if ctx == 4:
            case.add(f"rdlog 0x{ctx_reg(ctx, tm.CR_POINTS_DONE):04x}")
            case.add(f"rdlog 0x{ctx_reg(ctx, tm.CR_RING_HEAD):04x}")
        else:
            case.counters(ctx)
    return case.write()


def cal_halt_overflows():
    case = Case("cal_halt_overflows", "a record write error halts a context whose ring has room")
    common_setup(case, seed=309, timeout=200000, noise=0.5)
    standard_plant(case)
    ring = 0x1000_0000
    case.ring(0)
    case.enable()
    case.add(f"axierr wr 0x{ring + 128:x} 0x{ring + 192:x}", "record 2 fails")
    case.submit(0, f_start=mhz(50), f_stop=mhz(750), points=10, dwell=1024, settle=256)
    case.add(f"poll 0x{ctx_reg(0, tm.CR_STATUS):04x} 0x10 0x11 50000", "halted, sweep discarded")
    status_code(case, 0, tm.ERR_REC_WRITE)
    case.add("wait 2000")
    case.add(f"rd 0x{ctx_reg(0, tm.CR_RING_HEAD):04x} 0x2", "head at the failed record")
    case.add(f"rd 0x{ctx_reg(0, tm.CR_OVERFLOWS):04x} 0x0", "the ring never filled")
    case.counters(0)
    return case.write()


# =============================================================================
# Load errors
# =============================================================================
def cal_load_errors():
    case = Case("cal_load_errors", "read errors on calibration and limit loads")
    directive(case, "bound 0 0 1")
    rng = random.Random(307)
    common_setup(case, seed=307, timeout=400000, noise=0.5)
    standard_plant(case)
    f0, step, grid = uniform_grid(mhz(1), mhz(800), 48)
    memory_image(case, cf.table_lines(CAL_TABLE_A, [cf.point_block(t) for t in smooth_table(len(grid), rng)]))
    memory_image(case, cf.limit_lines(LIMIT_BASE + LIMIT_PITCH * 4,
                                      [rng.randrange(-20000, 0) for _ in range(128)]))
    case.ring(0)
    case.ring(1)
    case.wr(tm.REG_IRQ_ENABLE, IRQ_CAL_ERROR | IRQ_LIM_ERROR)

    case.blank("good load of bank 1")
    calibration_grid(case, CAL_TABLE_A, f0, step, len(grid))
    calibration_load(case)
    calibration_wait(case)
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x{IRQ_CAL_DONE:x} 0x{IRQ_CAL_DONE | IRQ_CAL_ERROR:x}")
    calibration_status(case, CAL_STATUS_VALID1, 0x07)
    case.wr(tm.REG_IRQ_STATUS, IRQ_CAL_DONE)

    case.blank("reload of bank 1 with an error on the last grid point")
    last = CAL_TABLE_A + 64 * (len(grid) - 1)
    case.add(f"axierr rd 0x{last + 48:x} 0x{last + 64:x}")
    calibration_load(case)
    case.add("waitirq 0 100000")
    calibration_wait(case)
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x{IRQ_CAL_ERROR:x} 0x{IRQ_CAL_DONE | IRQ_CAL_ERROR:x}")
    calibration_status(case, 0x00, 0x07)
    case.wr(tm.REG_IRQ_STATUS, IRQ_CAL_ERROR)
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x0 0x{IRQ_CAL_ERROR:x}")
    case.add("axierr off")

    case.blank("the invalid bank made active, sweeps uncorrected")
    calibration_swap(case)
    calibration_status(case, CAL_STATUS_ACTIVE, 0x07)
    case.enable()
    case.submit(0, f_start=mhz(20), f_stop=mhz(780), points=9, dwell=1024, settle=256, phase=0x0A0A)
    case.submit(1, kind=tm.KIND_NEXT, mask=0b1010, f_start=mhz(5), f_stop=mhz(795), points=9,
                dwell=1024, settle=256, phase=0x0B0B)
    case.add("waitrec 0 0 9 100000")
    case.add("waitrec 0 1 9 100000")
    case.idle(0, 20000)
    case.idle(1, 20000)

    case.blank("error on the first beat of a load into bank 0")
    case.add(f"axierr rd 0x{CAL_TABLE_A:x} 0x{CAL_TABLE_A + 16:x}")
    calibration_load(case)
    calibration_wait(case)
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x{IRQ_CAL_ERROR:x} 0x{IRQ_CAL_DONE | IRQ_CAL_ERROR:x}")
    calibration_status(case, CAL_STATUS_ACTIVE, 0x07)
    case.wr(tm.REG_IRQ_STATUS, IRQ_CAL_ERROR)
    case.add("axierr off")

    case.blank("clean reload of bank 0, corrected again")
    calibration_load(case)
    calibration_wait(case)
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x{IRQ_CAL_DONE:x} 0x{IRQ_CAL_DONE | IRQ_CAL_ERROR:x}")
    calibration_status(case, CAL_STATUS_VALID0 | CAL_STATUS_ACTIVE, 0x07)
    calibration_swap(case)
    case.submit(0, f_start=mhz(20), f_stop=mhz(780), points=9, dwell=1024, settle=256, phase=0x0C0C)
    case.add("waitrec 0 0 18 100000")

    case.blank("limit line 4: good load, then a load with an error in the second burst")
    limit_load(case, 4, LIMIT_BASE + LIMIT_PITCH * 4)
    limit_wait(case)
    case.add(f"rd 0x{tm.REG_LIM_STATUS:04x} 0x10 0x{LIM_STATUS_FAILED | 0x10:x}")
    line4 = LIMIT_BASE + LIMIT_PITCH * 4
    case.add(f"axierr rd 0x{line4 + 400:x} 0x{line4 + 404:x}")
    limit_load(case, 4, line4)
    limit_wait(case)
    case.add(f"rd 0x{tm.REG_LIM_STATUS:04x} 0x{LIM_STATUS_FAILED:x} 0x{LIM_STATUS_FAILED | 0x10:x}")
    case.add(f"rd 0x{tm.REG_IRQ_STATUS:04x} 0x{IRQ_LIM_DONE | IRQ_LIM_ERROR:x} "
             f"0x{IRQ_LIM_DONE | IRQ_LIM_ERROR:x}")
    case.add("rd 0x0020 0x80000 0x80000")
    case.wr(tm.REG_IRQ_STATUS, IRQ_LIM_DONE | IRQ_LIM_ERROR)
    case.submit(0, f_start=mhz(20), f_stop=mhz(780), points=3, limit_line=4, dwell=1024, settle=256,
                response="slverr", comment="line 4 invalid")
    status_code(case, 0, tm.ERR_LINE_BUSY)
    case.add("axierr off")
    limit_load(case, 4, line4)
    limit_wait(case)
    case.add(f"rd 0x{tm.REG_LIM_STATUS:04x} 0x10 0x{LIM_STATUS_FAILED | 0x10:x}")
    case.submit(0, f_start=mhz(20), f_stop=mhz(780), points=3, limit_line=4, dwell=1024, settle=256)
    case.add("waitrec 0 0 21 100000")
    case.idle(0, 20000)
    case.add(f"rdlog 0x{ctx_reg(0, tm.CR_WORST_MARGIN):04x}")
    case.counters(0)
    case.counters(1)
    return case.write()


# =============================================================================
# Burst of aborts aimed at the playing context
# =============================================================================
BURST_ABORTS  = 6
BURST_SPACING = 16
BURST_PERIOD  = (64 + 256 + 16 + 3) // 4 + 4

# A write of the bench's host model takes about seven cycles with its random
# skews and a read about five. Every abort is followed by a read, which
# brackets its response for the abort-window check, and a wait that brings
# the spacing up to 16 cycles.
WRITE_CYCLES  = 7
READ_CYCLES   = 5


def sig_abort_burst():
    case = Case("sig_abort_burst", "the playing context aborted every 16 cycles, six times in a row")
    rng = random.Random(308)
    directive(case, "burst 0")
    case.setup(seed=308, timeout=600000, ramp_log2=4, latency=0, noise=0.5)
    case.fir(0, 0, 8, [0.8, 0.05])
    case.fir(0, 1, 8, [0.3, -0.1, 0.04])
    case.fir(0, 3, 8, [0.02, 0.01])
    for ctx in range(8):
        case.ring(ctx)
    case.add("trace dac on")
    short = dict(dwell=256, settle=64, points=40)
    pad = BURST_SPACING - WRITE_CYCLES - READ_CYCLES

    # With every context idle all deficits are zero, so contexts 0 to 6 play
    # in index order from the enable once every head point is ready, and
    # points follow each other every 84 + 4 cycles. The first abort is aimed
    # at the middle of a point of context 0, and each later one at the
    # context that starts once the previous cut has ramped down.
    for burst, rounds in enumerate((0, 1, 2)):
        case.blank(f"burst {burst}: seven contexts, enable, {rounds} full rounds, then six aborts")
        if burst:
            case.enable(False)
            case.add("wait 400")
        for ctx in range(7):
            f_start = mhz(rng.uniform(5, 700))
            case.submit(ctx, f_start=f_start, f_stop=f_start + mhz(rng.uniform(10, 90)),
                        phase=rng.randrange(65536), **short)
        case.add("wait 300", "sweep steps computed for every context")
        case.enable()
        case.add(f"wait {rounds * 7 * BURST_PERIOD + 20 + 8 * burst}")
        case.add(f"rdlog 0x{tm.REG_STATUS:04x}")
        for ctx in range(BURST_ABORTS):
            case.wr(ctx_reg(ctx, tm.CR_CTRL), 1, comment=f"abort ctx {ctx}")
            case.add(f"rdlog 0x{tm.REG_STATUS:04x}")
            if ctx < BURST_ABORTS - 1:
                case.add(f"wait {pad}")

        case.blank("the aborted contexts start again")
        for ctx in range(BURST_ABORTS):
            f_start = mhz(rng.uniform(5, 700))
            case.submit(ctx, f_start=f_start, f_stop=f_start + mhz(rng.uniform(10, 90)), points=12,
                        dwell=256, settle=64, phase=rng.randrange(65536))
        for ctx in range(7):
            case.idle(ctx, 100000)
    case.add("wait 2000", "last points written")
    case.add("trace dac off")
    for ctx in range(7):
        case.counters(ctx)
    return case.write()


# =============================================================================
# Main
# =============================================================================
GENERATORS = [cal_flow_rl, cal_flow_next, cal_grid_1024, cal_limits, cal_swap_alone, cal_swap_live,
              cal_clamp_edge, cal_bind_rampdown, cal_dr5_release, cal_halt_overflows, cal_load_errors,
              sig_abort_burst]


def main():
    for generator in GENERATORS:
        print(os.path.relpath(generator()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
