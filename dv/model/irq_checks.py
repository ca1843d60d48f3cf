# =============================================================================
# irq_checks.py
# Interrupt output against IRQ_STATUS reads
# =============================================================================

import os

import numpy as np

import tnx_model as tm

IRQ_BITS       = 0xFFFFF
ERROR_BITS     = 0x0FF00
LOAD_BITS      = 0xF0000
OUTPUT_LATENCY = 1
RECORD_MARGIN  = 32
CR_DESC0       = 0x00
LIST_BIT       = 1 << 12


# =============================================================================
# Interrupt trace
# =============================================================================
class IrqTrace:
    """Level of irq per instance from the lines logged at every change."""

    def __init__(self, path):
        rows = {}
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                words = raw.split()
                if not words:
                    continue
                if len(words) != 3 or words[2] not in ("0", "1"):
                    raise ValueError(f"irq.log line {number} unparsed")
                rows.setdefault(int(words[1]), []).append((int(words[0]), int(words[2])))
        self.changes = {}
        for inst, lines in rows.items():
            lines.sort()
            self.changes[inst] = (np.array([c for c, _ in lines]), np.array([v for _, v in lines]))

    def first(self, inst):
        cycles, _ = self.changes[inst]
        return int(cycles[0])

    def level(self, inst, cycle):
        cycles, levels = self.changes[inst]
        at = np.searchsorted(cycles, cycle, side="right") - 1
        return int(levels[at]) if at >= 0 else None

    def low_within(self, inst, first, last):
        """Whether irq was low in any cycle from first to last."""
        cycles, levels = self.changes[inst]
        if self.level(inst, first) == 0:
            return True
        inside = (cycles > first) & (cycles <= last)
        return bool(np.any(levels[inside] == 0))


# =============================================================================
# Fall after a clear
# =============================================================================
def enable_at(checker, inst, command_index):
    """IRQ_ENABLE as written by the accepted writes of the instance since the
    last reset before the command."""
    if checker.model.commands[command_index].op == "resetrd":
        return 0
    epoch = checker.epoch_of_command(command_index)
    value = 0
    window = checker.model.commands[max(epoch.command, 0):command_index]
    for command, data in tm.okay_writes(window, tm.REG_IRQ_ENABLE):
        if command.inst == inst:
            value = data & IRQ_BITS
    return value


def quiet(checker, inst, command_index, enable, first, last):
    """Whether no event can have set an enabled bit from first to last. The
    record responses are logged, while the end of a list sweep and of a
    load are not, so an enabled error bit with a list sweep in the epoch or
    an enabled load bit with a load written in it is never quiet."""
    epoch = checker.epoch_of_command(command_index)
    for record_epoch, record in checker.records:
        if (record.inst == inst and checker.record_epoch(record_epoch) == epoch.index
                and first - RECORD_MARGIN <= record.cycle <= last):
            return False
    commands = checker.model.commands[max(epoch.command, 0):command_index]
    if enable & ERROR_BITS:
        for command in commands:
            if command.inst == inst and command.op == "wr":
                ctx, offset = tm.decode_context_address(tm.parse_number(command.args[0]) & ~3)
                if ctx is not None and offset == CR_DESC0 and tm.parse_number(command.args[1]) & LIST_BIT:
                    return False
    if enable & LOAD_BITS:
        for command in commands:
            if command.inst == inst and command.op == "wr":
                addr, data = tm.parse_number(command.args[0]) & ~3, tm.parse_number(command.args[1])
                if (addr == tm.REG_CAL_CTRL and data & 1) or (addr == tm.REG_LIM_CTRL and data & 0x100):
                    return False
    return True


def check_irq_falls(checker):
    """An IRQ_STATUS read whose bits are all clear in IRQ_ENABLE was taken
    after the logged event before it and at least one cycle before its data
    was accepted, so irq must be low in the cycle it was taken or the one
    after (Interface Specification, section 7.2). When no event can set a
    bit around the read, irq must be low in the cycle of the data and the
    one after. With a clear or an enable write before the read, this is the
    fall of irq after that write."""
    reads = []
    for position, (inst, cycle, addr, data, okay) in enumerate(checker.reads):
        if addr & ~3 != tm.REG_IRQ_STATUS or not okay:
            continue
        command_index = checker.read_command[position]
        enable = enable_at(checker, inst, command_index)
        if not data & enable:
            reads.append((inst, cycle, command_index, enable))
    if not reads:
        return
    path = os.path.join(checker.out_dir, "irq.log")
    if not os.path.exists(path):
        checker.fail(f"irq.log is missing, so {len(reads)} IRQ_STATUS reads cannot be checked against irq")
        return
    trace = IrqTrace(path)
    checked = quiet_reads = 0
    for inst, cycle, command_index, enable in reads:
        if inst not in trace.changes:
            checker.fail(f"irq.log has no line of instance {inst}")
            return
        before, _ = checker.bracket(command_index)
        first = max(before + 1, trace.first(inst))
        last = cycle + OUTPUT_LATENCY
        where = (f"inst {inst} read of IRQ_STATUS at cycle {cycle} (line "
                 f"{checker.model.commands[command_index].line}), no enabled bit set")
        checked += 1
        if quiet(checker, inst, command_index, enable, first, last):
            quiet_reads += 1
            high = [c for c in range(cycle, last + 1) if trace.level(inst, c) != 0]
            if high:
                checker.fail(f"{where} and no event around it, but irq high in cycle {high[0]}")
        elif not trace.low_within(inst, first, last):
            checker.fail(f"{where}, but irq stayed high from cycle {first} to {last}")
    if checked:
        checker.notes.append(f"interrupt output: low around {checked} IRQ_STATUS reads with no enabled bit "
                             f"set, {quiet_reads} of them with no event near")
