#!/usr/bin/env python3
# =============================================================================
# gen_cases.py
# Writes the signal-path top-level case files
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tnx_model as tm  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

RING_REGION = 0x1000_0000
RING_STRIDE = 0x0100_0000
LIST_REGION = 0x0800_0000
LIMIT_TABLE = 0x0700_0000
CAL_TABLE   = 0x0600_0000


def mhz(value):
    return tm.hz_to_fcw(value * 1e6)


def ctx_reg(ctx, offset):
    return tm.context_register(ctx, offset)


# =============================================================================
# Case writer
# =============================================================================
class Case:
    def __init__(self, name, title):
        self.name = name
        self.lines = [f"# {name}: {title}"]

    def add(self, text, comment=None):
        self.lines.append(f"{text:<44} # {comment}" if comment else text)

    def blank(self, label=None):
        self.lines.append("")
        if label:
            self.lines.append(f"# {label}")

    def wr(self, addr, data, response=None, comment=None):
        text = f"wr 0x{addr:04x} 0x{data:08x}"
        self.add(text + (f" {response}" if response else ""), comment)

    def setup(self, seed, timeout, ramp_log2=4, latency=64, noise=0.0, enable=True, ninst=None):
        if ninst:
            self.add(f"ninst {ninst}")
        self.add(f"seed {seed}")
        self.add(f"timeout {timeout}")
        self.add("reset")
        self.wr(tm.REG_RAMP, ramp_log2, comment=f"R = {1 << ramp_log2}")
        self.wr(tm.REG_LATENCY, latency, comment=f"LAT = {latency}")
        if noise:
            self.add(f"noise {noise}")
        self.enable_after_rings = enable

    def fir(self, pair, stream, delay, taps):
        self.add(f"fir {pair} {stream} {delay} " + " ".join(f"{t:.6g}" for t in taps))

    def ring(self, ctx, size_log2=12, base=None):
        base = RING_REGION + RING_STRIDE * ctx if base is None else base
        self.wr(ctx_reg(ctx, tm.CR_RING_BASE_LO), base & 0xFFFFFFFF)
        self.wr(ctx_reg(ctx, tm.CR_RING_BASE_HI), base >> 32)
        self.wr(ctx_reg(ctx, tm.CR_RING_SIZE), size_log2)

    def enable(self, on=True):
        self.wr(tm.REG_CTRL, 1 if on else 0, comment="enable" if on else "disable")

    def submit(self, ctx, kind=tm.KIND_RL, standard=0, mask=1, f_start=0, f_stop=0, points=1,
               dwell=1024, settle=256, weight=1, phase=0, list_address=None, irq=0,
               limit_line=None, response=None, comment=None):
        word0 = kind | (standard << 2) | (mask << 8) | (irq << 13) | (weight << 24)
        if list_address is not None:
            word0 |= 1 << 12
            f_start = list_address
        if limit_line is not None:
            word0 |= (1 << 14) | (limit_line << 16)
        words = [word0, phase | (points << 16), f_start & 0xFFFFFFFF, f_start >> 32,
                 f_stop & 0xFFFFFFFF, f_stop >> 32, dwell, settle]
        if comment:
            self.lines.append(f"# {comment}")
        for i, word in enumerate(words):
            self.wr(ctx_reg(ctx, 4 * i), word, response if i == 7 else None)

    def abort(self, ctx, bracket=True):
        if bracket:
            self.add(f"rdlog 0x{ctx_reg(ctx, tm.CR_STATUS):04x}")
        self.wr(ctx_reg(ctx, tm.CR_CTRL), 1, comment=f"abort ctx {ctx}")
        if bracket:
            self.add(f"rdlog 0x{ctx_reg(ctx, tm.CR_STATUS):04x}")

    def counters(self, ctx):
        for offset in (tm.CR_POINTS_DONE, tm.CR_DEFERRALS, tm.CR_OVERFLOWS, tm.CR_RING_HEAD):
            self.add(f"rdlog 0x{ctx_reg(ctx, offset):04x}")

    def idle(self, ctx, timeout):
        self.add(f"poll 0x{ctx_reg(ctx, tm.CR_STATUS):04x} 0x0 0xf {timeout}", f"ctx {ctx} idle")

    def write(self):
        self.add("end")
        path = os.path.join(CASE_DIR, f"{self.name}.cmd")
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        return path


def standard_plant(case, delay, reflection=0.3):
    case.fir(0, 0, delay, [0.85, 0.06, -0.02])
    case.fir(0, 1, delay, [reflection, -0.11, 0.05, 0.02])
    case.fir(0, 3, delay, [0.03, 0.012, -0.004])
    case.fir(0, 5, delay, [0.008, -0.005])
    case.fir(0, 7, delay, [0.0015, 0.001])


# =============================================================================
# Cases
# =============================================================================
def rl_sweep():
    case = Case("sig_rl_sweep", "raw return-loss sweeps against the plant truth")
    case.setup(seed=11, timeout=400000, noise=1.0)
    standard_plant(case, 64)
    for ctx in (0, 1, 2):
        case.ring(ctx)
    case.enable()
    case.blank("ascending, descending and single-point sweeps")
    case.submit(0, f_start=mhz(1), f_stop=mhz(800), points=33, dwell=4096, settle=256, phase=0x1234)
    case.submit(1, f_start=mhz(800), f_stop=mhz(1), points=33, dwell=2048, settle=512, phase=0x8000, weight=2)
    case.submit(2, f_start=mhz(123.456), f_stop=0, points=1, dwell=8192, settle=300, phase=0xFFFF)
    case.blank("completion")
    case.add("waitrec 0 0 33 300000")
    case.add("waitrec 0 1 33 300000")
    case.add("waitrec 0 2 1 300000")
    for ctx in (0, 1, 2):
        case.counters(ctx)
    return case.write()


def next_sweep():
    case = Case("sig_next_sweep", "raw NEXT sweeps against the plant truth")
    case.setup(seed=12, timeout=400000, latency=72, noise=0.7)
    case.fir(0, 0, 72, [0.9, -0.03])
    case.fir(0, 1, 72, [0.2, 0.05])
    case.fir(0, 3, 72, [0.05, -0.02, 0.01])
    case.fir(0, 5, 72, [0.01, 0.008, -0.006, 0.002])
    case.fir(0, 7, 72, [0.003, -0.002])
    for ctx in (0, 3):
        case.ring(ctx)
    case.enable()
    case.blank("ascending and descending sweeps over pairs 1 to 3")
    case.submit(0, kind=tm.KIND_NEXT, mask=0b1110, f_start=mhz(1), f_stop=mhz(800), points=41,
                dwell=4096, settle=256, phase=0x0400)
    case.submit(3, kind=tm.KIND_NEXT, mask=0b0110, f_start=mhz(700), f_stop=mhz(2), points=25,
                dwell=1024, settle=128, phase=0x2000, weight=3)
    case.blank("completion")
    case.add("waitrec 0 0 41 300000")
    case.add("waitrec 0 3 25 300000")
    for ctx in (0, 3):
        case.counters(ctx)
    return case.write()


def overrange():
    case = Case("sig_ovr_settle_dwell", "ADC overrange during settle, dwell and after the capture")
    case.setup(seed=13, timeout=200000, noise=0.5)
    case.fir(0, 0, 64, [0.8])
    case.fir(0, 1, 64, [0.25, 0.05])
    case.fir(0, 3, 64, [0.05])
    case.fir(0, 7, 64, [1.2])
    case.ring(0)
    case.add("trace dac on")
    case.add("trace adc on")
    case.enable()
    case.blank("settle spans about 2048 cycles, dwell 2048 cycles, LAT 16 cycles")
    case.submit(0, f_start=mhz(100), points=1, dwell=8192, settle=8192, comment="overrange in settle")
    case.add("wait 700")
    case.add("ovr 1 50")
    case.add("ovr 3 1")
    case.add("waitrec 0 0 1 20000")
    case.submit(0, f_start=mhz(250), points=1, dwell=8192, settle=8192, comment="overrange in dwell")
    case.add("wait 3000")
    case.add("ovr 1 20")
    case.add("ovr 5 1")
    case.add("waitrec 0 0 2 20000")
    case.submit(0, f_start=mhz(400), points=1, dwell=8192, settle=8192, comment="overrange after the capture")
    case.add("wait 4600")
    case.add("ovr 1 40")
    case.add("waitrec 0 0 3 20000")
    case.add("trace adc off")
    case.add("trace dac off")
    case.counters(0)
    return case.write()


def abort_dwell():
    case = Case("sig_abort_dwell", "abort mid-dwell with the next point and a descriptor queued")
    case.setup(seed=14, timeout=300000, noise=1.0)
    standard_plant(case, 64)
    case.ring(0)
    case.ring(1)
    case.add("trace dac on")
    case.enable()
    case.blank("context 0 alone, abort in the dwell of point 1")
    case.submit(0, f_start=mhz(10), f_stop=mhz(600), points=6, dwell=16384, settle=1024, phase=0x0100)
    case.submit(0, f_start=mhz(20), f_stop=mhz(40), points=3, dwell=1024, settle=256)
    case.add("waitrec 0 0 1 40000")
    case.add("wait 2000", "point 1 is in its dwell")
    case.abort(0)
    case.submit(0, f_start=mhz(55), f_stop=mhz(75), points=3, dwell=2048, settle=256,
                comment="queued normally after the abort")
    case.add("waitrec 0 0 5 60000")
    case.blank("context 1 keeps running through a second abort of context 0")
    case.submit(1, f_start=mhz(5), f_stop=mhz(795), points=12, dwell=4096, settle=512, phase=0x7000)
    case.submit(0, f_start=mhz(300), f_stop=mhz(200), points=8, dwell=8192, settle=256)
    case.add("wait 6000")
    case.abort(0)
    case.add("waitrec 0 1 12 200000")
    case.idle(0, 50000)
    case.add("trace dac off")
    case.counters(0)
    case.counters(1)
    return case.write()


def dr4_aborts():
    case = Case("sig_dr4_aborts", "aborts of the shortest points at LAT 600, every phase")
    case.setup(seed=15, timeout=400000, latency=600, noise=1.0)
    case.fir(0, 0, 600, [0.8, 0.05])
    case.fir(0, 1, 600, [0.3, -0.1, 0.04])
    case.fir(0, 3, 600, [0.02])
    case.ring(0)
    case.ring(1)
    case.add("trace dac on")
    case.enable()
    case.blank("background context 1, 84-cycle points")
    case.submit(1, f_start=mhz(3), f_stop=mhz(790), points=300, dwell=256, settle=64, phase=0x1111)
    for j in range(13):
        case.blank(f"abort {j}: offset {13 * j} cycles")
        case.submit(0, f_start=mhz(50 + 40 * j), f_stop=mhz(60 + 40 * j), points=30, dwell=256,
                    settle=64, phase=0x0800 * j)
        case.add(f"wait {300 + 13 * j}")
        case.abort(0)
        case.add("wait 250")
    case.blank("completion")
    case.add("waitrec 0 1 300 200000")
    case.idle(0, 20000)
    case.add("trace dac off")
    case.counters(0)
    case.counters(1)
    return case.write()


def dr1_aborts():
    case = Case("sig_dr1_aborts", "eight aborts within 256 cycles and a write stall at LAT 1023")
    rng = random.Random(16)
    case.setup(seed=16, timeout=600000, latency=1023, noise=1.0)
    case.fir(0, 0, 1023, [0.8, 0.05])
    case.fir(0, 1, 1023, [0.3, -0.1])
    case.fir(0, 5, 1023, [0.02, 0.01])
    for ctx in range(8):
        case.ring(ctx)
    case.add("trace dac on")
    case.enable()
    case.blank("eight backlogged contexts with the shortest points")
    for ctx in range(8):
        f0 = rng.randrange(5, 700)
        case.submit(ctx, f_start=mhz(f0), f_stop=mhz(f0 + 90), points=200, dwell=256, settle=64,
                    weight=rng.randrange(1, 16), phase=rng.randrange(65536))
    case.add("wait 3000")
    case.add("awstall 5000", "AWREADY low while the rings have room")
    case.add("wait 7000")
    case.blank("eight aborts back to back")
    case.add(f"rdlog 0x{ctx_reg(0, tm.CR_STATUS):04x}")
    for ctx in range(8):
        case.wr(ctx_reg(ctx, tm.CR_CTRL), 1, comment=f"abort ctx {ctx}")
    case.add(f"rdlog 0x{ctx_reg(7, tm.CR_STATUS):04x}")
    case.blank("every context runs again")
    for ctx in range(8):
        case.submit(ctx, f_start=mhz(100 + 50 * ctx), f_stop=mhz(120 + 50 * ctx), points=20, dwell=256,
                    settle=64, weight=1 + ctx)
    for ctx in range(8):
        case.idle(ctx, 100000)
    case.add("trace dac off")
    for ctx in range(8):
        case.counters(ctx)
    return case.write()


def odd_lengths():
    case = Case("sig_odd_lengths", "dwell, settle and latency that are not multiples of four")
    case.setup(seed=17, timeout=200000, latency=66, noise=1.0)
    case.fir(0, 0, 66, [0.8, 0.04])
    case.fir(0, 1, 66, [0.3, -0.05, 0.02])
    case.fir(0, 3, 66, [0.02, 0.01])
    case.fir(0, 5, 66, [0.005])
    case.fir(0, 7, 66, [0.001])
    for ctx in (0, 1, 2):
        case.ring(ctx)
    case.add("trace dac on")
    case.add("trace adc on")
    case.enable()
    case.submit(0, f_start=mhz(17), f_stop=mhz(777), points=3, dwell=4097, settle=67, phase=0x0101,
                comment="D = 4097, S = 67")
    case.submit(1, f_start=mhz(333), f_stop=mhz(111), points=3, dwell=1001, settle=130, phase=0x0203,
                comment="D = 1001, S = 130")
    case.submit(2, f_start=mhz(450), f_stop=mhz(451), points=2, dwell=4099, settle=1025, phase=0x0305,
                comment="D = 4099, S = 1025")
    case.add("waitrec 0 0 3 50000")
    case.add("waitrec 0 1 3 50000")
    case.add("waitrec 0 2 2 50000")
    case.add("trace adc off")
    case.add("trace dac off")
    for ctx in (0, 1, 2):
        case.counters(ctx)
    return case.write()


def demod_accuracy(name, incident_dbfs, levels):
    case = Case(name, f"top-level accuracy against NumPy, incident at {incident_dbfs} dBFS")
    case.setup(seed=18, timeout=300000, noise=1.0)
    full_scale_tap = 2047.0 * 8192.0 / (2048.0 * tm.DAC_AMPLITUDE)
    case.fir(0, 0, 64, [full_scale_tap * 10 ** (incident_dbfs / 20)])
    for stream, dbfs in zip((1, 3, 5, 7), levels):
        case.fir(0, stream, 64, [full_scale_tap * 10 ** (dbfs / 20)])
    case.ring(0)
    case.add("trace dac on")
    case.add("trace adc on")
    case.enable()
    case.submit(0, f_start=mhz(2), f_stop=mhz(797), points=16, dwell=4096, settle=256, phase=0x3C00)
    case.add("waitrec 0 0 16 100000")
    case.add("trace adc off")
    case.add("trace dac off")
    case.counters(0)
    return case.write()


IDENTITY_SWEEP = dict(f_start=mhz(10), f_stop=mhz(700), points=20, dwell=1024, settle=256,
                      weight=3, phase=0x4000)


def identity_plant(case):
    case.fir(0, 0, 64, [0.8, 0.1, -0.05])
    case.fir(0, 1, 64, [0.3, -0.1, 0.05])
    case.fir(0, 3, 64, [0.02, 0.01])
    case.fir(0, 5, 64, [0.006])
    case.fir(0, 7, 64, [0.002, -0.001])


def identity_alone():
    case = Case("sig_ident_alone", "context 3 alone, reference run for sig_ident_mix")
    case.setup(seed=19, timeout=200000)
    identity_plant(case)
    case.ring(3)
    case.enable()
    case.submit(3, **IDENTITY_SWEEP)
    case.add("waitrec 0 3 20 100000")
    case.counters(3)
    return case.write()


def identity_mix():
    case = Case("sig_ident_mix", "context 3 interleaved with seven others, records as when alone")
    rng = random.Random(20)
    case.add("#@ identical sig_ident_alone 0 3")
    case.setup(seed=20, timeout=600000)
    identity_plant(case)
    for ctx in range(8):
        case.ring(ctx, size_log2=4 if ctx == 5 else 12)
    case.add("axibp w 20")
    case.add("axibp b 20")
    case.add("axilat 2 24")
    case.enable()
    case.blank("seven other contexts under random weights")
    list_base = LIST_REGION
    for ctx in (0, 1, 2, 4, 5, 6, 7):
        weight = rng.randrange(1, 16)
        if ctx == 2:
            entries = [mhz(rng.uniform(1, 799)) for _ in range(12)]
            for i, fcw in enumerate(entries):
                case.add(f"mem64 0x{list_base + 8 * i:x} {(0xABCD << 48) | fcw:016x}")
            case.submit(ctx, kind=tm.KIND_NEXT, mask=0b1110, list_address=list_base, points=12,
                        dwell=512, settle=128, weight=weight)
        elif ctx == 5:
            case.submit(ctx, f_start=mhz(200), f_stop=mhz(100), points=40, dwell=256, settle=64,
                        weight=weight, comment="ring of 16 fills")
        else:
            kind = rng.choice((tm.KIND_RL, tm.KIND_NEXT))
            f0, f1 = rng.randrange(1, 800), rng.randrange(1, 800)
            case.submit(ctx, kind=kind, mask=1 if kind == tm.KIND_RL else 0b0110,
                        f_start=mhz(f0), f_stop=mhz(f1), points=rng.randrange(10, 40),
                        dwell=rng.choice((256, 512, 2048)), settle=rng.choice((64, 256, 700)),
                        weight=weight, phase=rng.randrange(65536))
    case.blank("the context under test")
    case.submit(3, **IDENTITY_SWEEP)
    case.add("wait 4000")
    case.abort(1)
    case.add("wait 3000")
    case.abort(6)
    case.add("waitrec 0 3 20 400000")
    for ctx in (0, 1, 2, 4, 6, 7):
        case.idle(ctx, 300000)
    for ctx in range(8):
        case.counters(ctx)
    return case.write()


def random_mix(name, seed, calibrate):
    case = Case(name, "random descriptors, backpressure and aborts checked by invariants")
    rng = random.Random(seed)
    case.setup(seed=seed, timeout=1500000, latency=64, noise=0.5)
    standard_plant(case, 64, reflection=0.25)
    for ctx in range(8):
        case.ring(ctx, size_log2=rng.choice((10, 12)))
    for chan in ("aw", "w", "b", "ar", "r"):
        case.add(f"axibp {chan} {rng.randrange(5, 40)}")
    case.add("axilat 1 40")

    case.blank("limit line 2")
    for beat in range(32):
        words = [rng.randrange(-20 * 1024, 5 * 1024) & 0xFFFFF for _ in range(4)]
        value = sum(w << (32 * i) for i, w in enumerate(words))
        case.add(f"mem 0x{LIMIT_TABLE + 16 * beat:x} {value:032x}")
    case.wr(tm.REG_LIM_ADDR_LO, LIMIT_TABLE)
    case.wr(tm.REG_LIM_CTRL, 0x102, comment="load line 2")
    case.add(f"poll 0x{tm.REG_LIM_STATUS:04x} 0x4 0x4 20000", "line 2 valid")
    if calibrate:
        calibration_table(case, rng)

    case.enable()
    aborts = 0
    list_cursor = LIST_REGION
    for round_number in range(3):
        case.blank(f"round {round_number}")
        for ctx in range(8):
            for _ in range(rng.randrange(0, 3)):
                kind = rng.choice((tm.KIND_RL, tm.KIND_NEXT))
                mask = 1 if kind == tm.KIND_RL else rng.choice((0b0010, 0b0110, 0b1110, 0b1000))
                standard = rng.choice((0, 0, 0, 1, 2, 3, 4))
                dwell = rng.choice((256, 300, 1024, 2049))
                settle = rng.choice((64, 101, 256, 513))
                limit = 2 if rng.random() < 0.3 else None
                common = dict(kind=kind, mask=mask, standard=standard, dwell=dwell, settle=settle,
                              weight=rng.randrange(1, 16), phase=rng.randrange(65536),
                              limit_line=limit, irq=rng.randrange(2))
                if rng.random() < 0.25:
                    count = rng.randrange(1, 9)
                    bad = rng.random() < 0.2
                    for i in range(count):
                        fcw = mhz(rng.uniform(0.5, 799.5))
                        if bad and i == count - 1:
                            fcw = tm.FCW_MAX + 1
                        case.add(f"mem64 0x{list_cursor + 8 * i:x} {(rng.randrange(65536) << 48) | fcw:016x}")
                    case.submit(ctx, list_address=list_cursor, points=count, **common)
                    list_cursor += 16 * ((count + 1) // 2) + 64
                    if bad:
                        break
                else:
                    points = rng.choice((1, 2, 5, 17))
                    case.submit(ctx, f_start=mhz(rng.uniform(0.1, 800)), f_stop=mhz(rng.uniform(0.1, 800)),
                                points=points, **common)
        if rng.random() < 0.7:
            case.submit(rng.randrange(8), dwell=255, settle=64, points=1, response="slverr",
                        comment="rejected: dwell below 256")
        case.add(f"wait {rng.randrange(500, 8000)}")
        for ctx in rng.sample(range(8), 2):
            case.abort(ctx, bracket=False)
            aborts += 1
            case.add(f"wait {rng.randrange(10, 900)}")
        for ctx in range(8):
            case.idle(ctx, 600000)
        case.add(f"rdlog 0x{tm.REG_IRQ_STATUS:04x}", "done and error bits of the round")
        case.wr(tm.REG_IRQ_STATUS, 0xFFFF)
    for ctx in range(8):
        case.counters(ctx)
    return case.write()


def calibration_entries(case, rng, address, points, exponent=-14):
    def term(value):
        re, im = int(round(value.real * 2 ** 14)), int(round(value.imag * 2 ** 14))
        return (re & 0xFFFF) | ((im & 0xFFFF) << 16) | ((exponent & 0x3F) << 32)

    for k in range(points):
        values = [complex(rng.uniform(-0.02, 0.02), rng.uniform(-0.02, 0.02)),
                  complex(rng.uniform(-0.05, 0.05), rng.uniform(-0.05, 0.05)),
                  complex(rng.uniform(0.9, 1.1), rng.uniform(-0.1, 0.1))]
        values += [complex(rng.uniform(0.8, 1.2), rng.uniform(-0.2, 0.2)) for _ in range(4)]
        block = sum(term(v) << (64 * t) for t, v in enumerate(values))
        for beat in range(4):
            case.add(f"mem 0x{address + 64 * k + 16 * beat:x} {(block >> (128 * beat)) & ((1 << 128) - 1):032x}")


def calibration_table(case, rng):
    case.blank("calibration bank from 1 to 800 MHz, 64 grid points")
    points = 64
    f0, step = mhz(1), (mhz(800) - mhz(1)) // (points - 1)
    calibration_entries(case, rng, CAL_TABLE, points)
    case.wr(tm.REG_CAL_ADDR_LO, CAL_TABLE)
    case.wr(tm.REG_CAL_F0_LO, f0 & 0xFFFFFFFF)
    case.wr(tm.REG_CAL_F0_HI, f0 >> 32)
    case.wr(tm.REG_CAL_STEP_LO, step & 0xFFFFFFFF)
    case.wr(tm.REG_CAL_STEP_HI, step >> 32)
    case.wr(tm.REG_CAL_POINTS, points)
    case.wr(tm.REG_CAL_CTRL, 1, comment="load the inactive bank")
    case.add(f"poll 0x{tm.REG_CAL_STATUS:04x} 0x4 0x4 20000", "bank 1 valid")
    case.wr(tm.REG_CAL_CTRL, 2, comment="make it active")


GENERATORS = [rl_sweep, next_sweep, overrange, abort_dwell, dr4_aborts, dr1_aborts, odd_lengths,
              lambda: demod_accuracy("sig_demod_70dbfs", -1, (-70, -60, -40, -20)),
              lambda: demod_accuracy("sig_demod_70dbfs_incident", -70, (-70, -66, -60, -50)),
              identity_alone, identity_mix,
              lambda: random_mix("sig_random_mix1", 101, False),
              lambda: random_mix("sig_random_mix2", 202, True)]


def main():
    os.makedirs(CASE_DIR, exist_ok=True)
    for generator in GENERATORS:
        print(os.path.relpath(generator()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
