# =============================================================================
# cal_checks.py
# Calibration flow and abort-burst checks for case directives
# =============================================================================

import math

import numpy as np

import fair_checks
import tnx_calflow as cf
import tnx_model as tm


# =============================================================================
# Plant descriptions
# =============================================================================
def parse_taps(checker, number, words):
    try:
        return np.array([float(w) for w in words])
    except ValueError:
        checker.fail(f"line {number}: unparsed taps {' '.join(words)}")
        return None


def store(checker):
    if not hasattr(checker, "calflow"):
        checker.calflow = {"bridge": {}, "termination": {}, "through": {}, "coupling": {}}
    return checker.calflow


def bridge_directive(checker, number, args):
    if len(args) < 2 or args[0] not in ("incident", "directivity", "match", "tracking"):
        checker.fail(f"line {number}: bridge needs a part and taps")
        return
    taps = parse_taps(checker, number, args[1:])
    if taps is not None:
        store(checker)["bridge"][args[0]] = taps


def named_taps(kind):
    def handler(checker, number, args):
        if len(args) < 2:
            checker.fail(f"line {number}: {kind} needs a name and taps")
            return
        taps = parse_taps(checker, number, args[1:])
        if taps is not None:
            key = int(args[0], 0) if kind in ("through", "coupling") else args[0]
            store(checker)[kind][key] = taps
    return handler


# =============================================================================
# Records of a flow
# =============================================================================
def flow_records(checker, inst, predicate):
    return [r for _, r in checker.records
            if r.inst == inst and r.beats == 4 and r.okay and r.point is not None
            and not r.aborted and hasattr(r, "expectations") and predicate(r)]


def record_ratio(record, channel):
    mag, phs, _, _ = record.channels[channel]
    return cf.ratio_from_record(mag, phs)


def relative_tolerance(expectation):
    return (expectation.mag_tolerance_db * math.log(10.0) / 20.0
            + math.radians(expectation.phase_tolerance_deg))


def bank_of(record):
    bank = record.point.sweep.bound
    return bank if bank is not None and bank.valid else None


def grid_index(bank, fcw):
    offset = fcw - bank.f0
    if offset < 0 or offset % bank.step:
        return None
    k = offset // bank.step
    return k if k < bank.points else None


class Figures:
    def __init__(self):
        self.count = 0
        self.worst = 0.0
        self.mag_db = 0.0
        self.phase_deg = 0.0
        self.bound_db = 0.0
        self.skipped = 0

    def ratio(self, value):
        self.count += 1
        self.worst = max(self.worst, value)


# =============================================================================
# Return loss flow
# =============================================================================
def rl_flow(checker, number, inst, ctx, termination_name):
    data = store(checker)
    parts = data["bridge"]
    if any(p not in parts for p in ("incident", "directivity", "match", "tracking")):
        checker.fail(f"line {number}: calflow rl needs the four bridge parts")
        return
    if termination_name not in data["termination"]:
        checker.fail(f"line {number}: termination {termination_name} not described")
        return
    bridge = cf.Bridge(parts["incident"], parts["directivity"], parts["match"], parts["tracking"])
    termination = data["termination"][termination_name]
    channel = 1 + inst
    standards = {1: [1.0], 2: [-1.0], 3: [0.0]}

    measured = {}
    for record in flow_records(checker, inst, lambda r: r.kind == tm.KIND_RL and r.standard in standards):
        measured.setdefault(record.fcw, {})[record.standard] = record
    dut = flow_records(checker, inst, lambda r: r.ctx == ctx and r.kind == tm.KIND_RL
                       and r.standard == tm.STD_NONE)
    if not measured or not dut:
        checker.fail(f"line {number}: calflow rl found {len(measured)} standard frequencies "
                     f"and {len(dut)} termination records")
        return
    bank = bank_of(dut[0])
    if bank is None:
        checker.fail(f"line {number}: the termination sweep has no valid bank")
        return

    def exact_standards(fcw):
        return [cf.response(bridge.reflected(standards[s]), fcw) / cf.response(bridge.incident, fcw)
                for s in (1, 2, 3)]

    def table_error(k):
        """Bound of a stored term against the true term at grid point k."""
        fcw = bank.f0 + k * bank.step
        ratios = exact_standards(fcw)
        jacobian = cf.one_port_jacobian(*ratios)
        series = [bridge.remainder(standards[s]) for s in (1, 2, 3)]
        bounds = []
        for t in range(3):
            spread = sum(abs(jacobian[t][i]) * (abs(ratios[i]) * (cf.RECORD_ROUNDING + cf.IMAGE_LEAKAGE)
                                                + series[i]) for i in range(3))
            bounds.append(spread + cf.quantization_error(bank.terms[k][t]))
        return bounds

    # Closure: the terms solved from the records of the run agree with the table
    closure = Figures()
    for fcw, by_standard in sorted(measured.items()):
        k = grid_index(bank, fcw)
        if k is None or len(by_standard) != 3:
            closure.skipped += 1
            continue
        records = [by_standard[s] for s in (1, 2, 3)]
        ratios = [record_ratio(r, channel) for r in records]
        solved = cf.one_port_terms(*ratios)
        jacobian = cf.one_port_jacobian(*ratios)
        spreads = [relative_tolerance(r.expectations[channel]) + cf.RECORD_ROUNDING + cf.IMAGE_LEAKAGE
                   for r in records]
        for t in range(3):
            limit = cf.SECOND_ORDER * (sum(abs(jacobian[t][i]) * abs(ratios[i]) * spreads[i] for i in range(3))
                                       + cf.quantization_error(bank.terms[k][t]))
            deviation = abs(solved[t] - bank.terms[k][t])
            closure.ratio(deviation / limit)
            if deviation > limit:
                checker.fail(f"line {number}: term {t} solved from the records at F 0x{fcw:012x} is "
                             f"{deviation:.2e} from the table, bound {limit:.2e}")

    # Truth: the corrected termination against its own reflection
    truth = Figures()
    errors_cache = {}
    for record in dut:
        k, fraction, clamped = tm.grid_position(bank, record.fcw)
        if clamped:
            truth.skipped += 1
            continue
        neighbours = [j for j in (k, k + 1) if j < bank.points]
        for j in neighbours:
            if j not in errors_cache:
                errors_cache[j] = table_error(j)
        ed, es, et = bridge.terms(record.fcw)
        gamma = cf.response(termination, record.fcw)
        m = ed + et * gamma / (1.0 - es * gamma)
        gradient = cf.correction_gradient(m, ed, es, et)
        smooth = (bridge.directivity, bridge.source_match, bridge.tracking)
        term_bounds = [max(errors_cache[j][t] for j in neighbours) + cf.interpolation_error(smooth[t], bank.step)
                       for t in range(3)]
        spread = (sum(abs(gradient[t]) * term_bounds[t] for t in range(3))
                  + abs(gradient[3]) * (abs(m) * cf.IMAGE_LEAKAGE + bridge.remainder(termination)))
        spread *= cf.SECOND_ORDER
        bound_db, bound_deg = cf.relative_to_db_deg(spread / abs(gamma))
        expectation = record.expectations[channel]
        where = f"line {number}: record line {record.line} (F 0x{record.fcw:012x})"
        if abs(expectation.value - gamma) > spread:
            checker.fail(f"{where}: model {abs(expectation.value - gamma):.2e} from the true reflection, "
                         f"above the derived bound {spread:.2e}")
        compare(checker, where, record, channel, gamma, expectation, bound_db, bound_deg, truth)
    checker.notes.append(summary("calflow rl", closure, truth))


# =============================================================================
# NEXT flow
# =============================================================================
def next_flow(checker, number, inst, ctx):
    data = store(checker)
    if not data["coupling"] or not data["through"]:
        checker.fail(f"line {number}: calflow next needs through and coupling taps")
        return
    measured = {}
    for record in flow_records(checker, inst, lambda r: r.kind == tm.KIND_NEXT and r.standard == 4):
        measured.setdefault(record.fcw, record)
    dut = flow_records(checker, inst, lambda r: r.ctx == ctx and r.kind == tm.KIND_NEXT
                       and r.standard == tm.STD_NONE)
    if not measured or not dut:
        checker.fail(f"line {number}: calflow next found {len(measured)} through points "
                     f"and {len(dut)} NEXT records")
        return
    bank = bank_of(dut[0])
    if bank is None:
        checker.fail(f"line {number}: the NEXT sweep has no valid bank")
        return
    pairs = sorted(p for p in data["coupling"] if (dut[0].point.mask >> p) & 1)

    closure = Figures()
    for fcw, record in sorted(measured.items()):
        k = grid_index(bank, fcw)
        if k is None:
            closure.skipped += 1
            continue
        for pair in pairs:
            ratio = record_ratio(record, 1 + pair)
            stored = bank.terms[k][3 + pair]
            spread = relative_tolerance(record.expectations[1 + pair]) + cf.RECORD_ROUNDING + cf.IMAGE_LEAKAGE
            limit = cf.SECOND_ORDER * (abs(ratio) * spread + cf.quantization_error(stored))
            deviation = abs(ratio - stored)
            closure.ratio(deviation / limit)
            if deviation > limit:
                checker.fail(f"line {number}: through of pair {pair} at F 0x{fcw:012x} is {deviation:.2e} "
                             f"from the table, bound {limit:.2e}")

    truth = Figures()
    for record in dut:
        k, fraction, clamped = tm.grid_position(bank, record.fcw)
        if clamped:
            truth.skipped += 1
            continue
        neighbours = [j for j in (k, k + 1) if j < bank.points]
        for pair in pairs:
            through_taps = data["through"][pair]
            stored = [bank.terms[j][3 + pair] for j in neighbours]
            exact = [cf.response(through_taps, bank.f0 + j * bank.step) for j in neighbours]
            table_bound = max(abs(e) * (cf.RECORD_ROUNDING + cf.IMAGE_LEAKAGE) + cf.quantization_error(s)
                              for e, s in zip(exact, stored))
            through = cf.response(through_taps, record.fcw)
            coupling = cf.response(data["coupling"][pair], record.fcw)
            through_bound = table_bound + cf.interpolation_error(through_taps, bank.step)
            spread = cf.SECOND_ORDER * abs(coupling) * (through_bound / abs(through) + cf.IMAGE_LEAKAGE)
            bound_db, bound_deg = cf.relative_to_db_deg(spread / abs(coupling))
            expectation = record.expectations[1 + pair]
            where = f"line {number}: record line {record.line} pair {pair} (F 0x{record.fcw:012x})"
            if abs(expectation.value - coupling) > spread:
                checker.fail(f"{where}: model {abs(expectation.value - coupling):.2e} from the true coupling, "
                             f"above the derived bound {spread:.2e}")
            compare(checker, where, record, 1 + pair, coupling, expectation, bound_db, bound_deg, truth)
    checker.notes.append(summary("calflow next", closure, truth))


# =============================================================================
# Comparison and report
# =============================================================================
def compare(checker, where, record, channel, truth_value, expectation, bound_db, bound_deg, figures):
    mag, phs, _, flags = record.channels[channel]
    if flags & (tm.CHF_ZERO | tm.CHF_UNCORR | tm.CHF_OVR):
        checker.fail(f"{where}: channel {channel} flags 0x{flags:02x}")
        return
    expected_db = 20.0 * math.log10(abs(truth_value))
    turn = phs / 65536.0 - math.atan2(truth_value.imag, truth_value.real) / (2 * math.pi)
    mag_err = mag / 1024.0 - expected_db
    phase_err = (turn - round(turn)) * 360.0
    mag_tol = expectation.mag_tolerance_db + bound_db
    phase_tol = expectation.phase_tolerance_deg + bound_deg
    figures.mag_db = max(figures.mag_db, abs(mag_err))
    figures.phase_deg = max(figures.phase_deg, abs(phase_err))
    figures.bound_db = max(figures.bound_db, bound_db)
    figures.ratio(max(abs(mag_err) / mag_tol, abs(phase_err) / phase_tol))
    if abs(mag_err) > mag_tol or abs(phase_err) > phase_tol:
        checker.fail(f"{where}: {mag / 1024:.4f} dB {phs * 360 / 65536:.3f} deg, truth {expected_db:.4f} dB "
                     f"{math.degrees(math.atan2(truth_value.imag, truth_value.real)):.3f} deg, tolerance "
                     f"{mag_tol:.4f} dB {phase_tol:.3f} deg")


def summary(name, closure, truth):
    return (f"{name}: {closure.count} table terms against the measured standards (worst fraction of "
            f"bound {closure.worst:.2f}); {truth.count} corrected channels against the truth, max error "
            f"{truth.mag_db:.4f} dB {truth.phase_deg:.4f} deg, calibration share of the tolerance up to "
            f"{truth.bound_db:.4f} dB (worst fraction {truth.worst:.2f}, {truth.skipped} clamped left out)")


def calflow_directive(checker, number, args):
    try:
        if args and args[0] == "rl" and len(args) == 4:
            rl_flow(checker, number, int(args[1], 0), int(args[2], 0), args[3])
        elif args and args[0] == "next" and len(args) == 3:
            next_flow(checker, number, int(args[1], 0), int(args[2], 0))
        else:
            checker.fail(f"line {number}: calflow rl INST CTX TERMINATION or calflow next INST CTX")
    except (ValueError, ZeroDivisionError) as error:
        checker.fail(f"line {number}: calflow could not run: {error}")


# =============================================================================
# Abort bursts
# =============================================================================
def abort_commands(checker, inst):
    aborts = []
    for command in checker.model.commands:
        if command.op != "wr" or command.inst != inst:
            continue
        ctx, offset = tm.decode_context_address(tm.parse_number(command.args[0]))
        if ctx is not None and offset == tm.CR_CTRL and tm.parse_number(command.args[1]) & 1:
            aborts.append((command.index, ctx))
    return aborts


def burst_directive(checker, number, args):
    """Reports how each abort of a burst met the playing context."""
    if len(args) != 1:
        checker.fail(f"line {number}: burst INST")
        return
    inst = int(args[0], 0)
    aborts = abort_commands(checker, inst)
    if not aborts:
        checker.fail(f"line {number}: no aborts of instance {inst}")
        return
    bursts, current = [], [aborts[0]]
    for previous, item in zip(aborts, aborts[1:]):
        between = checker.model.commands[previous[0] + 1:item[0]]
        if any(c.op not in ("wait", "rd", "rdlog") for c in between):
            bursts.append(current)
            current = []
        current.append(item)
    bursts.append(current)

    for burst in bursts:
        if len(burst) < 2:
            continue
        responses = [checker.bracket(index)[1] for index, _ in burst]
        if any(cycle is None for cycle in responses):
            checker.fail(f"line {number}: an abort of a burst has no read after it")
            continue
        outcomes = []
        for command_index, ctx in burst:
            epoch = checker.epoch_of_command(command_index)
            group = next((g for g in epoch.instances[inst].contexts[ctx].groups
                          if g.abort_command == command_index), None)
            mine = [r for r in checker.records_of(epoch.index, inst, ctx) if getattr(r, "group", None) is group]
            outcomes.append(f"{ctx}:cut" if mine and mine[-1].aborted else f"{ctx}:{len(mine)}")
        cuts = sum(1 for o in outcomes if o.endswith("cut"))
        spacing = (responses[-1] - responses[0]) / (len(burst) - 1)
        checker.notes.append(f"burst of {len(burst)} aborts in cycles {responses[0]} to {responses[-1]}, "
                             f"{spacing:.1f} cycles apart, {cuts} cut a playing point "
                             f"(context:outcome {' '.join(outcomes)})")


# =============================================================================
# Bank binding
# =============================================================================
def bound_directive(checker, number, args):
    """Every record must fit the bank that was active when its sweep was submitted."""
    if len(args) < 2:
        checker.fail(f"line {number}: bound INST CTX [CTX ...]")
        return
    inst = int(args[0], 0)
    contexts = [int(a, 0) for a in args[1:]]
    predictor = tm.PointPredictor(checker.model.plant, inst)
    checked = 0
    for _, record in checker.records:
        if (record.inst != inst or record.ctx not in contexts or record.point is None or record.aborted
                or record.beats != 4):
            continue
        sweep = record.point.sweep
        expectations = predictor.predict(record.point, sweep.submit_bank, sweep.limit)
        where = f"line {number}: record line {record.line} (ctx {record.ctx} index {record.index})"
        errors, _ = checker.compare_channels(where, record, expectations)
        checked += 1
        if errors:
            checker.fail(f"{where}: does not fit the bank active at its submit ({errors[0]})")
    if not checked:
        checker.fail(f"line {number}: no records of contexts {contexts} to check")
    checker.notes.append(f"bound: {checked} records fit the bank active at their submit")


# =============================================================================
# Writes while a point is claimed and not yet taken
# =============================================================================
def claim_spans(lines):
    """Claims (rise, fall, word, guard) and active tone starts (cycle, word, guard) of one instance."""
    claims, starts = [], []
    claim, active = None, None
    for cycle, claim_valid, claim_word, claim_guard, active_valid, active_word, active_guard in lines:
        if claim_valid and claim is None:
            claim = (cycle, claim_word, claim_guard)
        elif not claim_valid and claim is not None:
            claims.append((claim[0], cycle, claim[1], claim[2]))
            claim = None
        tone = (active_word, active_guard) if active_valid else None
        if tone is not None and tone != active:
            starts.append((cycle, active_word, active_guard))
        active = tone
    if claim is not None:
        claims.append((claim[0], None, claim[1], claim[2]))
    return claims, starts


def claim_window_directive(checker, number, args):
    """Every write to ADDR after the sweep's submit falls between the point's claim and its start."""
    if len(args) != 4:
        checker.fail(f"line {number}: claimwindow INST CTX INDEX ADDR")
        return
    inst, ctx, index, addr = (int(a, 0) for a in args)
    where = f"line {number}"
    sideband = fair_checks.parse_sideband(checker)
    if sideband is None:
        checker.fail(f"{where}: sideband.log is missing, so the claim cannot be seen")
        return
    found = [(e, r) for e, r in checker.records if r.inst == inst and r.ctx == ctx and r.beats == 4
             and r.point is not None and r.index == index and not r.aborted]
    if len(found) != 1:
        checker.fail(f"{where}: {len(found)} records of inst {inst} ctx {ctx} point {index}, expected 1")
        return
    epoch_count, record = found[0]
    point = record.point
    word, guards = tm.tone_word(point.fcw), point.guard_candidates()
    shown = "/".join(f"{g:08x}" for g in sorted(guards))
    claims, starts = claim_spans(sideband.get((checker.record_epoch(epoch_count), inst), []))

    # The point starts at the first active tone of its word and guard after the submit
    submitted = checker.bracket(point.sweep.command)[0]
    start = next((c for c, w, g in starts if c > submitted and w == word and g in guards), None)
    if start is None:
        checker.fail(f"{where}: no active tone {word:08x}/{shown} of point {index} after cycle {submitted}")
        return
    claim = None
    for rise, fall, w, g in claims:
        if w == word and g in guards and submitted < rise <= start:
            claim = (rise, fall)
    if claim is None:
        checker.fail(f"{where}: no claim {word:08x}/{shown} of point {index} before its start at {start}")
        return
    rise, fall = claim

    # A write is accepted after the read before it and before the read after it
    writes = [c for c in checker.model.commands
              if c.op == "wr" and c.inst == inst and c.index > point.sweep.command
              and tm.parse_number(c.args[0]) & ~3 == addr & ~3 and checker.bracket(c.index)[0] < start]
    if not writes:
        checker.fail(f"{where}: no write to {addr:04x} between the submit and point {index}")
        return
    for command in writes:
        low, high = checker.bracket(command.index)
        if high is None:
            checker.fail(f"{where}: the write of line {command.line} has no logged read after it")
        elif low < rise:
            checker.fail(f"{where}: the write of line {command.line} may precede the claim, which rose in "
                         f"cycle {rise}, after the read of cycle {low}")
        elif high >= start:
            checker.fail(f"{where}: the write of line {command.line} may follow the start of point {index} "
                         f"in cycle {start}, before the read of cycle {high}")
    first, last = checker.bracket(writes[0].index)[0], checker.bracket(writes[-1].index)[1]
    checker.notes.append(f"claimwindow: claim of point {index} up in cycles {rise} to {fall}, tone active "
                         f"from {start}; {len(writes)} writes to {addr:04x} between the reads of cycles "
                         f"{first} and {last}")


DIRECTIVES = {
    "bridge":      bridge_directive,
    "termination": named_taps("termination"),
    "through":     named_taps("through"),
    "coupling":    named_taps("coupling"),
    "calflow":     calflow_directive,
    "burst":       burst_directive,
    "bound":       bound_directive,
    "claimwindow": claim_window_directive,
}
