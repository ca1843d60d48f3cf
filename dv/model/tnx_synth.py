#!/usr/bin/env python3
# =============================================================================
# tnx_synth.py
# Point-level stand-in for the bench, writes synthetic logs
# =============================================================================

import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tnx_model as tm  # noqa: E402

WRITE_CYCLES     = 5
READ_CYCLES      = 5
POLL_INTERVAL    = 20
START_DELAY      = 12
BACK_END_CYCLES  = 40
CREDITS          = 8
ABORT_GUARD      = 16
NOISE_BLOCK      = 4096
DITHER_SEED      = 0x5EED


@dataclass
class Played:
    inst: int
    point: object
    t0: int
    samples: np.ndarray
    aborted: bool = False
    done: int = 0
    okay: bool = True
    written: bool = True
    seq: int = 0


@dataclass
class ContextRun:
    pending: list = field(default_factory=list)
    available: int = 0
    halted: bool = False
    seq: int = 0


class Synth:
    """Plays a case at point granularity with the spec's timing rules."""

    def __init__(self, case_path, out_dir, cut_rule=None, dac_error=None, fixed_plant=False, start_delay=0,
                 queued_first_delay=None):
        self.model = tm.CaseModel(case_path)
        if self.model.errors:
            raise RuntimeError("; ".join(self.model.errors))
        self.out_dir = out_dir
        self.cut_rule = cut_rule or (lambda response, last_dwell: response < last_dwell - ABORT_GUARD)
        self.dac_error = dac_error
        self.fixed_plant = fixed_plant
        self.start_delay = start_delay
        self.queued_first_delay = queued_first_delay
        self.time = 0
        self.reset_lines = []
        self.reads = []
        self.played = []
        self.forced = []
        self.stalls = []
        self.write_errors = []
        self.trace_windows = {"dac": [], "adc": []}
        self.trace_open = {}
        self.plants = [(0, tm.Plant())]
        self.irq_levels = []
        self.dither = self.make_dither()

    @staticmethod
    def make_dither():
        rng = np.random.default_rng(DITHER_SEED)
        return rng.random(1 << 21) - rng.random(1 << 21)

    # -------------------------------------------------------------------------
    # Engine
    # -------------------------------------------------------------------------
    def reset_engine(self):
        n = self.model.instances
        self.runs = [[ContextRun() for _ in range(tm.CONTEXTS)] for _ in range(n)]
        self.enable = [0] * n
        self.dac_free = [0] * n
        self.last_start = [-1000] * n
        self.last_done = [0] * n
        self.rr = [0] * n
        self.epoch_played = []
        self.irq_clears = [[] for _ in range(n)]
        self.irq_enable = [0] * n
        self.list_errors = []

    def eligible(self, inst, ctx, t):
        run = self.runs[inst][ctx]
        if not run.pending or run.halted or run.available > t:
            return False
        ring = run.pending[0].sweep.ring
        if not ring.tail_written:
            used = sum(1 for p in self.epoch_played
                       if p.inst == inst and p.point.sweep.ring is ring and p.written)
            if used >= ring.size - 1:
                return False
        return True

    def advance(self, until):
        for inst in range(self.model.instances):
            while self.enable[inst]:
                runs = self.runs[inst]
                waiting = [r.available for c, r in enumerate(runs) if r.pending and not r.halted]
                if not waiting:
                    break
                start = max(self.dac_free[inst], self.last_start[inst] + 64, min(waiting))
                flying = sorted(p.done for p in self.epoch_played if p.inst == inst and p.done > start)
                if len(flying) >= CREDITS:
                    start = max(start, flying[-CREDITS])
                if start > until:
                    break
                order = [(self.rr[inst] + i) % tm.CONTEXTS for i in range(tm.CONTEXTS)]
                chosen = next((c for c in order if self.eligible(inst, c, start)), None)
                if chosen is None:
                    later = [r.available for r in runs if r.pending and not r.halted and r.available > start]
                    if not later:
                        break
                    self.dac_free[inst] = max(self.dac_free[inst], min(later))
                    continue
                self.rr[inst] = (chosen + 1) % tm.CONTEXTS
                point = runs[chosen].pending.pop(0)
                self.play(inst, point, start)

                # Queued head held back from the start of the last point ahead
                pending = runs[chosen].pending
                if self.queued_first_delay is not None and pending and pending[0].index == 0 \
                        and pending[0].sweep is not point.sweep:
                    runs[chosen].available = max(runs[chosen].available, start + self.queued_first_delay)

    def play(self, inst, point, t0):
        total = point.settle + point.dwell + point.ramp
        samples = self.waveform(point, np.arange(total))
        played = Played(inst, point, t0, samples)
        self.dac_free[inst] = t0 + (total + 3) // 4 + 1 + self.start_delay
        self.last_start[inst] = t0
        capture_end = (4 * t0 + point.latency + point.settle + point.dwell - 1) // 4
        done = max(capture_end + BACK_END_CYCLES, self.last_done[inst] + 2)
        for begin, length in self.stalls:
            if begin <= done < begin + length:
                done = begin + length + 4
        played.done = done
        self.last_done[inst] = done
        ring = point.sweep.ring
        if any(tm.ranges_overlap(ring.base, ring.base + 64 * ring.size, a, b) for a, b in self.write_errors):
            played.okay = False
        self.epoch_played.append(played)
        self.played.append(played)

    def waveform(self, point, n, cut=None):
        gain = tm.ramp_profile(n, point.settle, point.dwell, point.ramp)
        if cut is not None:
            ramp = point.ramp
            falling = tm.ramp_profile(np.arange(ramp) + point.settle + point.dwell, point.settle, point.dwell, ramp)
            tail = np.zeros(len(n))
            tail[cut:cut + ramp] = falling[:max(0, min(ramp, len(n) - cut))]
            gain = np.where(n >= cut, np.minimum(gain, tail), gain)
        ideal = tm.DAC_AMPLITUDE * gain * np.cos(tm.phase_radians(point.phase, point.fcw, n))
        if self.dac_error is not None:
            ideal = ideal + self.dac_error(point, n)
        words = np.clip(np.round(ideal + self.dither[:len(n)]), -8192, 8191)
        words[gain == 0] = 0
        return words

    def abort(self, inst, ctx, t):
        run = self.runs[inst][ctx]
        run.pending = []
        for played in self.epoch_played:
            if played.inst != inst or played.point.ctx != ctx or played.aborted:
                continue
            point = played.point
            last_dwell = played.t0 + (point.settle + point.dwell - 1) // 4
            if played.t0 <= t and self.cut_rule(t, last_dwell):
                cut = 4 * (t + 2 - played.t0)
                played.aborted = True
                played.samples = self.waveform(point, np.arange(len(played.samples)), cut=cut)
                if played is self.epoch_played[-1] or played.t0 == self.last_start[inst]:
                    self.dac_free[inst] = played.t0 + (cut + point.ramp + 3) // 4 + 1

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def register(self, inst, addr, expected):
        ctx, offset = tm.decode_context_address(addr)
        t = self.time
        if ctx is not None:
            mine = [p for p in self.epoch_played if p.inst == inst and p.point.ctx == ctx and p.written]
            if offset == tm.CR_POINTS_DONE:
                return sum(1 for p in mine if p.done <= t and p.okay)
            if offset in (tm.CR_DEFERRALS,):
                return 0
            if offset == tm.CR_OVERFLOWS:
                return self.overflows(inst, ctx)
            if offset == tm.CR_WORST_MARGIN:
                return tm.MARGIN_MAX
            if offset == tm.CR_RING_HEAD:
                ring = self.model_ring(inst, ctx)
                return sum(1 for p in mine if p.done <= t and p.okay and p.point.sweep.ring is ring) % ring.size
            if offset == tm.CR_STATUS:
                run = self.runs[inst][ctx]
                busy = bool(run.pending and not run.halted) or any(p.done > t for p in mine)
                return int(busy)
        if addr & ~3 == tm.REG_IRQ_STATUS:
            return self.irq_status(inst, t)
        return expected

    def irq_status(self, inst, t):
        """Done and error bits of the contexts: an event at or after the last
        clear of its bit sets it."""
        events = []
        failed = {}
        for p in sorted(self.epoch_played, key=lambda p: p.done):
            if p.inst != inst or not p.written or p.done > t:
                continue
            ctx, ring = p.point.ctx, p.point.sweep.ring
            if not p.okay:
                events.append((p.done, 1 << (8 + ctx)))
                failed.setdefault(id(ring), p.done)
            elif p.point.last and p.point.sweep.descriptor.irq and id(ring) not in failed:
                events.append((p.done, 1 << ctx))
        for target, sweep, start in self.list_errors:
            played = [p for p in self.epoch_played if p.point.sweep is sweep]
            if target != inst or len(played) != len(sweep.points):
                continue
            when = max([start] + [p.t0 for p in played])
            if when <= t:
                events.append((when, 1 << (8 + sweep.ctx)))
        value = 0
        for when, bit in events:
            clears = [c for c, data in self.irq_clears[inst] if data & bit and c <= t]
            if not clears or when >= max(clears):
                value |= bit
        return value

    def overflows(self, inst, ctx):
        run = self.runs[inst][ctx]
        if not run.pending:
            return 0
        ring = run.pending[0].sweep.ring
        used = sum(1 for p in self.epoch_played if p.inst == inst and p.point.sweep.ring is ring)
        return 1 if used >= ring.size - 1 and not ring.tail_written else 0

    def model_ring(self, inst, ctx):
        rings = [s.ring for i, s in self.model.submits.values() if i == inst and s.ctx == ctx]
        return rings[-1] if rings else tm.RingConfig(ctx, 0, 4, -1)

    def read(self, inst, addr, expected):
        self.advance(self.time)
        self.time += READ_CYCLES
        self.advance(self.time)
        value = self.register(inst, addr, expected)
        self.reads.append((inst, self.time, addr, value))
        if addr & ~3 == tm.REG_IRQ_STATUS:
            self.irq_levels.append((self.time, inst, int(bool(value & self.irq_enable[inst]))))
        return value

    # -------------------------------------------------------------------------
    # Command replay
    # -------------------------------------------------------------------------
    def run(self):
        self.reset_engine()
        self.reset_lines.append(0)
        self.time = 20
        inst = 0
        for command in self.model.commands:
            op, args = command.op, command.args
            self.advance(self.time)
            if op == "inst":
                inst = tm.parse_number(args[0])
            elif op in ("reset", "resetwr", "resetrd"):
                cycles = tm.parse_number(args[0]) if args else 16
                self.flush_epoch(self.time)
                self.reset_lines.append(self.time)
                self.time += cycles
                self.reset_engine()
                if op == "resetwr":
                    self.write(inst, command, tm.parse_number(args[1]), tm.parse_number(args[2]))
                elif op == "resetrd":
                    self.read(inst, tm.parse_number(args[1]), tm.parse_number(args[2]))
            elif op == "wr":
                self.write(inst, command, tm.parse_number(args[0]), tm.parse_number(args[1]))
            elif op == "rd":
                self.read(inst, tm.parse_number(args[0]), tm.parse_number(args[1]))
            elif op == "rdlog":
                self.read(inst, tm.parse_number(args[0]), 0)
            elif op == "poll":
                addr, expected, mask, timeout = (tm.parse_number(a) for a in args[:4])
                limit = self.time + timeout
                while True:
                    value = self.read(inst, addr, expected)
                    if value & mask == expected & mask:
                        break
                    if self.time > limit:
                        raise RuntimeError(f"line {command.line}: poll timed out")
                    self.time += POLL_INTERVAL
            elif op == "wait":
                self.time += tm.parse_number(args[0])
            elif op == "waitrec":
                target_inst, ctx, count, timeout = (tm.parse_number(a) for a in args[:4])
                self.wait_records(command, target_inst, ctx, count, timeout)
            elif op == "waitirq":
                self.time += tm.parse_number(args[1]) // 4
            elif op in ("fir", "noise"):
                self.change_plant(command)
            elif op == "ovr":
                self.forced.append((tm.parse_number(args[0]), self.time, self.time + tm.parse_number(args[1])))
            elif op == "awstall":
                self.stalls.append((self.time, tm.parse_number(args[0])))
            elif op == "axierr":
                if args[0] == "off":
                    self.write_errors = []
                elif args[0] == "wr":
                    self.write_errors.append((tm.parse_number(args[1]), tm.parse_number(args[2])))
            elif op == "trace":
                kind = args[0]
                if args[1] == "on":
                    self.trace_open[kind] = self.time
                elif kind in self.trace_open:
                    self.trace_windows[kind].append((self.trace_open.pop(kind), self.time))
        self.advance(self.time + 10 ** 7)
        self.flush_epoch(None)
        end = max([self.time] + [p.done + 10 for p in self.played])
        for kind, begin in self.trace_open.items():
            self.trace_windows[kind].append((begin, end))

    def change_plant(self, command):
        plant = self.plants[-1][1].copy()
        if command.op == "fir":
            pair, stream, delay = (tm.parse_number(a) for a in command.args[:3])
            plant.set_path(pair, stream, delay, [float(t) for t in command.args[3:]])
        else:
            plant.noise = float(command.args[0])
        if self.plants[-1][0] == self.time:
            self.plants[-1] = (self.time, plant)
        else:
            self.plants.append((self.time, plant))

    def write(self, inst, command, addr, data):
        self.time += WRITE_CYCLES
        self.advance(self.time)
        if command.index in self.model.submits:
            target, sweep = self.model.submits[command.index]
            run = self.runs[target][sweep.ctx]
            run.pending.extend(sweep.points)
            run.available = self.time + START_DELAY
            if sweep.error in (tm.ERR_LIST_ENTRY, tm.ERR_LIST_READ):
                self.list_errors.append((target, sweep, self.time + START_DELAY))
        if command.index in self.model.abort_targets:
            target, ctx = self.model.abort_targets[command.index]
            self.abort(target, ctx, self.time)
        if addr == tm.REG_CTRL and len(command.args) < 3:
            self.enable[inst] = data & 1
        if addr & ~3 == tm.REG_IRQ_STATUS:
            self.irq_clears[inst].append((self.time, data))
        if addr & ~3 == tm.REG_IRQ_ENABLE:
            self.irq_enable[inst] = data

    def wait_records(self, command, inst, ctx, count, timeout):
        limit = self.time + timeout
        while True:
            done = sorted(p.done for p in self.epoch_played
                          if p.inst == inst and p.point.ctx == ctx and p.okay and p.written)
            if len(done) >= count:
                self.time = max(self.time, done[count - 1] + 1)
                return
            if self.time > limit:
                raise RuntimeError(f"line {command.line}: waitrec timed out")
            self.time += 500
            self.advance(self.time)

    def flush_epoch(self, reset_time):
        seqs = {}
        halted = set()
        for played in sorted(self.epoch_played, key=lambda p: p.done):
            key = (played.inst, played.point.ctx)
            if key in halted or (reset_time is not None and played.done >= reset_time):
                played.written = False
                continue
            played.seq = seqs.get(key, 0)
            seqs[key] = played.seq + 1
            if not played.okay:
                halted.add(key)
        self.epoch_played = []

    # -------------------------------------------------------------------------
    # Converters
    # -------------------------------------------------------------------------
    def dac_segment(self, inst, begin, end):
        out = np.zeros(end - begin)
        for played in self.played:
            if played.inst != inst:
                continue
            start = 4 * played.t0
            stop = start + len(played.samples)
            if stop <= begin or start >= end:
                continue
            lo, hi = max(begin, start), min(end, stop)
            out[lo - begin:hi - begin] += played.samples[lo - start:hi - start]
        return out

    def noise(self, stream, begin, end, sigma):
        if sigma == 0:
            return np.zeros(end - begin)
        first, last = begin // NOISE_BLOCK, (end - 1) // NOISE_BLOCK
        blocks = [np.random.default_rng([self.model.seed, stream, b]).normal(0, sigma, NOISE_BLOCK)
                  for b in range(first, last + 1)]
        data = np.concatenate(blocks)
        return data[begin - first * NOISE_BLOCK:end - first * NOISE_BLOCK]

    def plant_spans(self, begin, end):
        """Sample ranges within [begin, end) and the plant that holds in each."""
        if self.fixed_plant:
            return [(begin, end, self.plants[-1][1])]
        spans = []
        for i, (cycle, plant) in enumerate(self.plants):
            lo = max(begin, 4 * cycle)
            hi = min(end, 4 * self.plants[i + 1][0]) if i + 1 < len(self.plants) else end
            if lo < hi:
                spans.append((lo, hi, plant))
        return spans

    def adc(self, stream, begin, end):
        """ADC codes and per-sample clipping for sample times [begin, end)."""
        x = np.zeros(end - begin)

        # Plant in force per span
        for lo, hi, plant in self.plant_spans(begin, end):
            part = x[lo - begin:hi - begin]
            for (pair, s), path in plant.paths.items():
                if s != stream or pair >= self.model.instances:
                    continue
                reach = path.delay + len(path.taps) - 1
                dac = self.dac_segment(pair, lo - reach, hi - path.delay)
                for k, tap in enumerate(path.taps):
                    offset = reach - path.delay - k
                    part += 2048.0 * tap * dac[offset:offset + hi - lo] / 8192.0
            part += self.noise(stream, lo, hi, plant.noise)
        codes = np.round(x)
        clipped = (codes < -2048) | (codes > 2047)
        return np.clip(codes, -2048, 2047), clipped

    def ovr_bits(self, stream, first_cycle, last_cycle, clipped):
        cycles = last_cycle - first_cycle + 1
        bits = clipped.reshape(cycles, 4).any(axis=1)
        for s, begin, end in self.forced:
            if s == stream:
                lo, hi = max(begin, first_cycle), min(end, last_cycle + 1)
                if lo < hi:
                    bits[lo - first_cycle:hi - first_cycle] = True
        return bits

    # -------------------------------------------------------------------------
    # Records
    # -------------------------------------------------------------------------
    def record_value(self, played):
        point = played.point
        flags = tm.PF_LAST if point.last else 0
        if played.aborted:
            channels = [(0, 0, 0, tm.CHF_ABORTED | tm.CHF_NOLIMIT)] * tm.CHANNELS
            return tm.encode_record(played.seq, point, flags | tm.PF_ABORTED, channels)
        start = 4 * played.t0 + point.latency + point.settle
        first_cycle, last_cycle = start // 4, (start + point.dwell - 1) // 4
        n = np.arange(point.settle, point.settle + point.dwell)
        lo = tm.kaiser_window(point.dwell) * tm.LO_SCALE * np.exp(-1j * tm.phase_radians(point.phase, point.fcw, n))
        lo = np.round(lo.real) + 1j * np.round(lo.imag)
        accumulators, overrange = [], []
        for stream in tm.channel_streams(played.inst):
            codes, clipped = self.adc(stream, 4 * first_cycle, 4 * last_cycle + 4)
            window = codes[start - 4 * first_cycle:start - 4 * first_cycle + point.dwell]
            accumulators.append(complex(np.sum(window * lo)))
            overrange.append(bool(self.ovr_bits(stream, first_cycle, last_cycle, clipped).any()))
        predictor = tm.PointPredictor(self.model.plant, played.inst)
        bank = point.sweep.banks[0]
        limit = point.sweep.limit
        channels = []
        for ch in range(tm.CHANNELS):
            function, corrected, uncorrected, clamped = predictor.channel_function(point, ch, bank)
            num, den = function(accumulators)
            chflags = (tm.CHF_OVR if overrange[ch] else 0) | (tm.CHF_UNCORR if uncorrected else 0)
            chflags |= tm.CHF_CLAMPED if clamped else 0
            if num == 0 or den == 0:
                mag, phs = tm.MAG_MIN, 0
                chflags |= tm.CHF_ZERO
            else:
                mag, phs = tm.magnitude_code(num / den), tm.phase_code(num / den)
            if corrected and limit is not None:
                margin = tm.saturate(tm.limit_value(limit, point.fcw) - mag, 20)
            else:
                margin = 0
                chflags |= tm.CHF_NOLIMIT
            if uncorrected:
                flags |= tm.PF_UNCORR
            if clamped:
                flags |= tm.PF_CLAMPED
            channels.append((mag, phs, margin, chflags))
        return tm.encode_record(played.seq, point, flags, channels)

    def write_logs(self):
        os.makedirs(self.out_dir, exist_ok=True)
        events = [(t, 0, f"X {t} reset") for t in self.reset_lines]
        for played in self.played:
            if not played.written:
                continue
            point = played.point
            ring = point.sweep.ring
            index = sum(1 for p in self.played if p.written and p.okay and p.point.sweep.ring is ring
                        and p.done < played.done)
            addr = ring.base + 64 * (index % ring.size)
            beats = tm.record_beats(self.record_value(played))
            bresp = "okay" if played.okay else "slverr"
            events.append((played.done, 1, f"W {played.inst} {played.done} {addr:x} 4 {bresp} " + " ".join(beats)))
        events.sort(key=lambda e: (e[0], e[1]))
        with open(os.path.join(self.out_dir, "records.log"), "w") as handle:
            handle.write("\n".join(e[2] for e in events) + "\n")
        with open(os.path.join(self.out_dir, "regs.log"), "w") as handle:
            for inst, cycle, addr, value in self.reads:
                handle.write(f"R {inst} {cycle} {addr:04x} {value:08x} okay\n")
        self.write_traces()

        # Interrupt level as the model sees it at every IRQ_STATUS read
        with open(os.path.join(self.out_dir, "irq.log"), "w") as handle:
            for inst in range(self.model.instances):
                handle.write(f"0 {inst} 0\n")
            for cycle, inst, level in sorted(self.irq_levels):
                handle.write(f"{cycle} {inst} {level}\n")

    def write_traces(self):
        for name in ("dac.log", "adc.log"):
            path = os.path.join(self.out_dir, name)
            if os.path.exists(path):
                os.remove(path)
        if self.trace_windows["dac"]:
            with open(os.path.join(self.out_dir, "dac.log"), "w") as handle:
                for begin, end in self.trace_windows["dac"]:
                    for inst in range(self.model.instances):
                        samples = self.dac_segment(inst, 4 * begin, 4 * end).astype(int).reshape(-1, 4)
                        for i, row in enumerate(samples):
                            handle.write(f"{begin + i} {inst} {row[0]} {row[1]} {row[2]} {row[3]}\n")
        if self.trace_windows["adc"]:
            with open(os.path.join(self.out_dir, "adc.log"), "w") as handle:
                for begin, end in self.trace_windows["adc"]:
                    codes, bits = [], []
                    for stream in range(8):
                        c, clipped = self.adc(stream, 4 * begin, 4 * end)
                        codes.append(c.astype(int).reshape(-1, 4))
                        bits.append(self.ovr_bits(stream, begin, end - 1, clipped))
                    for i in range(end - begin):
                        values = " ".join(str(v) for s in range(8) for v in codes[s][i])
                        ovr = sum(int(bits[s][i]) << s for s in range(8))
                        handle.write(f"{begin + i} {values} {ovr:02x}\n")


def synthesize(case_path, out_dir, **options):
    synth = Synth(case_path, out_dir, **options)
    synth.run()
    synth.write_logs()
    return synth


if __name__ == "__main__":
    if len(sys.argv) != 3:
        print("usage: tnx_synth.py <case.cmd> <output folder>")
        sys.exit(2)
    synthesize(sys.argv[1], sys.argv[2])
