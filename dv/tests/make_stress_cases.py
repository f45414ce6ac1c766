#!/usr/bin/env python3
"""Write the top-level stress cases from fixed seeds"""

import argparse
import json
import random
import sys
from pathlib import Path

CASES = Path(__file__).resolve().parent / "cases"
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from fifo import COLUMN_DELAY, RECORD_DELAY, Sink, run_fifo  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "plant"))
from body import with_earlier_breathing  # noqa: E402
RAMPS_PER_HOP = {"small": 16, "large": 32}
SPACING = {"small": 2400, "large": 2800}
FIRST_STROBE = 64

WALKERS = [
    {"name": "resident", "position": [0.0, 1.6], "heading": 80,
     "activities": [{"kind": "walk", "start": 0.0, "duration": 2.0, "speed": 0.8}]},
    {"name": "visitor", "position": [-0.6, 3.0], "heading": 250,
     "activities": [{"kind": "walk", "start": 0.0, "duration": 2.0, "speed": 1.1}]},
]
WALKERS = [with_earlier_breathing(body) for body in WALKERS]

LARGE_OCCUPANTS = [
    {"name": "resident", "position": [0.3, 2.2], "heading": 60,
     "activities": [{"kind": "walk", "start": 0.0, "duration": 2.0, "speed": 0.9}]},
    {"name": "carer", "position": [-1.2, 3.5], "heading": 200,
     "activities": [{"kind": "walk", "start": 0.0, "duration": 2.0, "speed": 0.6}]},
    {"name": "sleeper", "position": [1.8, 3.0], "pose": "bed", "heading": 90},
]
LARGE_OCCUPANTS = [with_earlier_breathing(body) for body in LARGE_OCCUPANTS]


def position(build, ramp, offset):
    ramps = RAMPS_PER_HOP[build]
    return {"hop": ramp // ramps, "ramp": ramp % ramps, "offset": offset}


def stall_windows(rng, build, hops, long_hops, count):
    """count stalls in random order, one of them long_hops hops long, at random gaps."""
    ramps = RAMPS_PER_HOP[build]
    lengths = [long_hops * ramps + rng.randrange(ramps)]
    lengths += [rng.randint(2, 2 * ramps) for _ in range(count - 1)]
    rng.shuffle(lengths)
    windows = []
    ramp = rng.randrange(ramps)
    for length in lengths:
        if ramp + length >= (hops - 1) * ramps:
            break
        windows.append([position(build, ramp, rng.randrange(SPACING[build])),
                        position(build, ramp + length, rng.randrange(SPACING[build]))])
        ramp += length + rng.randint(1, ramps + ramps // 2)
    return windows


def add_occupants(case, build):
    """Walkers in the small build, three occupants and five manual slots in the large one."""
    if build == "small":
        case["scene"] = {"room": "bathroom", "bodies": WALKERS}
        case["auto_slots"] = [{"slot": 0, "body": 0, "span": 6}, {"slot": 1, "body": 1, "span": 4}]
    else:
        case["scene"] = {"room": "bedroom", "bodies": LARGE_OCCUPANTS}
        case["auto_slots"] = [{"slot": 0, "body": 0, "span": 6}, {"slot": 1, "body": 1, "span": 8},
                              {"slot": 2, "body": 2, "span": 8}]
        extra = [(20, 4, 0), (140, 8, -3), (200, 8, 1), (60, 8, 3), (250, 8, -4)]
        case["registers"] = [
            {"name": f"SLOT_CFG{slot}",
             "value": {"manual": 1, "range_start": start, "span": span, "angle": angle}}
            for slot, (start, span, angle) in enumerate(extra, start=3)]


def stall_case(build, seed, hops, evt_long, spec_long, windows):
    """Occupants in manual slots, and random stall windows on both sinks."""
    rng = random.Random(seed)
    case = {"build": build, "seed": seed, "hops": hops, "spacing": SPACING[build]}
    add_occupants(case, build)
    case["flags"] = {
        "evt_backpressure": "random",
        "spec_backpressure": "random",
        "evt_stalls": stall_windows(rng, build, hops, evt_long, windows),
        "spec_stalls": stall_windows(rng, build, hops, spec_long, windows),
    }
    return case


FALLER = {"name": "faller", "position": [0.2, 1.4], "heading": 90,
          "activities": [{"kind": "fall", "start": -0.985, "duration": 1.0,
                          "direction": "forward"}]}
FALLER = with_earlier_breathing(FALLER)

# Thresholds set for the plant, as in the fall tests
PLANT_SETTINGS = [
    {"name": "CLUTTER", "value": 5},
    {"name": "MOTION", "value": {"on": 0x7000, "off": 0x6E00}},
    {"name": "STILL", "value": {"enter": 0x6C00, "exit": 0x7000}},
    {"name": "STILL_HOPS", "value": 2},
    {"name": "FALL", "value": {"swing": 15, "timeout": 20}},
]


# Writes around a load cycle: the load takes a write one cycle before it, and
# the next load a write in it
LOAD_OFFSETS = [[-1], [0], [-1, 1], [-2, 0], [-3, -1, 1], [-2, 0, 2]]


def random_value(rng, name, build):
    """A value for one register, now and then outside a field's range."""
    half = 2 if build == "small" else 4
    bins = 128 if build == "small" else 256
    if name == "CLUTTER":
        return rng.randint(3, 11)
    if name == "FLOOR":
        return rng.randint(0x5000, 0x7000)
    if name == "MOTION":
        on = rng.randint(0x6800, 0x7400)
        return {"on": on, "off": on - rng.randint(0, 0x400)}
    if name == "STILL":
        enter = rng.randint(0x6400, 0x7000)
        return {"enter": enter, "exit": enter + rng.randint(0, 0x800)}
    if name == "BAND":
        low0, low1 = rng.randint(-64, 0), rng.randint(-64, 0)
        return {"band0_low": low0, "band0_high": low0 + rng.randint(0, 63),
                "band1_low": low1, "band1_high": low1 + rng.randint(0, 63)}
    if name == "FALL":
        return {"swing": rng.randint(5, 30), "timeout": rng.randint(3, 20)}
    if name == "STILL_HOPS":
        return rng.randint(1, 4)
    if name == "GAP_LIMIT":
        return rng.randint(0, 20)
    if name == "TRACK":
        return {"track_en": int(rng.random() < 0.85), "max_det": rng.randint(0, 9),
                "birth": rng.randint(0, 3), "death": rng.randint(1, 4),
                "default_span": rng.randint(0, 9)}
    if name == "CFAR":
        return {"guard": rng.randint(0, 8), "train": rng.randint(0, 15),
                "scale": rng.randint(16, 80)}
    if name == "GATE":
        return {"range": rng.randint(2, 12), "angle": rng.randint(0, 2)}
    if name == "DETECT":
        return {"min_range": rng.randint(2, 8), "peak": rng.randint(0, 8),
                "second": rng.randint(0, 15)}
    if name.startswith("SLOT_CFG"):
        return {"manual": int(rng.random() < 0.8), "range_start": rng.randint(10, bins - 20),
                "span": rng.randint(0, 9), "angle": rng.randint(-half - 1, half)}
    raise ValueError(name)


def writes_case(build, seed, hops, per_hop, manual_slots, tracked_slots):
    """Registers rewritten at random cycles and around the load cycles."""
    rng = random.Random(seed)
    ramps = RAMPS_PER_HOP[build]
    case = {"build": build, "seed": seed, "hops": hops, "spacing": SPACING[build]}
    if build == "small":
        case["scene"] = {"room": "bathroom", "bodies": [WALKERS[1], FALLER]}
        case["auto_slots"] = [{"slot": manual_slots[0], "body": 0, "span": 4}]
    else:
        case["scene"] = {"room": "bedroom", "bodies": LARGE_OCCUPANTS + [FALLER]}
        case["auto_slots"] = [{"slot": slot, "body": index, "span": 6}
                              for index, slot in enumerate(manual_slots[:4])]
    registers = [{"name": "TRACK", "value": {"track_en": 1, "max_det": 4, "birth": 1,
                                             "death": 2, "default_span": 6}}]
    registers += PLANT_SETTINGS
    names = ["CLUTTER", "FLOOR", "MOTION", "STILL", "BAND", "FALL", "STILL_HOPS",
             "GAP_LIMIT", "TRACK", "CFAR", "GATE", "DETECT"]
    names += [f"SLOT_CFG{slot}" for slot in manual_slots + manual_slots + tracked_slots]

    # A manual slot's range start shows in its record, so a load write is seen
    load_names = [f"SLOT_CFG{slot}" for slot in manual_slots] * 3 + names

    # Scatter writes over each hop, and put some next to the load cycle
    for hop in range(1, hops - 1):
        for _ in range(per_hop):
            name = rng.choice(names)
            at = {"hop": hop, "ramp": rng.randrange(ramps), "offset": rng.randrange(SPACING[build])}
            registers.append({"at": at, "name": name, "value": random_value(rng, name, build)})
        if rng.random() < 0.7:
            for offset in rng.choice(LOAD_OFFSETS):
                name = rng.choice(load_names)
                registers.append({"at": {"load": hop + 1, "offset": offset}, "name": name,
                                  "value": random_value(rng, name, build)})
    case["registers"] = registers
    return case


def random_fault(rng, build, ramp):
    """One strobe or sample fault on a ramp."""
    samples = 256 if build == "small" else 512
    kind = rng.choice(["missing", "early", "early", "wrong_tx", "cut_short", "stop", "stray"])
    if kind == "early":
        # An early strobe within the tolerance is accepted
        by = rng.randint(1, 15) if rng.random() < 0.3 else rng.randint(40, 1200)
        return {"type": "early", "ramp": ramp, "by": by}
    if kind == "cut_short":
        return {"type": "cut_short", "ramp": ramp, "keep": rng.randrange(1, samples)}
    if kind == "stop":
        return {"type": "stop", "ramp": ramp, "keep": rng.randrange(samples),
                "count": rng.randint(1, 3)}
    if kind == "stray":
        # Sample sets between the ramp's last sample and the next strobe
        cycle = FIRST_STROBE + ramp * SPACING[build] + samples + rng.randint(20, 400)
        return {"type": "stray", "cycle": cycle, "count": rng.randint(1, 8)}
    return {"type": kind, "ramp": ramp}


def strobes_case(build, seed, hops, per_hop):
    """Strobe faults on random ramps, a hop ending in a gap and a restart, with live tracks."""
    rng = random.Random(seed)
    ramps = RAMPS_PER_HOP[build]
    case = {"build": build, "seed": seed, "hops": hops, "spacing": SPACING[build], "jitter": 6}
    bodies = [WALKERS[0], WALKERS[1], FALLER] if build == "small" else LARGE_OCCUPANTS + [FALLER]
    case["scene"] = {"room": "bathroom" if build == "small" else "bedroom", "bodies": bodies}
    case["registers"] = [
        {"name": "TRACK", "value": {"track_en": 1, "max_det": 8, "birth": 2, "death": 3,
                                    "default_span": 6}},
        {"name": "GATE", "value": {"range": 4, "angle": 1}},
        {"name": "REANCHOR", "value": rng.randint(2, 4)},
        {"name": "GAP_LIMIT", "value": 24},
    ] + PLANT_SETTINGS

    # Draw the faults hop by hop, apart from the hops of the restart and the closing gap
    restart_hop = rng.randint(hops // 2, hops - 2)
    gap_hop = rng.choice([hop for hop in range(1, hops - 1) if hop != restart_hop])
    faults = []
    for hop in range(1, hops - 1):
        if hop == restart_hop:
            continue
        chosen = sorted(rng.sample(range(2, ramps - 2), per_hop))
        faults += [random_fault(rng, build, hop * ramps + ramp) for ramp in chosen]
    faults.append({"type": "missing", "ramp": (gap_hop + 1) * ramps - 1})
    faults.append({"type": "restart", "ramp": restart_hop * ramps + rng.randrange(2, ramps - 2),
                   "shift": rng.randint(300, 1400)})
    case["faults"] = faults

    # The re-anchoring skips one slot, and one more when the strobe's TX does not
    # match, so drop as many ramps at the end to keep the hop count
    case["extra_ramps"] = -1 if build == "small" else -2
    return case


def mixed_case(build, seed, hops):
    """Register writes, strobe faults and sink stalls in one run."""
    rng = random.Random(seed)
    if build == "small":
        case = writes_case(build, rng.randrange(1000), hops, 2, [1], [0])
    else:
        case = writes_case(build, rng.randrange(1000), hops, 3, [4, 5, 6, 7], [0, 1])
    faults = strobes_case(build, rng.randrange(1000), hops, 2)
    stalls = stall_case(build, rng.randrange(1000), hops, 9 if build == "small" else 3, 2, 6)
    case["seed"] = seed
    case["jitter"] = faults["jitter"]
    case["faults"] = faults["faults"]
    case["extra_ramps"] = faults["extra_ramps"]
    case["registers"] += [write for write in faults["registers"] if write["name"] == "REANCHOR"]
    case["flags"] = stalls["flags"]
    return case


def runs_case(build, seed, hops, stops):
    """CTRL.ENABLE cleared and set again at random cycles, with stalled sinks."""
    rng = random.Random(seed)
    ramps = RAMPS_PER_HOP[build]
    case = stall_case(build, rng.randrange(1000), hops, 4 if build == "small" else 2, 2, 6)
    case["seed"] = seed
    case["scene"]["bodies"] = case["scene"]["bodies"] + [FALLER]
    case["registers"] = case.get("registers", []) + [
        {"name": "TRACK", "value": {"track_en": 1, "max_det": 8, "birth": 1, "death": 2,
                                    "default_span": 6}},
    ] + PLANT_SETTINGS

    # Stop in a random ramp of every few hops and start again up to two hops later
    hop = 1
    for _ in range(stops):
        hop += rng.randint(1, 3)
        if hop >= hops - 3:
            break
        # Stop half of the time in the middle of an acquisition
        samples = 256 if build == "small" else 512
        offset = rng.randrange(SPACING[build]) if rng.random() < 0.5 else rng.randint(2, samples - 1)
        at = {"hop": hop, "ramp": rng.randrange(ramps), "offset": offset}
        delay = rng.randint(SPACING[build] * 2, SPACING[build] * ramps * 2)
        case["registers"].append({"at": at, "name": "CTRL", "value": 0})
        case["registers"].append({"at": dict(at, offset=at["offset"] + delay), "name": "CTRL",
                                  "value": 1})
        hop += 2
    return case


def timeline_case(build, seed, hops, per_hop):
    """Strobe faults while the tolerance and the re-anchoring length are rewritten."""
    rng = random.Random(seed)
    ramps = RAMPS_PER_HOP[build]
    case = strobes_case(build, rng.randrange(1000), hops, per_hop)
    case["seed"] = seed

    # Keep the tolerance below half the spacing less one ramp of samples
    samples = 256 if build == "small" else 512
    widest = SPACING[build] // 2 - samples - 1
    for hop in range(1, hops - 1):
        for _ in range(2):
            at = {"hop": hop, "ramp": rng.randrange(ramps), "offset": rng.randrange(SPACING[build])}
            if rng.random() < 0.7:
                value = rng.choice([rng.randint(7, 40), rng.randint(41, widest)])
                case["registers"].append({"at": at, "name": "RAMP_TOL", "value": value})
            else:
                case["registers"].append({"at": at, "name": "REANCHOR", "value": rng.randint(1, 5)})
    return case


def coincide_case(build, seed, hops, per_hop):
    """Strobes and sample sets that share a cycle, without jitter."""
    rng = random.Random(seed)
    ramps = RAMPS_PER_HOP[build]
    samples = 256 if build == "small" else 512
    spacing = SPACING[build]
    case = stall_case(build, rng.randrange(1000), hops, 1, 1, 1)
    case["seed"] = seed
    del case["flags"]
    faults = []
    for hop in range(1, hops - 1):
        for ramp in sorted(rng.sample(range(2, ramps - 2), per_hop)):
            ramp += hop * ramps
            strobe = FIRST_STROBE + ramp * spacing
            kind = rng.randrange(4)
            if kind == 0:
                # A stray strobe on the last sample set of the ramp before
                faults.append({"type": "early", "ramp": ramp, "by": spacing - samples})
            elif kind == 1:
                # A stray strobe a few sample sets before it
                faults.append({"type": "early", "ramp": ramp,
                               "by": spacing - samples + rng.randint(1, 4)})
            elif kind == 2:
                # A stray sample set with an accepted strobe
                faults.append({"type": "stray", "cycle": strobe - rng.randint(0, 2),
                               "count": rng.randint(1, 3)})
            else:
                # A sample set with the strobe of a ramp after a missing one
                faults.append({"type": "missing", "ramp": ramp})
                faults.append({"type": "stray", "cycle": strobe + spacing, "count": 1})
    case["faults"] = faults
    return case


def status_case(build, seed, hops, per_hop):
    """Status clears and interrupt enables written between faults, and a saturated counter."""
    rng = random.Random(seed)
    ramps = RAMPS_PER_HOP[build]
    spacing = SPACING[build]
    samples = 256 if build == "small" else 512
    case = strobes_case(build, rng.randrange(1000), hops, per_hop)
    case["seed"] = seed
    faults = [fault for fault in case["faults"] if fault["type"] != "restart"]
    case["extra_ramps"] = 0

    # Two bursts of stray sample sets, each long enough to saturate STRAY
    burst = 80000
    first = FIRST_STROBE + (2 * ramps + 4) * spacing + samples + 20
    second = FIRST_STROBE + ((hops - 4) * ramps + 4) * spacing + samples + 20
    faults += [{"type": "stray", "cycle": first, "count": burst},
               {"type": "stray", "cycle": second, "count": burst}]
    case["faults"] = faults

    # Write only in ramps with no fault and no stray set next to them, and clear of
    # the releases at the start of a hop
    busy = set()
    for fault in faults:
        if fault["type"] == "stray":
            low = (fault["cycle"] - FIRST_STROBE) // spacing
            high = (fault["cycle"] + fault["count"] - FIRST_STROBE) // spacing
            busy.update(range(low - 1, high + 2))
        else:
            busy.update(range(fault["ramp"] - 1, fault["ramp"] + fault.get("count", 1) + 1))
    quiet = [ramp for ramp in range(ramps, (hops - 1) * ramps)
             if ramp not in busy and ramp % ramps > 2]
    after_first = [ramp for ramp in quiet if first + burst < FIRST_STROBE + ramp * spacing < second]
    chosen = set(rng.sample(quiet, min(len(quiet), 3 * (hops - 2)))) | {after_first[0]}
    for ramp in sorted(chosen):
        at = {"hop": ramp // ramps, "ramp": ramp % ramps, "offset": rng.randint(100, 400)}
        if ramp == after_first[0]:
            case["registers"].append({"at": at, "name": "ERR_STATUS", "value": 0xFFF})
            continue
        name = rng.choice(["ERR_STATUS", "ERR_STATUS", "IRQ_STATUS", "IRQ_ENABLE"])
        value = rng.randrange(1 << 12) if name == "ERR_STATUS" else rng.randrange(16)

        # Leave the second burst's count standing to the end
        if name == "ERR_STATUS" and FIRST_STROBE + ramp * spacing > second:
            value &= ~(1 << 5)
        case["registers"].append({"at": at, "name": name, "value": value})
    return case


def alarm_case(build, seed, hops, per_hop):
    """A fall in manual slot 0 reaches the alarm while the other slots and the
    registers that leave its events alone are rewritten."""
    rng = random.Random(seed)
    ramps = RAMPS_PER_HOP[build]
    slots = 2 if build == "small" else 8
    faller = {"name": "faller", "position": [0.1, 1.3], "heading": 90,
              "activities": [{"kind": "fall", "start": -0.977, "duration": 1.0,
                              "direction": "forward"}]}
    faller = with_earlier_breathing(faller)
    bodies = [faller, WALKERS[0]] if build == "small" else [faller] + LARGE_OCCUPANTS[1:]
    case = {"build": build, "seed": seed, "hops": hops, "spacing": SPACING[build],
            "scene": {"room": "bathroom" if build == "small" else "bedroom", "bodies": bodies},
            "auto_slots": [{"slot": 0, "body": 0, "span": 8}]}
    case["registers"] = [{"name": "TRACK", "value": {"track_en": 1, "max_det": 4, "birth": 1,
                                                     "death": 2, "default_span": 6}}]
    case["registers"] += PLANT_SETTINGS
    names = ["TRACK", "CFAR", "GATE", "DETECT", "BAND", "GAP_LIMIT"]
    names += [f"SLOT_CFG{slot}" for slot in range(1, slots)] * 2
    for hop in range(1, hops - 1):
        writes = [{"hop": hop, "ramp": rng.randrange(ramps), "offset": rng.randrange(SPACING[build])}
                  for _ in range(per_hop)]
        if rng.random() < 0.7:
            writes += [{"load": hop + 1, "offset": offset} for offset in rng.choice(LOAD_OFFSETS)]
        for at in writes:
            name = rng.choice(names)
            value = random_value(rng, name, build)
            if name == "TRACK":
                value["track_en"] = 1
            if name == "GAP_LIMIT":
                value = rng.randint(1, 20)
            case["registers"].append({"at": at, "name": name, "value": value})
    return case


# FIFO sizes, decision latency and column entry of the specification
SAMPLES = {"small": 256, "large": 512}
SLOTS = {"small": 2, "large": 8}
L_DEC = {"small": 2432, "large": 5120}
COLUMN_ENTRY = {"small": 1603, "large": 3130}
FIFO_BEATS = {"evt": 64, "spec": {"small": 512, "large": 2048}}


def hop_end(build, spacing, first_ramp, hop):
    """T_end of a hop of a run whose slot 0 is ramp first_ramp, one sample set a cycle."""
    ramps = RAMPS_PER_HOP[build]
    return FIRST_STROBE + (first_ramp + (hop + 1) * ramps - 1) * spacing + SAMPLES[build]


def entries(build, spacing, first_ramp, hops, sink):
    """Entry cycles of the records or columns (every slot live) of hops, on time."""
    out = []
    for hop in hops:
        t_end = hop_end(build, spacing, first_ramp, hop)
        for slot in range(SLOTS[build]):
            if sink == "evt":
                out.append(t_end + L_DEC[build] - 1 + 4 * slot)
            else:
                out.append(t_end + COLUMN_ENTRY[build] + 128 * slot)
    return out


class Stalls:
    """Ready bursts of a sink that is otherwise stalled, placed against FIFO fills."""

    def __init__(self, build, sink, items):
        self.size = FIFO_BEATS[sink] if sink == "evt" else FIFO_BEATS[sink][build]
        self.beats = 4 if sink == "evt" else 130
        self.delay = RECORD_DELAY if sink == "evt" else COLUMN_DELAY
        self.items = items
        self.bursts = []

    def windows(self, end):
        edges, first = [], 0
        for low, high in sorted(self.bursts):
            if low > first:
                edges.append([first, low])
            first = high
        edges.append([first, end])
        return edges

    def fates(self, end, extra=()):
        items = sorted([(entry, self.beats) for entry in self.items] + list(extra))
        return items, run_fifo(items, self.size, self.delay, Sink(self.windows(end)))

    def held(self, cycle, end):
        items, fates = self.fates(end, [(cycle, 0)])
        return fates[items.index((cycle, 0))][1]

    def end_edge(self, entry, target, shift, end):
        """Ready from before entry so that target beats are held at entry, moved by shift."""
        drain = self.held(entry - 1, end) - target
        if drain < 0:
            raise ValueError(f"entry {entry}: only {drain + target} beats held")
        self.bursts.append((entry - drain + shift, entry + 2))

    def start_edge(self, entry, target, shift, end):
        """A window that starts with target beats held, moved by shift, before entry."""
        drain = self.held(entry - 1, end) - target
        if drain < 0:
            raise ValueError(f"entry {entry}: only {drain + target} beats held")
        self.bursts.append((entry - 300, entry - 300 + drain + shift))

    def check(self, entry, fate, held, end):
        items, fates = self.fates(end)
        seen = fates[items.index((entry, self.beats))]
        if seen[0] != fate or seen[1] != held:
            raise ValueError(f"entry {entry}: {seen[0]} with {seen[1]} held, aimed at {fate} with {held}")


def edge_probes(stalls, probe_entries, end):
    """Windows that end and start with the FIFO one item from full, and edges at an entry."""
    room = stalls.size - stalls.beats
    plan = [("end", room, 0, "kept", room), ("end", room, 1, "dropped", room + 1),
            ("start", room, 0, "kept", room), ("start", room, -1, "dropped", room + 1)]
    for shift, fate, held in ((-1, "kept", room), (0, "dropped", room + 1), (1, "dropped", room + 1)):
        plan.append(("entry", room + 1, shift, fate, held))
    for entry, (kind, target, shift, fate, held) in zip(probe_entries, plan):
        if kind == "end":
            stalls.end_edge(entry, target, shift, end)
        elif kind == "start":
            stalls.start_edge(entry, target, shift, end)
        else:
            # Fill to one beat more than an item's room, then end the window at the entry
            stalls.start_edge(entry, target, 0, end)
            stalls.bursts.append((entry + shift, entry + 2))
        stalls.check(entry, fate, held, end)
    return len(plan)


def edge_case(build, seed, spacing):
    """Stall windows of both sinks placed beat by beat against the entry cycles."""
    ramps = RAMPS_PER_HOP[build]
    slots = SLOTS[build]
    fill = {"evt": 64 // (4 * slots), "spec": 2}
    first_probe = max(fill.values())
    hops = first_probe + 8
    case = {"build": build, "seed": seed, "hops": hops, "spacing": spacing, "tol": 16}
    add_occupants(case, build)
    end = hop_end(build, spacing, 0, hops - 1) - ramps * spacing // 2
    case["flags"] = {"paced": True}
    for sink in ("evt", "spec"):
        items = entries(build, spacing, 0, range(hops), sink)
        stalls = Stalls(build, sink, items)
        probes = [items[hop * slots] for hop in range(first_probe, hops)]
        count = edge_probes(stalls, probes, end)
        print(f"stress cases: {build} {sink}: {count} edges on hops {first_probe} to "
              f"{first_probe + count - 1}", flush=True)
        case["flags"][f"{sink}_stalls"] = stalls.windows(end)
    return case


def reset_stall_case(build, seed, spacing, reset_hop, hops):
    """A reset inside a stall window of both sinks, with an item partly taken on each."""
    ramps = RAMPS_PER_HOP[build]
    slots = SLOTS[build]
    case = edge_case(build, seed, spacing)
    case["hops"] = hops
    case["flags"] = {"paced": True}
    reset = FIRST_STROBE + (reset_hop * ramps + 1) * spacing + (200 if build == "small" else 312)
    case["reset"] = {"hop": reset_hop, "ramp": 1, "offset": reset - FIRST_STROBE
                     - (reset_hop * ramps + 1) * spacing, "restart": True}

    # The new run anchors on the first TX0 strobe after its start, two ramps after the reset
    restart_ramp = reset_hop * ramps + 2
    new_hops = hops - reset_hop
    for sink in ("evt", "spec"):
        before = entries(build, spacing, 0, range(reset_hop), sink)
        after = entries(build, spacing, restart_ramp, range(new_hops), sink)
        first_beat = before[0] + (RECORD_DELAY if sink == "evt" else COLUMN_DELAY)

        # Take one beat of a record or ten of a column, then stall through the reset and
        # past as many new items as would overflow the FIFO if the old ones still counted
        taken = 1 if sink == "evt" else 10
        last = {"evt": {"small": 8, "large": 16}, "spec": {"small": 4, "large": 16}}[sink][build]
        windows = [[0, first_beat - 10], [first_beat + taken, after[last] + 200]]
        case["flags"][f"{sink}_stalls"] = windows
        print(f"stress cases: {build} {sink}: stalled from cycle {first_beat + taken} to "
              f"{after[last] + 200}, reset at cycle {reset}", flush=True)
    return case


CASE_MAKERS = {
    "small_stress_stall": lambda: stall_case("small", 303, 24, 9, 2, 8),
    "large_stress_stall": lambda: stall_case("large", 306, 12, 3, 2, 7),
    "small_stress_writes": lambda: writes_case("small", 311, 20, 3, [1], [0]),
    "small_stress_strobes": lambda: strobes_case("small", 321, 12, 3),
    "large_stress_strobes": lambda: strobes_case("large", 322, 10, 4),
    "small_stress_mixed": lambda: mixed_case("small", 333, 24),
    "large_stress_mixed": lambda: mixed_case("large", 332, 12),
    "small_stress_runs": lambda: runs_case("small", 355, 24, 4),
    "large_stress_runs": lambda: runs_case("large", 342, 14, 3),
    "small_stress_timeline": lambda: timeline_case("small", 351, 12, 3),
    "large_stress_timeline": lambda: timeline_case("large", 352, 10, 3),
    "small_stress_coincide": lambda: coincide_case("small", 361, 10, 3),
    "large_stress_coincide": lambda: coincide_case("large", 362, 6, 4),
    "small_stress_status": lambda: status_case("small", 371, 14, 2),
    "large_stress_status": lambda: status_case("large", 372, 10, 3),
    "small_stress_alarm": lambda: alarm_case("small", 381, 16, 2),
    "large_stress_alarm": lambda: alarm_case("large", 382, 18, 3),
    "large_stress_writes": lambda: writes_case("large", 313, 12, 4, [4, 5, 6, 7], [0, 1]),
    "small_stall_edges": lambda: edge_case("small", 391, 2400),
    "large_stall_edges": lambda: edge_case("large", 392, 2800),
    "small_stall_reset": lambda: reset_stall_case("small", 393, 2400, 4, 10),
    "large_stall_reset": lambda: reset_stall_case("large", 394, 3700, 3, 6),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    args = parser.parse_args()
    for name in args.names or CASE_MAKERS:
        path = CASES / f"{name}.json"
        path.write_text(json.dumps(CASE_MAKERS[name](), indent=2) + "\n")
        print(f"stress cases: wrote {path.name}", flush=True)


if __name__ == "__main__":
    main()
