# Tracked slots against the plant's occupants

import itertools
import sys
from pathlib import Path

import numpy as np

from outputs import CheckError, read_lines

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "plant"))

from caseio import read_apb  # noqa: E402
from common import Build  # noqa: E402
from frontend import BUILDS, SLOW_TIME_PERIOD, angle_bin, range_bin  # noqa: E402
from make_case import Scene  # noqa: E402
from regs import RegisterFile  # noqa: E402
from track import cfar_peaks  # noqa: E402


def occupant_place(body, t, channels):
    """Nearest and farthest range bin of a body's points, and its chest's angle bin.

    The tracker may follow any part of a body (the feet lie several bins
    beyond the chest for a sensor above the occupant), so a slot anywhere on
    the body's range extent follows it.
    """
    points = body.points(t)
    ranges = [float(range_bin(p[1])) for p in points]
    chest = [p for p in points if p[0].endswith("chest")][0][1]
    return float(range_bin(chest)), min(ranges), max(ranges), angle_bin(chest, channels)


def body_tracks(spec, hops):
    """Place of every body when each hop's table is formed.

    The table of hop h comes from the tracker run on the last slow-time sample
    of hop h - 1, so the body is placed at that sample's time.
    """
    channels = 4 * BUILDS[spec["build"]]["num_tx"]
    scene = Scene(spec["scene"], np.random.default_rng(spec.get("seed", 1)))
    start = spec["scene"].get("start_time", 0.0)
    return [(body.key, {h: occupant_place(body, start + (16 * h - 1) * SLOW_TIME_PERIOD, channels)
                        for h in hops})
            for body in scene.bodies]


def near_slots(chosen, place, range_tolerance, angle_tolerance):
    """(slot, generation) of the live tracked slots on a body's range extent and near its angle."""
    _, nearest, farthest, angle = place
    return {(r["slot"], r["generation"]) for r in chosen
            if r["live"] and not r["manual"]
            and nearest - range_tolerance <= r["range_start"] + r["span"] // 2 <= farthest + range_tolerance
            and abs(r["angle"] - angle) <= angle_tolerance}


def crossing(spec, all_records, options, log):
    """Two occupants that cross in range each keep one live slot generation through the hops."""
    first, last = options["hops"]
    hops = list(range(first, last + 1))
    range_tolerance = options.get("range_tolerance", 2)
    angle_tolerance = options.get("angle_tolerance", 1)
    run = options.get("run", 0)
    bodies = body_tracks(spec, hops)
    if len(bodies) != 2:
        raise CheckError(f"a crossing needs two bodies, the scene has {len(bodies)}")
    by_hop = {h: [r for r in all_records if r["hop"] == h and r["run"] == run] for h in hops}
    missing = [h for h in hops if not by_hop[h]]
    if missing:
        raise CheckError(f"no records for hops {missing[:8]}")

    # The window must hold the crossing and the closing the case asks for
    failures = []
    (name_a, a), (name_b, b) = bodies
    gap_first = a[first][0] - b[first][0]
    gap_last = a[last][0] - b[last][0]
    closing = abs(gap_first - gap_last)
    log(f"{name_a} chest at range bin {a[first][0]:.1f} to {a[last][0]:.1f}, angle bin "
        f"{a[first][3]}; {name_b} chest at {b[first][0]:.1f} to {b[last][0]:.1f}, angle bin "
        f"{b[first][3]}; {closing:.1f} bins of closing over hops {first} to {last}")
    if gap_first * gap_last > 0:
        failures.append(f"the chests do not pass each other in range within hops {first} to {last}")
    if closing < options.get("min_closing", 0):
        failures.append(f"{closing:.1f} bins of closing, the case asks for {options['min_closing']}")

    # Each occupant keeps the slot generations that follow it at every hop
    kept = []
    for name, places in bodies:
        sets = [near_slots(by_hop[h], places[h], range_tolerance, angle_tolerance) for h in hops]
        common = set.intersection(*sets)
        lost = [h for h, near in zip(hops, sets) if not near]
        if common:
            log(f"{name}: followed by slot and generation {sorted(common)} at every hop")
        else:
            detail = f"no live slot near it at hops {lost[:8]}" if lost else "no one slot generation throughout"
            failures.append(f"{name}: not followed by one live slot from hop {first} to {last} ({detail})")
        kept.append(common)

    # Two different slots, one for each occupant
    if all(kept) and not any(x[0] != y[0] for x, y in itertools.product(*kept)):
        failures.append(f"both occupants are followed by the same slot {sorted(kept[0])}")
    return failures


def hop_power(case_dir):
    """{hop: P(r) list} from the hop-power dump."""
    return {int(words[0]): [int(w, 16) for w in words[1:]]
            for words in read_lines(case_dir, "act_hp.txt")}


def minimum_range(case_dir, all_records, options, log):
    """No tracked slot lies below MIN_RANGE, although CFAR without it sees a peak there."""
    build = Build(options["build"])
    params = RegisterFile(build, read_apb(Path(case_dir) / "apb.txt")).pre_run.per_hop()
    bound = params["min_range"]
    failures = [f"hop {r['hop']} slot {r['slot']}: live at centre bin "
                f"{r['range_start'] + r['span'] // 2}, below MIN_RANGE {bound}"
                for r in all_records if r["live"] and not r["manual"]
                and r["range_start"] + r["span"] // 2 < bound]

    # The case must have a peak below the bound and a track above it
    powers = hop_power(case_dir)
    below = [h for h, power in sorted(powers.items())
             if any(r < bound for r in cfar_peaks(power, dict(params, min_range=0)))]
    tracked = sorted({r["hop"] for r in all_records if r["live"] and not r["manual"]})
    log(f"MIN_RANGE {bound}: CFAR without it finds a peak below bin {bound} in {len(below)} of "
        f"{len(powers)} hops; a tracked slot is live in {len(tracked)} hops")
    if not below:
        failures.append(f"no hop has a CFAR peak below bin {bound}, so the case shows nothing")
    if len(tracked) < options.get("min_tracked_hops", 1):
        failures.append(f"a tracked slot is live in {len(tracked)} hops only")
    return failures
