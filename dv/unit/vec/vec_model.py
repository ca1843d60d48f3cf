#!/usr/bin/env python3
# ============================================================================
# vec_model.py
# Stimulus and reference for tnx_vec followed by tnx_db
# ============================================================================
"""gen writes a scenario for tb_vec: accumulator results, calibration grids,
table loads and the table memory image. check compares the tnx_vec output
with an exact integer model of the block floating point conversion and of
the grid position, with a double-precision model of the interpolation and
correction, and the tnx_db output with the double-precision ratios."""

import argparse
import math
import sys

import numpy as np

CHN = 5
ACC_W = 56
KFS = 41695364
FS = 1.8e9
FCW_MAX = 0x71C71C71C71C
KIND_RL, KIND_NEXT = 0, 1
STD_NONE = 0
CHF_OVR, CHF_DEFERRED, CHF_ABORTED, CHF_NOLIMIT, CHF_CLAMPED, CHF_UNCORR, CHF_ZERO = range(7)
PF_DEFERRED, PF_ABORTED, PF_LAST, PF_CLAMPED, PF_UNCORR = range(5)
MAG_MIN = -(1 << 19)
MAG_MAX = (1 << 19) - 1
TERMS = 7
NO_ERROR = 0xFFFF

# Interpolation and correction against double precision, and the same plus
# the CORDIC and log conversion budget through tnx_db
VEC_MAG_DB = 0.002
VEC_PHASE_DEG = 0.01
MAG_BUDGET_DB = 0.002 + 0.004
PHASE_BUDGET_DEG = 0.01 + 0.02
RATE_CYCLES = 32


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def fcw_of(hz):
    return int(round(hz / FS * 2.0 ** 48))


# ----------------------------------------------------------------------------
# Calibration grid and table
# ----------------------------------------------------------------------------
class Grid:
    """A uniform grid and the reciprocal that tnx_ctx computes for it."""

    def __init__(self, f0, step, points):
        self.f0 = f0
        self.step = step
        self.points = points
        self.shift = step.bit_length()
        self.mant = ((1 << (self.shift + 31)) - 1) // step

    def position(self, fcw):
        delta = fcw - self.f0
        if delta < 0:
            return 0, 0, True
        x = (delta * self.mant) >> (self.shift + 23)
        k, frac = x >> 8, x & 0xFF
        last = self.points - 1
        if k >= last:
            return last, 0, not (k == last and frac == 0)
        return k, frac, False

    def command(self, bank):
        return f"G {bank:x} {self.f0:x} {self.mant:x} {self.shift:x} {self.points:x}"


def quantize_term(value):
    """16-bit mantissas with a shared 6-bit exponent, as firmware stores them."""
    top = max(abs(value.real), abs(value.imag))
    if top == 0:
        return 0, 0, 0
    exp = math.floor(math.log2(top)) - 14
    exp = min(max(exp, -32), 31)
    re = int(np.clip(round(value.real / 2.0 ** exp), -32768, 32767))
    im = int(np.clip(round(value.imag / 2.0 ** exp), -32768, 32767))
    return re, im, exp


def term_word(re, im, exp):
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16) | ((exp & 0x3F) << 32)


def term_value(word):
    re = signed(word, 16)
    im = signed(word >> 16, 16)
    exp = signed(word >> 32, 6)
    return complex(re, im) * 2.0 ** exp


def bridge_terms(hz, variant):
    """Smooth error terms of a bridge and its through paths."""
    x = hz / 800e6
    turn = lambda delay: np.exp(-2j * math.pi * hz * delay)
    scale = 1.0 + 0.05 * variant
    terms = [
        10 ** (-35 / 20) * (1 + 0.3 * x) * turn(0.7e-9) * scale,
        10 ** (-25 / 20) * turn(1.3e-9) * np.exp(0.5j) * scale,
        0.8 * (1 - 0.2 * x) * turn(2.1e-9) * scale,
    ]
    for pair in range(4):
        terms.append((0.5 + 0.1 * pair) * (1 - 0.1 * x) * turn((3 + pair) * 1e-9) * scale)
    return terms


class Table:
    """Term words of a table, point by point."""

    def __init__(self, words):
        self.words = words

    @classmethod
    def for_grid(cls, grid, variant):
        words = []
        for k in range(grid.points):
            hz = (grid.f0 + k * grid.step) * FS / 2.0 ** 48
            words.append([term_word(*quantize_term(t)) for t in bridge_terms(hz, variant)])
        return cls(words)

    def beats(self, rng):
        """Four 128-bit beats per point. Bits outside the terms hold junk,
        which the store must ignore."""
        out = []
        for point in self.words:
            halves = []
            for t in range(8):
                junk = int(rng.integers(0, 1 << 26)) << 38
                halves.append((point[t] if t < TERMS else 0) | junk)
            for b in range(4):
                out.append(halves[2 * b] | (halves[2 * b + 1] << 64))
        return out

    def interpolate(self, k, frac):
        low = [term_value(w) for w in self.words[k]]
        if frac == 0:
            return low
        high = [term_value(w) for w in self.words[k + 1]]
        return [a + (b - a) * frac / 256.0 for a, b in zip(low, high)]


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def random_acc(rng):
    style = int(rng.integers(0, 12))
    if style == 0:
        return 0
    if style == 1:
        return int(rng.choice([-1, 1, (1 << 55) - 1, -(1 << 55), -(1 << 54), (1 << 31), -(1 << 32)]))
    bits = int(rng.integers(1, ACC_W))
    return int(rng.integers(-(1 << bits), 1 << bits))


def acc_of(value):
    return int(round(value.real)), int(round(value.imag))


class Writer:
    def __init__(self):
        self.lines = []
        self.tag = 0

    def point(self, rng, gap, instance, kind, std, mask, values, fcw=0, bank=0, bank_valid=0,
              aborted=0, dwell=None, ovr=0):
        if dwell is None:
            dwell = int(rng.choice([256, 4096, 1 << 20, int(rng.integers(256, (1 << 20) + 1))]))
        deferred = int(rng.integers(0, 4) == 0)
        last = int(rng.integers(0, 8) == 0)
        if aborted:
            values = [0] * (2 * CHN)
        fields = [self.tag, gap, instance, kind, std, mask, dwell, deferred, last, aborted, ovr]
        fields += [v & ((1 << ACC_W) - 1) for v in values]
        fields += [fcw, bank, bank_valid]
        self.lines.append("P " + " ".join(f"{f:x}" for f in fields))
        self.tag = (self.tag + 1) & 0xFFFF


def random_point(writer, rng, gap, bank_valid=0):
    """The uncorrected cases of every kind, standard, mask and level."""
    instance = int(rng.integers(0, 4))
    kind = int(rng.integers(0, 2))
    std = int(rng.choice([0, 0, 0, 1, 4]))
    mask = int(rng.integers(0, 16))
    aborted = int(rng.integers(0, 16) == 0)
    ovr = int(rng.integers(0, 32)) if rng.integers(0, 4) == 0 else 0
    if rng.integers(0, 2):
        # Realistic ratios: b within 120 dB of a
        scale = 2.0 ** float(rng.uniform(20, 54))
        values = []
        for ch in range(CHN):
            level = scale * (1.0 if ch == 0 else 10 ** (-float(rng.uniform(0, 6))))
            angle = float(rng.uniform(-math.pi, math.pi))
            values.append(int(level * math.cos(angle)))
            values.append(int(level * math.sin(angle)))
    else:
        values = [random_acc(rng) for _ in range(2 * CHN)]
    fcw = int(rng.integers(0, 1 << 48))
    writer.point(rng, gap, instance, kind, std, mask, values, fcw=fcw, bank=int(rng.integers(0, 2)),
                 bank_valid=bank_valid, aborted=aborted, ovr=ovr)


def measured_point(writer, rng, gap, grid, table_variant, bank, kind=None, fcw=None, bank_valid=1,
                   instance=None, mask=None):
    """A point of a known reflection or coupling seen through the bridge."""
    if instance is None:
        instance = int(rng.integers(0, 4))
    if kind is None:
        kind = int(rng.integers(0, 2))
    if fcw is None:
        fcw = int(rng.integers(grid.f0, grid.f0 + (grid.points - 1) * grid.step))
    hz = fcw * FS / 2.0 ** 48
    terms = bridge_terms(hz, table_variant)
    level = 10 ** (-float(rng.uniform(10, 70)) / 20) * 2.0 ** 54
    a = level * np.exp(1j * float(rng.uniform(-math.pi, math.pi)))
    values = list(acc_of(a))
    if kind == KIND_RL:
        mask = 1 << instance
        for ch in range(1, CHN):
            if ch == 1 + instance:
                loss = float(rng.uniform(3, 45))
                gamma = 10 ** (-loss / 20) * np.exp(1j * float(rng.uniform(-math.pi, math.pi)))
                raw = terms[0] + terms[2] * gamma / (1 - terms[1] * gamma)
            else:
                raw = 10 ** (-float(rng.uniform(20, 70)) / 20) * np.exp(1j * float(rng.uniform(-math.pi, math.pi)))
            values += list(acc_of(a * raw))
    else:
        if mask is None:
            mask = int(rng.integers(1, 16)) & ~(1 << instance)
            if mask == 0:
                mask = 1 << ((instance + 1) % 4)
        for ch in range(1, CHN):
            coupling = 10 ** (-float(rng.uniform(25, 70)) / 20) * np.exp(1j * float(rng.uniform(-math.pi, math.pi)))
            values += list(acc_of(a * terms[3 + ch - 1] * coupling))
    aborted = int(rng.integers(0, 40) == 0)
    writer.point(rng, gap, instance, kind, STD_NONE, mask, values, fcw=fcw, bank=bank,
                 bank_valid=bank_valid, aborted=aborted, dwell=4096)


def edge_frequencies(grid, rng):
    """Below f0, on grid points, at and beyond the last point."""
    last = grid.f0 + (grid.points - 1) * grid.step
    out = [0, grid.f0 - 1, grid.f0, grid.f0 + 1, last, last - 1, last + 1,
           grid.f0 + grid.step, grid.f0 + grid.step - 1, grid.f0 + grid.step + 1]
    out += [grid.f0 + int(rng.integers(0, grid.points)) * grid.step for _ in range(8)]
    out += [int(rng.integers(last + 1, max(last + 2, FCW_MAX))) for _ in range(4)]
    out += [int(rng.integers(0, max(1, grid.f0))) for _ in range(4)]
    out += [int(rng.integers(1 << 47, 1 << 48))]
    # The reciprocal is truncated, so the last grid point itself lands just
    # below the end. The smallest word that reaches the end exactly is the
    # only unclamped point at the end.
    end = (grid.points - 1) * 256 << (grid.shift + 23)
    exact = grid.f0 + -(-end // grid.mant)
    out += [exact - 1, exact, exact + 1]
    return [f for f in out if 0 <= f < (1 << 48)]


def realistic_grid():
    f0 = fcw_of(1e6)
    step = (fcw_of(800e6) - f0) // 1023
    return Grid(f0, step, 1024)


def scenario_vec(rng, points):
    writer = Writer()
    writer.lines.append("B")
    for n in range(points):
        if n == points // 8:
            writer.lines.append("E")
        gap = int(rng.choice([0, 0, 0, 3, 30])) if n >= points // 8 else 0
        random_point(writer, rng, gap)
    return writer, []


class Memory:
    def __init__(self):
        self.beats = {}
        self.next = 0

    def place(self, table, rng):
        base = self.next
        for n, beat in enumerate(table.beats(rng)):
            self.beats[base + n] = beat
        self.next = base + len(table.words) * 4
        # Start the next table away from a 4 KB boundary
        self.next += 37
        return base * 16

    def write(self, path):
        size = max(self.beats) + 1 if self.beats else 1
        with open(path, "w", encoding="ascii") as handle:
            for n in range(size):
                handle.write(f"{self.beats.get(n, 0):032x}\n")


def scenario_cal(rng, points, memory):
    writer = Writer()
    grid0 = realistic_grid()
    grid1 = Grid(fcw_of(5e6), (fcw_of(400e6) - fcw_of(5e6)) // 100 + 12345, 101)
    table0 = Table.for_grid(grid0, 0)
    table1 = Table.for_grid(grid1, 1)
    loads = []
    for bank, grid, table in ((0, grid0, table0), (1, grid1, table1)):
        addr = memory.place(table, rng)
        writer.lines.append(grid.command(bank))
        writer.lines.append(f"L {bank:x} {addr:x} {grid.points:x} {NO_ERROR:x}")
        writer.lines.append("W")
        loads.append((bank, addr, grid.points, NO_ERROR))

    # Throughput with the longest correction
    writer.lines.append("Q")
    writer.lines.append("B")
    for _ in range(60):
        measured_point(writer, rng, 0, grid0, 0, 0, kind=KIND_RL)
    writer.lines.append("E")

    for fcw in edge_frequencies(grid0, rng):
        for kind in (KIND_RL, KIND_NEXT):
            measured_point(writer, rng, 0, grid0, 0, 0, kind=kind, fcw=fcw)
    for fcw in edge_frequencies(grid1, rng):
        measured_point(writer, rng, 0, grid1, 1, 1, fcw=fcw)
    for n in range(points):
        gap = int(rng.choice([0, 0, 3, 30]))
        choice = int(rng.integers(0, 10))
        if choice < 6:
            measured_point(writer, rng, gap, grid0, 0, 0)
        elif choice < 8:
            measured_point(writer, rng, gap, grid1, 1, 1)
        elif choice < 9:
            measured_point(writer, rng, gap, grid0, 0, int(rng.integers(0, 2)), bank_valid=0)
        else:
            random_point(writer, rng, gap, bank_valid=int(rng.integers(0, 2)))

    # A power-of-two step gives the largest reciprocal mantissa, 2^32 - 1
    grid2 = Grid(fcw_of(10e6), 1 << 40, 64)
    table2 = Table.for_grid(grid2, 5)
    addr = memory.place(table2, rng)
    writer.lines.append("Q")
    writer.lines.append(grid2.command(1))
    writer.lines.append(f"L 1 {addr:x} {grid2.points:x} {NO_ERROR:x}")
    writer.lines.append("W")
    loads.append((1, addr, grid2.points, NO_ERROR))
    for fcw in edge_frequencies(grid2, rng):
        for kind in (KIND_RL, KIND_NEXT):
            measured_point(writer, rng, 0, grid2, 5, 1, kind=kind, fcw=fcw)

    term_cases(writer, rng, memory, loads)
    return writer, loads


# ----------------------------------------------------------------------------
# Neighbouring terms of unlike exponents
# ----------------------------------------------------------------------------
TERM_F0 = 0x100000000000
TERM_STEP = 0x10000000000


def ordinary_term(rng):
    """A normalized term between 0 and -40 dB."""
    level = 10 ** (-float(rng.uniform(0, 40)) / 20)
    return quantize_term(level * np.exp(1j * float(rng.uniform(-math.pi, math.pi))))


def sparse_term(rng, low=-6, high=3):
    """A term of 2^low to 2^high written with 1 to 15 significant mantissa bits."""
    value = 2.0 ** float(rng.uniform(low, high)) * np.exp(1j * float(rng.uniform(-math.pi, math.pi)))
    bits = int(rng.integers(1, 16))
    exp = math.floor(math.log2(max(abs(value.real), abs(value.imag)))) - (bits - 1)
    re = int(np.clip(round(value.real / 2.0 ** exp), -32768, 32767))
    im = int(np.clip(round(value.imag / 2.0 ** exp), -32768, 32767))
    return re, im, exp


def fcw_at(grid, k, frac):
    """The smallest tuning word at grid position k and fraction frac / 256."""
    x = 256 * k + frac
    fcw = grid.f0 - (-(x << (grid.shift + 23)) // grid.mant)
    assert grid.position(fcw)[:2] == (k, frac)
    return fcw


def load_table(writer, memory, rng, loads, bank, grid, table):
    addr = memory.place(table, rng)
    writer.lines.append("Q")
    writer.lines.append(grid.command(bank))
    writer.lines.append(f"L {bank:x} {addr:x} {grid.points:x} {NO_ERROR:x}")
    writer.lines.append("W")
    loads.append((bank, addr, grid.points, NO_ERROR))


def term_cases(writer, rng, memory, loads):
    """Zero terms stored with a large exponent, tables whose last points are
    zero, and mantissas of few significant bits."""
    grid = Grid(TERM_F0, TERM_STEP, 6)
    for n, zero_exp in enumerate((29, 28, 1, 2, 3, 4, 5)):
        bank = n % 2
        words = [[term_word(*ordinary_term(rng)) for _ in range(TERMS)] for _ in range(grid.points)]
        words[4] = [term_word(0, 0, zero_exp)] * TERMS
        load_table(writer, memory, rng, loads, bank, grid, Table(words))
        fcws = [int(rng.integers(grid.f0 + 3 * grid.step, grid.f0 + 5 * grid.step)) for _ in range(36)]
        fcws += [grid.f0 + 4 * grid.step, fcw_at(grid, 4, 0), fcw_at(grid, 3, 255), fcw_at(grid, 4, 1)]
        for fcw in fcws:
            for kind in (KIND_RL, KIND_NEXT):
                measured_point(writer, rng, 0, grid, 0, bank, kind=kind, fcw=fcw)

    # A table written for fewer points than the grid reads zeros, exponent 0
    short = Grid(fcw_of(10e6), (fcw_of(700e6) - fcw_of(10e6)) // 63, 64)
    table = Table.for_grid(short, 6)
    filled = 40
    table.words[filled:] = [[0] * TERMS for _ in range(short.points - filled)]
    load_table(writer, memory, rng, loads, 1, short, table)
    edge = short.f0 + (filled - 2) * short.step
    fcws = [int(rng.integers(edge, edge + 4 * short.step)) for _ in range(40)]
    fcws += [int(rng.integers(short.f0, short.f0 + (short.points - 1) * short.step)) for _ in range(20)]
    fcws += [fcw_at(short, filled - 1, 1), fcw_at(short, filled - 1, 128), fcw_at(short, filled - 1, 255)]
    for fcw in fcws:
        for kind in (KIND_RL, KIND_NEXT):
            measured_point(writer, rng, 0, short, 6, 1, kind=kind, fcw=fcw)

    # N_1 of (-32768 + 32767j) x 2^-22 at point 6 and (5 - 7j) x 2^-5 at 7
    sparse = Grid(TERM_F0, TERM_STEP, 8)
    words = [[term_word(*sparse_term(rng)) for _ in range(TERMS)] for _ in range(sparse.points)]
    words[6][4] = term_word(-32768, 32767, -22)
    words[7][4] = term_word(5, -7, -5)
    load_table(writer, memory, rng, loads, 0, sparse, Table(words))
    last = sparse.f0 + (sparse.points - 1) * sparse.step
    for _ in range(80):
        fcw = int(rng.integers(sparse.f0, last))
        for kind in (KIND_RL, KIND_NEXT):
            measured_point(writer, rng, 0, sparse, 0, 0, kind=kind, fcw=fcw)
    for instance in (0, 2, 3):
        for mask in (0x2, 0xF & ~(1 << instance)):
            measured_point(writer, rng, 0, sparse, 0, 0, kind=KIND_NEXT, fcw=fcw_at(sparse, 6, 10),
                           instance=instance, mask=mask)

    # Neighbours up to 2^24 apart, each with 1 to 15 significant bits
    words = [[term_word(*sparse_term(rng, -16, 8)) for _ in range(TERMS)] for _ in range(sparse.points)]
    load_table(writer, memory, rng, loads, 1, sparse, Table(words))
    for _ in range(100):
        fcw = int(rng.integers(sparse.f0, last))
        for kind in (KIND_RL, KIND_NEXT):
            measured_point(writer, rng, 0, sparse, 0, 1, kind=kind, fcw=fcw)

    # Near-cancelling neighbours nine exponents apart: a term of about 2^14
    # beside one of about -2^15 x 2^-9, so that fraction 255/256 from the
    # first, or 1/256 from the second, leaves about 2^-2 of the first
    # term's mantissa unit
    words = []
    for k in range(sparse.points):
        point = []
        for _ in range(TERMS):
            im = int(rng.integers(-200, 201))
            if k % 2 == 0:
                point.append(term_word(16384 + int(rng.integers(0, 64)), im, -12))
            else:
                point.append(term_word(-32767 + int(rng.integers(0, 64)), -2 * im, -21))
        words.append(point)
    load_table(writer, memory, rng, loads, 0, sparse, Table(words))
    for k in range(sparse.points - 1):
        for frac in (255, 1, 254, 2, 128):
            for kind in (KIND_RL, KIND_NEXT):
                measured_point(writer, rng, 0, sparse, 0, 0, kind=kind, fcw=fcw_at(sparse, k, frac))


def scenario_load(rng, points, memory):
    writer = Writer()
    loads = []
    grid0 = realistic_grid()
    grid1 = Grid(fcw_of(2e6), (fcw_of(700e6) - fcw_of(2e6)) // 511, 512)
    table0 = Table.for_grid(grid0, 0)
    table1 = Table.for_grid(grid1, 2)
    table2 = Table.for_grid(grid1, 3)
    grid_tiny = Grid(fcw_of(100e6), fcw_of(300e6) - fcw_of(100e6), 2)
    table_tiny = Table.for_grid(grid_tiny, 4)
    addr0 = memory.place(table0, rng)
    addr1 = memory.place(table1, rng)
    addr2 = memory.place(table2, rng)
    addr3 = memory.place(table_tiny, rng)

    def load(bank, grid, addr, error=NO_ERROR, wait=True):
        writer.lines.append(grid.command(bank))
        writer.lines.append(f"L {bank:x} {addr:x} {grid.points:x} {error:x}")
        loads.append((bank, addr, grid.points, error))
        if wait:
            writer.lines.append("W")

    load(0, grid0, addr0)

    # A read error leaves bank 1 invalid, so its points stay uncorrected
    load(1, grid1, addr1, error=777)
    for _ in range(20):
        measured_point(writer, rng, 3, grid1, 2, 1, bank_valid=0)
    load(1, grid1, addr1, error=grid1.points * 4 - 1)
    load(1, grid1, addr1)
    for _ in range(40):
        measured_point(writer, rng, 0, grid1, 2, 1)

    # Reload bank 1 while bank 0 points run
    writer.lines.append("Q")
    load(1, grid1, addr2, wait=False)
    for n in range(points):
        measured_point(writer, rng, int(rng.choice([0, 0, 5, 40])), grid0, 0, 0)
    writer.lines.append("W")
    writer.lines.append("Q")
    for _ in range(200):
        measured_point(writer, rng, int(rng.choice([0, 5])), grid1, 3, 1)

    # Smallest table
    load(0, grid_tiny, addr3)
    for fcw in edge_frequencies(grid_tiny, rng) + [int(rng.integers(grid_tiny.f0, grid_tiny.f0 + grid_tiny.step)) for _ in range(30)]:
        measured_point(writer, rng, 0, grid_tiny, 4, 0, fcw=fcw)
    return writer, loads


def write_stimulus(path, memory_path, scenario, seed, points):
    rng = np.random.default_rng(seed)
    memory = Memory()
    if scenario == "vec":
        writer, _ = scenario_vec(rng, points)
    elif scenario == "cal":
        writer, _ = scenario_cal(rng, points, memory)
    else:
        writer, _ = scenario_load(rng, points, memory)
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(writer.lines) + "\n")
    memory.write(memory_path)


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
def redundant_sign_bits(value):
    """Number of bits below the sign bit of a 56-bit value that equal it."""
    count = 0
    sign = (value >> (ACC_W - 1)) & 1
    for bit in range(ACC_W - 2, -1, -1):
        if ((value >> bit) & 1) != sign:
            break
        count += 1
    return count


def to_bfp(re, im):
    if re == 0 and im == 0:
        return 0, 0, 0
    shift = min(redundant_sign_bits(re & ((1 << ACC_W) - 1)), redundant_sign_bits(im & ((1 << ACC_W) - 1)))
    # Truncation toward minus infinity
    mant_re = (re << shift) >> 32
    mant_im = (im << shift) >> 32
    return mant_re, mant_im, 32 - shift


def bfp_value(bfp):
    return complex(bfp[0], bfp[1]) * 2.0 ** bfp[2]


def parse_point(parts):
    f = [int(x, 16) for x in parts]
    point = {
        "tag": f[0], "instance": f[2], "kind": f[3], "std": f[4], "mask": f[5], "dwell": f[6],
        "deferred": f[7], "last": f[8], "aborted": f[9], "ovr": f[10],
        "fcw": f[21], "bank": f[22], "bank_valid": f[23],
    }
    acc = [signed(v, ACC_W) for v in f[11:21]]
    point["i"] = acc[0::2]
    point["q"] = acc[1::2]
    return point


def correct_mask(point):
    mask = 0
    for ch in range(1, CHN):
        if point["std"] != STD_NONE:
            continue
        if point["kind"] == KIND_RL and ch == 1 + point["instance"]:
            mask |= 1 << ch
        if point["kind"] == KIND_NEXT and (point["mask"] >> (ch - 1)) & 1:
            mask |= 1 << ch
    return mask


def expected_point(point, banks):
    """Exact BFP values of the plain channels, double-precision ratios of the
    corrected ones, and every flag."""
    a_bfp = to_bfp(point["i"][0], point["q"][0])
    ref = to_bfp(point["dwell"] * KFS, 0)
    nums = [a_bfp] + [to_bfp(point["i"][c], point["q"][c]) for c in range(1, CHN)]
    dens = [ref] + [a_bfp] * (CHN - 1)
    wanted = correct_mask(point)
    live = not point["aborted"]
    corrected = wanted if (live and point["bank_valid"]) else 0
    uncorr = wanted if (live and not point["bank_valid"]) else 0
    clamped = False
    ratios = {}
    parts = {}
    if corrected:
        grid, table = banks[point["bank"]]
        k, frac, clamped = grid.position(point["fcw"])
        terms = table.interpolate(k, frac)
        a = complex(point["i"][0], point["q"][0])
        for ch in range(1, CHN):
            if not (corrected >> ch) & 1:
                continue
            b = complex(point["i"][ch], point["q"][ch])
            if point["kind"] == KIND_RL:
                num = b - terms[0] * a
                den = terms[1] * num + terms[2] * a
            else:
                num = b
                den = a * terms[3 + ch - 1]
            # A zero numerator or denominator has no ratio, and tnx_db flags it
            ratios[ch] = num / den if num != 0 and den != 0 else None
            parts[ch] = (num, den)
    chflags = []
    for ch in range(CHN):
        flags = (point["deferred"] << CHF_DEFERRED) | (point["aborted"] << CHF_ABORTED)
        if (point["ovr"] >> ch) & 1 and live:
            flags |= 1 << CHF_OVR
        if (uncorr >> ch) & 1:
            flags |= 1 << CHF_UNCORR
        if (corrected >> ch) & 1 and clamped:
            flags |= 1 << CHF_CLAMPED
        chflags.append(flags)
    pflags = (point["deferred"] << PF_DEFERRED) | (point["aborted"] << PF_ABORTED) | (point["last"] << PF_LAST)
    pflags |= int(uncorr != 0) << PF_UNCORR
    pflags |= int(corrected != 0 and clamped) << PF_CLAMPED
    return {"nums": nums, "dens": dens, "chflags": chflags, "pflags": pflags, "limit": corrected,
            "ratios": ratios, "parts": parts}


def exact_ratio(num, den):
    if num == 0 or den == 0:
        return None, None
    db = 20 * (math.log10(abs(num)) - math.log10(abs(den)))
    turn = (math.atan2(num.imag, num.real) - math.atan2(den.imag, den.real)) / (2 * math.pi)
    return db, turn


def ratio_error(got, want):
    if want == 0 and got == 0:
        return 0.0, 0.0
    if want == 0 or got == 0:
        return float("inf"), float("inf")
    quotient = got / want
    return abs(20 * math.log10(abs(quotient))), abs(math.degrees(math.atan2(quotient.imag, quotient.real)))


def check(stim, out, result, memory_path, scenario):
    memory = []
    if scenario != "vec":
        with open(memory_path, encoding="ascii") as handle:
            memory = [int(line, 16) for line in handle if line.strip()]

    # Replay the commands: a load that succeeds replaces the bank's table
    grids = {}
    banks = {}
    tables = {}
    points = {}
    loads = []
    for raw in open(stim, encoding="ascii"):
        parts = raw.split()
        if not parts:
            continue
        if parts[0] == "G":
            values = [int(x, 16) for x in parts[1:]]
            grids[values[0]] = values[1:]
        elif parts[0] == "L":
            bank, addr, count, error = [int(x, 16) for x in parts[1:]]
            f0, mant, shift, npts = grids[bank]
            # The grid position needs only f0, the reciprocal and the points
            grid = Grid(f0, 1, npts)
            grid.mant, grid.shift = mant, shift
            table = Table([])
            base = addr // 16
            for k in range(count):
                beats = memory[base + 4 * k: base + 4 * k + 4]
                halves = []
                for beat in beats:
                    halves += [beat & ((1 << 64) - 1), beat >> 64]
                table.words.append([halves[t] & ((1 << 38) - 1) for t in range(TERMS)])
            loads.append(error == NO_ERROR or error >= count * 4)
            if error == NO_ERROR or error >= count * 4:
                banks[bank] = (grid, table)
                tables[bank] = len(loads) - 1
        elif parts[0] == "P":
            point = parse_point(parts[1:])
            point["expected"] = expected_point(point, banks)
            point["table"] = tables.get(point["bank"], -1)
            points[point["tag"]] = point

    errors = []
    vec_seen = []
    db_seen = []
    load_seen = []
    rate = None
    done = False
    for raw in open(out, encoding="ascii"):
        parts = raw.split()
        if not parts:
            continue
        if parts[0] == "V":
            vec_seen.append([int(x, 16) for x in parts[1:]])
        elif parts[0] == "O":
            db_seen.append([int(x, 16) for x in parts[1:]])
        elif parts[0] == "T":
            rate = float(parts[1])
        elif parts[0] == "D":
            load_seen.append([int(x) for x in parts[1:]])
        elif parts[0] == "END":
            done = True
        else:
            errors.append(f"unparsed line: {raw.strip()}")
    if not done:
        errors.append("bench output has no END line")

    # Loads
    stalls_while_running = None
    if len(load_seen) != len(loads):
        errors.append(f"{len(load_seen)} load results for {len(loads)} loads")
    for n, (ok, seen) in enumerate(zip(loads, load_seen)):
        if (seen[0], seen[1]) != (int(ok), int(not ok)):
            errors.append(f"load {n}: done {seen[0]} error {seen[1]}, expected {'done' if ok else 'error'}")
    if scenario == "load" and len(load_seen) >= 5:
        stalls_while_running = load_seen[4][2]
        if stalls_while_running == 0:
            errors.append("the load that ran beside points was never held back by a point read")

    # tnx_vec output
    worst_vec_mag = 0.0
    worst_vec_phase = 0.0
    worst_by_table = {}
    corrected_channels = 0
    clamped_points = 0
    if [r[0] for r in vec_seen] != sorted(points):
        errors.append(f"tnx_vec gave {len(vec_seen)} points for {len(points)}, or out of order")
    for record in vec_seen:
        tag = record[0]
        point = points.get(tag)
        if point is None:
            errors.append(f"unknown point {tag}")
            continue
        exp = point["expected"]
        got_pflags, got_limit = record[1], record[2]
        if got_pflags != exp["pflags"]:
            errors.append(f"point {tag}: pflags {got_pflags:x}, expected {exp['pflags']:x}")
        if got_limit != exp["limit"]:
            errors.append(f"point {tag}: limit channels {got_limit:x}, expected {exp['limit']:x}")
        clamped_points += (got_pflags >> PF_CLAMPED) & 1
        for ch in range(CHN):
            base = 3 + 7 * ch
            num = (signed(record[base], 24), signed(record[base + 1], 24), signed(record[base + 2], 8))
            den = (signed(record[base + 3], 24), signed(record[base + 4], 24), signed(record[base + 5], 8))
            flags = record[base + 6]
            if flags != exp["chflags"][ch]:
                errors.append(f"point {tag} ch {ch}: flags {flags:x}, expected {exp['chflags'][ch]:x}")
            if ch in exp["ratios"]:
                corrected_channels += 1
                mag_err, phase_err = 0.0, 0.0
                if exp["ratios"][ch] is not None:
                    got = bfp_value(num) / bfp_value(den) if bfp_value(den) != 0 else 0
                    mag_err, phase_err = ratio_error(got, exp["ratios"][ch])
                want_num, want_den = exp["parts"][ch]
                for got_part, want_part in ((bfp_value(num), want_num), (bfp_value(den), want_den)):
                    part_mag, part_phase = ratio_error(got_part, want_part)
                    mag_err = max(mag_err, part_mag)
                    phase_err = max(phase_err, part_phase)
                worst_vec_mag = max(worst_vec_mag, mag_err)
                worst_vec_phase = max(worst_vec_phase, phase_err)
                seen = worst_by_table.setdefault(point["table"], [0, 0.0, 0.0])
                seen[0] += 1
                seen[1] = max(seen[1], mag_err)
                seen[2] = max(seen[2], phase_err)
                if mag_err > VEC_MAG_DB or phase_err > VEC_PHASE_DEG:
                    errors.append(f"point {tag} ch {ch}: corrected error {mag_err:.5f} dB {phase_err:.5f} deg")
                continue
            if num != exp["nums"][ch]:
                errors.append(f"point {tag} ch {ch}: numerator {num}, expected {exp['nums'][ch]}")
            if den != exp["dens"][ch]:
                errors.append(f"point {tag} ch {ch}: denominator {den}, expected {exp['dens'][ch]}")

    # tnx_db output against double precision
    worst_mag = 0.0
    worst_phase = 0.0
    scored = 0
    if [r[0] for r in db_seen] != sorted(points):
        errors.append(f"tnx_db gave {len(db_seen)} points for {len(points)}, or out of order")
    for record in db_seen:
        tag = record[0]
        point = points.get(tag)
        if point is None or point["aborted"]:
            continue
        exp = point["expected"]
        a = complex(point["i"][0], point["q"][0])
        for ch in range(CHN):
            mag = signed(record[2 + 3 * ch], 20)
            phase = record[3 + 3 * ch]
            if ch in exp["ratios"]:
                ratio = exp["ratios"][ch]
                db, turn = (None, None) if ratio is None else exact_ratio(ratio, 1.0 + 0j)
            elif ch == 0:
                db, turn = exact_ratio(a, complex(point["dwell"] * KFS, 0))
            else:
                db, turn = exact_ratio(complex(point["i"][ch], point["q"][ch]), a)
            if db is None:
                if mag != MAG_MIN or phase != 0:
                    errors.append(f"point {tag} ch {ch}: zero ratio gives {mag} {phase}")
                continue
            if not (MAG_MIN + 20 < db * 1024 < MAG_MAX - 20):
                continue
            mag_err = abs(mag / 1024 - db)
            phase_err = abs((phase / 65536 - turn + 0.5) % 1.0 - 0.5) * 360
            worst_mag = max(worst_mag, mag_err)
            worst_phase = max(worst_phase, phase_err)
            scored += 1
            if mag_err > MAG_BUDGET_DB or phase_err > PHASE_BUDGET_DEG:
                errors.append(f"point {tag} ch {ch}: error {mag_err:.5f} dB {phase_err:.5f} deg")
    if scenario != "load":
        if rate is None:
            errors.append("no throughput figure")
        elif rate > RATE_CYCLES:
            errors.append(f"throughput one point per {rate:.1f} cycles, target {RATE_CYCLES}")
    if scored < 1000:
        errors.append(f"only {scored} channels scored")
    if scenario != "vec" and corrected_channels < 500:
        errors.append(f"only {corrected_channels} corrected channels")
    if scenario != "vec" and clamped_points < 10:
        errors.append(f"only {clamped_points} clamped points")

    status = "FAIL" if errors else "PASS"
    lines = [
        status,
        f"scenario: {scenario}",
        f"tnx_vec points checked: {len(vec_seen)}, corrected channels: {corrected_channels}, clamped points: {clamped_points}",
        f"worst corrected error at tnx_vec: {worst_vec_mag:.6f} dB, {worst_vec_phase:.6f} degree (target {VEC_MAG_DB} dB, {VEC_PHASE_DEG} degree)",
        f"channels scored end to end: {scored}",
        f"worst magnitude error through tnx_db: {worst_mag:.5f} dB (budget {MAG_BUDGET_DB:.3f} dB)",
        f"worst phase error through tnx_db: {worst_phase:.5f} degree (budget {PHASE_BUDGET_DEG:.2f} degree)",
    ]
    for number in sorted(worst_by_table):
        count, mag_err, phase_err = worst_by_table[number]
        lines.append(f"table {number}: {count} corrected channels, worst {mag_err:.6f} dB, {phase_err:.6f} degree")
    if rate is not None:
        lines.append(f"throughput: one point per {rate:.1f} cycles (target {RATE_CYCLES})")
    if load_seen:
        lines.append(f"loads: {len(load_seen)} results for {len(loads)} loads")
    if stalls_while_running is not None:
        lines.append(f"beats held back by point reads during the concurrent load: {stalls_while_running}")
    summary = len(lines)
    lines += errors[:40]
    with open(result, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines[:summary + 10]))
    return 0 if status == "PASS" else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--scenario", choices=["vec", "cal", "load"], default="vec")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--points", type=int, default=1500)
    gen.add_argument("--out", required=True)
    gen.add_argument("--mem", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--scenario", choices=["vec", "cal", "load"], default="vec")
    chk.add_argument("--stim", required=True)
    chk.add_argument("--out", required=True)
    chk.add_argument("--mem", required=True)
    chk.add_argument("--result", required=True)
    args = parser.parse_args()
    if args.command == "gen":
        write_stimulus(args.out, args.mem, args.scenario, args.seed, args.points)
        return 0
    return check(args.stim, args.out, args.result, args.mem, args.scenario)


if __name__ == "__main__":
    sys.exit(main())
