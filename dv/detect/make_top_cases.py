#!/usr/bin/env python3
"""Top-level cases cut from the evaluation set"""

import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from make_sets import SEEDS, make_set  # noqa: E402
from scenario import Build, ShadowSet, address  # noqa: E402

sys.path.insert(0, str(HERE.parent / "plant"))
from body import with_earlier_breathing  # noqa: E402

CASES = HERE.parent / "tests" / "cases"

# Scenario, the activity whose end the run straddles, and the case name
PICKS = [
    ("eval-small-fall-forward-00", 1, "detect_small_fall"),
    ("eval-small-sit-down-00", 1, "detect_small_sit"),
    ("eval-large-fall-sideways-00", 1, "detect_large_fall"),
    ("eval-large-bend-to-floor-00", 1, "detect_large_bend"),
]
ENABLES_PICK = "eval-small-fall-beside-walker-00"
HOPS = 24
LEAD_SECONDS = 0.045


def track_enabled(build):
    return ShadowSet(Build(build)).words[address("TRACK")] | 1


def earlier_breathing(scene):
    """The scene with every breathing body kept at the earlier breathing of these cases."""
    bodies = [body if body.get("breathing") == 0.0 else with_earlier_breathing(body)
              for body in scene["bodies"]]
    return dict(scene, bodies=bodies)


def cut(spec, activity):
    """The scene from shortly before the end of one activity, with a short stillness timer."""
    subject = spec["subject"] if spec["subject"] is not None else 0
    step = spec["scene"]["bodies"][subject]["activities"][activity]
    scene = dict(earlier_breathing(spec["scene"]), start_time=round(step["start"] + step["duration"]
                                                                    - LEAD_SECONDS, 4))
    return {"build": spec["build"], "seed": spec["seed"], "hops": HOPS, "scene": scene,
            "registers": [{"name": "TRACK", "value": track_enabled(spec["build"])},
                          {"name": "STILL_HOPS", "value": 2}]}


def enables_only(spec):
    """A fall beside a walker, with every register but the enables at reset and real timing."""
    step = spec["scene"]["bodies"][0]["activities"][1]
    scene = dict(earlier_breathing(spec["scene"]), start_time=round(step["start"] + step["duration"]
                                                                    - LEAD_SECONDS, 4))
    return {"build": "small", "seed": spec["seed"], "hops": 16, "spacing": 120000, "tol": 64,
            "interval": 30, "scene": scene,
            "registers": [{"name": "TRACK", "value": track_enabled("small")}]}


def main():
    scenarios = {s["name"]: s for s in make_set("eval", SEEDS["eval"])}
    for name, activity, case in PICKS:
        path = CASES / f"{case}.json"
        path.write_text(json.dumps(cut(scenarios[name], activity), indent=2) + "\n")
        print(f"make_top_cases: {path.name} from {name}", flush=True)
    path = CASES / "detect_small_enables.json"
    path.write_text(json.dumps(enables_only(scenarios[ENABLES_PICK]), indent=2) + "\n")
    print(f"make_top_cases: {path.name} from {ENABLES_PICK}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
