#!/usr/bin/env python3
"""Breathing direction, rate and depth of the body model"""

import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "detect"))

from body import BREATH_DEPTHS, BREATH_RATES  # noqa: E402
from frontend import FrontEnd  # noqa: E402
from make_case import Scene  # noqa: E402

STEP = 0.01
WINDOW = 60.0
DIRECTION_LIMIT = math.radians(1.0)
LEAN_LIMIT = math.radians(10.0)
failures = []


def check(condition, message):
    print(f"check_breathing: {'ok  ' if condition else 'FAIL'} {message}", flush=True)
    if not condition:
        failures.append(message)


def chest_track(body, start, seconds=WINDOW):
    times = np.arange(start, start + seconds, STEP)
    chest = [[p[1] for p in body.points(float(t)) if p[0].endswith(".chest")][0] for t in times]
    return times, np.array(chest)


def motion(track):
    """Main direction, peak-to-peak excursion and zero crossings of a track."""
    offsets = track - track.mean(axis=0)
    _, _, axes = np.linalg.svd(offsets, full_matrices=False)
    direction = axes[0]
    along = offsets @ direction
    spread = float(np.abs(offsets - np.outer(along, direction)).max())
    crossings = int(np.count_nonzero(np.diff(np.sign(along)) != 0))
    return direction, float(along.max() - along.min()), crossings, spread


def angle_between(direction, reference):
    cosine = abs(float(np.dot(direction, reference))) / np.linalg.norm(reference)
    return math.acos(min(cosine, 1.0))


def check_pose(label, spec, reference, limit, start=0.0, seed=3):
    """A still body of one pose breathes along reference at its drawn rate and depth."""
    body = Scene({"bodies": [spec]}, np.random.default_rng(seed)).bodies[0]
    times, track = chest_track(body, start)
    direction, excursion, crossings, spread = motion(track)
    angle = angle_between(direction, np.asarray(reference, dtype=float))
    rate = crossings / 2 / (times[-1] - times[0]) * 60.0
    print(f"check_breathing: {label}: drawn {body.breath_rate:.2f} per minute and "
          f"{1000 * body.breathing:.2f} mm, seen {rate:.2f} per minute, "
          f"{1000 * excursion:.2f} mm at {math.degrees(angle):.2f} degrees", flush=True)
    check(angle <= limit, f"{label} breathes within {math.degrees(limit):.0f} degrees of "
          f"{tuple(round(v, 3) for v in reference)}")
    check(spread < 1e-6, f"{label} chest stays on one line")
    check(abs(excursion - body.breathing) <= 0.01 * body.breathing,
          f"{label} excursion matches the drawn depth")
    check(abs(rate - body.breath_rate) <= 0.5, f"{label} rate matches the drawn rate")
    check(BREATH_RATES[0] <= body.breath_rate <= BREATH_RATES[1], f"{label} rate in range")
    check(BREATH_DEPTHS[0] <= body.breathing <= BREATH_DEPTHS[1], f"{label} depth in range")


def check_poses():
    heading = 35.0
    along = (math.cos(math.radians(heading)), math.sin(math.radians(heading)), 0.0)
    up = (0.0, 0.0, 1.0)
    check_pose("standing", {"position": [0.3, 2.0], "heading": heading}, along, DIRECTION_LIMIT)
    check_pose("sitting", {"position": [0.3, 2.0], "heading": heading, "pose": "sit"}, along,
               LEAN_LIMIT)
    check_pose("lying on a bed", {"position": [0.3, 2.0], "heading": heading, "pose": "bed"}, up,
               DIRECTION_LIMIT)
    check_pose("lying on the floor", {"position": [0.3, 2.0], "heading": heading,
                                      "pose": "floor"}, up, DIRECTION_LIMIT)

    # Poses reached by activities, checked after the motion ends
    lie_down = {"position": [0.3, 2.0], "heading": heading,
                "activities": [{"kind": "bed", "start": 0.0, "duration": 2.0}]}
    check_pose("standing then lying on a bed", lie_down, up, DIRECTION_LIMIT, start=3.0)
    fall = {"position": [0.3, 2.0], "heading": heading,
            "activities": [{"kind": "fall", "start": 0.0, "duration": 1.0,
                            "direction": "forward"}]}
    check_pose("after a forward fall", fall, up, LEAN_LIMIT, start=2.0)

    # A sideways fall leaves the body on its side, so the chest moves along the heading
    side_fall = dict(fall, activities=[dict(fall["activities"][0], direction="left")])
    check_pose("after a sideways fall", side_fall, along, LEAN_LIMIT, start=2.0)
    walk_and_sit = {"position": [0.3, 2.0], "heading": heading,
                    "activities": [{"kind": "walk", "start": 0.0, "duration": 1.0},
                                   {"kind": "sit", "start": 1.0, "duration": 1.0}]}
    check_pose("walking then sitting", walk_and_sit, along, LEAN_LIMIT, start=3.0)

    # The heading axis keeps the earlier breathing, even lying down
    check_pose("lying on a bed with the heading axis", {"position": [0.3, 2.0], "heading": heading,
                                                        "pose": "bed", "breath_axis": "heading"},
               along, DIRECTION_LIMIT)


def check_draws():
    """Draws cover the range, repeat with the seed and belong to each body."""
    rates, depths = [], []
    for seed in range(200):
        scene = Scene({"bodies": [{}, {}]}, np.random.default_rng(seed))
        rates += [body.breath_rate for body in scene.bodies]
        depths += [body.breathing for body in scene.bodies]
    print(f"check_breathing: 400 draws, rates {min(rates):.2f} to {max(rates):.2f} per minute, "
          f"depths {1000 * min(depths):.2f} to {1000 * max(depths):.2f} mm", flush=True)
    check(BREATH_RATES[0] <= min(rates) and max(rates) <= BREATH_RATES[1], "every rate in range")
    check(BREATH_DEPTHS[0] <= min(depths) and max(depths) <= BREATH_DEPTHS[1],
          "every depth in range")
    check(max(rates) - min(rates) > 0.8 * (BREATH_RATES[1] - BREATH_RATES[0]),
          "rates spread over the range")
    check(max(depths) - min(depths) > 0.8 * (BREATH_DEPTHS[1] - BREATH_DEPTHS[0]),
          "depths spread over the range")

    def draws(bodies, seed=11):
        scene = Scene({"bodies": bodies}, np.random.default_rng(seed))
        return [(b.breath_rate, b.breathing, b.breath_phase) for b in scene.bodies]

    first = draws([{}, {}])
    check(first == draws([{}, {}]), "the same seed draws the same breathing")
    check(first[0] != first[1], "two bodies of one scene breathe differently")
    check(draws([{}])[0] == first[0], "a second body leaves the first body's draw unchanged")
    rng = np.random.default_rng(11)
    rng.integers(0, 100, 50)
    check(Scene({"bodies": [{}, {}]}, rng).bodies[0].breath_rate == first[0][0],
          "timeline draws before the scene leave the breathing unchanged")

    still = Scene({"bodies": [{"breathing": 0.0, "pose": "bed"}]},
                  np.random.default_rng(1)).bodies[0]
    _, track = chest_track(still, 0.0, seconds=5.0)
    check(float(np.ptp(track, axis=0).max()) == 0.0, "a body given breathing 0 holds still")


def check_runner_plant():
    """The detection runner's array synthesis against the plant's, on a breathing body."""
    import scenario

    spec = {"room": "bedroom",
            "bodies": [{"position": [0.4, 2.6], "heading": 120.0, "pose": "floor"},
                       {"position": [-0.5, 3.2], "heading": 20.0, "pose": "stand"}]}
    for build, ramps in (("small", 48), ("large", 64)):
        front = FrontEnd(build, seed=5)
        scene = Scene(spec, np.random.default_rng(5))
        leak = (0.05, 350.0)
        num_tx = front.num_tx
        fast = scenario.synthesize(front, scene, 0, ramps, num_tx, leak)

        plant_front = FrontEnd(build, seed=5)
        plant_scene = Scene(spec, np.random.default_rng(5))
        worst = 0
        for ramp in range(ramps):
            t = ramp * plant_front.ramp_period
            points = plant_scene.points(t)
            codes = plant_front.synthesize(ramp % num_tx, points,
                                           plant_scene.velocities(t, points), leak)
            worst = max(worst, int(np.abs(codes - fast[ramp].T).max()))
        print(f"check_breathing: {build} runner plant against the plant over {ramps} ramps, "
              f"largest difference {worst} codes", flush=True)
        check(worst <= 1, f"{build} runner plant within one code of the plant")


def main():
    check_poses()
    check_draws()
    check_runner_plant()
    if failures:
        print(f"FAIL plant-breathing: {len(failures)} checks failed", flush=True)
        return 1
    print("PASS plant-breathing", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
