#!/usr/bin/env python3
"""Write the top-level timeline cases of the restart, window-age, queue-hold and descriptor-room rules"""

import argparse
import json
import sys
from pathlib import Path

CASES = Path(__file__).resolve().parent / "cases"
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "plant"))
from body import with_earlier_breathing  # noqa: E402

N = {"small": 256, "large": 512}
SLOTS = {"small": 2, "large": 8}
CHANNELS = {"small": 4, "large": 8}
RAMPS_PER_HOP = {"small": 16, "large": 32}
MIN_SPACING = {"small": 1920, "large": 2761}
K_CLUT = {"small": 38, "large": 45}
FIRST_STROBE = 64

# Spacings of the descriptor-queue cases. At 556 the slots that wait for room
# in the clutter filter are gaps, at 540 the chirps of slots 30 and 68 wait as
# well, 43 cycles each in the paced model.
DESC_SPACING = 556
DESC_CHIRP_SPACING = 540

# Ramps at 556 before the stop and the cycles from the last strobe to it, so
# that the stop comes while slot 71 waits for room in the paced model
DESC_STOP = (38, 700)

# Strobes of the late-window cases as (cycle, TX index, sample sets). Each cycle
# is the opening cycle of a held window after E(k) + TOL in the paced model's
# timeline of the strobes before it, or one cycle before or after such an
# opening for an EARLY strobe. A change to the stimulus before a strobe moves
# the openings after it, so the cycles must be taken from the model again.
LATE_STROBES = {
    "small": [(855, 0, 32), (1060, 0, 0), (1061, 0, 32), (1267, 0, 32), (1473, 1, 0),
              (1576, 0, 32), (2507, 0, 32), (2714, 0, 0), (2816, 0, 32)],
    "large": [(1333, 0, 32), (1932, 1, 0), (1934, 1, 32), (2531, 0, 0), (3129, 0, 0),
              (3130, 0, 32), (3732, 1, 32), (4329, 1, 0), (4930, 0, 0), (5526, 0, 32)],
}
LATE_HOPS = {"small": 2, "large": 1}

# Stop after the last hop's end and before the next window opens
LATE_END = {"small": 3600, "large": 6300}

WALKER = with_earlier_breathing(
    {"name": "resident", "position": [0.3, 2.2], "heading": 60,
     "activities": [{"kind": "walk", "start": 0.0, "duration": 2.0, "speed": 0.9}]})


def base(build, seed, hops):
    return {"build": build, "seed": seed, "hops": hops,
            "scene": {"room": "bedroom", "bodies": [WALKER]}}


def decision_latency(build):
    return 6 * N[build] + 192 * SLOTS[build] + 512


def bf_pass(build):
    """Cycles of one beamformer pass over every slot."""
    return SLOTS[build] * (8 * CHANNELS[build] + 8) + 23


def busy_bound(build, drain):
    """Twice the fall of BUSY at the minimum spacing plus `drain` cycles."""
    return 2 * (decision_latency(build) + 4 * SLOTS[build] - 1 + drain)


def tx_restart(build):
    """Two hops of ramps, one slot without a ramp, then the TX sequence restarts on the grid."""
    ramps = RAMPS_PER_HOP[build]
    case = base(build, 81, 10)
    case.update({"spacing": MIN_SPACING[build] + 200, "tol": 64,
                 "auto_slots": [{"slot": 0, "body": 0, "span": 6}],
                 "faults": [{"type": "stop", "ramp": 2 * ramps - 1, "keep": N[build], "count": 2},
                            {"type": "restart", "ramp": 2 * ramps + 1, "shift": 0}]})

    # Drop the last ramp, which the re-anchoring moves into the next hop
    case["extra_ramps"] = -1
    return case


def long_spacing(build):
    """The widest spacing: one anchoring ramp, then a strobe three cycles after slot 1's window."""
    spacing, tol = 0xFFFFF, 2
    case = base(build, 82, 1)
    case.update({"spacing": spacing, "tol": tol,
                 "auto_slots": [{"slot": 0, "body": 0, "span": 6}],
                 "faults": [{"type": "early", "ramp": 1, "by": -(tol + 4)},
                            {"type": "stop", "ramp": 1, "keep": N[build],
                             "count": RAMPS_PER_HOP[build] - 1}],
                 "end": FIRST_STROBE + spacing + tol + 4 + N[build] + 2000})
    return case


def gap_phase(build, seed, hops, absent):
    """Every slot manual, one anchoring ramp at spacing 60, then `absent` ramps without strobes."""
    case = base(build, seed, hops)
    case.update({"spacing": 60, "tol": 2,
                 "auto_slots": [{"slot": slot, "body": 0, "span": 1 + slot % 8}
                                for slot in range(SLOTS[build])],
                 "faults": [{"type": "stop", "ramp": 0, "keep": N[build], "count": absent + 1}],
                 "flags": {"paced": 1}})
    return case


def bf_overflow(build):
    """Three hops of gaps every 60 cycles, then the minimum spacing plus 100 and six hops of ramps."""
    ramps = RAMPS_PER_HOP[build]
    case = gap_phase(build, 83, 9, 3 * ramps - 1)
    case["spacing_changes"] = [{"ramp": 3 * ramps, "spacing": MIN_SPACING[build] + 100}]
    at = FIRST_STROBE + 60 * 2 * ramps
    case["registers"] = [{"at": at, "name": "RAMP_SPACING", "value": MIN_SPACING[build] + 100},
                         {"at": at + 4, "name": "RAMP_TOL", "value": 64},
                         {"at": at + 8, "name": "REANCHOR", "value": 2}]
    case["flags"]["final_slot_state"] = 1
    return case


def bf_overflow_stop(build):
    """Gaps every 60 cycles, a stop after 100 of them, BUSY polled, then a new start."""
    hops = -(-100 // RAMPS_PER_HOP[build]) + 2
    case = gap_phase(build, 84, hops, hops * RAMPS_PER_HOP[build] - 1)
    case["end"] = FIRST_STROBE + 60 * 100

    # Bound the fall of BUSY by the worst case at the minimum spacing plus nine
    # beamformer passes for the held samples, doubled, as the specification
    # gives no figure below the minimum spacing
    case["flags"]["busy_bound"] = busy_bound(build, 9 * bf_pass(build))
    return case


def late_window(build):
    """Gaps every 60 cycles, with strobes placed on the opening cycles of late held windows."""
    ramps = RAMPS_PER_HOP[build]
    hops = LATE_HOPS[build]
    case = gap_phase(build, 85, hops, hops * ramps - 1)
    num_tx = ramps // 16

    # Move one ramp onto each strobe cycle and leave out the ramps after the last
    faults = []
    strobes = LATE_STROBES[build]
    for ramp, (cycle, tx, keep) in enumerate(strobes, start=1):
        faults.append({"type": "early", "ramp": ramp, "by": FIRST_STROBE + 60 * ramp - cycle})
        if tx != ramp % num_tx:
            faults.append({"type": "wrong_tx", "ramp": ramp})
        faults.append({"type": "cut_short", "ramp": ramp, "keep": keep})
    faults.append({"type": "stop", "ramp": len(strobes), "keep": strobes[-1][2],
                   "count": hops * ramps - len(strobes)})
    case["faults"] = faults
    case["end"] = LATE_END[build]
    return case


def manual_slots(build):
    """Every slot manual, range start 10 s, span 8, angle 0."""
    return [{"name": f"SLOT_CFG{slot}",
             "value": {"manual": 1, "range_start": 10 * slot, "span": 8, "angle": 0}}
            for slot in range(SLOTS[build])]


def desc_queue(build, spacing, hops):
    """Ramps below the minimum spacing with every slot manual, so the clutter filter's descriptors fill."""
    case = base(build, 86, hops)
    case.update({"spacing": spacing, "tol": 4, "registers": manual_slots(build),
                 "flags": {"paced": 1}})

    # Stop just after the last sample set. The plant's stop half a spacing
    # later would follow the close of the next slot's window, SP - N + TOL + 1
    # cycles on, and that slot lies beyond the case's hops.
    case["end"] = FIRST_STROBE + (hops * RAMPS_PER_HOP[build] - 1) * spacing + N[build] + 8
    return case


def desc_queue_stop(build, gap_hops, kept, after):
    """Gaps every 60 cycles, then `kept` ramps at spacing 556, a stop `after` cycles after the last strobe."""
    ramps = RAMPS_PER_HOP[build]
    first = gap_hops * ramps
    hops = gap_hops + -(-kept // ramps) + 1
    case = gap_phase(build, 87, hops, first - 1)
    del case["auto_slots"]
    case["spacing_changes"] = [{"ramp": first, "spacing": DESC_SPACING}]

    # Write the new spacing during the gaps, for the next hop's load
    at = FIRST_STROBE + 60 * ramps // 2
    case["registers"] = manual_slots(build) + [
        {"at": at, "name": "RAMP_SPACING", "value": DESC_SPACING},
        {"at": at + 4, "name": "RAMP_TOL", "value": 4},
        {"at": at + 8, "name": "REANCHOR", "value": 2}]

    # Leave out the ramps after the last kept one
    case["faults"].append({"type": "stop", "ramp": first + kept - 1, "keep": N[build],
                           "count": hops * ramps - first - kept + 1})
    case["end"] = FIRST_STROBE + 60 * (first - 1) + DESC_SPACING * kept + after

    # Bound the fall of BUSY by the worst case at the minimum spacing plus the
    # drain of nine slow-time samples, doubled. At the stop at most eight slots
    # hold a descriptor and at most ten wait for issue (eight under the queue
    # limit, then the acquiring slot and an open window). Each sample can take
    # the read-out of both chirps, the chirp path and a beamformer pass before
    # the release that frees the next sample's group.
    sample = (2 * N[build] + 1) + (4 * N[build] + K_CLUT[build] - 1) + bf_pass(build) + 2
    bound = busy_bound(build, 9 * sample)
    case["flags"]["busy_bound"] = bound

    # Leave the watchdog room for a BUSY that falls at the bound
    case["budget"] = case["end"] + bound + 20000
    return case


CASE_MAKERS = {}
for build in ("small", "large"):
    CASE_MAKERS[f"{build}_bf_overflow"] = (lambda b: lambda: bf_overflow(b))(build)
    CASE_MAKERS[f"{build}_bf_overflow_stop"] = (lambda b: lambda: bf_overflow_stop(b))(build)
    CASE_MAKERS[f"{build}_late_window"] = (lambda b: lambda: late_window(b))(build)
CASE_MAKERS["large_desc_queue"] = lambda: desc_queue("large", DESC_SPACING, 3)
CASE_MAKERS["large_desc_queue_chirp"] = lambda: desc_queue("large", DESC_CHIRP_SPACING, 3)
CASE_MAKERS["large_desc_queue_stop"] = lambda: desc_queue_stop("large", 1, *DESC_STOP)
CASE_MAKERS["large_tx_restart"] = lambda: tx_restart("large")
CASE_MAKERS["small_long_spacing"] = lambda: long_spacing("small")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="cases to write, all when none is given")
    args = parser.parse_args()
    for name in args.names or sorted(CASE_MAKERS):
        path = CASES / f"{name}.json"
        path.write_text(json.dumps(CASE_MAKERS[name](), indent=2) + "\n")
        print(f"wrote {path.relative_to(CASES.parents[2])}")


if __name__ == "__main__":
    main()
