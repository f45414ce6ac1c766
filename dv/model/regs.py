# Register map, shadow sets and status bits

from common import ModelError, signed

ERR_NAMES = ["MISSING", "EARLY", "WRONG_TX", "CUT_SHORT", "OVERRUN", "STRAY",
             "REANCHOR", "PAIR_GAP", "CLIP", "LATE", "EVT_DROP", "SPEC_DROP"]
ERR = {name: index for index, name in enumerate(ERR_NAMES)}

IRQ_HOP_DONE, IRQ_ALARM, IRQ_CANDIDATE, IRQ_ERROR = 0, 1, 2, 3

REG_CTRL = 0x010
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_ERR_STATUS = 0x028


def _clamp(value, low, high):
    return min(max(value, low), high)


class ShadowSet:
    """One copy of every shadowed register, as stored (after clamping)."""

    def __init__(self, build):
        self.build = build
        self.words = {
            0x100: 60000 if build.name == "large" else 120000,
            0x104: 64, 0x108: 3, 0x10C: 5, 0x110: 0x88340, 0x114: 0x6082,
            0x118: 0x10C, 0x11C: 0xF0C008F8, 0x120: 0x7000, 0x124: 0x6E007000,
            0x128: 0x70006C00, 0x12C: 0x0096000F, 0x130: 3125, 0x134: 16, 0x138: 0x4304,
        }
        for slot in range(build.slots):
            self.words[0x200 + 4 * slot] = 0x40000

    def copy(self):
        other = ShadowSet.__new__(ShadowSet)
        other.build = self.build
        other.words = dict(self.words)
        return other

    def owns(self, addr):
        return addr in self.words

    def write(self, addr, data):
        half = self.build.channels // 2
        if addr == 0x100:
            value = data & 0xFFFFF
        elif addr == 0x104:
            value = data & 0xFFFF
        elif addr == 0x108:
            value = _clamp(data & 0xF, 2, 15)
        elif addr == 0x10C:
            value = _clamp(data & 0xF, 4, 10)
        elif addr == 0x110:
            value = ((data & 1)
                     | _clamp((data >> 4) & 0xF, 1, 8) << 4
                     | _clamp((data >> 8) & 0xF, 1, 15) << 8
                     | _clamp((data >> 12) & 0xF, 1, 15) << 12
                     | _clamp((data >> 16) & 0xF, 1, 8) << 16)
        elif addr == 0x114:
            value = _clamp(data & 0xF, 0, 7) | _clamp((data >> 4) & 0xF, 1, 15) << 4 | (data & 0xFF00)
        elif addr == 0x118:
            value = data & 0xFFF
        elif addr in (0x11C, 0x124, 0x128):
            value = data & 0xFFFFFFFF
        elif addr == 0x120:
            value = data & 0xFFFF
        elif addr == 0x12C:
            value = data & 0x0FFF007F
        elif addr == 0x130:
            value = data & 0xFFF
        elif addr == 0x134:
            value = data & 0xFF
        elif addr == 0x138:
            value = (data & 0xFF) | _clamp((data >> 8) & 0xF, 1, 7) << 8 | (data & 0xF000)
        elif 0x200 <= addr < 0x200 + 4 * self.build.slots and addr % 4 == 0:
            angle = _clamp(signed((data >> 24) & 0xF, 4), -half, half - 1) & 0xF
            value = ((data & 1) | (data & 0xFF00)
                     | _clamp((data >> 16) & 0xF, 1, 8) << 16 | angle << 24)
        else:
            raise ModelError(f"not a shadowed register: {addr:#05x}")
        self.words[addr] = value

    # Field views
    def field(self, addr, lsb, width):
        return (self.words[addr] >> lsb) & ((1 << width) - 1)

    @property
    def spacing(self):
        return self.words[0x100]

    @property
    def tol(self):
        return self.words[0x104]

    @property
    def reanchor(self):
        return self.words[0x108]

    @property
    def clutter_shift(self):
        return self.words[0x10C]

    def per_hop(self):
        """Decoded per-hop parameters."""
        f = self.field
        band = self.words[0x11C]
        return dict(
            track_en=f(0x110, 0, 1), max_det=f(0x110, 4, 4), birth=f(0x110, 8, 4),
            death=f(0x110, 12, 4), default_span=f(0x110, 16, 4),
            guard=f(0x114, 0, 4), train=f(0x114, 4, 4), scale=f(0x114, 8, 8),
            gate_range=f(0x118, 0, 8), gate_angle=f(0x118, 8, 4),
            band0=(signed(band, 8), signed(band >> 8, 8)),
            band1=(signed(band >> 16, 8), signed(band >> 24, 8)),
            floor=f(0x120, 0, 16), motion_on=f(0x124, 0, 16), motion_off=f(0x124, 16, 16),
            still_enter=f(0x128, 0, 16), still_exit=f(0x128, 16, 16),
            fall_swing=f(0x12C, 0, 7), cand_timeout=f(0x12C, 16, 12),
            still_hops=f(0x130, 0, 12), gap_limit=f(0x134, 0, 8),
            min_range=f(0x138, 0, 8), peak=f(0x138, 8, 4), second=f(0x138, 12, 4),
            slots=[self.slot_cfg(slot) for slot in range(self.build.slots)],
        )

    def slot_cfg(self, slot):
        word = self.words[0x200 + 4 * slot]
        return dict(manual=word & 1, range_start=(word >> 8) & 0xFF,
                    span=(word >> 16) & 0xF, angle=signed(word >> 24, 4))


class RegisterFile:
    """Shadow registers as a function of time, from the APB write list."""

    def __init__(self, build, writes):
        self.build = build
        self.writes = sorted(writes, key=lambda w: w[0])
        self.pre_run = ShadowSet(build)
        self.irq_enable = 0
        for cycle, addr, data in self.writes:
            if cycle < 0:
                self._apply(self.pre_run, addr, data)
        self._cache = {}

    def _apply(self, shadow, addr, data):
        addr &= 0xFFC
        if shadow.owns(addr):
            shadow.write(addr, data)
        elif addr == REG_IRQ_ENABLE:
            self.irq_enable = data & 0xF

    def shadow_before(self, cycle):
        """Shadow set holding every write whose access completed before cycle."""
        if cycle in self._cache:
            return self._cache[cycle]
        shadow = self.pre_run.copy()
        for when, addr, data in self.writes:
            if 0 <= when < cycle:
                self._apply(shadow, addr, data)
        self._cache[cycle] = shadow
        return shadow

    def run_writes(self):
        return [w for w in self.writes if w[0] >= 0]

    def first_start(self, after):
        """Cycle in which the first run after cycle after starts, or None."""
        for when, addr, data in self.writes:
            if when >= after and (addr & 0xFFC) == REG_CTRL:
                return when + 1 if data & 1 else None
        return None

    def run_segments(self, start=0):
        """(stop cycle, restart cycle) of each run from CTRL.ENABLE writes, None where absent."""
        for when, addr, data in self.writes:
            if when < 0 and (addr & 0xFFC) == REG_CTRL and not data & 1:
                raise ModelError("CTRL.ENABLE cleared before the run: no run to model")
        segments = []
        running = True
        stop = None
        for when, addr, data in self.writes:
            if when < start or (addr & 0xFFC) != REG_CTRL:
                continue
            if running and not data & 1:
                running = False
                stop = when + 1
            elif not running and data & 1:
                running = True
                segments.append((stop, when + 1))
                stop = None
        segments.append((stop, None))
        return segments


class StatusBits:
    """Sticky ERR_STATUS, ERR_COUNT and IRQ_STATUS from timed events."""

    def __init__(self):
        self.err_events = {}
        self.irq_events = {}

    def error(self, name, cycle):
        self.err_events.setdefault(ERR[name], set()).add(cycle)

    def irq(self, bit, cycle):
        self.irq_events.setdefault(bit, set()).add(cycle)

    def final(self, writes, until):
        """Register values after every event and write up to cycle until."""
        timeline = []
        for bit, cycles in self.err_events.items():
            for cycle in cycles:
                if cycle <= until:
                    timeline.append((cycle, 1, "err", bit))
                    if ERR_NAMES[bit] != "CLIP":
                        timeline.append((cycle, 1, "irq", IRQ_ERROR))
        for bit, cycles in self.irq_events.items():
            for cycle in cycles:
                if cycle <= until:
                    timeline.append((cycle, 1, "irq", bit))
        for cycle, addr, data in writes:
            if 0 <= cycle <= until and (addr & 0xFFC) in (REG_ERR_STATUS, REG_IRQ_STATUS):
                timeline.append((cycle, 0, "w1c", (addr & 0xFFC, data)))

        # Clears first, so a set in the same cycle wins
        timeline.sort(key=lambda item: (item[0], item[1]))
        err_status = 0
        irq_status = 0
        counts = [0] * len(ERR_NAMES)
        for cycle, order, kind, what in timeline:
            if kind == "w1c":
                addr, data = what
                if addr == REG_ERR_STATUS:
                    for bit in range(len(ERR_NAMES)):
                        if data >> bit & 1:
                            err_status &= ~(1 << bit)
                            counts[bit] = 0
                else:
                    irq_status &= ~(data & 0xF)
            elif kind == "err":
                err_status |= 1 << what
                counts[what] = min(counts[what] + 1, 65535)
            else:
                irq_status |= 1 << what
        return err_status, counts, irq_status
