#!/usr/bin/env python3
# ============================================================================
# demod_test.py
# Demodulator bench scenarios, stimulus and result checks
# ============================================================================

import argparse
import pathlib
import re
import subprocess
import sys

import numpy as np

import demod_ref as ref

# ----------------------------------------------------------------------------
# Limits and conventions
# ----------------------------------------------------------------------------
MAG_LIMIT_DB = 0.02
PHASE_LIMIT_DEG = 0.1
STREAMS = 8
LANES = 4
CHANNELS = 5
RAMP = 16
MIN_START_GAP = 64
FS = 1.8e9
SIM_TIMEOUT_S = 1200


def fcw_of(hz):
    return int(round(hz / FS * (1 << 48))) & ref.PHASE_MASK


def channel_stream(instance, channel):
    return 2 * instance if channel == 0 else 2 * (channel - 1) + 1


# ----------------------------------------------------------------------------
# Point bundle
# ----------------------------------------------------------------------------
def bundle_fields(defs_path):
    fields = {}
    pattern = re.compile(r"`define\s+TNX_PT_(\w+)\s+(\d+)(?::(\d+))?\s*$")
    for line in pathlib.Path(defs_path).read_text().splitlines():
        match = pattern.match(line.strip())
        if match and match.group(1) != "W":
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (high, low)
    return fields


def pack(fields, values):
    word = 0
    for name, value in values.items():
        high, low = fields[name]
        assert 0 <= value < (1 << (high - low + 1)), name
        word |= value << low
    return word


# ----------------------------------------------------------------------------
# Scenario
# ----------------------------------------------------------------------------
class Scenario:
    def __init__(self, name, seed, instance=0, lat=0, noise=0.5):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.instance = instance
        self.lat = lat
        self.initial_lat = lat
        self.noise = noise
        self.points = []
        self.lat_changes = []
        self.overrange = []
        self.constant = None
        self.exact = False
        self.next_slot = 0
        self.free_cycle = 0
        self.ready = 100
        self.resets = []

    def set_lat(self, lat, gap=600):
        """Changes LAT once every earlier point has left the demodulator."""
        cycle = self.free_cycle + gap
        self.lat_changes.append((cycle, lat))
        self.lat = lat
        self.free_cycle = cycle + 4

    def reset(self, gap, length):
        """Resets the demodulator gap cycles after the latest start."""
        cycle = self.points[-1]["t0"] + gap
        self.resets.append((cycle, length))
        self.free_cycle = cycle + length
        self.next_slot = 0

    def add_point(self, settle, dwell, fcw, phase, tones=None, cut=None, gap=0):
        """Adds a point at the earliest start the synthesizer allows.

        tones: per channel (amplitude in LSB, phase in radians).
        cut: cycles after the start at which the point is cut, or None.
        """
        t0 = self.free_cycle + gap
        if tones is None:
            tones = [(0.0, 0.0)] * CHANNELS
        point = {
            "t0": t0, "settle": settle, "dwell": dwell, "fcw": fcw, "phase": phase,
            "lat": self.lat, "slot": self.next_slot, "tones": tones,
            "increment": (1 << 32) // dwell,
            "cut": None if cut is None else t0 + cut,
        }
        self.next_slot = (self.next_slot + 1) % 8
        last_ramp = (settle + dwell + RAMP - 1) // 4
        if cut is None:
            end = t0 + last_ramp + 1
        else:
            assert 1 <= cut <= (settle + dwell - 1) // 4 - 4
            end = t0 + cut + RAMP // 4 + 2
        self.free_cycle = max(end, t0 + MIN_START_GAP)
        self.points.append(point)
        return point

    def capture(self, point):
        first = 4 * point["t0"] + point["lat"] + point["settle"]
        return first, first + point["dwell"] - 1

    def length(self):
        last = max(4 * p["t0"] + p["lat"] + p["settle"] + p["dwell"] + RAMP for p in self.points)
        return last // 4 + 64

    def build_samples(self):
        cycles = self.length()
        total = cycles * LANES
        if self.constant is not None:
            return self.constant(cycles)
        samples = self.rng.normal(0.0, self.noise, size=(STREAMS, total))
        # Unused streams carry a strong tone, so a wrong selection shows
        time = np.arange(total)
        for stream in range(STREAMS):
            if stream not in [channel_stream(self.instance, c) for c in range(CHANNELS)]:
                samples[stream] += 1400.0 * np.cos(2 * np.pi * (0.0123 * (stream + 1)) * time)
        for point in self.points:
            start = 4 * point["t0"] + point["lat"]
            span = point["settle"] + point["dwell"] + RAMP
            n = np.arange(span)
            turns = ref.lo_turns(point["phase"], point["fcw"], n)
            for channel, (amplitude, angle) in enumerate(point["tones"]):
                if amplitude == 0.0:
                    continue
                stream = channel_stream(self.instance, channel)
                samples[stream, start:start + span] += amplitude * np.cos(2 * np.pi * turns + angle)
        return np.clip(np.floor(samples + 0.5), -2048, 2047).astype(np.int64)


# ----------------------------------------------------------------------------
# Files for the bench
# ----------------------------------------------------------------------------
def write_stimulus(path, samples, overrange):
    cycles = samples.shape[1] // LANES
    words = samples.reshape(STREAMS, cycles, LANES).transpose(1, 0, 2).reshape(cycles, STREAMS * LANES)
    words = words & 0xFFF
    ovr = np.zeros(cycles, dtype=np.int64)
    for stream, cycle in overrange:
        ovr[cycle] |= 1 << stream
    lines = []
    previous = None
    count = 0
    for cycle in range(cycles):
        key = (words[cycle].tobytes(), int(ovr[cycle]))
        if key == previous:
            count += 1
            continue
        if previous is not None:
            lines.append(f"{count} {text} {previous[1]:02x}")
        previous = key
        count = 1
        text = "".join(f"{int(v):03x}" for v in words[cycle][::-1])
    lines.append(f"{count} {text} {previous[1]:02x}")
    pathlib.Path(path).write_text("\n".join(lines) + "\n")


def write_events(path, scenario, fields):
    events = []
    for cycle, length in scenario.resets:
        events.append((cycle, 0, f"{cycle} X {length:x}"))
    for cycle, lat in scenario.lat_changes:
        events.append((cycle, 0, f"{cycle} L {lat:x}"))
    for index, point in enumerate(scenario.points):
        values = {
            "CTX": index % 8, "SLOT": point["slot"], "FCW": point["fcw"], "PHASE": point["phase"],
            "DWELL": point["dwell"], "SETTLE": point["settle"], "INC": point["increment"],
            "GUARD": int(scenario.rng.integers(0, 1 << 32)), "KIND": index % 2, "STD": index % 5,
            "MASK": int(scenario.rng.integers(0, 16)), "LIM_EN": index % 2, "LINE": index % 16,
            "INDEX": index, "DEFERRED": (index >> 1) % 2, "LAST": (index >> 2) % 2,
            "IRQ": (index >> 3) % 2, "BANK": index % 2, "BANK_VALID": 1,
        }
        point["bundle"] = pack(fields, values)
        events.append((point["t0"], 1, f"{point['t0']} S {point['bundle']:x}"))
        if point["cut"] is not None:
            events.append((point["cut"], 2, f"{point['cut']} C {point['slot']:x}"))
    events.sort()
    pathlib.Path(path).write_text("".join(line + "\n" for _, _, line in events))


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
RESULT_BOUND = 40


def expected_after_resets(scenario, results):
    """Points whose results must or may appear around resets, in order.

    A point started before a reset may lose its result to the reset, but
    only as a suffix of the points before it, and a point whose capture
    ended RESULT_BOUND cycles before the reset must have its result. Every
    point started after the last reset must appear.
    """
    bundles = [int(fields[4], 16) for fields in results]
    expected = []
    position = 0
    lost = 0
    boundaries = [cycle for cycle, _ in scenario.resets] + [None]
    start = 0
    for boundary in boundaries:
        group = [p for p in scenario.points[start:] if boundary is None or p["t0"] < boundary]
        start += len(group)
        for point in group:
            matches = position < len(bundles) and bundles[position] == point.get("bundle")
            required = boundary is None or scenario.capture(point)[1] // 4 + RESULT_BOUND < boundary
            if matches:
                expected.append(point)
                position += 1
            elif required:
                return scenario.points, None
            else:
                lost += 1
                # Everything after a lost result in this group is lost too
                for later in group[group.index(point) + 1:]:
                    if position < len(bundles) and bundles[position] == later.get("bundle"):
                        return scenario.points, None
                break
    return expected, lost

def expected_overrange(scenario, point):
    first, last = scenario.capture(point)
    flags = 0
    for channel in range(CHANNELS):
        stream = channel_stream(scenario.instance, channel)
        for ovr_stream, cycle in scenario.overrange:
            if ovr_stream == stream and first // 4 <= cycle <= last // 4:
                flags |= 1 << channel
    return flags


def check(scenario, samples, results_text, report):
    lines = results_text.splitlines()
    failures = []
    results = [line.split() for line in lines if line.startswith("R ")]
    if not any(line.startswith("DONE") for line in lines):
        failures.append("bench did not finish: " + (lines[-1] if lines else "no output"))
    for line in lines:
        if line.startswith("ERROR"):
            failures.append(line)
    points = scenario.points
    if scenario.resets:
        points, lost = expected_after_resets(scenario, results)
        if lost is None:
            failures.append("results around a reset do not match the points in order")
    if len(results) != len(points):
        failures.append(f"{len(results)} results for {len(points)} points")

    worst_mag = 0.0
    worst_phase = 0.0
    worst_level = {}
    latencies = []
    largest = 0
    for index, (point, fields) in enumerate(zip(points, results)):
        cycle = int(fields[1])
        aborted = int(fields[2])
        ovr = int(fields[3], 16)
        bundle = int(fields[4], 16)
        values_i = [int(v) for v in fields[5:10]]
        values_q = [int(v) for v in fields[10:15]]
        if any(abs(v) >= 1 << 55 for v in values_i + values_q):
            failures.append(f"point {index}: value outside 56 bits in the bench output")
            continue
        tag = f"point {index} (T0 {point['t0']}, slot {point['slot']})"
        if bundle != point["bundle"]:
            failures.append(f"{tag}: bundle {bundle:x} differs")
        if aborted != (point["cut"] is not None):
            failures.append(f"{tag}: aborted {aborted}, expected {int(point['cut'] is not None)}")
            continue
        if aborted:
            if any(values_i) or any(values_q) or ovr:
                failures.append(f"{tag}: aborted result is not zero")
            continue
        want_ovr = expected_overrange(scenario, point)
        if ovr != want_ovr:
            failures.append(f"{tag}: overrange {ovr:05b}, expected {want_ovr:05b}")
        first, last = scenario.capture(point)
        latencies.append(cycle - last // 4)
        for channel in range(CHANNELS):
            stream = channel_stream(scenario.instance, channel)
            x = samples[stream, first:last + 1]
            got = complex(values_i[channel], values_q[channel])
            largest = max(largest, abs(values_i[channel]), abs(values_q[channel]))
            if scenario.exact:
                want_i, want_q = scenario.exact_reference(point, x)
                if (values_i[channel], values_q[channel]) != (want_i, want_q):
                    failures.append(
                        f"{tag} ch{channel}: I/Q {values_i[channel]} {values_q[channel]}, "
                        f"expected {want_i} {want_q}")
                continue
            want = ref.demod_double(x, point["phase"], point["fcw"], point["settle"], point["dwell"])
            if abs(want) == 0.0 or abs(got) == 0.0:
                failures.append(f"{tag} ch{channel}: zero result")
                continue
            ratio = got / want
            mag = 20.0 * np.log10(abs(ratio))
            phase = np.degrees(np.angle(ratio))
            worst_mag = max(worst_mag, abs(mag))
            worst_phase = max(worst_phase, abs(phase))
            level = point["tones"][channel][0]
            if level > 0.0:
                dbfs = round(20.0 * np.log10(level / ref.FULL_SCALE))
                old = worst_level.get(dbfs, (0.0, 0.0))
                worst_level[dbfs] = (max(old[0], abs(mag)), max(old[1], abs(phase)))
            if abs(mag) > MAG_LIMIT_DB or abs(phase) > PHASE_LIMIT_DEG:
                failures.append(f"{tag} ch{channel}: error {mag:+.5f} dB {phase:+.5f} deg")

    status = "FAIL" if failures else "PASS"
    out = [status, f"scenario {scenario.name}: {len(scenario.points)} points, "
           f"{sum(p['cut'] is not None for p in scenario.points)} cut, instance {scenario.instance}, "
           f"{len(scenario.resets)} resets, {len(scenario.points) - len(points)} results lost to resets"]
    if not scenario.exact:
        out.append(f"worst magnitude error {worst_mag:.6f} dB (limit {MAG_LIMIT_DB} dB)")
        out.append(f"worst phase error {worst_phase:.6f} deg (limit {PHASE_LIMIT_DEG} deg)")
        for dbfs in sorted(worst_level, reverse=True):
            mag, phase = worst_level[dbfs]
            out.append(f"  tone {dbfs:+4d} dBFS: {mag:.6f} dB {phase:.6f} deg")
    else:
        out.append(f"exact integer comparison, largest |I|,|Q| = {largest} ({largest.bit_length() + 1} bits signed)")
    if latencies:
        out.append(f"latency from last capture cycle to m_res_valid handshake: "
                   f"{min(latencies)} to {max(latencies)} cycles (ready {scenario.ready}%)")
    out += failures[:40]
    report.write_text("\n".join(out) + "\n")
    print("\n".join(out[:12]))
    return not failures


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def levels(rng, dbfs_list):
    return [(ref.FULL_SCALE * 10.0 ** (d / 20.0), float(rng.uniform(-np.pi, np.pi))) for d in dbfs_list]


def scenario_accuracy():
    s = Scenario("accuracy", seed=11, instance=1, lat=301)
    s.ready = 60
    frequencies = [1e6, 97.3e6, 225e6, 300e6, 450e6, 612.5e6, 799.9e6, 433.21e6]
    base = [-0.5, -20.0, -40.0, -60.0, -70.0]
    for index, hz in enumerate(frequencies):
        dbfs = base[index % 5:] + base[:index % 5]
        s.add_point(1024, 4096, fcw_of(hz), int(s.rng.integers(0, 1 << 16)), levels(s.rng, dbfs))
    return s


def scenario_dwell():
    s = Scenario("dwell", seed=12, instance=2, lat=5)
    s.ready = 80
    cases = [(64, 256), (65, 257), (66, 258), (67, 259), (100, 1001), (1023, 4097),
             (77, 4098), (64, 4099), (128, 300), (70, 333)]
    for settle, dwell in cases:
        dbfs = [-1.0, -6.0, -70.0, -30.0, -70.0]
        s.add_point(settle, dwell, fcw_of(float(s.rng.uniform(1e6, 8e8))),
                    int(s.rng.integers(0, 1 << 16)), levels(s.rng, dbfs))
    return s


def scenario_latency():
    s = Scenario("latency", seed=13, instance=3, lat=0)
    for lat in (0, 1, 2, 3, 5, 511, 600, 1022, 1023):
        s.set_lat(lat)
        for settle, dwell in ((64, 256), (77, 299)):
            s.add_point(settle, dwell, fcw_of(float(s.rng.uniform(5e6, 8e8))),
                        int(s.rng.integers(0, 1 << 16)), levels(s.rng, [-1.0, -10.0, -20.0, -40.0, -3.0]))
    return s


def scenario_overrange():
    s = Scenario("overrange", seed=14, instance=0, lat=7)
    s.ready = 50
    tones = levels(s.rng, [-1.0, -6.0, -12.0, -20.0, -40.0])
    placements = ["settle", "before", "first", "middle", "last", "after", "other", "none"]
    for index, where in enumerate(placements):
        point = s.add_point(130 + index, 1000 + index, fcw_of(123e6 + 7e6 * index),
                            int(s.rng.integers(0, 1 << 16)), tones)
        first, last = s.capture(point)
        channel = index % CHANNELS
        stream = channel_stream(s.instance, channel)
        cycle = {
            "settle": (4 * point["t0"] + point["lat"] + 10) // 4,
            "before": first // 4 - 1,
            "first": first // 4,
            "middle": (first + last) // 8,
            "last": last // 4,
            "after": last // 4 + 1,
        }.get(where)
        if where == "other":
            s.overrange.append((2 * ((s.instance + 1) % 4), (first + last) // 8))
        elif cycle is not None:
            s.overrange.append((stream, cycle))
    return s


def scenario_cut():
    s = Scenario("cut", seed=15, instance=1, lat=600)
    s.ready = 50
    tones = levels(s.rng, [-1.0, -10.0, -20.0, -30.0, -40.0])
    fcw = fcw_of(211e6)
    # Short points with cuts at each phase while the demodulator runs behind
    for cut in (None, 2, None, 20, 40, None, 60, 75, None, None):
        s.add_point(64, 256, fcw, int(s.rng.integers(0, 1 << 16)), tones, cut=cut)
    # Burst of cuts at the largest latency
    s.set_lat(1023)
    for index in range(12):
        cut = None if index in (3, 7) else 1 + index
        s.add_point(64, 256, fcw, int(s.rng.integers(0, 1 << 16)), tones, cut=cut)
    # Cuts during the wait, the settle and the dwell of a capture, and at
    # the end of the dwell, when the capture has left the controller
    s.set_lat(3)
    for cut in (3, 50, 150, 300, None, 500, None, 763, None, 760):
        s.add_point(1024, 2048, fcw, int(s.rng.integers(0, 1 << 16)), tones, cut=cut)
    return s


def scenario_overflow():
    s = Scenario("overflow", seed=16, instance=0, lat=0)
    s.exact = True
    dwell = 1 << 20
    # Phase 0 gives LO (AMP, 0) and a quarter turn gives (0, AMP)
    s.add_point(64, dwell, 0, 0)
    s.add_point(64, dwell, 0, 0x4000)
    levels_by_channel = [-2048, 2047, -2048, None, 2047]

    def constant(cycles):
        samples = np.zeros((STREAMS, cycles * LANES), dtype=np.int64)
        for channel, value in enumerate(levels_by_channel):
            stream = channel_stream(s.instance, channel)
            if value is None:
                lane = np.arange(cycles * LANES) % 2
                samples[stream] = np.where(lane == 0, 2047, -2048)
            else:
                samples[stream] = value
        return samples

    s.constant = constant
    s.exact_reference = exact_quarter_turn
    return s


QUARTER_TURN_LO = {0x0000: (ref.AMP, 0), 0x4000: (0, ref.AMP), 0x8000: (-ref.AMP, 0), 0xC000: (0, -ref.AMP)}


def exact_quarter_turn(point, x):
    lo_cos, lo_sin = QUARTER_TURN_LO[point["phase"]]
    return ref.demod_integer(x, lo_cos, lo_sin, point["dwell"])


def scenario_exact():
    """Bit-exact capture edges, window and accumulation with a constant LO.

    FCW 0 at a quarter-turn phase gives an LO of exactly 0 or +-AMP, so the
    result of full-scale random samples follows in integers and any sample
    taken or missed at a capture edge changes it.
    """
    s = Scenario("exact", seed=19, instance=2, lat=0)
    s.exact = True
    s.ready = 60
    s.exact_reference = exact_quarter_turn
    phases = sorted(QUARTER_TURN_LO)
    index = 0
    for lat in (0, 1, 2, 3, 514, 1023):
        s.set_lat(lat)
        for settle, dwell in ((64, 256), (65, 257), (66, 258), (67, 259), (100, 1001), (71, 4099)):
            s.add_point(settle, dwell, 0, phases[index % 4])
            index += 1

    def uniform(cycles):
        return s.rng.integers(-2048, 2048, size=(STREAMS, cycles * LANES))

    s.constant = uniform
    return s


def scenario_random():
    s = Scenario("random", seed=17, instance=int(np.random.default_rng(17).integers(0, 4)), lat=413)
    s.ready = 40
    for index in range(24):
        settle = int(s.rng.integers(64, 1500))
        dwell = int(s.rng.integers(256, 3000))
        cut = None
        if s.rng.random() < 0.25:
            cut = int(s.rng.integers(1, (settle + dwell - 1) // 4 - 4))
        dbfs = list(s.rng.uniform(-70.0, -0.5, size=CHANNELS))
        point = s.add_point(settle, dwell, fcw_of(float(s.rng.uniform(0.0, 8e8))),
                            int(s.rng.integers(0, 1 << 16)), levels(s.rng, dbfs), cut=cut,
                            gap=int(s.rng.integers(0, 40)))
        first, last = s.capture(point)
        for _ in range(int(s.rng.integers(0, 3))):
            stream = int(s.rng.integers(0, STREAMS))
            s.overrange.append((stream, int(s.rng.integers(first // 4 - 30, last // 4 + 30))))
    return s


def scenario_reset():
    s = Scenario("reset", seed=18, instance=3, lat=200)
    s.ready = 70
    tones = levels(s.rng, [-1.0, -10.0, -20.0, -40.0, -70.0])
    for index in range(4):
        s.add_point(300, 1024, fcw_of(150e6 + 10e6 * index), int(s.rng.integers(0, 1 << 16)), tones)
    # Mid-capture with further points queued, then a start in the first
    # cycle after reset
    s.reset(gap=30, length=5)
    for index in range(3):
        s.add_point(64, 700, fcw_of(300e6 + 10e6 * index), int(s.rng.integers(0, 1 << 16)), tones,
                    cut=40 if index == 1 else None)
    # Reset while results wait in the output FIFO
    last = s.points[-1]
    s.reset(gap=(4 * last["t0"] + last["lat"] + last["settle"] + last["dwell"]) // 4 - last["t0"] + 9,
            length=1)
    for index in range(3):
        s.add_point(64, 512, fcw_of(500e6 + 10e6 * index), int(s.rng.integers(0, 1 << 16)), tones)
    return s


SCENARIOS = {
    "accuracy": (scenario_accuracy, 200000),
    "dwell": (scenario_dwell, 200000),
    "latency": (scenario_latency, 200000),
    "overrange": (scenario_overrange, 200000),
    "cut": (scenario_cut, 200000),
    "overflow": (scenario_overflow, 700000),
    "random": (scenario_random, 300000),
    "exact": (scenario_exact, 200000),
    "reset": (scenario_reset, 200000),
}


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--defs", default="rtl/tnx_defs.vh")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    report = pathlib.Path(args.report)
    report.parent.mkdir(parents=True, exist_ok=True)
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    try:
        build, max_cycles = SCENARIOS[args.test]
        scenario = build()
        samples = scenario.build_samples()
        fields = bundle_fields(args.defs)
        write_stimulus(work / "stimulus.txt", samples, scenario.overrange)
        write_events(work / "events.txt", scenario, fields)
        if not pathlib.Path(args.sim).exists():
            raise RuntimeError(f"simulator {args.sim} not built")
        command = [
            args.sim, f"+stimulus={work / 'stimulus.txt'}", f"+events={work / 'events.txt'}",
            f"+results={work / 'results.txt'}", f"+max_cycles={max_cycles}",
            f"+expected={0 if scenario.resets else len(scenario.points)}",
            f"+min_cycles={scenario.length()}", f"+ready={scenario.ready}", f"+seed={args.seed}",
            f"+id={scenario.instance}", f"+lat={scenario.initial_lat}",
            f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2",
        ]
        run = subprocess.run(command, capture_output=True, text=True, timeout=SIM_TIMEOUT_S)
        (work / "sim.log").write_text(run.stdout + run.stderr)
        if run.returncode != 0:
            tail = (run.stdout + run.stderr).strip().splitlines()[-5:]
            report.write_text("FAIL\nsimulator exited with status "
                              f"{run.returncode}\n" + "\n".join(tail) + "\n")
            print(report.read_text())
            return 1
        ok = check(scenario, samples, (work / "results.txt").read_text(), report)
        return 0 if ok else 1
    except Exception as error:  # a check that cannot run fails
        report.write_text(f"FAIL\n{type(error).__name__}: {error}\n")
        print(report.read_text())
        return 1


if __name__ == "__main__":
    sys.exit(main())

