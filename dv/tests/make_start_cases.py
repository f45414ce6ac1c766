#!/usr/bin/env python3
"""Write the top-level cases of run starts at the fall of BUSY after a stop"""

import argparse
import json
from pathlib import Path

CASES = Path(__file__).resolve().parent / "cases"

N = {"small": 256, "large": 512}
SLOTS = {"small": 2, "large": 8}
CHANNELS = {"small": 4, "large": 8}
NUM_TX = {"small": 1, "large": 2}
RAMPS_PER_HOP = {"small": 16, "large": 32}
K_CLUT = {"small": 38, "large": 45}
SPACING = {"small": 2400, "large": 3000}
FIRST_STROBE = 64

# Cycles from a stop in a chirp's read-out to the chirp's last sample set
READ_OUT_STOP = 100

# Idle cycles between the fall of BUSY and a start written after it
IDLE_START = 40

# Hop-end events of the gap hops of the held-state cases, from the anchoring strobe:
# hop h ends GAP_END + h GAP_HOP cycles after it in the paced model. The
# windows wait for the beamformer, so the cycles must be taken from the model
# again when the timing rules change.
GAP_SPACING = 60
GAP_END = {"small": 1101, "large": 6065}
GAP_HOP = {"small": 2373, "large": 11077}

REFLECTOR = {"position": [0.4, 1.6, 1.0], "reflectivity": 0.8, "vibration": 0.0004,
             "frequency": 37.0}


def decision_latency(build):
    return 6 * N[build] + 192 * SLOTS[build] + 512


def bf_pass(build):
    """Cycles of one beamformer pass over every slot."""
    return SLOTS[build] * (8 * CHANNELS[build] + 8) + 23


def strobe(build, ramp):
    return FIRST_STROBE + ramp * SPACING[build]


def last_sample(cycle, build):
    """Cycle of the N-th sample set of a ramp whose strobe is in cycle, one set a cycle."""
    return cycle + N[build]


def hop_end_fall(build, stop):
    """BUSY falls L_DEC + 4S - 1 cycles after a stop in the cycle of a hop-end event."""
    return stop + decision_latency(build) + 4 * SLOTS[build] - 1


def read_out_fall(build, t0):
    """Fall of BUSY after a stop in the read-out of a chirp whose last sample set is in t0.

    The chirp is admitted in a = t0 + 2 and reaches the beamformer in
    d = a + 4N + K_CLUT - 1. In the small build it completes its slow-time
    sample, whose pass ends in v = d + 1 + S (8C + 8) + 23, so BUSY falls in
    v + 2. In the large build it is a TX0 chirp, so BUSY falls in d + 10.
    """
    d = t0 + 2 + 4 * N[build] + K_CLUT[build] - 1
    if NUM_TX[build] == 1:
        return d + 1 + bf_pass(build) + 2
    return d + 10


def first_after(build, cycle):
    """First TX0 ramp of the grid whose strobe comes after cycle."""
    ramp = 0
    while strobe(build, ramp) <= cycle:
        ramp += NUM_TX[build]
    return ramp


def status_reads(run, fall_after_stop, gap, last):
    """Back-to-back STATUS reads set up from gap cycles after the stop, ending last cycles after
    the fall of BUSY, with the parity that the last one fixes."""
    first = last - 2 * ((fall_after_stop + last - gap) // 2)
    return {"name": "STATUS", "from": {"fall": run, "offset": first},
            "to": {"fall": run, "offset": last}}


def read_at(name, kind, run, offset):
    return {"name": name, "at": {kind: run, "offset": offset}}


def start_track(build):
    """Three runs of one tracked hop, each stopped in the cycle of its hop-end event.

    The first stop is followed by back-to-back STATUS reads through the fall
    of BUSY and an idle start. The other two are followed at once by a start
    that waits for the fall, read with its access phase in the fall and one
    cycle before it.
    """
    ramps = RAMPS_PER_HOP[build]
    slots = SLOTS[build]
    case = {"build": build, "seed": 61, "spacing": SPACING[build],
            "scene": {"room": "bathroom", "targets": [REFLECTOR]},
            "registers": [
                {"name": "TRACK", "value": {"track_en": 1, "max_det": 8, "birth": 1, "death": 2,
                                            "default_span": 6}},
                {"name": "SLOT_CFG0", "value": {"manual": 1, "range_start": 48, "span": 6,
                                                "angle": 0}}],
            "flags": {"paced": 1}, "reads": []}
    writes = case["registers"]
    reads = case["reads"]
    starts = []
    first = 0
    for run in range(3):
        last = first + ramps
        stop = last_sample(strobe(build, last - 1), build)
        fall = hop_end_fall(build, stop)
        writes.append({"at": stop, "name": "CTRL", "value": 0})
        if run == 0:
            # BUSY high in every read set up before its fall, low from it on
            reads.append(status_reads(run, fall - stop, 2, 4))
            start = fall + IDLE_START + 1
            writes.append({"at": start - 1, "name": "CTRL", "value": 1})
        elif run == 1:
            # Start written while busy: the read whose access phase is the fall sees RUNNING
            writes.append({"at": stop + 2, "name": "CTRL", "value": 1})
            reads.append(status_reads(run, fall - stop, 4, -1))
            start = fall
        else:
            # The same, with the last read one cycle earlier, so START_PENDING is still high
            writes.append({"at": stop + 2, "name": "CTRL", "value": 1})
            reads.append(status_reads(run, fall - stop, 4, -2))
            start = fall

        # Every slot's table right after the start, a different slot first each time
        for index in range(slots):
            slot = (index + run) % slots
            reads.append(read_at(f"SLOT_STATE{slot}", "start", run + 1, 1 + 2 * index))
        starts.append(start)
        first = first_after(build, start)

    # Leave the last run without ramps, so that every run with ring samples has its columns,
    # and stop it after its reads
    case["hops"] = 4
    case["extra_ramps"] = last - 4 * ramps
    case["end"] = starts[-1] + 4 * slots + 100
    case["flags"]["starts"] = " ".join(str(cycle) for cycle in starts)
    return case


def start_read_out(build):
    """Two runs stopped in the read-out of a chirp, each followed by a start that waits for BUSY.

    The first start is read with its access phase in the fall of BUSY, the
    second one cycle earlier and then in its start cycle. A TX0 strobe in each
    start cycle must be ignored, and the ramp in the next cycle anchors the new
    run. STATUS reads set up in the cycle of that strobe and in the cycles
    after it give ANCHORED.
    """
    num_tx = NUM_TX[build]
    per_run = 2 * num_tx + 1
    case = {"build": build, "seed": 62, "spacing": SPACING[build],
            "scene": {"room": "bathroom", "targets": [REFLECTOR]},
            "registers": [
                {"name": "SLOT_CFG0", "value": {"manual": 1, "range_start": 48, "span": 6,
                                                "angle": 0}}],
            "faults": [], "flags": {"paced": 1}, "reads": []}
    writes = case["registers"]
    reads = case["reads"]
    starts = []
    anchor = strobe(build, 0)
    first = 0
    for run in range(2):
        # Stop in the read-out of the last chirp, TX0 of a slow-time sample in the large build
        t0 = last_sample(anchor + (per_run - 1) * SPACING[build], build)
        stop = t0 + READ_OUT_STOP
        fall = read_out_fall(build, t0)
        writes.append({"at": stop, "name": "CTRL", "value": 0})
        writes.append({"at": stop + 2, "name": "CTRL", "value": 1})
        if run == 0:
            reads.append(status_reads(run, fall - stop, 4, -1))
            reads.append(read_at("STATUS", "start", run + 1, 1))
            reads.append(read_at("STATUS", "start", run + 1, 3))
        else:
            reads.append(status_reads(run, fall - stop, 4, -2))
            reads.append(read_at("STATUS", "start", run + 1, 0))
            reads.append(read_at("STATUS", "start", run + 1, 2))

        # A TX0 strobe in the start cycle, then the ramps of the next run from the cycle after it
        first += per_run
        due = anchor + per_run * SPACING[build]
        anchor = fall + 1
        case["faults"].append({"type": "strobe", "cycle": fall, "tx": 0})
        case["faults"].append({"type": "restart", "ramp": first, "shift": anchor - due})
        starts.append(fall)

    # Two slow-time samples in the last run, stopped at the end of the stimulus
    total = first + 2 * num_tx
    case["hops"] = 1
    case["extra_ramps"] = total - RAMPS_PER_HOP[build]
    case["flags"]["starts"] = " ".join(str(cycle) for cycle in starts)
    return case


def slot_cfg(slot, manual):
    value = {"manual": manual, "range_start": 10 + 12 * slot, "span": 1 + slot % 4,
             "angle": slot % 2}
    return f"SLOT_CFG{slot}", value


def start_held(build, plans):
    """Runs of gap hops that leave slots held, each stopped at a hop end and started again.

    Every ramp slot after the anchoring ramp is a gap, so every column is
    valid with 128 gap samples and an energy of 0. With MOTION_ON 0,
    FALL_SWING 0, STILL_ENTER 1 and STILL_HOPS 1, a slot live from hop 0
    is in MOTION at hop 7, CANDIDATE at hop 8, STILL_CHECK at hop 9 and ALARM
    at hop 10. The k-th slot made manual during a run, in hop k, is live from
    hop k + 2. Each plan gives the hops of a run, its slots live from hop 0,
    those made manual during it and the slot read first after the start that
    follows it. In a run of 12 hops MOTION_ON of 1 from hop 11 keeps ALARM.
    """
    slots = SLOTS[build]
    ramps = RAMPS_PER_HOP[build]
    registers = [
        {"name": "MOTION", "value": {"on": 0, "off": 0}},
        {"name": "STILL", "value": {"enter": 1, "exit": 0xFFFF}},
        {"name": "STILL_HOPS", "value": 1},
        {"name": "FALL", "value": {"swing": 0, "timeout": 150}},
        {"name": "GAP_LIMIT", "value": 255}]
    early, late, _ = plans[0][1:]
    registers += [{"name": n, "value": v} for n, v in (slot_cfg(slot, 1) for slot in early)]
    case = {"build": build, "seed": 64, "spacing": GAP_SPACING, "tol": 2,
            "scene": {"room": "bathroom", "targets": []},
            "registers": registers, "faults": [], "flags": {"paced": 1}, "reads": []}
    reads = case["reads"]
    starts = []
    anchor = strobe(build, 0)
    first = 0
    total = 0
    for run, (hops, early, late, read_first) in enumerate(plans):
        hop_end = [anchor + GAP_END[build] + h * GAP_HOP[build] for h in range(hops)]
        total += hops

        # Slots live from hop 2, and ALARM kept from hop 11
        for order, slot in enumerate(late):
            name, value = slot_cfg(slot, 1)
            registers.append({"at": hop_end[order] - 100, "name": name, "value": value})
        if hops > 11:
            registers.append({"at": hop_end[10] - 100, "name": "MOTION", "value": {"on": 1, "off": 0}})

        # Stop in the last hop end and start at once, so the start waits for BUSY
        stop = hop_end[-1]
        start = hop_end_fall(build, stop)
        registers.append({"at": stop, "name": "CTRL", "value": 0})
        registers.append({"at": stop + 2, "name": "CTRL", "value": 1})

        # The next run has its late slots free at its start
        if run + 1 < len(plans):
            cycle = stop + 6
            if hops > 11:
                registers.append({"at": cycle, "name": "MOTION", "value": {"on": 0, "off": 0}})
                cycle += 2
            for slot in plans[run + 1][2]:
                name, value = slot_cfg(slot, 0)
                registers.append({"at": cycle, "name": name, "value": value})
                cycle += 2

        # Held states before the start, then the rebuilt table from the cycle after it
        before = [slot for slot in range(slots) if slot != read_first][:2] + [read_first]
        offset = -1 - 2 * len(before)
        reads.append(read_at("ALARM_SLOTS", "start", run + 1, offset))
        for slot in before:
            offset += 2
            reads.append(read_at(f"SLOT_STATE{slot}", "start", run + 1, offset))
        after = [read_first] + [slot for slot in range(slots) if slot != read_first]
        for index, slot in enumerate(after):
            reads.append(read_at(f"SLOT_STATE{slot}", "start", run + 1, 1 + 2 * index))
        reads.append(read_at("ALARM_SLOTS", "start", run + 1, 1 + 2 * slots))
        starts.append(start)

        # One anchoring ramp, cut short by the next window, and no ramp after it
        following = first + 16 * ramps
        if run + 1 < len(plans):
            next_anchor = start + 10
            case["faults"].append({"type": "stop", "ramp": first, "keep": N[build],
                                   "count": following - first})
            case["faults"].append({"type": "restart", "ramp": following,
                                   "shift": next_anchor - (anchor + (following - first) * GAP_SPACING)})
            anchor, first = next_anchor, following
        else:
            case["faults"].append({"type": "stop", "ramp": first, "keep": N[build],
                                   "count": following - first})

    # The last run gets no ramp and is stopped after its reads
    case["hops"] = total + 1
    case["extra_ramps"] = first + 16 * ramps - case["hops"] * ramps
    case["end"] = starts[-1] + 4 * slots + 200
    case["flags"]["starts"] = " ".join(str(cycle) for cycle in starts)
    return case


CASE_MAKERS = {
    "small_start_track": lambda: start_track("small"),
    "large_start_track": lambda: start_track("large"),
    "small_start_read_out": lambda: start_read_out("small"),
    "large_start_read_out": lambda: start_read_out("large"),
    "small_start_held": lambda: start_held("small", [(11, [0], [1], 0), (10, [1], [0], 1),
                                                    (11, [1], [0], 0)]),
    "large_start_held": lambda: start_held("large", [(12, [0], [1, 2], 0)]),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to write (default: all)")
    args = parser.parse_args()
    for name in args.names or CASE_MAKERS:
        case = CASE_MAKERS[name]()
        path = CASES / f"{name}.json"
        path.write_text(json.dumps(case, indent=2) + "\n")
        print(f"wrote {path.relative_to(CASES.parents[2])}")


if __name__ == "__main__":
    main()
