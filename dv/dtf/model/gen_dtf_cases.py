#!/usr/bin/env python3
# =============================================================================
# gen_dtf_cases.py
# Writes the distance-to-fault top-level case files
# =============================================================================

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dtf_model as dm  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases", "dtf")

IN_BASE  = 0x0010_0000
OUT_BASE = 0x0080_0000
OUT_STEP = 0x4000
FREQ_RATIO = 12.75


# =============================================================================
# Entries
# =============================================================================
def pack_entry(gain, flags=0, junk=0):
    """64-bit entry of one complex coefficient; junk fills the ignored bits."""
    magnitude = abs(gain)
    code = -524288 if magnitude == 0 else int(math.floor(20480.0 * math.log10(magnitude) + 0.5))
    code = max(-524288, min(524287, code))
    phase = int(math.floor(65536.0 * math.atan2(gain.imag, gain.real) / (2 * math.pi) + 0.5)) & 0xFFFF
    return (code & 0xFFFFF) | (phase << 20) | ((junk & 0xFFFFF) << 36) | ((flags & 0xFF) << 56)


def reflections(n, a, b, items, ratio=FREQ_RATIO):
    """Coefficients of lossless reflections (magnitude, position in bins)."""
    k = np.arange(n, dtype=float)
    gains = np.zeros(n, dtype=complex)
    for value, position in items:
        delay = (a + position * dm.signed(b, 32)) / 2.0 ** 32
        gains += value * np.exp(-2j * np.pi * (ratio + k) * delay)
    return gains


def chirp_words(a, b, ratio=FREQ_RATIO):
    """Output phase words for a start frequency of ratio x the spacing."""
    g0 = int(round(ratio * a)) & 0xFFFFFFFF
    g1 = int(round(ratio * dm.signed(b, 32))) & 0xFFFFFFFF
    return g0, g1


def bin_word(span):
    """CHIRP_B for a bin spacing of 1/span turn."""
    return int(round(2.0 ** 32 / span)) & 0xFFFFFFFF


# =============================================================================
# Case writer
# =============================================================================
class Case:
    def __init__(self, name, title, seed=1, timeout=400000):
        self.name = name
        self.lines = [f"# {title}", f"seed {seed}", f"timeout {timeout}", ""]
        self.jobs = 0
        self.rng = np.random.default_rng(seed)

    def add(self, text=""):
        self.lines.append(text)

    def comment(self, text):
        self.lines.append("")
        self.lines.append(f"# {text}")

    def wr(self, offset, value, resp=None):
        self.add(f"wr 0x{offset:03X} 0x{value & 0xFFFFFFFF:08X}" + (f" {resp}" if resp else ""))

    def rd(self, offset, value, mask=None, resp=None):
        text = f"rd 0x{offset:03X} 0x{value & 0xFFFFFFFF:08X}"
        if mask is not None:
            text += f" 0x{mask:08X}"
        if resp:
            text += f" {resp}"
        self.add(text)

    def entries(self, staged, words):
        job = dm.Job.from_staging(staged, 0)
        table = {}
        for k, word in enumerate(words):
            table.setdefault(dm.entry_address(job, k), int(word))
        self.memory(table)

    def memory(self, table):
        """Entries as mem64 lines of up to eight consecutive words."""
        run = []
        for address in sorted(table):
            if run and (address != run[-1][0] + 8 or len(run) == 8):
                self.add_run(run)
                run = []
            run.append((address, table[address]))
        if run:
            self.add_run(run)

    def add_run(self, run):
        self.add(f"mem64 0x{run[0][0]:X} " + " ".join(f"0x{word:016X}" for _, word in run))

    def stage(self, fields):
        for offset in sorted(dm.STAGING):
            self.wr(offset, fields[offset])

    def submit(self, code=0):
        if code:
            self.wr(dm.REG_CTRL, 1, "slverr")
            self.rd(dm.REG_SUBMIT_ERR, code)
        else:
            self.wr(dm.REG_CTRL, 1)
            self.jobs += 1

    def waitend(self, number, limit):
        self.add(f"waitend {number} {limit}")

    def save(self):
        self.add("")
        self.add("end")
        os.makedirs(CASE_DIR, exist_ok=True)
        with open(os.path.join(CASE_DIR, self.name + ".cmd"), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def fields(n, m, window=0, a=0, b=None, in_addr=IN_BASE, out_addr=OUT_BASE, stride=8, ring=0,
           start=0, mask=0, irq=False, loss_start=0, loss_step=0, threshold=-20 * 1024, g=None):
    if b is None:
        b = bin_word(2 * n)
    g0, g1 = chirp_words(a, b) if g is None else g
    values = dict(dm.Staging().values)
    values.update({
        dm.REG_IN_ADDR_LO: in_addr & 0xFFFFFFFF, dm.REG_IN_ADDR_HI: (in_addr >> 32) & 0xFF,
        dm.REG_IN_STRIDE: stride, dm.REG_IN_RING: ring, dm.REG_IN_START: start,
        dm.REG_IN_COUNT: n, dm.REG_IN_MASK: mask, dm.REG_JOB_CTRL: window | (0x100 if irq else 0),
        dm.REG_CHIRP_A: a & 0xFFFFFFFF, dm.REG_CHIRP_B: b & 0xFFFFFFFF,
        dm.REG_PHASE_G0: g0, dm.REG_PHASE_G1: g1,
        dm.REG_OUT_ADDR_LO: out_addr & 0xFFFFFFFF, dm.REG_OUT_ADDR_HI: (out_addr >> 32) & 0xFF,
        dm.REG_OUT_COUNT: m, dm.REG_LOSS_START: loss_start & 0xFFFFF,
        dm.REG_LOSS_STEP: loss_step & 0xFFFF, dm.REG_THRESHOLD: threshold & 0xFFFFF,
    })
    return values


def job_cycles(n, m):
    length = 64
    while length < n + m - 1:
        length *= 2
    return 3 * (length // 2) * int(math.log2(length)) + 2 * m + 4 * n + 2000


def run_job(case, values, gains, flags=None, junk=False, limit=None):
    """Stages, loads and submits one job, then waits for its end."""
    n = values[dm.REG_IN_COUNT]
    m = values[dm.REG_OUT_COUNT]
    flags = flags if flags is not None else [0] * n
    job = dm.Job.from_staging(values, 0)
    table = {}
    for k in range(n):
        junk_bits = int(case.rng.integers(0, 1 << 20)) if junk else 0
        table.setdefault(dm.entry_address(job, k), pack_entry(gains[k], flags[k], junk_bits))
    case.memory(table)
    case.stage(values)
    number = case.jobs
    case.submit()
    case.waitend(number, limit or 4 * job_cycles(n, m))
    return number


def random_gains(rng, n, low_db=-60.0, high_db=0.0):
    level = 10.0 ** (rng.uniform(low_db, high_db, n) / 20.0)
    return level * np.exp(2j * np.pi * rng.uniform(0, 1, n))


# =============================================================================
# Registers and submit checks
# =============================================================================
def case_peak_below_band():
    case = Case("peak_below_band", "Every bin far below P, the reflection outside the span",
                seed=18, timeout=100000)
    values = slow_job(case, 1, n=100, m=64, window=3)
    case.stage(values)
    case.submit()
    case.waitend(0, 50000)
    case.save()


def case_registers():
    case = Case("reg_access", "Reset values, field masks, access rules and unmapped addresses")
    case.comment("Reset values")
    for offset, (access, reset) in sorted(dm.REGISTER_MAP.items()):
        if access != "WO":
            case.rd(offset, reset)
    case.rd(dm.REG_CTRL, 0)
    case.comment("Staging fields keep their own bits")
    for offset, (mask, _) in sorted(dm.STAGING.items()):
        case.wr(offset, 0xFFFFFFFF)
        case.rd(offset, mask)
        case.wr(offset | 3, 0xA5A5A5A5)
        case.rd(offset | 2, 0xA5A5A5A5 & mask)
    case.comment("Read-only and unmapped addresses")
    for offset in (dm.REG_ID, dm.REG_STATUS, dm.REG_SUBMIT_ERR, dm.REG_JOB_COUNT) + tuple(dm.RESULT_REGS):
        case.wr(offset, 0xFFFFFFFF, "slverr")
    for offset in (0x01C, 0x03C, 0x088, 0x0BC, 0x0E0, 0x100, 0xFFC):
        case.wr(offset, 0x12345678, "slverr")
        case.rd(offset, 0, resp="slverr")
    case.rd(dm.REG_ID, dm.ID_VALUE)
    case.rd(dm.REG_JOB_COUNT, 0)
    case.rd(dm.REG_SUBMIT_ERR, 0)
    case.comment("IRQ_ENABLE holds three bits, IRQ_STATUS clears by one")
    case.wr(dm.REG_IRQ_ENABLE, 0xFFFFFFFF)
    case.rd(dm.REG_IRQ_ENABLE, 0x7)
    case.wr(dm.REG_IRQ_STATUS, 0x7)
    case.rd(dm.REG_IRQ_STATUS, 0)
    case.add("irq 0")
    case.wr(dm.REG_IRQ_ENABLE, 0)
    case.comment("Abort and empty CTRL writes with no job")
    case.wr(dm.REG_CTRL, 2)
    case.wr(dm.REG_CTRL, 0)
    case.rd(dm.REG_STATUS, 0)
    case.rd(dm.REG_JOB_COUNT, 0)
    case.save()


def case_submit_errors():
    case = Case("submit_errors", "Every refused submit code, the lowest code first")
    good = fields(64, 64)
    bad = [
        (dm.ERR_ABORT, {}, 3),
        (dm.ERR_N, {dm.REG_IN_COUNT: 1}, 1),
        (dm.ERR_N, {dm.REG_IN_COUNT: 2049}, 1),
        (dm.ERR_N, {dm.REG_IN_COUNT: 0, dm.REG_OUT_COUNT: 0}, 1),
        (dm.ERR_M, {dm.REG_OUT_COUNT: 0}, 1),
        (dm.ERR_M, {dm.REG_OUT_COUNT: 2049}, 1),
        (dm.ERR_IN_ALIGN, {dm.REG_IN_ADDR_LO: IN_BASE + 4}, 1),
        (dm.ERR_IN_ALIGN, {dm.REG_IN_ADDR_LO: IN_BASE + 1, dm.REG_OUT_ADDR_LO: OUT_BASE + 0x40}, 1),
        (dm.ERR_OUT_ALIGN, {dm.REG_OUT_ADDR_LO: 0x00800FC0}, 1),
        (dm.ERR_OUT_ALIGN, {dm.REG_OUT_ADDR_LO: OUT_BASE + 0x80}, 1),
        (dm.ERR_STRIDE, {dm.REG_IN_STRIDE: 0}, 1),
        (dm.ERR_STRIDE, {dm.REG_IN_STRIDE: 4}, 1),
        (dm.ERR_STRIDE, {dm.REG_IN_STRIDE: 12}, 1),
        (dm.ERR_STRIDE, {dm.REG_IN_STRIDE: 4104}, 1),
        (dm.ERR_RING, {dm.REG_IN_RING: 17}, 1),
        (dm.ERR_RING, {dm.REG_IN_RING: 31, dm.REG_IN_START: 0xFFFF}, 1),
        (dm.ERR_START, {dm.REG_IN_RING: 4, dm.REG_IN_START: 16}, 1),
        (dm.ERR_START, {dm.REG_IN_RING: 1, dm.REG_IN_START: 2}, 1),
        (dm.ERR_WINDOW, {dm.REG_JOB_CTRL: 4}, 1),
        (dm.ERR_WINDOW, {dm.REG_JOB_CTRL: 0x107}, 1),
    ]
    for code, changes, ctrl in bad:
        values = dict(good)
        values.update(changes)
        assert dm.static_submit_code(values, ctrl) == code, (code, changes)
        case.comment(f"Code {code}")
        case.stage(values)
        case.wr(dm.REG_CTRL, ctrl, "slverr")
        case.rd(dm.REG_SUBMIT_ERR, code)
        case.rd(dm.REG_JOB_COUNT, 0)
        case.rd(dm.REG_STATUS, 0)
    case.comment("Limits that are accepted: ring 16 with the last start, stride 4096")
    values = dict(good)
    values.update({dm.REG_IN_RING: 16, dm.REG_IN_START: 0xFFFF, dm.REG_IN_STRIDE: 4096,
                   dm.REG_OUT_ADDR_LO: 0x00800F00})
    gains = reflections(64, values[dm.REG_CHIRP_A], values[dm.REG_CHIRP_B], [(0.5, 10)])
    run_job(case, values, gains)
    case.rd(dm.REG_SUBMIT_ERR, 0)
    case.rd(dm.REG_JOB_COUNT, 1)
    case.comment("A refused submit after an accepted one leaves the count")
    case.wr(dm.REG_OUT_COUNT, 0)
    case.wr(dm.REG_CTRL, 1, "slverr")
    case.rd(dm.REG_SUBMIT_ERR, dm.ERR_M)
    case.rd(dm.REG_JOB_COUNT, 1)
    case.save()


# =============================================================================
# Transform cases
# =============================================================================
def transform_case(name, title, n, m, window, items, span=None, seed=1, a=0, extra=None,
                   threshold=-20 * 1024, loss_start=0, loss_step=0):
    case = Case(name, title, seed, timeout=8 * job_cycles(n, m) + 20000)
    b = bin_word(span or 2 * n)
    values = fields(n, m, window, a=a, b=b, threshold=threshold, loss_start=loss_start,
                    loss_step=loss_step)
    if extra:
        values.update(extra)
    gains = reflections(n, a, b, items)
    run_job(case, values, gains)
    case.add(f"dump 0x{OUT_BASE:X} {8 * m}")
    case.save()


def case_reflections():
    transform_case("single_on_bin", "One reflection on a bin, rectangular window",
                   201, 128, 0, [(0.5, 40)])
    transform_case("single_between", "One reflection between bins, Hann window",
                   201, 128, 1, [(0.5, 40.37)])
    transform_case("double_on_bins", "Two reflections on bins, Kaiser beta 6",
                   300, 200, 2, [(0.4, 30), (0.1, 150)])
    transform_case("double_between", "Two reflections between bins, Kaiser beta 13",
                   300, 200, 3, [(0.4, 30.5), (0.05, 97.25)])
    transform_case("open_end", "Open end behind cable loss, Hann window, loss compensation",
                   401, 256, 1, [(0.7, 180.0), (0.02, 60.6)], loss_start=-512, loss_step=12)
    transform_case("short_end", "Short end, Kaiser beta 6, offset start delay",
                   401, 256, 2, [(-0.8, 200.25), (0.03, 20)], a=bin_word(2 * 401) * 16)
    transform_case("close_pair", "Two reflections one bin apart, rectangular window",
                   128, 96, 0, [(0.5, 50), (0.5, 51)], span=128)

    # Random coefficients, every window
    for window in range(4):
        rng = np.random.default_rng(100 + window)
        n = [150, 333, 517, 260][window]
        m = [200, 129, 300, 511][window]
        case = Case(f"random_window{window}", f"Random coefficients, window code {window}",
                    seed=100 + window, timeout=8 * job_cycles(n, m) + 20000)
        a = int(rng.integers(0, 1 << 32))
        b = int(rng.integers(0, 1 << 32))
        values = fields(n, m, window, a=a, b=b, g=(int(rng.integers(0, 1 << 32)),
                                                   int(rng.integers(0, 1 << 32))),
                        threshold=-30 * 1024)
        run_job(case, values, random_gains(rng, n, -40, 6), junk=True)
        case.save()

    # Half-bin peaks with each window
    for window in range(4):
        transform_case(f"half_bin_window{window}", f"Reflection at 300.5 bins, window code {window}",
                       401, 512, window, [(0.5, 300.5)], span=1024)


def case_accuracy_review():
    n, m = 1601, 2048
    span = 4096
    b = bin_word(span)
    limit = 3 * job_cycles(n, m)

    # Zoomed span: open end outside, two faults inside
    case = Case("zoom_open_end", "Zoomed span with the open end outside it, Kaiser beta 13",
                seed=3, timeout=2 * limit + 20000)
    values = fields(n, m, 3, b=b, threshold=-70 * 1024)
    gains = reflections(n, 0, b, [(0.3, 3000.0), (0.001, 700.0), (0.0003, 1500.3)])
    run_job(case, values, gains, limit=limit)
    case.save()

    # Low-level single reflections
    for level in (20, 40, 60):
        case = Case(f"level_{level}db", f"Single reflection at -{level} dB, N 1601, M 2048",
                    seed=level, timeout=2 * limit + 20000)
        values = fields(n, m, 2, b=b, threshold=-(level + 10) * 1024)
        gains = reflections(n, 0, b, [(10.0 ** (-level / 20.0), 700.0)])
        run_job(case, values, gains, limit=limit)
        case.save()

    case = Case("level_40_80db", "Reflections at -40 dB on bin 300 and -80 dB on bin 900",
                seed=4080, timeout=2 * limit + 20000)
    values = fields(n, m, 2, b=b, threshold=-90 * 1024)
    gains = reflections(n, 0, b, [(0.01, 300.0), (0.0001, 900.0)])
    run_job(case, values, gains, limit=limit)
    case.save()

    # Throughput
    case = Case("throughput", "N 1601, M 2048, reads answered after 64 cycles, no backpressure",
                seed=5, timeout=limit + 20000)
    case.add("axilat 64 64")
    case.add("expect throughput")
    values = fields(n, m, 1, b=b, threshold=-40 * 1024)
    gains = reflections(n, 0, b, [(0.3, 1200.0), (0.01, 400.5)])
    run_job(case, values, gains, limit=limit)
    case.save()


def case_limits():
    case = Case("length_limits", "N 2 with M 1, L 64 edges, L 128, odd M", seed=7, timeout=200000)
    rng = case.rng
    for index, (n, m) in enumerate([(2, 1), (33, 32), (33, 33), (64, 1), (2, 63), (40, 25)]):
        values = fields(n, m, index % 4, a=int(rng.integers(0, 1 << 32)), b=int(rng.integers(0, 1 << 32)),
                        out_addr=OUT_BASE + index * OUT_STEP, threshold=-10 * 1024)
        run_job(case, values, random_gains(rng, n, -20, 3))
        case.add(f"dump 0x{OUT_BASE + index * OUT_STEP:X} {8 * m + 8}")
    case.save()

    n, m = 2048, 2047
    case = Case("max_size", "N 2048, M 2047, random coefficients, Kaiser beta 13", seed=8,
                timeout=3 * job_cycles(n, m) + 20000)
    rng = case.rng
    values = fields(n, m, 3, a=int(rng.integers(0, 1 << 32)), b=int(rng.integers(0, 1 << 32)),
                    threshold=-25 * 1024)
    run_job(case, values, random_gains(rng, n, -30, 0), limit=3 * job_cycles(n, m))
    case.add(f"dump 0x{OUT_BASE + 8 * 2040:X} 64")
    case.save()


def case_edges():
    case = Case("length_boundaries", "N + M - 1 at and just above the powers of two", seed=70,
                timeout=1500000)
    rng = case.rng
    sizes = [(1025, 1024), (1025, 1025), (2048, 1), (2, 2048), (1024, 1), (129, 1920)]
    for index, (n, m) in enumerate(sizes):
        values = fields(n, m, index % 4, a=int(rng.integers(0, 1 << 32)), b=int(rng.integers(0, 1 << 32)),
                        out_addr=OUT_BASE + index * OUT_STEP, in_addr=IN_BASE + index * 0x10000,
                        threshold=-20 * 1024)
        run_job(case, values, random_gains(rng, n, -40, 0), limit=4 * job_cycles(n, m))
    case.save()

    case = Case("chirp_edges", "Chirp words at zero, one half and all ones", seed=71, timeout=400000)
    rng = case.rng
    words = [(0, 0), (0x80000000, 0x80000000), (0xFFFFFFFF, 0xFFFFFFFF), (0, 0x80000000),
             (0x80000000, 0), (0x7FFFFFFF, 0x00000001)]
    for index, (a, b) in enumerate(words):
        n, m = 150, 140
        values = fields(n, m, index % 4, a=a, b=b, g=(a ^ 0x5A5A5A5A, b), out_addr=OUT_BASE + index * OUT_STEP,
                        threshold=-30 * 1024)
        run_job(case, values, random_gains(rng, n, -20, 6))
    case.save()

    case = Case("full_scale", "Full-scale inputs that add up in one bin and at the band edge", seed=72,
                timeout=600000)
    rng = case.rng
    n, m = 2048, 64
    full = 10.0 ** (6144 / 20480.0)
    values = fields(n, m, 0, a=0, b=0, g=(0, 0), threshold=0)
    run_job(case, values, np.full(n, full + 0j), limit=4 * job_cycles(n, m))
    values = fields(n, m, 0, a=0, b=0x80000000, g=(0, 0), out_addr=OUT_BASE + OUT_STEP, threshold=0)
    run_job(case, values, full * np.exp(1j * np.pi * np.arange(n)), limit=4 * job_cycles(n, m))
    values = fields(n, 2048, 0, a=0, b=bin_word(2048), out_addr=OUT_BASE + 2 * OUT_STEP,
                    threshold=0)
    run_job(case, values, np.full(n, 1.5 * full + 0j), limit=4 * job_cycles(n, 2048))
    values = fields(n, m, 3, a=0, b=bin_word(4096), out_addr=OUT_BASE + 3 * OUT_STEP, threshold=0)
    gains = np.where(np.arange(n) % 2 == 0, full, -full) * np.exp(2j * np.pi * rng.uniform(0, 0.01, n))
    run_job(case, values, gains.astype(complex), limit=4 * job_cycles(n, m))
    case.save()


def random_words(rng):
    return tuple(int(rng.integers(0, 1 << 32)) for _ in range(3))


def case_half_turn_chirp():
    half = 0x80000000

    # Two entries, Hann window, the output span of the largest transform
    case = Case("chirp_half_n2", "CHIRP_B at minus one half, N 2, M 2048, Hann", seed=2002,
                timeout=4 * job_cycles(2, 2048) + 20000)
    values = fields(2, 2048, 1, a=0, b=half, g=(0xEA7449B6, 0x6399A254), loss_start=-321,
                    threshold=-30 * 1024)
    run_job(case, values, random_gains(case.rng, 2, -6, 0))
    case.save()

    # N 21: a reflection on an even bin and one 86 dB below it on the odd bin beside it
    n, m = 21, 1501
    case = Case("chirp_half_n21", "CHIRP_B at minus one half, N 21, M 1501", seed=2021,
                timeout=8 * job_cycles(n, m) + 20000)
    rng = case.rng
    a, g0, g1 = random_words(rng)
    values = fields(n, m, 1, a=a, b=half, g=(g0, g1), threshold=-30 * 1024)
    run_job(case, values, reflections(n, a, half, [(0.5, 700), (0.5 * 10.0 ** (-86 / 20.0), 701)]))
    a, g0, g1 = random_words(rng)
    values = fields(n, m, 2, a=a, b=half, g=(g0, g1), out_addr=OUT_BASE + OUT_STEP,
                    threshold=-20 * 1024)
    run_job(case, values, random_gains(rng, n, -40, 6))
    case.save()

    # Every window at minus one half, then CHIRP_B one step to either side of the half turn.
    # Reflections on bins leave the bins of the other parity far below P, and reflections
    # between bins leave every bin there.
    jobs = [
        # window  CHIRP_B     N   M     entries
        (0,       half,       2,  2048, "random"),
        (1,       half,       64, 2000, "on bins"),
        (2,       half,       37, 1200, "random"),
        (3,       half,       9,  700,  "on bins"),
        (3,       half,       50, 63,   "random"),
        (1,       half,       40, 1500, "between"),
        (1,       half + 1,   31, 2048, "on bins"),
        (1,       half + 1,   31, 2048, "between"),
        (2,       half - 1,   17, 1900, "random"),
        (0,       half - 1,   60, 1024, "between"),
    ]
    case = Case("chirp_half_windows", "CHIRP_B at and beside one half turn, every window, small N",
                seed=2064, timeout=sum(4 * job_cycles(n, m) for _, _, n, m, _ in jobs) + 20000)
    rng = case.rng
    for index, (window, b, n, m, kind) in enumerate(jobs):
        a, g0, g1 = random_words(rng)
        values = fields(n, m, window, a=a, b=b, g=(g0, g1), out_addr=OUT_BASE + index * OUT_STEP,
                        threshold=-30 * 1024)
        if kind == "random":
            gains = random_gains(rng, n, -40, 6)
        else:
            positions = [int(rng.integers(0, m)) for _ in range(2)]
            if kind == "between":
                positions = [position + rng.uniform(0.1, 0.9) for position in positions]
            gains = reflections(n, a, b, [(0.6, positions[0]), (0.01, positions[1])])
        run_job(case, values, gains)
    case.save()


def case_input_level_edges():
    n, m = 2048, 2048
    b = bin_word(2048)
    limit = 3 * job_cycles(n, m)

    # Window edge entry kept alone, every other entry substituted
    case = Case("il_edge_alone", "Entry 0 kept alone at code 0, Hann and Kaiser beta 13",
                seed=2048, timeout=2 * limit + 20000)
    gains = random_gains(case.rng, n, -20.0, 0.0)
    gains[0] = 1.0 + 0j
    flags = [0] + [0x01] * (n - 1)
    for index, window in enumerate((1, 3)):
        values = fields(n, m, window, b=b, in_addr=IN_BASE + index * 0x10000,
                        out_addr=OUT_BASE + index * OUT_STEP, mask=0x01, threshold=-200 * 1024)
        run_job(case, values, gains, flags=flags, limit=limit)
    case.save()

    # Window edge entry far above the rest
    case = Case("il_edge_high", "Entry 0 at 0 dB, the others at -80 and -90 dB, Hann",
                seed=2049, timeout=2 * limit + 20000)
    for index, level in enumerate((80, 90)):
        gains = 10.0 ** (-level / 20.0) * np.exp(2j * np.pi * case.rng.uniform(0, 1, n))
        gains[0] = 1.0 + 0j
        values = fields(n, m, 1, b=b, in_addr=IN_BASE + index * 0x10000,
                        out_addr=OUT_BASE + index * OUT_STEP, threshold=-(level + 30) * 1024)
        run_job(case, values, gains, limit=limit)
    case.save()


# =============================================================================
# Window edge levels
# =============================================================================
CODE_LARGEST = 524287
CODE_LOWEST  = -524288
KEEP_MASK    = 0x81


def entry_word(code, phase, flags=0):
    return (code & 0xFFFFF) | ((phase & 0xFFFF) << 20) | ((flags & 0xFF) << 56)


def kept_entries(rng, n, kept):
    """Masked entries of random codes up to the largest, and the kept ones
    {k: (code, phase)} unflagged."""
    words = []
    for k in range(n):
        if k in kept:
            words.append(entry_word(*kept[k]))
        else:
            code = int(rng.integers(-40960, CODE_LARGEST + 1))
            flags = int(rng.choice([0x01, 0x80, 0x81]))
            words.append(entry_word(code, int(rng.integers(0, 1 << 16)), flags))
    return words


def level_jobs(case, jobs):
    """Jobs of (window, N, M, kept entries, chirp words, LOSS_START), kept
    entries given as {k: (code, phase)}."""
    rng = case.rng
    for index, (window, n, m, kept, chirp, loss_start) in enumerate(jobs):
        if chirp == "random":
            a, b, g0, g1 = (int(rng.integers(0, 1 << 32)) for _ in range(4))
        else:
            a, b, g0, g1 = 0, bin_word(2 * n), 0, 0
        values = fields(n, m, window, a=a, b=b, g=(g0, g1), in_addr=IN_BASE + index * 0x10000,
                        out_addr=OUT_BASE + index * OUT_STEP, mask=KEEP_MASK,
                        loss_start=loss_start, threshold=-200 * 1024)
        case.entries(values, kept_entries(rng, n, kept))
        case.stage(values)
        number = case.jobs
        case.submit()
        case.waitend(number, 4 * job_cycles(n, m))


def tie_code(n, window, edge, code, middle):
    """Code that puts entry middle's windowed code on entry edge's."""
    w = dm.window(n, window)
    return code + 20480.0 * math.log10(w[edge] / w[middle])


def case_window_edge_levels():
    # One entry kept at k = N - 1, at entry 10 or at its mirror, rectangular first
    jobs = [
        # window  N     M     kept entries               chirp words  LOSS_START
        (0,       2048, 2048, {2047: (0, 0x0000)},       "bins",      0),
        (0,       2048, 1,    {10: (6144, 0x8000)},      "bins",      0),
        (1,       2048, 2048, {2047: (0, 0x0000)},       "bins",      0),
        (2,       2047, 2048, {2046: (6144, 0x4000)},    "random",    0),
        (3,       2048, 2048, {2047: (-20480, 0xC000)},  "bins",      0),
        (1,       2048, 2048, {10: (6144, 0x0000)},      "random",    0),
        (2,       2048, 1,    {10: (0, 0x8000)},         "bins",      0),
        (3,       2048, 2048, {10: (9000, 0x2000)},      "bins",      0),
        (3,       1500, 300,  {1489: (-4096, 0x5A5A)},   "random",    0),
    ]
    case = Case("il_lone_edge", "One entry kept at k = N - 1 or at entry 10, every window",
                seed=2050, timeout=sum(4 * job_cycles(n, m) for _, n, m, _, _, _ in jobs) + 20000)
    level_jobs(case, jobs)
    case.save()

    # Odd N with the middle entry alone, where every window is 1, then entry
    # N/2 of an even N
    jobs = [
        (0,       3,    64,   {1: (0, 0x0000)},          "random",    0),
        (1,       3,    64,   {1: (6144, 0x0000)},       "bins",      0),
        (1,       2047, 2048, {1023: (6144, 0x0000)},    "bins",      0),
        (2,       1025, 1000, {512: (0, 0x8000)},        "random",    0),
        (3,       2047, 2048, {1023: (-61440, 0x4000)},  "random",    0),
        (3,       5,    2048, {2: (7000, 0xC000)},       "bins",      0),
        (1,       2048, 2048, {1024: (0, 0x0000)},       "bins",      0),
    ]
    case = Case("il_lone_middle", "Odd N with only the middle entry kept, every window",
                seed=2051, timeout=sum(4 * job_cycles(n, m) for _, n, m, _, _, _ in jobs) + 20000)
    level_jobs(case, jobs)
    case.save()

    # Largest code at an edge under a smaller middle code, and the most
    # negative code at an edge. Near ties put the middle entry's windowed
    # code just above and just below the edge entry's. The lone most
    # negative code is lifted by LOSS_START so that its bins do not saturate.
    tie = tie_code(2047, 2, 0, 0, 1023)
    tie_hann = tie_code(2048, 1, 2047, 6144, 1024)
    tie_kaiser = tie_code(2048, 3, 10, 0, 1023)
    jobs = [
        (1, 2048, 2048, {0: (0, 0x0000), 1024: (-102400, 0x0000)},                     "bins",   0),
        (3, 2048, 2048, {2047: (6144, 0x0000), 1023: (-81920, 0x8000)},                "bins",   0),
        (1, 2047, 2048, {0: (CODE_LARGEST, 0x0000), 1023: (-102400, 0x0000)},          "random", 0),
        (2, 2047, 2048, {0: (0, 0x0000), 1023: (math.ceil(tie), 0x0000)},              "bins",   0),
        (2, 2047, 2048, {0: (0, 0x0000), 1023: (math.floor(tie), 0x0000)},             "bins",   0),
        (1, 2048, 2048, {2047: (6144, 0x0000), 1024: (math.ceil(tie_hann), 0x0000)},   "bins",   0),
        (1, 2048, 2048, {2047: (6144, 0x0000), 1024: (math.floor(tie_hann), 0x0000)},  "random", 0),
        (3, 2048, 2048, {10: (0, 0x4000), 1023: (math.ceil(tie_kaiser), 0x4000)},      "bins",   0),
        (1, 2048, 2048, {0: (CODE_LOWEST, 0x0000), 1024: (-20480, 0x3000)},            "random", 0),
        (3, 2048, 2048, {2047: (CODE_LOWEST, 0x7000), 700: (-163840, 0x0000)},         "bins",   0),
        (1, 2048, 2048, {0: (CODE_LOWEST, 0x1234)},                                    "bins",   0),
        (1, 2048, 2048, {2047: (CODE_LOWEST, 0x0000)},                                 "random", 524287),
        (3, 2048, 2048, {0: (CODE_LOWEST, 0x8000)},                                    "bins",   524287),
    ]
    case = Case("il_edge_codes", "Largest and most negative codes at a window edge",
                seed=2052, timeout=sum(4 * job_cycles(n, m) for _, n, m, _, _, _ in jobs) + 20000)
    level_jobs(case, jobs)
    case.save()


# =============================================================================
# Known misses at the error floor
# =============================================================================
def rounding_entries(n, code):
    """Entries 0 and 1 cancel at code 0, and the rest sit at code with phase
    1/8 turn, so that their sample components round to zero."""
    return [entry_word(0, 0x0000), entry_word(0, 0x8000)] + [entry_word(code, 0x2000)] * (n - 2)


def rounding_jobs(case, jobs):
    """Jobs of (rest code, THRESHOLD) at N = M = 2048, rectangular window and
    zero chirp words."""
    n = m = 2048
    for index, (code, threshold) in enumerate(jobs):
        values = fields(n, m, 0, a=0, b=0, g=(0, 0), in_addr=IN_BASE + index * 0x10000,
                        out_addr=OUT_BASE + index * OUT_STEP, threshold=threshold)
        case.entries(values, rounding_entries(n, code))
        case.stage(values)
        number = case.jobs
        case.submit()
        case.waitend(number, 3 * job_cycles(n, m))


def flat_hann_codes(n, scale):
    """Codes whose Hann-windowed values are all scale, to the nearest code.
    The largest scale that keeps the edge entries at or below 6144 leaves
    nothing clipped."""
    attenuation = 20480.0 * np.log10(dm.window(n, 1))
    codes = np.floor(scale - attenuation + 0.5).astype(int)
    return np.clip(codes, CODE_LOWEST, CODE_LARGEST)


def case_floor_misses():
    n = m = 2048
    limit = 3 * job_cycles(n, m)

    # Rest samples under half an LSB, at two levels. THRESHOLD sits at the
    # largest code, so that no bin is flagged.
    case = Case("input_rounding", "Rest entries whose samples round to zero, two levels",
                seed=2053, timeout=2 * limit + 20000)
    rounding_jobs(case, [(-145039, CODE_LARGEST), (-147500, CODE_LARGEST)])
    case.save()

    # The same job with a threshold under the reference, then windowed
    # codes held equal so that the even bins are nulls of the window
    # response, filled only by the rounding of the codes.
    case = Case("threshold_floor", "Threshold between the reference and the error floor",
                seed=2054, timeout=limit + 4 * job_cycles(777, 64) + 20000)
    rounding_jobs(case, [(-145039, -150000)])
    n, m = 777, 64
    scale = 6144 - int(math.ceil(-20480.0 * math.log10(dm.window(n, 1).min())))
    values = fields(n, m, 1, a=0, b=bin_word(2 * n), g=(0, 0), in_addr=IN_BASE + 0x10000,
                    out_addr=OUT_BASE + OUT_STEP, threshold=-204800)
    case.entries(values, [entry_word(int(code), 0x0000) for code in flat_hann_codes(n, scale)])
    case.stage(values)
    number = case.jobs
    case.submit()
    case.waitend(number, 4 * job_cycles(n, m))
    case.save()


def case_input_layout():
    # Ring wrap across the ring end and a 4 KB page
    case = Case("ring_wrap", "Rings that wrap, cross 4 KB and start on an upper half", seed=9,
                timeout=300000)
    rng = case.rng
    layouts = [
        (0x0010_0F80, 6, 50, 100),
        (0x0010_2008, 4, 3, 40),
        (0x0010_3000, 1, 1, 9),
        (0x0010_4FF8, 8, 255, 300),
    ]
    for index, (address, ring, start, n) in enumerate(layouts):
        m = 40 + 16 * index
        values = fields(n, m, index % 4, in_addr=address, ring=ring, start=start,
                        out_addr=OUT_BASE + index * OUT_STEP)
        run_job(case, values, random_gains(rng, n, -30, 0))
    case.save()

    # Strides
    case = Case("strides", "Strides 16, 24, 64 and 4096, and an upper-half start", seed=10,
                timeout=300000)
    rng = case.rng
    for index, (stride, address) in enumerate([(16, 0x0020_0000), (24, 0x0020_8008),
                                               (64, 0x0021_0008), (4096, 0x0030_0000),
                                               (8, 0x0022_0008)]):
        n, m = 70, 50
        values = fields(n, m, index % 4, in_addr=address, stride=stride,
                        out_addr=OUT_BASE + index * OUT_STEP)
        run_job(case, values, random_gains(rng, n, -30, 0))
    case.save()

    # High addresses and the wrap at the top of the address space
    case = Case("address_high", "Input and output above 4 GB, input wrapping at 2^40", seed=11,
                timeout=200000)
    rng = case.rng
    values = fields(40, 30, 1, in_addr=0xFF_FFFF_FFC0, out_addr=0x7F_0000_0000)
    run_job(case, values, random_gains(rng, 40, -20, 0))
    values = fields(50, 70, 2, in_addr=0x12_3456_7008, stride=40, out_addr=0x80_0000_0F00)
    run_job(case, values, random_gains(rng, 50, -20, 0))
    case.save()

    # A 33-bit master: address bits above it are stored, read back and not driven
    case = Case("address_width_33", "33-bit AXI4 address, upper address bits stored only",
                seed=19, timeout=200000)
    case.lines.insert(1, "addrw 33")
    rng = case.rng
    values = fields(48, 40, 2, in_addr=0xFE_FFFF_FF80, out_addr=0x81_2345_6700)
    job = dm.Job.from_staging(values, 0, addr_w=33)
    table = {}
    gains = random_gains(rng, 48, -20, 0)
    for k in range(48):
        table.setdefault(dm.entry_address(job, k), pack_entry(gains[k]))
    case.memory(table)
    case.stage(values)
    case.rd(dm.REG_IN_ADDR_HI, 0xFE)
    case.rd(dm.REG_OUT_ADDR_HI, 0x81)
    case.submit()
    case.waitend(0, 4 * job_cycles(48, 40))
    case.add(f"dump 0x{job.out_addr:X} {8 * 40}")
    case.save()

    # Substitution and clipping
    case = Case("subst_clip", "Masked flags substituted, codes above +6 dB clipped", seed=12,
                timeout=200000)
    rng = case.rng
    n, m = 200, 150
    gains = random_gains(rng, n, -10, 10)
    gains[5] = 10.0 ** (6144 / 20480.0)
    gains[6] = 10.0 ** (6145 / 20480.0)
    flags = [int(rng.integers(0, 256)) if rng.uniform() < 0.3 else 0 for _ in range(n)]
    values = fields(n, m, 1, mask=0x85, threshold=-15 * 1024)
    run_job(case, values, gains, flags=flags, junk=True)
    values = fields(n, m, 0, mask=0x00, out_addr=OUT_BASE + OUT_STEP)
    run_job(case, values, gains, flags=flags, junk=True)
    case.save()

    case = Case("all_subst", "Every entry substituted gives zero results", seed=13, timeout=100000)
    n, m = 60, 45
    values = fields(n, m, 2, mask=0x01, threshold=-524287)
    run_job(case, values, random_gains(case.rng, n), flags=[0x03] * n)
    case.rd(dm.REG_RESULT_PEAK, 0)
    case.rd(dm.REG_RESULT_PEAK_MAG, 0x80000)
    case.rd(dm.REG_RESULT_FIRST, 0x80000000)
    case.rd(dm.REG_RESULT_SUBST, n)
    case.save()

    case = Case("loss_threshold", "Loss compensation, threshold flags and saturated codes", seed=14,
                timeout=200000)
    rng = case.rng
    n, m = 256, 300
    b = bin_word(512)
    gains = reflections(n, 0, b, [(0.5, 100), (0.05, 220.5)])
    values = fields(n, m, 1, b=b, loss_start=-3000, loss_step=-40, threshold=-30 * 1024)
    run_job(case, values, gains)
    values = fields(n, m, 1, b=b, loss_start=524000, loss_step=300, threshold=524287,
                    out_addr=OUT_BASE + OUT_STEP)
    run_job(case, values, gains)
    values = fields(n, m, 1, b=b, loss_start=-524000, loss_step=-300, threshold=-524288,
                    out_addr=OUT_BASE + 2 * OUT_STEP)
    run_job(case, values, gains)
    case.save()


# =============================================================================
# Queue, abort, errors, reset and interrupts
# =============================================================================
def slow_job(case, index, n=400, m=300, window=1):
    values = fields(n, m, window, out_addr=OUT_BASE + index * OUT_STEP, in_addr=IN_BASE + index * 0x10000)
    gains = reflections(n, 0, values[dm.REG_CHIRP_B], [(0.5, 100 + 10 * index)])
    words = [pack_entry(g) for g in gains]
    case.entries(values, words)
    return values


def case_queue():
    case = Case("queue_second", "A job submitted while another runs waits, then starts", seed=15,
                timeout=300000)
    first = slow_job(case, 0)
    second = slow_job(case, 1, n=100, m=64, window=3)
    case.stage(first)
    case.submit()
    case.add("poll 0x008 0x1 0x1 200")
    case.stage(second)
    case.submit()
    case.rd(dm.REG_STATUS, 0x3, 0x3)
    case.rd(dm.REG_JOB_COUNT, 2)
    case.comment("Staging writes during the run belong to no submitted job")
    case.wr(dm.REG_OUT_COUNT, 7)
    case.wr(dm.REG_IN_COUNT, 3)
    case.waitend(0, 100000)
    case.waitend(1, 100000)
    case.add("waitidle 1000")
    case.rd(dm.REG_RESULT_WRITTEN, 64)
    case.save()

    case = Case("queue_end_race", "Submits to a full queue around the end of the running job",
                seed=17, timeout=300000)
    first = slow_job(case, 0, n=100, m=300)
    second = slow_job(case, 1, n=300, m=200)
    third = slow_job(case, 2, n=64, m=40)
    case.stage(first)
    case.submit()
    case.stage(second)
    case.submit()
    case.stage(third)
    case.add("waitpass 4 100000")
    case.comment("Each submit may be refused as full or taken once the first job has ended")
    for _ in range(300):
        case.add("wr 0x004 0x00000001 any")
    case.waitend(0, 100000)
    case.waitend(1, 100000)
    case.waitend(2, 100000)
    case.rd(dm.REG_JOB_COUNT, 3)
    case.save()

    case = Case("queue_full", "A submit while one job runs and one waits is refused", seed=16,
                timeout=300000)
    case.add("axilat 20 60")
    first = slow_job(case, 0, n=900, m=800)
    second = slow_job(case, 1)
    third = slow_job(case, 2)
    case.stage(first)
    case.submit()
    case.stage(second)
    case.submit()
    case.stage(third)
    case.submit(code=dm.ERR_FULL)
    case.rd(dm.REG_JOB_COUNT, 2)
    case.rd(dm.REG_STATUS, 0x3, 0x3)
    case.waitend(0, 200000)
    case.comment("Room again once the first has ended")
    case.submit()
    case.rd(dm.REG_JOB_COUNT, 3)
    case.waitend(1, 100000)
    case.waitend(2, 100000)
    case.save()


def case_aborts():
    for number in range(1, 6):
        case = Case(f"abort_pass{number}", f"Abort in pass {number} with a waiting job", seed=20 + number,
                    timeout=400000)
        if number == 1:
            case.add("axilat 200 300")
        if number == 4:
            case.add("axibp w 60")
        n, m = (400, 620) if number != 4 else (200, 1800)
        running = slow_job(case, 0, n=n, m=m)
        waiting = slow_job(case, 1, n=80, m=40)
        again = slow_job(case, 2, n=90, m=50, window=2)
        case.stage(running)
        case.submit()
        case.stage(waiting)
        case.submit()
        if number == 5:
            case.add("waitpass 4 100000")
            case.add("axilat 1500 1500")
        case.add(f"waitpass {number} 100000")
        if number == 4:
            case.add("wait 600")
        case.wr(dm.REG_CTRL, 2)
        case.add("expect end 0 2")
        case.add("expect discard 1")
        case.waitend(0, 20000)
        case.rd(dm.REG_IRQ_STATUS, 0x4)
        case.rd(dm.REG_STATUS, 0)
        if number == 5:
            case.add("axilat 0 0")
        case.comment("A new submit runs with the next job number")
        case.stage(again)
        case.submit()
        case.waitend(2, 100000)
        case.rd(dm.REG_JOB_COUNT, 3)
        case.wr(dm.REG_IRQ_STATUS, 0x4)
        case.rd(dm.REG_IRQ_STATUS, 0)
        case.save()

    case = Case("abort_error_race", "An abort close to a read error response", seed=27,
                timeout=200000)
    case.add("axilat 100 100")
    failing = slow_job(case, 0, n=100, m=60)
    job = dm.Job.from_staging(failing, 0)
    case.add(f"axierr rd 0x{job.in_addr:X} 0x{job.in_addr + 16:X}")
    case.stage(failing)
    for number, delay in enumerate(range(96, 160, 4)):
        case.comment(f"Abort {delay} cycles after the submit")
        case.submit()
        case.add(f"wait {delay}")
        case.wr(dm.REG_CTRL, 2)
        case.add(f"expect either {number} 2 3")
        case.waitend(number, 50000)
    case.add("axierr off")
    case.save()

    case = Case("abort_then_submit", "Submits right after an abort wait behind the aborted job",
                seed=28, timeout=300000)
    case.add("axilat 2000 2000")
    running = slow_job(case, 0, n=400, m=300)
    waiting = slow_job(case, 1, n=80, m=40)
    again = slow_job(case, 2, n=90, m=50, window=2)
    case.stage(running)
    case.submit()
    case.stage(waiting)
    case.submit()
    case.add("waitpass 1 10000")
    case.add("wait 100")
    case.wr(dm.REG_CTRL, 2)
    case.add("expect end 0 2")
    case.add("expect discard 1")
    case.stage(again)
    case.submit()
    case.rd(dm.REG_STATUS, 0x3, 0x3)
    case.submit(code=dm.ERR_FULL)
    case.waitend(0, 20000)
    case.add("axilat 0 0")
    case.waitend(2, 100000)
    case.rd(dm.REG_JOB_COUNT, 3)
    case.rd(dm.REG_IRQ_STATUS, 0x4)
    case.save()

    case = Case("abort_read_stream", "Aborts while single-beat reads stream out", seed=29,
                timeout=400000)
    streaming = fields(2000, 48, 1, stride=24, in_addr=0x0040_0000)
    case.entries(streaming, [pack_entry(g) for g in random_gains(case.rng, 2000, -20, 0)])
    case.stage(streaming)
    for number in range(12):
        case.comment(f"Abort {7 * number} cycles into the load")
        case.submit()
        case.add("waitpass 1 1000")
        case.add(f"wait {7 * number}")
        case.wr(dm.REG_CTRL, 2)
        case.add(f"expect end {number} 2")
        case.waitend(number, 20000)
    case.comment("The same with read latency and AR backpressure")
    case.add("axilat 20 150")
    case.add("axibp ar 50")
    case.add("axibp r 30")
    for number in range(12, 40):
        case.submit()
        case.add("waitpass 1 1000")
        case.add(f"wait {int(case.rng.integers(0, 400))}")
        case.wr(dm.REG_CTRL, 2)
        case.add(f"expect end {number} 2")
        case.waitend(number, 20000)
    case.save()

    case = Case("abort_submit_same_write", "Submit and abort in one write while a job runs", seed=26,
                timeout=200000)
    running = slow_job(case, 0)
    case.stage(running)
    case.submit()
    case.add("waitpass 2 50000")
    case.wr(dm.REG_CTRL, 3, "slverr")
    case.rd(dm.REG_SUBMIT_ERR, dm.ERR_ABORT)
    case.add("expect end 0 2")
    case.waitend(0, 20000)
    case.rd(dm.REG_JOB_COUNT, 1)
    case.save()


def case_errors():
    case = Case("read_error", "A read error ends the job, the waiting one then runs", seed=30,
                timeout=300000)
    failing = slow_job(case, 0, n=500, m=300)
    after = slow_job(case, 1, n=120, m=100)
    job = dm.Job.from_staging(failing, 0)
    line = dm.entry_address(job, 333) & ~0xF
    case.add(f"axierr rd 0x{line:X} 0x{line + 16:X}")
    case.wr(dm.REG_IRQ_ENABLE, 0x7)
    case.stage(failing)
    case.submit()
    case.stage(after)
    case.submit()
    case.add("expect end 0 3")
    case.waitend(0, 100000)
    case.rd(dm.REG_RESULT_WRITTEN, 0)
    case.rd(dm.REG_IRQ_STATUS, 0x2, 0x2)
    case.add("irq 1")
    case.waitend(1, 100000)
    case.add("axierr off")
    case.wr(dm.REG_IRQ_STATUS, 0x2)
    case.rd(dm.REG_IRQ_STATUS, 0)
    case.add("irq 0")
    case.save()

    case = Case("decode_errors", "DECERR on a read and on a write", seed=34, timeout=300000)
    case.add("axierrresp decerr")
    failing = slow_job(case, 0, n=200, m=100)
    job = dm.Job.from_staging(failing, 0)
    line = dm.entry_address(job, 20) & ~0xF
    case.add(f"axierr rd 0x{line:X} 0x{line + 16:X}")
    case.stage(failing)
    case.submit()
    case.add("expect end 0 3")
    case.waitend(0, 100000)
    case.add("axierr off")
    burst = OUT_BASE + 256 * 1
    case.add(f"axierr wr 0x{burst:X} 0x{burst + 256:X}")
    case.submit()
    case.add("expect end 1 4")
    case.waitend(1, 100000)
    case.rd(dm.REG_IRQ_STATUS, 0x2)
    case.add("axierr off")
    case.save()

    case = Case("read_error_single", "A read error on a single-beat stride", seed=31, timeout=200000)
    failing = fields(150, 100, 0, stride=24, in_addr=0x0040_0008)
    gains = random_gains(case.rng, 150)
    case.entries(failing, [pack_entry(g) for g in gains])
    job = dm.Job.from_staging(failing, 0)
    line = dm.entry_address(job, 149) & ~0xF
    case.add(f"axierr rd 0x{line:X} 0x{line + 16:X}")
    case.stage(failing)
    case.submit()
    case.add("expect end 0 3")
    case.waitend(0, 100000)
    case.add("axierr off")
    case.save()

    case = Case("write_error", "A write error stops new bursts and counts the written entries",
                seed=32, timeout=300000)
    case.add("axilat 5 40")
    case.add("axibp b 30")
    failing = slow_job(case, 0, n=300, m=700)
    after = slow_job(case, 1, n=64, m=33)
    burst = OUT_BASE + 256 * 9
    case.add(f"axierr wr 0x{burst:X} 0x{burst + 256:X}")
    case.wr(dm.REG_IRQ_ENABLE, 0x2)
    case.stage(failing)
    case.submit()
    case.add("expect end 0 4")
    case.waitend(0, 100000)
    case.rd(dm.REG_IRQ_STATUS, 0x2)
    case.add("irq 1")
    case.add("axierr off")
    case.stage(after)
    case.submit()
    case.waitend(1, 100000)
    case.save()

    case = Case("write_error_last", "A write error on the last, odd burst", seed=33, timeout=200000)
    failing = slow_job(case, 0, n=100, m=95)
    burst = OUT_BASE + 256 * 2
    case.add(f"axierr wr 0x{burst:X} 0x{burst + 256:X}")
    case.stage(failing)
    case.submit()
    case.add("expect end 0 4")
    case.waitend(0, 100000)
    case.rd(dm.REG_RESULT_WRITTEN, 64)
    case.add("axierr off")
    case.save()


def case_resets():
    case = Case("reset_idle", "Reset alone, with a register access in the first cycle after it",
                seed=40, timeout=100000)
    case.wr(dm.REG_IN_COUNT, 100)
    case.wr(dm.REG_IRQ_ENABLE, 5)
    case.add("resetrd 4 0x054 0x2")
    case.rd(dm.REG_IRQ_ENABLE, 0)
    case.add("resetwr 1 0x078 0x123")
    case.rd(dm.REG_OUT_COUNT, 0x123)
    case.add("resetrd 16 0x000 0x54444601")
    case.add("resetwr 2 0x004 0x2")
    values = fields(64, 40, 1)
    gains = reflections(64, 0, values[dm.REG_CHIRP_B], [(0.5, 7)])
    run_job(case, values, gains)
    case.comment("A submit in the first cycle runs the reset values: N 2, M 1, address 0")
    case.add("mem64 0x0 0x0000000000000000")
    case.add("mem64 0x8 0x0000000008000C00")
    case.add("resetwr 3 0x004 0x1")
    case.waitend(0, 20000)
    case.rd(dm.REG_RESULT_WRITTEN, 1)
    case.add("dump 0x0 16")
    case.save()

    case = Case("reset_mid_job", "Reset in mid-job and in mid-write, access in the first cycle",
                seed=41, timeout=300000)
    running = slow_job(case, 0)
    waiting = slow_job(case, 1, n=80, m=40)
    case.stage(running)
    case.submit()
    case.stage(waiting)
    case.submit()
    case.add("waitpass 3 100000")
    case.add("resetrd 3 0x008 0x0")
    case.rd(dm.REG_RESULT_CODE, 0)
    case.rd(dm.REG_JOB_COUNT, 0)
    case.rd(dm.REG_IN_COUNT, 2)
    case.comment("Reset with write bursts outstanding")
    again = slow_job(case, 2, n=100, m=1500)
    case.add("axilat 100 200")
    case.stage(again)
    case.submit()
    case.add("waitpass 4 100000")
    case.add("wait 150")
    case.add("resetwr 1 0x014 0x7")
    case.rd(dm.REG_IRQ_ENABLE, 7)
    case.rd(dm.REG_STATUS, 0)
    case.add("axilat 0 0")
    case.comment("A full job after the resets")
    last = slow_job(case, 3, n=120, m=90)
    case.stage(last)
    case.submit()
    case.waitend(0, 100000)
    case.rd(dm.REG_RESULT_CODE, 0x00000001)
    case.save()


def case_reset_every_pass():
    case = Case("reset_every_pass", "One-cycle reset in every pass, access in the first cycle",
                seed=42, timeout=400000)
    job_values = slow_job(case, 0, n=300, m=700)
    for number in range(1, 6):
        case.comment(f"Reset in pass {number}")
        case.stage(job_values)
        case.submit()
        if number == 5:
            case.add("waitpass 4 100000")
            case.add("axilat 1500 1500")
        case.add(f"waitpass {number} 100000")
        case.add("resetrd 1 0x0C0 0x0")
        case.add("axilat 0 0")
        case.rd(dm.REG_STATUS, 0)
    case.comment("A full job after the resets")
    case.stage(job_values)
    case.submit()
    case.waitend(0, 100000)
    case.save()


def case_interrupts():
    case = Case("interrupts", "Done, error and abort bits, enables, clears and the irq level",
                seed=50, timeout=400000)
    quiet = slow_job(case, 0, n=64, m=40)
    case.stage(quiet)
    case.submit()
    case.waitend(0, 50000)
    case.rd(dm.REG_IRQ_STATUS, 0)
    case.add("irq 0")
    loud = fields(64, 40, 0, irq=True, out_addr=OUT_BASE + OUT_STEP)
    case.stage(loud)
    case.submit()
    case.waitend(1, 50000)
    case.rd(dm.REG_IRQ_STATUS, 1)
    case.add("irq 0")
    case.wr(dm.REG_IRQ_ENABLE, 1)
    case.add("wait 2")
    case.add("irq 1")
    case.wr(dm.REG_IRQ_ENABLE, 6)
    case.add("wait 2")
    case.add("irq 0")
    case.comment("Abort adds bit 2, a clear of bit 0 leaves it")
    long_job = slow_job(case, 2, n=300, m=200)
    case.stage(long_job)
    case.submit()
    case.add("waitpass 2 50000")
    case.wr(dm.REG_CTRL, 2)
    case.add("expect end 2 2")
    case.waitend(2, 30000)
    case.rd(dm.REG_IRQ_STATUS, 5)
    case.add("irq 1")
    case.wr(dm.REG_IRQ_STATUS, 1)
    case.rd(dm.REG_IRQ_STATUS, 4)
    case.add("irq 1")
    case.wr(dm.REG_IRQ_STATUS, 4)
    case.rd(dm.REG_IRQ_STATUS, 0)
    case.add("wait 2")
    case.add("irq 0")
    case.comment("Interrupt on done with the done bit enabled")
    case.wr(dm.REG_IRQ_ENABLE, 1)
    loud = fields(64, 40, 0, irq=True, out_addr=OUT_BASE + 3 * OUT_STEP)
    case.stage(loud)
    case.submit()
    case.add("waitirq 50000")
    case.waitend(3, 1000)
    case.rd(dm.REG_IRQ_STATUS, 1)
    case.wr(dm.REG_IRQ_STATUS, 7)
    case.add("wait 2")
    case.add("irq 0")
    case.save()


def case_random():
    for seed in (61, 62, 63, 64, 65, 66):
        large = seed >= 65
        case = Case(f"random_jobs_{seed}", "Random jobs with random latency and backpressure"
                    + (", N and M from 1,000" if large else ""), seed=seed, timeout=1500000)
        rng = case.rng
        case.add(f"axilat {int(rng.integers(0, 10))} {int(rng.integers(10, 120))}")
        for channel in ("aw", "w", "b", "ar", "r"):
            case.add(f"axibp {channel} {int(rng.integers(0, 50))}")
        pending = []
        jobs = 3 if large else 5
        for index in range(jobs):
            n = int(rng.integers(1000, 2049)) if large else int(rng.integers(2, 700))
            m = int(rng.integers(1000, 2049)) if large else int(rng.integers(1, 700))
            stride = int(rng.choice([8, 8, 8, 16, 40, 128]))
            ring = int(rng.choice([0, 0, 6, 9, 12]))
            start = int(rng.integers(0, 1 << ring)) if ring else int(rng.integers(0, 64))
            in_addr = IN_BASE + index * 0x100000 + 8 * int(rng.integers(0, 600))
            values = fields(n, m, int(rng.integers(0, 4)), a=int(rng.integers(0, 1 << 32)),
                            b=int(rng.integers(0, 1 << 32)), in_addr=in_addr, stride=stride,
                            ring=ring, start=start, out_addr=OUT_BASE + index * OUT_STEP,
                            mask=int(rng.choice([0, 0x80, 0x0F])),
                            loss_start=int(rng.integers(-5000, 5000)),
                            loss_step=int(rng.integers(-50, 50)),
                            threshold=int(rng.integers(-40, 0)) * 1024,
                            g=(int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32))))
            kind = rng.uniform()
            if kind < 0.5:
                gains = random_gains(rng, n, -50, 8)
            else:
                gains = reflections(n, values[dm.REG_CHIRP_A], values[dm.REG_CHIRP_B],
                                    [(rng.uniform(0.01, 1.0), rng.uniform(0, m)),
                                     (rng.uniform(0.001, 0.1), rng.uniform(0, m))])
            flags = [int(rng.integers(0, 256)) if rng.uniform() < 0.05 else 0 for _ in range(n)]
            job = dm.Job.from_staging(values, 0)
            table = {}
            for k in range(n):
                table.setdefault(dm.entry_address(job, k),
                                 pack_entry(gains[k], flags[k], int(rng.integers(0, 1 << 20))))
            case.memory(table)
            case.stage(values)
            number = case.jobs
            case.submit()
            pending.append((number, n, m))
            if len(pending) == 2 or index == jobs - 1:
                for waiting_number, waiting_n, waiting_m in pending:
                    case.waitend(waiting_number, 6 * job_cycles(waiting_n, waiting_m) + 20000)
                pending = []
        case.rd(dm.REG_JOB_COUNT, jobs)
        case.save()


def case_random_aborts():
    for seed in (81, 82):
        case = Case(f"random_aborts_{seed}", "Random jobs aborted at random times, one at a time",
                    seed=seed, timeout=1500000)
        rng = case.rng
        case.add(f"axilat {int(rng.integers(0, 20))} {int(rng.integers(20, 200))}")
        for channel in ("aw", "w", "b", "ar", "r"):
            case.add(f"axibp {channel} {int(rng.integers(0, 40))}")
        for index in range(8):
            n = int(rng.integers(2, 900))
            m = int(rng.integers(1, 900))
            values = fields(n, m, int(rng.integers(0, 4)), a=int(rng.integers(0, 1 << 32)),
                            b=int(rng.integers(0, 1 << 32)), in_addr=IN_BASE + index * 0x10000,
                            stride=int(rng.choice([8, 8, 24])), out_addr=OUT_BASE + index * OUT_STEP,
                            threshold=-30 * 1024)
            gains = random_gains(rng, n, -40, 3)
            case.entries(values, [pack_entry(g) for g in gains])
            case.stage(values)
            number = case.jobs
            case.submit()
            case.add(f"wait {int(rng.integers(0, job_cycles(n, m)))}")
            case.wr(dm.REG_CTRL, 2)
            case.add(f"expect either {number} 1 2")
            case.waitend(number, 6 * job_cycles(n, m) + 20000)
            case.add("waitidle 2000")
        case.rd(dm.REG_JOB_COUNT, 8)
        case.save()


# =============================================================================
# Memory and register port behaviour
# =============================================================================
def flagged_job(case, index, n, m, flag_from=None, window=1, stride=8):
    """slow_job with flag 0x80 masked on every entry from flag_from on."""
    in_addr = IN_BASE + index * 0x10000
    values = fields(n, m, window, out_addr=OUT_BASE + index * OUT_STEP, in_addr=in_addr,
                    stride=stride, mask=0x80 if flag_from is not None else 0)
    gains = reflections(n, 0, values[dm.REG_CHIRP_B], [(0.5, 20 + 7 * index)])
    flags = [0x80 if flag_from is not None and k >= flag_from else 0 for k in range(n)]
    case.entries(values, [pack_entry(g, f) for g, f in zip(gains, flags)])
    return values


def beat_window(values, k):
    """Error window of the 16-byte line that holds entry k."""
    line = dm.entry_address(dm.Job.from_staging(values, 0), k) & ~0xF
    return f"axierr rdbeat 0x{line:X} 0x{line + 16:X}"


def case_memory_ports():
    case = Case("mem_latency_split", "Reads and writes with their own latency ranges", seed=90,
                timeout=600000)
    case.comment("Slow reads, fast writes")
    case.add("axilat rd 80 140")
    case.add("axilat wr 0 2")
    case.add("axibp r 20")
    first = slow_job(case, 0, n=600, m=500)
    case.stage(first)
    case.submit()
    case.waitend(0, 150000)
    case.comment("Fast reads, slow writes, with a waiting job")
    case.add("axilat rd 0 2")
    case.add("axilat wr 150 260")
    case.add("axibp b 20")
    second = slow_job(case, 1, n=300, m=900, window=2)
    third = slow_job(case, 2, n=100, m=64, window=3)
    case.stage(second)
    case.submit()
    case.stage(third)
    case.submit()
    case.waitend(1, 150000)
    case.waitend(2, 100000)
    case.comment("Single-beat reads at a fixed latency, writes answered at once")
    case.add("axibp b 0")
    case.add("axibp r 0")
    case.add("axilat rd 200 200")
    case.add("axilat wr 1 1")
    single = fields(150, 100, 0, stride=24, in_addr=0x0040_0008, out_addr=OUT_BASE + 3 * OUT_STEP)
    case.entries(single, [pack_entry(g) for g in random_gains(case.rng, 150)])
    case.stage(single)
    case.submit()
    case.waitend(3, 150000)
    case.save()

    case = Case("read_error_beat", "A read error on one beat of a burst, later beats dropped",
                seed=91, timeout=600000)
    case.add("axilat rd 30 60")
    case.wr(dm.REG_IRQ_ENABLE, 0x2)
    case.comment("Middle of a burst, with masked entries after it and a waiting job")
    failing = flagged_job(case, 0, 500, 300, flag_from=336)
    after = slow_job(case, 1, n=120, m=100)
    case.add(beat_window(failing, 333))
    case.stage(failing)
    case.submit()
    case.stage(after)
    case.submit()
    case.add("expect end 0 3")
    case.waitend(0, 100000)
    case.rd(dm.REG_RESULT_WRITTEN, 0)
    case.rd(dm.REG_RESULT_SUBST, 0)
    case.rd(dm.REG_IRQ_STATUS, 0x2)
    case.add("irq 1")
    case.waitend(1, 100000)
    case.wr(dm.REG_IRQ_STATUS, 0x2)
    case.comment("First beat of the job")
    first = flagged_job(case, 2, 300, 200, flag_from=2)
    case.add(beat_window(first, 0))
    case.stage(first)
    case.submit()
    case.add("expect end 2 3")
    case.waitend(2, 100000)
    case.rd(dm.REG_RESULT_SUBST, 0)
    case.comment("Last beat of the job, which holds one entry")
    last = flagged_job(case, 3, 301, 200, flag_from=None)
    case.add(beat_window(last, 300))
    case.stage(last)
    case.submit()
    case.add("expect end 3 3")
    case.waitend(3, 100000)
    case.comment("A beat of a burst that follows a ring wrap, then a clean job")
    ring = fields(200, 100, 2, in_addr=IN_BASE + 0x40000, ring=7, start=100,
                  out_addr=OUT_BASE + 4 * OUT_STEP, mask=0x80)
    flags = [0x80 if k >= 40 else 0 for k in range(200)]
    gains = random_gains(case.rng, 200, -30, 0)
    case.entries(ring, [pack_entry(g, f) for g, f in zip(gains, flags)])
    case.add(beat_window(ring, 36))
    case.stage(ring)
    case.submit()
    case.add("expect end 4 3")
    case.waitend(4, 100000)
    case.add("axierr off")
    case.stage(after)
    case.submit()
    case.waitend(5, 100000)
    case.save()

    case = Case("ignored_fields", "Response IDs, register strobes and protection change nothing",
                seed=92, timeout=600000)
    values = flagged_job(case, 0, 400, 300, flag_from=390)
    case.add("axilat 5 40")
    case.add("axibp r 20")
    case.add("axibp b 20")
    case.comment("Reference run with ID 0, whole strobes and protection 0")
    case.stage(values)
    case.submit()
    case.waitend(0, 150000)
    case.comment("The same job with random BID, RID, WSTRB, AWPROT and ARPROT")
    case.add("axirespid random random")
    case.add("litestrb random")
    case.add("liteprot random")
    again = dict(values)
    again[dm.REG_OUT_ADDR_LO] = (OUT_BASE + OUT_STEP) & 0xFFFFFFFF
    case.stage(again)
    for offset in sorted(dm.STAGING):
        case.rd(offset, again[offset])
    case.submit()
    case.waitend(1, 150000)
    case.add("expect same 0 1")
    case.comment("Fixed IDs of 15, no strobe at all and protection 7")
    case.add("axirespid 15 15")
    case.add("litestrb 0")
    case.add("liteprot 7")
    again[dm.REG_OUT_ADDR_LO] = (OUT_BASE + 2 * OUT_STEP) & 0xFFFFFFFF
    case.stage(again)
    case.wr(dm.REG_IRQ_ENABLE, 0x7)
    case.rd(dm.REG_IRQ_ENABLE, 0x7)
    case.submit()
    case.waitend(2, 150000)
    case.add("expect same 0 2")
    case.rd(dm.REG_JOB_COUNT, 3)
    case.wr(dm.REG_IRQ_STATUS, 0x7)
    case.rd(dm.REG_IRQ_STATUS, 0)
    case.comment("Error responses with nonzero IDs")
    case.add("axirespid random random")
    case.add("litestrb random")
    case.add("liteprot random")
    failing = slow_job(case, 3, n=200, m=100)
    case.add(beat_window(failing, 20))
    case.stage(failing)
    case.submit()
    case.add("expect end 3 3")
    case.waitend(3, 100000)
    case.add("axierr off")
    burst = OUT_BASE + 3 * OUT_STEP + 256
    case.add(f"axierr wr 0x{burst:X} 0x{burst + 256:X}")
    case.submit()
    case.add("expect end 4 4")
    case.waitend(4, 100000)
    case.rd(dm.REG_RESULT_WRITTEN, 32)
    case.add("axierr off")
    case.save()


def pair(case, write_offset, write_value, read_offset, lead=0):
    case.add(f"pair 0x{write_offset:03X} 0x{write_value & 0xFFFFFFFF:08X} 0x{read_offset:03X} {lead}")


def case_same_cycle():
    case = Case("lite_same_cycle", "Register reads and writes accepted in one cycle", seed=93,
                timeout=300000)
    meets = 0
    case.comment("A staging write and a read of the same register, read leads from -2 to 2")
    case.wr(dm.REG_IN_COUNT, 100)
    for lead in range(-2, 3):
        pair(case, dm.REG_IN_COUNT, 200 + lead, dm.REG_IN_COUNT, lead)
        case.rd(dm.REG_IN_COUNT, 200 + lead)
    meets += 1
    case.comment("Every staging register, each written while it is read")
    for offset, (mask, _) in sorted(dm.STAGING.items()):
        pair(case, offset, 0x5A5A5A5A, offset)
        pair(case, offset, 0xA5A5A5A5, offset)
        case.rd(offset, 0xA5A5A5A5 & mask)
        meets += 2
    case.comment("Another register read while one is written")
    pair(case, dm.REG_CHIRP_A, 0x11111111, dm.REG_CHIRP_B)
    pair(case, dm.REG_IRQ_ENABLE, 0x5, dm.REG_IRQ_ENABLE)
    pair(case, dm.REG_IRQ_ENABLE, 0x0, dm.REG_IRQ_ENABLE)
    pair(case, dm.REG_ID, 0xFFFFFFFF, dm.REG_ID)
    pair(case, dm.REG_JOB_COUNT, 0x1234, dm.REG_JOB_COUNT)
    pair(case, 0x100, 0x1, 0x100)
    meets += 6
    case.comment("A refused submit while SUBMIT_ERR is read")
    bad = fields(1, 64)
    case.stage(bad)
    pair(case, dm.REG_CTRL, 1, dm.REG_SUBMIT_ERR)
    case.rd(dm.REG_SUBMIT_ERR, dm.ERR_N)
    meets += 1
    case.comment("Submits while JOB_COUNT and STATUS are read")
    first = slow_job(case, 0, n=400, m=300)
    second = slow_job(case, 1, n=100, m=64, window=3)
    case.stage(first)
    pair(case, dm.REG_CTRL, 1, dm.REG_JOB_COUNT)
    case.rd(dm.REG_JOB_COUNT, 1)
    case.add("poll 0x008 0x1 0x1 200")
    case.stage(second)
    pair(case, dm.REG_CTRL, 1, dm.REG_STATUS)
    case.rd(dm.REG_STATUS, 0x3, 0x3)
    meets += 2
    case.comment("A full queue refuses the submit that meets a read of SUBMIT_ERR")
    pair(case, dm.REG_CTRL, 1, dm.REG_SUBMIT_ERR)
    case.rd(dm.REG_SUBMIT_ERR, dm.ERR_FULL)
    meets += 1
    case.comment("An abort while STATUS is read, then while RESULT_CODE is read")
    case.add("waitpass 2 50000")
    pair(case, dm.REG_CTRL, 2, dm.REG_STATUS)
    case.add("expect end 0 2")
    case.add("expect discard 1")
    case.waitend(0, 20000)
    pair(case, dm.REG_CTRL, 2, dm.REG_RESULT_CODE)
    meets += 2
    case.comment("A clear of IRQ_STATUS while it is read")
    case.rd(dm.REG_IRQ_STATUS, 0x4)
    pair(case, dm.REG_IRQ_STATUS, 0x4, dm.REG_IRQ_STATUS)
    case.rd(dm.REG_IRQ_STATUS, 0)
    meets += 1
    case.comment("Staging written while a submit of the same job is read back")
    third = slow_job(case, 2, n=90, m=50, window=2)
    case.stage(third)
    pair(case, dm.REG_CTRL, 1, dm.REG_OUT_COUNT)
    pair(case, dm.REG_OUT_COUNT, 7, dm.REG_JOB_COUNT)
    meets += 2
    case.waitend(2, 100000)
    case.rd(dm.REG_RESULT_WRITTEN, 50)
    case.add(f"expect meets {meets}")
    case.save()


def case_reset_traffic():
    case = Case("reset_mid_traffic", "Resets that cut reads, read and write bursts and write responses",
                seed=94, timeout=600000)
    values = slow_job(case, 0, n=1200, m=1500)
    case.comment("Reads outstanding")
    case.add("axilat rd 300 300")
    case.stage(values)
    case.submit()
    case.add("trigger readwait 20000")
    case.add("expect busy read")
    case.add("resetrd 2 0x0C0 0x0")
    case.rd(dm.REG_STATUS, 0)
    case.comment("A read burst split by the reset")
    case.add("axilat rd 5 10")
    case.add("axibp r 60")
    case.stage(values)
    case.submit()
    case.add("trigger rburst 20000")
    case.add("expect busy rburst")
    case.add("expect busy read")
    case.add("resetwr 1 0x054 0x64")
    case.rd(dm.REG_IN_COUNT, 0x64)
    case.rd(dm.REG_JOB_COUNT, 0)
    case.comment("A write burst split by the reset")
    case.add("axibp r 0")
    case.add("axilat 0 0")
    case.add("axibp w 60")
    case.stage(values)
    case.submit()
    case.add("trigger wburst 400000")
    case.add("expect busy wburst")
    case.add("resetrd 1 0x008 0x0")
    case.comment("Write responses outstanding")
    case.add("axibp w 0")
    case.add("axilat wr 400 400")
    case.stage(values)
    case.submit()
    case.add("trigger bwait 400000")
    case.add("expect busy write")
    case.add("resetwr 3 0x014 0x7")
    case.rd(dm.REG_IRQ_ENABLE, 0x7)
    case.rd(dm.REG_RESULT_CODE, 0)
    case.comment("A full job after the resets")
    case.add("axilat 0 0")
    last = slow_job(case, 1, n=120, m=90)
    case.stage(last)
    case.submit()
    case.waitend(0, 100000)
    case.save()


def case_reset_cut_access():
    case = Case("reset_cut_access", "Resets that cut register accesses, access in the first cycle",
                seed=95, timeout=300000)
    case.comment("A write and a read accepted and unanswered")
    case.wr(dm.REG_IN_COUNT, 100)
    case.wr(dm.REG_IRQ_ENABLE, 5)
    case.add("resetcut 1 both 0x054 0x054 0x2")
    case.rd(dm.REG_IRQ_ENABLE, 0)
    case.wr(dm.REG_IN_COUNT, 0x77)
    case.rd(dm.REG_IN_COUNT, 0x77)
    case.comment("AW alone, then a write elsewhere that must not take its address")
    case.add("resetcut 2 aw 0x054 0x054 0x2")
    case.wr(dm.REG_OUT_COUNT, 0x33)
    case.rd(dm.REG_OUT_COUNT, 0x33)
    case.rd(dm.REG_IN_COUNT, 2)
    case.comment("W alone, then a write that must not take its data")
    case.add("resetcut 1 w 0x054 0x014 0x0")
    case.wr(dm.REG_IN_COUNT, 0x11)
    case.rd(dm.REG_IN_COUNT, 0x11)
    case.comment("A read alone, and a CTRL write")
    case.add("resetcut 3 read 0x000 0x000 0x54444601")
    case.add("resetcut 1 write 0x004 0x00C 0x0")
    case.rd(dm.REG_JOB_COUNT, 0)
    case.comment("A write and a read cut while a job runs")
    running = slow_job(case, 0, n=300, m=200)
    case.stage(running)
    case.submit()
    case.add("waitpass 2 50000")
    case.add("resetcut 1 both 0x060 0x0C0 0x0")
    case.rd(dm.REG_STATUS, 0)
    case.rd(dm.REG_CHIRP_A, 0)
    case.comment("A full job after the resets")
    last = slow_job(case, 1, n=120, m=90)
    case.stage(last)
    case.submit()
    case.waitend(0, 100000)
    case.save()


# =============================================================================
# Threshold flags at the error floor
# =============================================================================
def case_threshold_deep():
    """Two reflections over a -140 dB floor, so that many bins lie more than
    100 dB below P. THRESHOLD at the largest code, then 640 codes above a bin
    more than 110 dB below P, then at the most negative code."""
    n, m = 662, 201
    case = Case("threshold_deep", "Threshold flags of bins far below P, Kaiser beta 6",
                seed=2055, timeout=12 * job_cycles(n, m) + 20000)
    rng = case.rng
    a, b = int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32))
    g = (int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32)))
    items = [(10.0 ** (-5.0 / 20.0), rng.uniform(0, m)), (10.0 ** (-40.0 / 20.0), rng.uniform(0, m))]
    floor = 10.0 ** (-140.0 / 20.0) * np.exp(2j * np.pi * rng.uniform(size=n))
    words = [pack_entry(gain) for gain in reflections(n, a, b, items) + floor]

    # Deep bin from the reference
    values = fields(n, m, 2, a=a, b=b, g=g)
    job = dm.Job.from_staging(values, 0)
    table = {dm.entry_address(job, k): word for k, word in enumerate(words)}
    ref = dm.evaluate(job, lambda address: table.get(address, 0))
    depth = 20.0 * np.log10(np.abs(ref.x) / ref.level)
    deep = int(np.argmax(np.where(depth < -110.0, depth, -np.inf)))
    case.add(f"# bin {deep} lies {-depth[deep]:.1f} dB below P")

    for index, threshold in enumerate([CODE_LARGEST, int(ref.code[deep]) + 640, CODE_LOWEST]):
        values = fields(n, m, 2, a=a, b=b, g=g, out_addr=OUT_BASE + index * OUT_STEP,
                        threshold=threshold)
        if index == 0:
            case.entries(values, words)
        case.stage(values)
        number = case.jobs
        case.submit()
        case.waitend(number, 4 * job_cycles(n, m))
    case.save()


# =============================================================================
# Error floor under coherent input rounding
# =============================================================================
def case_floor_rounding():
    full_scale = 10.0 ** (dm.MAG_CLIP / 20480.0) * 2 ** 22
    shallow = (-150000, -138000)
    deep = (-175000, -162000)

    def coherent_words(values, m0, code, strong):
        """Every entry at code except the strong ones {k: (code, turns)}. Each
        phase turns its term at bin m0 to 1/8 turn plus its own turns."""
        a, b = values[dm.REG_CHIRP_A], dm.signed(values[dm.REG_CHIRP_B], 32)
        words = []
        for k in range(values[dm.REG_IN_COUNT]):
            level, turns = strong.get(k, (code, 0.0))
            word = (a * k + b * k * m0) & 0xFFFFFFFF
            phase = int(math.floor(65536.0 * (0.125 + turns - word / 2.0 ** 32) + 0.5))
            words.append(entry_word(level, phase))
        return words

    def windowed(values, words):
        job = dm.Job.from_staging(values, 0)
        table = {dm.entry_address(job, k): word for k, word in enumerate(words)}
        inp = dm.decode(job, table.get)
        return job, inp.w * inp.g

    def rounding_share(job, x, m0, bits):
        """Share of the limit at bin m0 taken by the rounding of the chirped
        samples alone, in a word of the given width whose largest windowed
        sample sits at the +6 dB full scale."""
        k = np.arange(job.n, dtype=np.int64)
        turns = ((job.a * k) & 0xFFFFFFFF) / 2.0 ** 32 \
            + ((dm.signed(job.b, 32) * k * k) % (1 << 33)) / 2.0 ** 33
        chirp = np.exp(2j * np.pi * turns)
        scale = full_scale * 2.0 ** (bits - 24) / np.max(np.abs(x))
        sample = x * chirp * scale
        error = (np.floor(sample.real + 0.5) + 1j * np.floor(sample.imag + 0.5) - sample) \
            / (chirp * scale)
        term = np.exp(2j * np.pi * (((job.a * k + job.b * k * m0) & 0xFFFFFFFF) / 2.0 ** 32))
        limit = 10.0 ** (dm.FLOOR_DB / 20.0) * np.sum(np.abs(x)) \
            + dm.ROUNDING_TERM * abs(np.sum(x * term))
        return float(abs(np.sum(error * term)) / limit)

    def worst_code(values, m0, strong, bits, span):
        """Rest code of the largest share, searched in steps of 25 codes."""
        job, x = windowed(values, coherent_words(values, m0, 0, strong))
        rest = np.ones(job.n, dtype=bool)
        rest[list(strong)] = False
        grid = list(range(span[0], span[1] + 1, 25))
        shares = [rounding_share(job, np.where(rest, x * 10.0 ** (code / 20480.0), x), m0, bits)
                  for code in grid]
        return grid[int(np.argmax(shares))]

    def half_step_code(bits):
        """Rest code at 1/8 turn whose components are half an LSB."""
        return 20480.0 * math.log10(0.5 / (full_scale * 2.0 ** (bits - 24) * math.sqrt(0.5)))

    def write_case(name, title, seed, jobs):
        """Jobs of (staged fields, entry words, coherent bin), one after the other."""
        cycles = [3 * job_cycles(v[dm.REG_IN_COUNT], v[dm.REG_OUT_COUNT]) for v, _, _ in jobs]
        case = Case(name, title, seed=seed, timeout=sum(cycles) + 20000)
        for index, (values, words, m0) in enumerate(jobs):
            values[dm.REG_IN_ADDR_LO] = IN_BASE + index * 0x10000
            values[dm.REG_OUT_ADDR_LO] = OUT_BASE + index * OUT_STEP
            job, x = windowed(values, words)
            shares = " ".join(f"{rounding_share(job, x, m0, bits):.3f}" for bits in range(24, 29))
            case.comment(f"Job {index}, bin {m0}: rounding the samples alone to words of 24 to 28 "
                         f"bits takes {shares} of the limit")
            case.entries(values, words)
            case.stage(values)
            number = case.jobs
            case.submit()
            case.waitend(number, cycles[index])
        case.save()

    def chirp_fields(n, m, window, rng, b=None):
        a, b_word, g0, g1 = (int(rng.integers(0, 1 << 32)) for _ in range(4))
        return fields(n, m, window, a=a, b=b_word if b is None else b, g=(g0, g1),
                      threshold=CODE_LARGEST)

    # Code sweeps
    # The rest entries sit at one code and 1/8 turn behind a pair at code 0
    # that cancels, with every chirp word 0, so every bin holds their sum.
    # The outer sweeps put two codes 12 codes either side of half an LSB of
    # a 24-bit or a 28-bit word and spread the others over the span. The
    # middle sweep does the same for 25 to 27 bits.
    n = m = 2048
    zero = fields(n, m, 0, a=0, b=0, g=(0, 0), threshold=CODE_LARGEST)
    sweeps = [
        ("floor_sweep_shallow", shallow, [24], 2101),
        ("floor_sweep_middle", (shallow[0], deep[1]), [25, 26, 27], 2102),
        ("floor_sweep_deep", deep, [28], 2103),
    ]
    for name, span, widths, seed in sweeps:
        codes = []
        for bits in widths:
            half = half_step_code(bits)
            codes += [int(math.floor(half)) - 12, int(math.ceil(half)) + 12]
        if len(codes) < 6:
            codes += [int(round(code)) for code in np.linspace(span[0], span[1], 6 - len(codes))]
        jobs = [(dict(zero), rounding_entries(n, code), 0) for code in sorted(codes)]
        write_case(name, f"Rest entries that round together, codes {min(codes)} to "
                   f"{max(codes)}", seed, jobs)

    # Chirped sweeps
    # Random chirp words, with every phase chosen so that the rest entries add
    # up at one bin and a pair cancels there. Job 3 puts a full-scale entry
    # against two at half its level, and the deep case ends with b of minus
    # one half. Each rest code is the worst of its span.
    for name, span, bits, seed in (("floor_chirp_shallow", shallow, 24, 2104),
                                   ("floor_chirp_deep", deep, 28, 2105)):
        rng = np.random.default_rng(seed)
        jobs = []
        for index in range(5):
            half_turn = name == "floor_chirp_deep" and index == 4
            values = chirp_fields(n, m, 0, rng, b=0x80000000 if half_turn else None)
            m0 = int(rng.integers(0, m))
            first = int(rng.integers(0, n - 2))
            strong = {first: (0, 0.0), first + 1: (0, 0.5)}
            if index == 3:
                strong = {first: (0, 0.0), first + 1: (-6165, 0.5), n - 1: (-6165, 0.5)}
            code = worst_code(values, m0, strong, bits, span)
            jobs.append((values, coherent_words(values, m0, code, strong), m0))
        write_case(name, f"Rest entries adding up at one chirped bin, codes {span[0]} to "
                   f"{span[1]}", seed, jobs)

    # Windows at M = 1
    # Windows 1 to 3 scale the rest entries across the span, so their samples
    # differ. An even N puts a cancelling pair at the two middle entries,
    # whose window values are equal, an odd N one strong entry in the middle
    # and N = 2 a strong entry beside a weak one. Bin 0 is the coherent bin.
    sizes = [
        # N     window  word
        (2048,  1,      28),
        (2048,  2,      28),
        (2048,  3,      28),
        (2048,  1,      24),
        (2048,  2,      24),
        (2048,  3,      24),
        (2,     1,      28),
        (3,     2,      28),
        (8,     3,      28),
        (17,    1,      28),
        (33,    2,      28),
        (64,    3,      28),
    ]
    rng = np.random.default_rng(2106)
    jobs = []
    for size, window, bits in sizes:
        values = chirp_fields(size, 1, window, rng)
        if size == 2:
            strong = {0: (0, 0.0)}
        elif size % 2:
            strong = {size // 2: (0, 0.0)}
        else:
            strong = {size // 2 - 1: (0, 0.0), size // 2: (0, 0.5)}
        span = (shallow[0] - 15000, shallow[1] + 15000) if bits == 24 else \
            (deep[0] - 15000, deep[1] + 15000)
        code = worst_code(values, 0, strong, bits, span)
        jobs.append((values, coherent_words(values, 0, code, strong), 0))
    write_case("floor_window_m1", "Windowed rest entries adding up at bin 0, M = 1", 2106, jobs)

    # One strong entry
    # P lies close to the largest windowed sample: one entry at code 0 in the
    # middle, clipped from code 9,000 in the last job, and every other entry
    # adding up behind it at one bin.
    rng = np.random.default_rng(2107)
    jobs = []
    for window, level, bits in ((0, 0, 28), (1, 0, 28), (2, 0, 28), (3, 0, 28), (0, 9000, 24)):
        values = chirp_fields(n, m, window, rng)
        m0 = int(rng.integers(0, m))
        strong = {n // 2: (level, 0.0)}
        span = (shallow[0] - 10000, shallow[1] + 10000) if bits == 24 else \
            (deep[0] - 10000, deep[1] + 10000)
        code = worst_code(values, m0, strong, bits, span)
        jobs.append((values, coherent_words(values, m0, code, strong), m0))
    write_case("floor_one_strong", "One strong entry with the rest adding up behind it", 2107,
               jobs)


# =============================================================================
# Adversarial accuracy cases
# =============================================================================
SUBST_FLAG = 0x01


def pointed_words(values, m0, spec):
    """Entry words from spec {k: (code, turns)}, with each phase chosen so
    that the term of entry k at bin m0 points at its turns. Entries outside
    spec are substituted."""
    a, b = values[dm.REG_CHIRP_A], dm.signed(values[dm.REG_CHIRP_B], 32)
    words = []
    for k in range(values[dm.REG_IN_COUNT]):
        if k not in spec:
            words.append(entry_word(0, 0, SUBST_FLAG))
            continue
        code, turns = spec[k]
        word = (a * k + b * k * m0) & 0xFFFFFFFF
        phase = int(math.floor(65536.0 * (turns - word / 2.0 ** 32) + 0.5))
        words.append(entry_word(code, phase))
    return words


def cancelling_pair(first, second, code=0, turns=0.0):
    """Two entries of one code whose terms point half a turn apart."""
    return {first: (code, turns), second: (code, turns + 0.5)}


def adversary_fields(n, m, window=0, a=0, b=0, g=(0, 0), loss_start=0, loss_step=0):
    return fields(n, m, window, a=a, b=b, g=g, mask=SUBST_FLAG, loss_start=loss_start,
                  loss_step=loss_step, threshold=CODE_LARGEST)


def write_adversary(name, title, seed, jobs):
    """Jobs of (comment, staged fields, entry words), one after the other."""
    cycles = [3 * job_cycles(v[dm.REG_IN_COUNT], v[dm.REG_OUT_COUNT]) for _, v, _ in jobs]
    case = Case(name, title, seed=seed, timeout=sum(cycles) + 20000)
    for index, (comment, values, words) in enumerate(jobs):
        values[dm.REG_IN_ADDR_LO] = IN_BASE + index * 0x10000
        values[dm.REG_OUT_ADDR_LO] = OUT_BASE + index * OUT_STEP
        case.comment(comment)
        case.entries(values, words)
        case.stage(values)
        number = case.jobs
        case.submit()
        case.waitend(number, cycles[index])
    case.save()


def case_accuracy_adversary():
    n = m = 2048
    half = 0x80000000
    quarter = 0x40000000
    eighth = 0x20000000

    # Slowly turning kernels
    # CHIRP_B a few steps from 0 leaves the kernel nearly constant. Its
    # transform holds one peak of 2,000 to 4,000 and most other bins 70 dB
    # or more below it, none of them round values. Two adjacent entries
    # cancel at every bin, and they sit at an end of the input, so that the
    # kernel index reaches the ends of its support.
    values = adversary_fields(n, m, b=0x300)
    job_end = ("N = M = 2048, CHIRP_B 0x300, entries 2046 and 2047 cancel at bin 1",
               values, pointed_words(values, 1, cancelling_pair(2046, 2047)))
    values = adversary_fields(n, m, b=-0x200, loss_start=-20000, loss_step=9)
    job_start = ("CHIRP_B -0x200, entries 0 and 1 cancel at bin 2047, loss ramp",
                 values, pointed_words(values, m - 1, cancelling_pair(0, 1)))
    write_adversary("acc_slow_chirp_end", "Nearly constant kernel, adjacent entries that cancel",
                    3201, [job_end, job_start])

    values = adversary_fields(n, 1, b=1)
    job_single = ("N = 2048, M = 1, CHIRP_B 1, entries 0 and 1 cancel at the only bin",
                  values, pointed_words(values, 0, cancelling_pair(0, 1)))
    values = adversary_fields(1025, m, b=1)
    job_gap = ("N = 1025, M = 2048, CHIRP_B 1, a kernel with a gap, entries 0 and 2 cancel",
               values, pointed_words(values, 0, cancelling_pair(0, 2)))
    write_adversary("acc_slow_chirp_short", "Nearly constant kernel at M = 1 and with a gap",
                    3202, [job_single, job_gap])

    # Kernels that nearly repeat
    # CHIRP_B a few steps from one half, one quarter or one eighth of a turn
    # gives a kernel of two, four or eight lines with small inexact bins
    # between them.
    values = adversary_fields(n, m, b=half + 0x100, g=(0x1F2E3D4C, 0x0A0B0C0D))
    job_half = ("CHIRP_B -1/2 + 0x100, entries 2045 and 2047 of one parity cancel at bin 1",
                values, pointed_words(values, 1, cancelling_pair(2045, 2047)))
    values = adversary_fields(n, m, b=half - 0x10)
    job_below = ("CHIRP_B 1/2 - 0x10, entries 0 and 1 cancel at bin 2046",
                 values, pointed_words(values, m - 2, cancelling_pair(0, 1, turns=0.125)))
    write_adversary("acc_half_turn_offset", "Kernel of two lines, CHIRP_B beside one half",
                    3203, [job_half, job_below])

    values = adversary_fields(n, m, b=eighth + 0x10)
    job_eighth = ("CHIRP_B 1/8 + 0x10, entries 2039 and 2047 cancel at bin 15",
                  values, pointed_words(values, 15, cancelling_pair(2039, 2047)))
    # Entries 0 and 1 sit at the two smallest Hann values, entry 0 at full
    # scale and entry 1 lowered so that their windowed values tie.
    values = adversary_fields(n, m, 1, b=-quarter + 0x10)
    low = int(round(tie_code(n, 1, 0, dm.MAG_CLIP, 1)))
    spec = {0: (dm.MAG_CLIP, 0.375), 1: (low, 0.875)}
    job_quarter = (f"CHIRP_B -1/4 + 0x10, Hann window, entries 0 and 1 at codes 6144 and {low} "
                   f"cancel at bin 2044", values, pointed_words(values, m - 4, spec))
    write_adversary("acc_eighth_turn", "Kernels of eight and four lines", 3204,
                    [job_eighth, job_quarter])

    # Constant kernel with weak entries
    # CHIRP_B 0 gives every bin the same value. A pair that nearly cancels
    # sets P, and the other entries are one or two steps of a 28-bit sample
    # at one phase, so their rounding errs the same way in every entry.
    def rest(code, turns, taken):
        return {k: (code, turns) for k in range(n) if k not in taken}

    values = adversary_fields(n, m)
    spec = {0: (-4, 5136 / 65536), 3: (-22, 37900 / 65536)}
    spec.update(rest(-154000, 1 / 12, (0, 1, 3)))
    job_front = ("Pair 0 and 3 at codes -4 and -22, the rest at code -154,000 and 30 degrees",
                 values, pointed_words(values, 0, spec))
    values = adversary_fields(n, m)
    spec = {2044: (-22, 37900 / 65536), 2047: (-4, 5136 / 65536)}
    spec.update(rest(-161000, 0.0, (2044, 2047)))
    job_back = ("Pair 2044 and 2047, the rest at code -161,000 and 0 degrees",
                values, pointed_words(values, m - 1, spec))
    write_adversary("acc_const_kernel_rest", "Constant kernel, weak entries at one phase", 3205,
                    [job_front, job_back])

    # Windowed weak entries
    # The window spreads the weak entries over every level down to the
    # smallest window value, so some of them always sit near a rounding step.
    jobs = []
    for window, code in ((3, -147500), (1, -150000)):
        values = adversary_fields(n, m, window)
        spec = {1023: (0, 0.0), 1024: (-18, 0.4999)}
        spec.update(rest(code, 0.125, (1023, 1024)))
        jobs.append((f"Window {window}, middle pair nearly cancels, the rest at code {code} and 45 "
                     f"degrees", values, pointed_words(values, 0, spec)))
    write_adversary("acc_window_rest", "Windowed weak entries behind a cancelling pair", 3206, jobs)

    # Extreme codes
    # Two clipped entries at 45 and 225 degrees cancel, and the others carry
    # the most negative code without a flag. Then every entry is clipped,
    # CHIRP_B is one quarter, so every sample lies on a multiple of 45
    # degrees, and the terms cancel at every fourth bin.
    values = adversary_fields(n, m)
    spec = cancelling_pair(0, 1, CODE_LARGEST, 0.125)
    spec.update({k: (CODE_LOWEST, k / 7.0) for k in range(2, n)})
    job_clip = ("Entries 0 and 1 clipped and cancelling, the rest at the most negative code",
                values, pointed_words(values, 0, spec))
    values = adversary_fields(n, m, b=quarter, loss_start=CODE_LARGEST - 30000, loss_step=-13)
    spec = {k: (CODE_LARGEST, 0.125 + 0.5 * (k % 2)) for k in range(n)}
    job_full = ("Every entry clipped, CHIRP_B 1/4, bins 0 mod 4 cancel, bins 2 mod 4 reach P",
                values, pointed_words(values, 0, spec))
    write_adversary("acc_full_scale_45", "Clipped entries on multiples of 45 degrees", 3207,
                    [job_clip, job_full])

    # Shortest lengths
    values = adversary_fields(2, m, b=8)
    job_two = ("N = 2, M = 2048, CHIRP_B 8, the two entries cancel at bin 920",
               values, pointed_words(values, 920, cancelling_pair(0, 1)))
    values = adversary_fields(2, 1, 3)
    job_least = ("N = 2, M = 1, Kaiser beta 13, codes 0 and -1 nearly cancel",
                 values, pointed_words(values, 0, {0: (0, 0.3), 1: (-1, 0.8)}))
    write_adversary("acc_tiny_lengths", "Two entries at the shortest lengths", 3208,
                    [job_two, job_least])

    # Strong entry at an end
    # One clipped entry at k = N - 1 or k = 0, and every other entry adding
    # up behind it at one bin, with random chirp words.
    rng = np.random.default_rng(3209)
    jobs = []
    for window, strong, m0 in ((0, n - 1, 0), (2, 0, m - 1)):
        a, b, g0, g1 = (int(rng.integers(0, 1 << 32)) for _ in range(4))
        values = adversary_fields(n, m, window, a=a, b=b, g=(g0, g1))
        spec = {strong: (CODE_LARGEST, 0.0)}
        spec.update(rest(-155000, 0.125, (strong,)))
        jobs.append((f"Window {window}, entry {strong} clipped, the rest at code -155,000 adding "
                     f"at bin {m0}", values, pointed_words(values, m0, spec)))
    write_adversary("acc_strong_end", "Strong entry at one end, the rest adding at one bin",
                    3209, jobs)


# =============================================================================
# Pass and job transitions
# =============================================================================
def transition_job(case, index, n, m, window, irq=False):
    """Random chirp words, with random coefficients for odd indices and two
    reflections for even ones, in the input and output areas of the index."""
    rng = case.rng
    a, b, g0, g1 = (int(rng.integers(0, 1 << 32)) for _ in range(4))
    values = fields(n, m, window, a=a, b=b, g=(g0, g1), in_addr=IN_BASE + index * 0x10000,
                    out_addr=OUT_BASE + index * OUT_STEP, irq=irq, threshold=-30 * 1024)
    if index % 2:
        gains = random_gains(rng, n, -40, 6)
    else:
        gains = reflections(n, a, b, [(rng.uniform(0.1, 1.0), rng.uniform(0, m)),
                                      (rng.uniform(0.001, 0.05), rng.uniform(0, m))])
    case.entries(values, [pack_entry(gain) for gain in gains])
    return values


def transform_cycles(n, m):
    """Butterfly cycles of one transform pass."""
    length = dm.Job.from_staging(fields(n, m), 0).length
    return (length // 2) * int(math.log2(length))


def case_queue_length_swing():
    # L alternates between its ends, and log2 L meets every parity pair
    jobs = [
        # N     M     window  L
        (1601,  2048, 1),   # 4096
        (2,     1,    3),   # 64
        (1025,  1000, 2),   # 2048
        (64,    65,   0),   # 128
        (2,     2048, 3),   # 4096
        (33,    32,   1),   # 64
        (2048,  1,    2),   # 2048
        (2048,  2048, 0),   # 4096
        (40,    25,   1),   # 64
        (100,   29,   3),   # 128
        (1000,  1049, 2),   # 2048
    ]
    limits = [4 * job_cycles(n, m) for n, m, _ in jobs]
    case = Case("queue_length_swing", "Queued jobs back to back, L and window changing every job",
                seed=3301, timeout=sum(limits) + 20000)
    staged = [transition_job(case, index, n, m, window) for index, (n, m, window) in enumerate(jobs)]

    # Each job is staged while the two before it are queued, and submitted
    # as soon as the older one ends
    case.stage(staged[0])
    case.submit()
    case.stage(staged[1])
    case.submit()
    case.rd(dm.REG_STATUS, 0x3, 0x3)
    for index in range(2, len(jobs)):
        case.stage(staged[index])
        case.waitend(index - 2, limits[index - 2])
        case.submit()
    case.waitend(len(jobs) - 2, limits[-2])
    case.waitend(len(jobs) - 1, limits[-1])
    case.rd(dm.REG_JOB_COUNT, len(jobs))
    case.save()


def case_abort_transform_queued():
    # The next job is staged before the abort and submitted right after it,
    # so that its submit meets the end of the aborted job, just before or
    # just after it. Delays run from the first cycle of the pass to stage
    # boundaries and into the last stage, and in pass 1 they fall in the
    # kernel transform after the load has ended.
    rounds = [
        # aborted job        pass  delay   next job
        ((1025, 1000, 1),    2,    0,      (2,    1,    3)),
        ((1025, 1000, 1),    3,    0,      (64,   65,   0)),
        ((600,  425,  2),    2,    1,      (2,    2048, 1)),
        ((600,  425,  2),    3,    2,      (33,   32,   3)),
        ((1025, 1000, 3),    2,    1023,   (40,   25,   0)),
        ((1025, 1000, 3),    3,    1024,   (100,  29,   2)),
        ((1025, 1000, 0),    2,    1027,   (2048, 1,    1)),
        ((1025, 1000, 0),    3,    5000,   (64,   1,    3)),
        ((600,  425,  1),    2,    5100,   (129,  1920, 0)),
        ((600,  425,  1),    3,    4600,   (2,    63,   2)),
        ((2,    63,   2),    2,    20,     (1601, 2048, 3)),
        ((40,   25,   3),    3,    100,    (1025, 1000, 0)),
        ((1601, 2048, 0),    3,    23000,  (2,    1,    1)),
        ((1601, 2048, 3),    2,    12288,  (1000, 1049, 2)),
        ((1025, 1000, 2),    1,    6000,   (2,    1,    0)),
        ((1601, 2048, 1),    1,    20000,  (64,   65,   3)),
        ((600,  425,  0),    1,    5000,   (2,    2048, 2)),
        ((2,    63,   3),    1,    150,    (1025, 1000, 1)),
    ]

    # Random rounds, each delay anywhere in its pass
    rng = np.random.default_rng(3302)
    sizes = [(2, 1), (40, 25), (100, 29), (600, 425), (1025, 1000), (1601, 2048), (2, 2048)]
    for _ in range(12):
        aborted = sizes[int(rng.integers(0, len(sizes)))] + (int(rng.integers(0, 4)),)
        after = sizes[int(rng.integers(0, len(sizes)))] + (int(rng.integers(0, 4)),)
        delay = int(rng.integers(0, transform_cycles(*aborted[:2])))
        rounds.append((aborted, int(rng.integers(1, 4)), delay, after))

    timeout = sum(job_cycles(*job[:2]) + 4 * job_cycles(*after[:2]) for job, _, _, after in rounds)
    case = Case("abort_transform_queued", "Aborts in the transform with the next job submitted "
                "behind them", seed=3302, timeout=timeout + 20000)
    case.wr(dm.REG_IRQ_ENABLE, 0x7)
    index = 0
    for aborted, number, delay, after in rounds:
        first = transition_job(case, index, *aborted)
        second = transition_job(case, index + 1, *after)
        case.comment(f"Abort {delay} cycles into pass {number} of L {dm.Job.from_staging(first, 0).length}, "
                     f"then L {dm.Job.from_staging(second, 0).length}")
        case.stage(first)
        case.submit()
        case.stage(second)
        case.add(f"waitpass {number} {2 * job_cycles(*aborted[:2])}")
        case.add(f"wait {delay}")
        case.wr(dm.REG_CTRL, 2)
        case.submit()
        case.add(f"expect end {index} 2")
        case.waitend(index, 2000)
        case.waitend(index + 1, 4 * job_cycles(*after[:2]))
        case.rd(dm.REG_IRQ_STATUS, 0x4)
        case.wr(dm.REG_IRQ_STATUS, 0x7)
        index += 2
    case.rd(dm.REG_JOB_COUNT, index)
    case.save()


def case_queue_submit_transform():
    # Each job is staged and submitted while the one before it is in pass 2
    # or 3, and a full-queue submit, staging writes, STATUS reads and an
    # IRQ_STATUS clear follow while memory applies backpressure.
    jobs = [
        # N     M     window  pass  share of the pass before the staging
        (1025,  1000, 1,      None, None),
        (64,    65,   2,      2,    0.0),
        (1601,  2048, 0,      2,    0.0),
        (2,     1,    3,      2,    0.5),
        (600,   425,  1,      3,    0.0),
        (100,   29,   0,      3,    0.3),
        (1025,  1000, 2,      3,    0.9),
        (40,    25,   3,      2,    0.97),
        (2,     2048, 1,      3,    0.5),
        (33,    32,   2,      2,    0.999),
        (1000,  1049, 0,      2,    0.2),
        (600,   425,  3,      3,    0.98),
    ]
    limits = [6 * job_cycles(n, m) + 20000 for n, m, _, _, _ in jobs]
    case = Case("queue_submit_transform", "Submits, staging writes and reads during the transform "
                "under backpressure", seed=3303, timeout=sum(limits) + 20000)
    case.add("axilat 4 60")
    for channel, percent in (("aw", 30), ("w", 40), ("b", 30), ("ar", 30), ("r", 40)):
        case.add(f"axibp {channel} {percent}")
    case.wr(dm.REG_IRQ_ENABLE, 0x7)
    staged = [transition_job(case, index, n, m, window, irq=index % 3 == 0)
              for index, (n, m, window, _, _) in enumerate(jobs)]
    case.stage(staged[0])
    case.submit()
    for index in range(1, len(jobs)):
        n, m = jobs[index - 1][:2]
        number, share = jobs[index][3:]
        large = transform_cycles(n, m) > 2000
        case.comment(f"Job {index} staged {share} of the way into pass {number} of job {index - 1}")
        case.add(f"waitpass {number} {limits[index - 1]}")
        case.add(f"wait {int(share * transform_cycles(n, m))}")
        case.stage(staged[index])
        case.submit()
        if large:
            case.rd(dm.REG_STATUS, 0x3, 0x3)
            case.submit(code=dm.ERR_FULL)
        else:
            case.add(f"rdlog 0x{dm.REG_STATUS:03X}")
        case.comment("Staging writes after the submit belong to no job")
        case.wr(dm.REG_OUT_COUNT, 7)
        case.wr(dm.REG_IN_COUNT, 3)
        case.wr(dm.REG_CHIRP_B, 0x12345678)
        case.wr(dm.REG_JOB_CTRL, 0x102)
        case.wr(dm.REG_IRQ_STATUS, 0x7)
        case.add(f"rdlog 0x{dm.REG_STATUS:03X}")
        case.waitend(index - 1, limits[index - 1])
    case.waitend(len(jobs) - 1, limits[-1])
    case.rd(dm.REG_JOB_COUNT, len(jobs))
    case.save()


def main():
    case_registers()
    case_submit_errors()
    case_reflections()
    case_accuracy_review()
    case_limits()
    case_edges()
    case_half_turn_chirp()
    case_input_level_edges()
    case_window_edge_levels()
    case_floor_misses()
    case_input_layout()
    case_queue()
    case_peak_below_band()
    case_aborts()
    case_errors()
    case_resets()
    case_reset_every_pass()
    case_interrupts()
    case_random()
    case_random_aborts()
    case_memory_ports()
    case_same_cycle()
    case_reset_traffic()
    case_reset_cut_access()
    case_threshold_deep()
    case_floor_rounding()
    case_accuracy_adversary()
    case_queue_length_swing()
    case_abort_transform_queued()
    case_queue_submit_transform()


if __name__ == "__main__":
    main()
