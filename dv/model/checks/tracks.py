# Tracked slots against the plant's occupants

import itertools
import sys
from pathlib import Path

import numpy as np

from detections import hop_power
from outputs import CheckError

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


def run_hops(all_records, run):
    """Sorted hops of a run's records, which must follow one another without a break."""
    hops = sorted({r["hop"] for r in all_records if r["run"] == run})
    if not hops or hops != list(range(hops[0], hops[-1] + 1)):
        raise CheckError(f"records of run {run} do not cover a contiguous hop range")
    return hops


def first_kept(sets, first, deadline, last):
    """Earliest hop up to the deadline from which one slot generation is in every set to the last hop.

    Returns that hop and the generations, or None and an empty set.
    """
    for h in range(first, deadline + 1):
        kept = set.intersection(*(sets[k] for k in range(h, last + 1)))
        if kept:
            return h, kept
    return None, set()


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


def tracked(spec, all_records, options, log):
    """One occupant gets a live tracked slot within the allowed hops and keeps it to the end."""
    run = options.get("run", 0)
    range_tolerance = options.get("range_tolerance", 2)
    angle_tolerance = options.get("angle_tolerance", 1)
    hops = run_hops(all_records, run)
    bodies = dict(body_tracks(spec, hops))
    keys = [key for key in bodies if key == options["body"]]
    if len(keys) != 1:
        raise CheckError(f"the scene has no one body named {options['body']}")
    places = bodies[keys[0]]
    deadline = hops[0] + options["within"]
    if deadline > hops[-1]:
        return [f"the records end at hop {hops[-1]}, before the deadline at hop {deadline}"]

    # Find the earliest hop from which one slot generation stays on the occupant
    by_hop = {h: [r for r in all_records if r["hop"] == h and r["run"] == run] for h in hops}
    sets = {h: near_slots(by_hop[h], places[h], range_tolerance, angle_tolerance) for h in hops}
    start, kept = first_kept(sets, hops[0], deadline, hops[-1])
    if kept:
        log(f"{options['body']}: slot and generation {sorted(kept)} on it from hop {start} to "
            f"{hops[-1]}")
        return []
    bare = [h for h in hops if not sets[h]]
    return [f"{options['body']}: no live tracked slot stays on it from hop {deadline} or earlier "
            f"to hop {hops[-1]} (no slot on it at {len(bare)} of {len(hops)} hops)"]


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


TORSO = ("head", "chest", "abdomen", "pelvis")


def occupant_places(spec, hops, names):
    """Centre range bin, range extent and angle bin of named occupants when each table is formed.

    A body is placed by its torso (head to pelvis) and its chest's angle, a
    fixed or moving target of the scene (target0, target1, ...) by its one
    point.
    """
    channels = 4 * BUILDS[spec["build"]]["num_tx"]
    scene = Scene(spec["scene"], np.random.default_rng(spec.get("seed", 1)))
    start = spec["scene"].get("start_time", 0.0)
    places = {name: {} for name in names}
    for h in hops:
        points = scene.points(start + (16 * h - 1) * SLOW_TIME_PERIOD)
        for name in names:
            target = [p[1] for p in points if p[0] == name]
            torso = [p[1] for p in points if p[0] in (f"{name}.{part}" for part in TORSO)]
            centre = target[0] if target else next((p[1] for p in points if p[0] == f"{name}.chest"), None)
            if centre is None:
                raise CheckError(f"the scene has no body or target named {name}")
            ranges = [float(range_bin(p)) for p in (target or torso)]
            places[name][h] = (float(range_bin(centre)), min(ranges), max(ranges),
                               angle_bin(centre, channels))
    return places


def covering_slots(chosen, place, range_tolerance, angle_tolerance):
    """(slot, generation) of the live tracked slots whose span reaches an occupant at its angle."""
    _, nearest, farthest, angle = place
    return {(r["slot"], r["generation"]) for r in chosen
            if r["live"] and not r["manual"]
            and r["range_start"] <= farthest + range_tolerance
            and r["range_start"] + r["span"] - 1 >= nearest - range_tolerance
            and abs(r["angle"] - angle) <= angle_tolerance}


def retracked(spec, all_records, options, log):
    """A weaker occupant that passed through a stronger one's peak is tracked again after leaving it.

    The occupants meet when their centres come within the meeting distance,
    and the weaker one has left when it is the clearing distance away again.
    Within the allowed hops after that, one live tracked slot generation must
    reach the weaker occupant's range extent at its angle, and it must stay on
    it to the end of the records.
    """
    weak, strong = options["weaker"], options["stronger"]
    run = options.get("run", 0)
    range_tolerance = options.get("range_tolerance", 0)
    angle_tolerance = options.get("angle_tolerance", 1)
    hops = run_hops(all_records, run)
    places = occupant_places(spec, hops, [weak, strong])
    by_hop = {h: [r for r in all_records if r["hop"] == h and r["run"] == run] for h in hops}

    # Find the meeting and the leaving in the plant's geometry
    gaps = {h: places[weak][h][0] - places[strong][h][0] for h in hops}
    met = next((h for h in hops if abs(gaps[h]) <= options["meet"]), None)
    if met is None:
        smallest = min(abs(g) for g in gaps.values())
        return [f"the occupants come no closer than {smallest:.1f} bins, the case asks for "
                f"{options['meet']}"]
    left = next((h for h in hops if h > met and abs(gaps[h]) >= options["clear"]), None)
    if left is None:
        return [f"{weak} does not get {options['clear']} bins from {strong} after meeting it "
                f"at hop {met}"]
    deadline = left + options["within"]
    log(f"{weak} meets {strong} at hop {met} (at range bins {places[weak][met][0]:.1f} and "
        f"{places[strong][met][0]:.1f}) and leaves at hop {left} ({abs(gaps[left]):.1f} bins), "
        f"so it must be tracked by hop {deadline} and to hop {hops[-1]}")
    if deadline > hops[-1]:
        return [f"the records end at hop {hops[-1]}, before the deadline at hop {deadline}"]

    # Report who followed the weaker occupant before the meeting
    before = [h for h in hops if h < met
              and covering_slots(by_hop[h], places[weak][h], range_tolerance, angle_tolerance)]
    log(f"{weak} has a live tracked slot on it at {len(before)} of {met - hops[0]} hops "
        f"before the meeting")

    # Require one slot generation on the weaker occupant by the deadline and to the end
    sets = {h: covering_slots(by_hop[h], places[weak][h], range_tolerance, angle_tolerance)
            for h in range(left, hops[-1] + 1)}
    start, kept = first_kept(sets, left, deadline, hops[-1])
    if kept:
        log(f"{weak}: slot and generation {sorted(kept)} on it from hop {start} to {hops[-1]}, "
            f"{start - left} hops after leaving")
        return []
    bare = [h for h in sets if not sets[h]]
    return [f"{weak}: no live tracked slot stays on it from hop {deadline} or earlier to hop "
            f"{hops[-1]} (no slot on it at {len(bare)} of {len(sets)} hops after leaving)"]
