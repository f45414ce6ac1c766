# Slot state and alarm slots as periodic reads see them

import event
from common import ModelError

REG_ALARM_SLOTS = 0x02C
REG_SLOT_STATE = 0x300
# Keep each read pair clear of the timed writes by this many cycles
WRITE_CLEARANCE = 4


class SlotLog:
    """Changes of the slot registers, each at the end of the cycle it is logged for."""

    def __init__(self, slots):
        self.slots = slots
        self.changes = []

    def table(self, cycle, slot, entry, cleared):
        # Swap: table fields at the end of b, and the event state too on a new generation
        self.changes.append((cycle, 0, slot, "table", entry.copy()))
        if cleared or not entry.live:
            self.changes.append((cycle, 1, slot, "state", event.MONITOR))

    def decision(self, cycle, slot, state):
        self.changes.append((cycle, 1, slot, "state", state))

    def values(self, setup):
        """SLOT_STATE words and ALARM_SLOTS for a read whose setup phase is in cycle setup."""
        entries = [None] * self.slots
        states = [event.MONITOR] * self.slots
        for cycle, _, slot, kind, value in sorted(self.changes, key=lambda c: (c[0], c[1])):
            if cycle >= setup:
                break
            if kind == "table":
                entries[slot] = value
            else:
                states[slot] = value
        words = []
        alarms = 0
        for slot, (entry, state) in enumerate(zip(entries, states)):
            if entry is None:
                raise ModelError(f"read at cycle {setup}: slot {slot} has no table yet")
            held = int(state in event.HELD_STATES)
            words.append(entry.live | entry.manual << 1 | held << 2 | state << 4
                         | (entry.generation & 0xFF) << 8 | (entry.range_start & 0xFF) << 16
                         | (entry.angle & 0xF) << 24 | (entry.span & 0xF) << 28)
            alarms |= int(state == event.ALARM) << slot
        return words, alarms


def read_plan(options, writes):
    """Setup cycles of the SLOT_STATE[0] reads, each followed by an ALARM_SLOTS read."""
    first, last, every = (int(x) for x in options["state_reads"].split())
    busy = [cycle for cycle, _, _ in writes if cycle >= 0]
    plan = []
    for setup in range(first, last, every):
        if any(setup - WRITE_CLEARANCE <= w <= setup + 4 + WRITE_CLEARANCE for w in busy):
            continue
        plan.append(setup)
    return plan


def expected_reads(model):
    """Lines 'setup address value' in setup order, two reads per planned cycle.

    The ALARM_SLOTS read leaves one idle cycle after the SLOT_STATE read.
    """
    if len(model.runs) != 1 or model.reset_at is not None:
        raise ModelError("periodic slot reads are modelled for a single run without reset")
    run = model.runs[0]
    if run.timeline.pace is None:
        raise ModelError("periodic slot reads need the paced timing (flag paced)")
    lines = []
    for setup in read_plan(model.options, model.writes):
        words, _ = run.slot_log.values(setup)
        lines.append(f"{setup} {REG_SLOT_STATE:03x} {words[0]:08x}")
        _, alarms = run.slot_log.values(setup + 3)
        lines.append(f"{setup + 3} {REG_ALARM_SLOTS:03x} {alarms:08x}")
    return lines
