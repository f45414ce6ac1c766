#!/usr/bin/env python3
"""Event thresholds replayed on the recorded features of a tuning run"""

import argparse
import json
import sys
from pathlib import Path
from types import SimpleNamespace

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import scenario as runner  # noqa: E402
from scenario import HOP_SECONDS, Scene, event, feat, near_body  # noqa: E402

# Each register field is varied alone around the base point
STEPS = {
    "floor": [0x5800, 0x5C00, 0x6000, 0x6400, 0x6800],
    "motion_on": [0x6800, 0x6C00, 0x7000, 0x7400],
    "still_enter": [0x6400, 0x6800, 0x6C00, 0x7000],
    "fall_swing": [8, 10, 12, 15, 18, 22],
    "cand_timeout": [60, 100, 150, 300, 625],
}


def replay(spec, records, p, hops=None):
    """Alarms of the recorded valid columns under other event thresholds.

    A slot still in STILL_CHECK after the last record is taken to alarm if its stillness count
    can complete within hops, the length of the whole scenario, because a run that stopped
    early records nothing after it stopped. The tracker's held input and the returned centroid
    are not replayed, so the result is an estimate that a full run has to confirm.
    """
    slots = {}
    alarms = []
    for record in records:
        h, slot, generation, total, envelope = record[:5]
        s = slots.get(slot)
        if s is None or s["generation"] != generation:
            s = slots[slot] = dict(generation=generation, history=[0] * 16,
                                   state=event.MONITOR, timer=0, count=0, candidate=record)
        s["last"] = record
        entry = envelope if total >= p["floor"] else 0
        s["history"] = [entry] + s["history"][:15]
        before = s["state"]
        s["state"], s["timer"], s["count"] = event.step(s["state"], s["timer"], s["count"],
                                                        total, feat.swing(s["history"]), p)
        if s["state"] == event.CANDIDATE and before != event.CANDIDATE:
            s["candidate"] = record
        if s["state"] == event.ALARM and before != event.ALARM:
            alarms.append((s["candidate"], record))

    # Stillness that a stopped run did not reach the end of
    for s in slots.values():
        if (hops is not None and s["state"] == event.STILL_CHECK
                and s["last"][0] + p["still_hops"] - s["count"] < hops):
            alarms.append((s["candidate"], s["last"]))
    return alarms


def judge(spec, alarms, scene, channels):
    subject = spec["subject"]
    on_subject = 0
    false_alarms = 0
    others = [b for k, b in enumerate(scene.bodies) if k != subject]
    for pair in alarms:
        if subject is not None and any(
                near_body(SimpleNamespace(range_start=record[5], span=record[6], angle=record[7]),
                          scene.bodies[subject], (record[0] + 1) * HOP_SECONDS, channels, others)
                for record in pair):
            on_subject += 1
        else:
            false_alarms += 1
    return (on_subject > 0 if spec["fall"] else None), false_alarms


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", type=Path, help="output folder of a run_detect.py tuning run")
    parser.add_argument("--registers", type=Path, help="register writes of that run")
    args = parser.parse_args()

    # Base point: the run's own register set
    scenarios = json.loads((args.run / "tune.json").read_text())
    overrides = json.loads(args.registers.read_text()) if args.registers else []
    loaded = []
    for spec in scenarios:
        path = args.run / "tune" / f"{spec['name']}.json"
        result = json.loads(path.read_text())
        if result.get("error"):
            print(f"sweep: {spec['name']} crashed in the run, left out")
            continue
        channels = 4 if spec["build"] == "small" else 8
        hops = int(round(spec["seconds"] / HOP_SECONDS))
        loaded.append((spec, result["records"], Scene(spec["scene"], None), channels, hops))
    print(f"sweep: {len(loaded)} scenarios loaded", flush=True)

    for build in ("small", "large"):
        base = runner.register_set(runner.Build(build), overrides).per_hop()
        print(f"sweep: {build} build")
        for field, values in STEPS.items():
            for value in values:
                p = dict(base, **{field: value})
                if field == "motion_on":
                    p["motion_off"] = value - 0x200
                if field == "still_enter":
                    p["still_exit"] = value + 0x400
                falls = alarmed = false_alarms = non_falls = 0
                for spec, records, scene, channels, hops in loaded:
                    if spec["build"] != build:
                        continue
                    hit, wrong = judge(spec, replay(spec, records, p, hops), scene, channels)
                    falls += spec["fall"]
                    alarmed += bool(hit)
                    non_falls += not spec["fall"]
                    false_alarms += wrong
                print(f"  {field:12} {value:#7x}: falls alarmed {alarmed} of {falls}, "
                      f"false alarms {false_alarms} in {non_falls} non-fall activities",
                      flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
