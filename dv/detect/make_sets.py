#!/usr/bin/env python3
"""Tuning and evaluation scenario sets"""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "plant"))

from body import Body  # noqa: E402
from frontend import SENSOR_HEIGHT  # noqa: E402

SEEDS = {"tune": 4101, "eval": 7207}
STILL_SECONDS = 3125 * 16 * 200e-6
TAIL_SECONDS = 1.0

FALLS = ["fall forward", "fall sideways", "fall beside walker"]
NON_FALLS = ["walk", "sit down", "lie on bed", "bend to floor", "slow slump", "crossing"]

# Scenarios per class and build in each set
COUNTS = {
    "eval": {"small": {"fall": 9, "fall beside walker": 8, "other": 10},
             "large": {"fall": 6, "fall beside walker": 6, "other": 7}},
    "tune": {"small": {"fall": 4, "fall beside walker": 3, "other": 4},
             "large": {"fall": 3, "fall beside walker": 3, "other": 3}},
}

# Room depth and width limits in metres, within each build's range
ROOM_LIMITS = {"small": ((2.2, 4.3), (1.8, 3.4), 4.8), "large": ((4.0, 9.1), (3.0, 7.0), 9.6)}


def uniform(rng, low, high):
    return float(rng.uniform(low, high))


def make_room(rng, build):
    (depth_low, depth_high), (width_low, width_high), _ = ROOM_LIMITS[build]
    depth, width = uniform(rng, depth_low, depth_high), uniform(rng, width_low, width_high)
    names = ["cabinet", "basin", "chair", "table", "shelf", "door"]
    items = []
    for name in rng.choice(names, size=int(rng.integers(2, 5)), replace=False):
        position = [uniform(rng, -0.45, 0.45) * width, uniform(rng, 0.6, 0.95) * depth,
                    uniform(rng, 0.4, 1.2)]
        items.append([str(name), [round(value, 2) for value in position],
                      round(uniform(rng, 0.4, 1.5), 2)])
    return {"width": round(width, 2), "depth": round(depth, 2), "items": items}


def fits(bodies, room, build, seconds):
    """Every body point stays inside the room, the range and the field of view."""
    max_range = ROOM_LIMITS[build][2] - 0.3
    people = [Body(dict(spec, name=f"body{i}"), None) for i, spec in enumerate(bodies)]
    for t in np.arange(0.0, seconds, 0.1):
        for person in people:
            for _, (x, y, z), _ in person.points(float(t)):
                distance = math.sqrt(x * x + y * y + (z - SENSOR_HEIGHT) ** 2)
                if (distance > max_range or y < 0.6 or y > room["depth"] - 0.15
                        or abs(x) > 0.5 * room["width"] or abs(x) > 0.6 * distance):
                    return False
    return True


def place(rng, room):
    return [round(uniform(rng, -0.35, 0.35) * room["width"], 2),
            round(uniform(rng, 0.25, 0.8) * room["depth"], 2)]


def walker(rng, room, start, duration):
    """A second occupant who walks and then stands."""
    return {"position": place(rng, room), "heading": round(uniform(rng, 0, 360), 1),
            "size": round(uniform(rng, 0.85, 1.1), 2),
            "activities": [{"kind": "walk", "start": start, "duration": duration,
                            "speed": round(uniform(rng, 0.4, 1.1), 2)}]}


def activity_plan(rng, kind, room):
    """Bodies and the time the last activity ends, for one class."""
    lead = round(uniform(rng, 0.8, 1.5), 2)
    speed = round(uniform(rng, 0.3, 1.0), 2)
    heading = round(uniform(rng, 0, 360), 1)
    walk = {"kind": "walk", "start": 0.0, "duration": lead, "speed": speed}
    body = {"position": place(rng, room), "heading": heading,
            "size": round(uniform(rng, 0.85, 1.12), 2)}
    subject = None
    bodies = [body]

    if kind in ("fall forward", "fall sideways", "fall beside walker"):
        direction = "forward" if kind == "fall forward" else str(rng.choice(["left", "right"]))
        if kind == "fall beside walker":
            direction = str(rng.choice(["forward", "left", "right"]))
        duration = round(uniform(rng, 0.7, 1.3), 2)
        body["activities"] = [walk, {"kind": "fall", "start": lead, "duration": duration,
                                     "direction": direction,
                                     "collapse": round(uniform(rng, 0.1, 0.5), 2)}]
        end = lead + duration
        subject = 0
        if kind == "fall beside walker":
            bodies.append(walker(rng, room, 0.0, round(uniform(rng, 2.0, 4.0), 2)))
            end = max(end, bodies[1]["activities"][0]["duration"])
    elif kind == "walk":
        turn = round(heading + uniform(rng, -120, 120), 1)
        second = round(uniform(rng, 0.8, 2.0), 2)
        body["activities"] = [dict(walk, duration=round(lead + 0.6, 2)),
                              {"kind": "walk", "start": round(lead + 0.6, 2), "duration": second,
                               "speed": speed, "heading": turn}]
        end = lead + 0.6 + second
    elif kind == "sit down":
        duration = round(uniform(rng, 0.8, 2.0), 2)
        body["activities"] = [walk, {"kind": "sit", "start": lead, "duration": duration}]
        end = lead + duration
    elif kind == "lie on bed":
        sit, lie = round(uniform(rng, 0.8, 1.5), 2), round(uniform(rng, 1.2, 2.5), 2)
        body["activities"] = [walk, {"kind": "sit", "start": lead, "duration": sit},
                              {"kind": "bed", "start": lead + sit, "duration": lie}]
        end = lead + sit + lie
    elif kind == "bend to floor":
        duration = round(uniform(rng, 1.8, 3.5), 2)
        body["activities"] = [walk, {"kind": "bend", "start": lead, "duration": duration,
                                     "to": "crouch"}]
        end = lead + duration
    elif kind == "slow slump":
        duration = round(uniform(rng, 4.0, 8.0), 2)
        body["activities"] = [walk, {"kind": "slump", "start": lead, "duration": duration,
                                     "to": "floor"}]
        end = lead + duration
    elif kind == "crossing":
        # Two walkers on opposite headings whose paths meet halfway
        duration = round(uniform(rng, 2.5, 4.0), 2)
        across = math.radians(heading)
        middle = place(rng, room)
        for sign in (1, -1):
            other = {"position": [round(middle[0] - sign * speed * duration / 2 * math.cos(across)
                                        + sign * 0.2, 2),
                                  round(middle[1] - sign * speed * duration / 2
                                        * math.sin(across), 2)],
                     "heading": heading if sign > 0 else (heading + 180) % 360,
                     "size": round(uniform(rng, 0.85, 1.12), 2),
                     "activities": [{"kind": "walk", "start": 0.0, "duration": duration,
                                     "speed": speed}]}
            bodies.append(other)
        bodies = bodies[1:]
        end = duration
    else:
        raise ValueError(f"unknown class {kind}")
    return bodies, end, subject


def make_set(name, seed, verbose=False):
    rng = np.random.default_rng(seed)
    scenarios = []
    for build in ("small", "large"):
        counts = COUNTS[name][build]
        for kind in FALLS + NON_FALLS:
            number = counts.get(kind, counts["fall"] if kind in FALLS else counts["other"])
            for index in range(number):
                for attempt in range(200):
                    room = make_room(rng, build)
                    bodies, end, subject = activity_plan(rng, kind, room)
                    seconds = round(end + STILL_SECONDS + TAIL_SECONDS, 2)
                    if fits(bodies, room, build, seconds):
                        break
                else:
                    raise RuntimeError(f"no placement found for {build} {kind}")
                label = kind.replace(" ", "-")
                scenarios.append({
                    "name": f"{name}-{build}-{label}-{index:02d}", "build": build,
                    "class": kind, "fall": kind in FALLS, "subject": subject,
                    "seed": int(rng.integers(1, 1 << 30)), "seconds": seconds,
                    "activity_end": round(end, 2),
                    "scene": {"room": room, "bodies": bodies}})
                if verbose:
                    print(f"make_sets: {scenarios[-1]['name']}, room {room['width']} x "
                          f"{room['depth']} m, {seconds} s", flush=True)
    return scenarios


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("set", choices=sorted(SEEDS))
    parser.add_argument("out", type=Path)
    args = parser.parse_args()
    scenarios = make_set(args.set, SEEDS[args.set], verbose=True)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(json.dumps(scenarios, indent=1) + "\n")
    falls = sum(s["fall"] for s in scenarios)
    print(f"make_sets: {args.set} set, {len(scenarios)} scenarios, {falls} falls, "
          f"{len(scenarios) - falls} non-fall activities, written to {args.out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
