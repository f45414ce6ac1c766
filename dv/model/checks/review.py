#!/usr/bin/env python3
# Case checks on what the DUT streamed

import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from detections import undetected  # noqa: E402
from outputs import CheckError, records, ring  # noqa: E402
from physics import angle_step, span_gain  # noqa: E402
from tracks import crossing, minimum_range, retracked, tracked  # noqa: E402

FEATURE_FIELDS = ("below_floor", "total", "band0", "band1", "c16", "d16", "env10", "env90",
                  "swing", "alarm_entered", "candidate_entered")
STATES = {"MONITOR": 0, "MOTION": 1, "CANDIDATE": 2, "STILL_CHECK": 3, "ALARM": 4}


def log(text):
    print(f"check: {text}", flush=True)


def pick(all_records, options):
    """Records of the slots, run and hop range an entry names."""
    slots = options.get("slots")
    low, high = options.get("hops", [0, 1 << 32])
    return [r for r in all_records
            if (slots is None or r["slot"] in slots) and r["run"] == options.get("run", r["run"])
            and low <= r["hop"] <= high]


def neutral_invalid(all_records, options):
    """An invalid column has neutral features, and a generation starts in MONITOR."""
    failures = []
    started = set()
    for r in pick(all_records, options):
        key = (r["run"], r["slot"], r["generation"])
        if r["valid"]:
            started.add(key)
            continue
        busy = [name for name in FEATURE_FIELDS if r[name]]
        if busy:
            failures.append(f"run {r['run']} hop {r['hop']} slot {r['slot']}: invalid column "
                            f"with {', '.join(busy)} set")
        if key not in started and (r["state"] or r["counter"]):
            failures.append(f"run {r['run']} hop {r['hop']} slot {r['slot']}: state {r['state']} "
                            f"counter {r['counter']} before the generation's first valid column")
    return failures


def never(all_records, options):
    """No record enters the named state."""
    flag = {"ALARM": "alarm_entered", "CANDIDATE": "candidate_entered"}[options["state"]]
    state = STATES[options["state"]]
    return [f"run {r['run']} hop {r['hop']} slot {r['slot']}: {options['state']} "
            f"(state {r['state']})"
            for r in pick(all_records, options) if r[flag] or r["state"] == state]


def expect(all_records, options):
    """Named fields of the selected records hold the given values."""
    chosen = pick(all_records, options)
    if not chosen:
        return [f"no record for {options}"]
    failures = []
    for r in chosen:
        for name, value in options["fields"].items():
            value = STATES.get(value, value)
            if r[name] != value:
                failures.append(f"run {r['run']} hop {r['hop']} slot {r['slot']}: {name} "
                                f"{r[name]}, expected {value}")
    return failures


def same_generation(all_records, options):
    """A slot stays live with one generation across the hops."""
    chosen = pick(all_records, options)
    generations = {r["generation"] for r in chosen}
    failures = [f"hop {r['hop']} slot {r['slot']} not live" for r in chosen if not r["live"]]
    if len(generations) != 1:
        failures.append(f"generations {sorted(generations)} across hops {options['hops']}")
    return failures


def advance(all_records, options):
    """The slot's generation advances by one at the given hop."""
    by_hop = {r["hop"]: r for r in all_records
              if r["slot"] == options["slot"] and r["run"] == options.get("run", 0)}
    hop = options["hop"]
    if hop not in by_hop or hop - 1 not in by_hop:
        return [f"no records of slot {options['slot']} at hops {hop - 1} and {hop}"]
    before, after = by_hop[hop - 1]["generation"], by_hop[hop]["generation"]
    if after != (before + 1) & 0xFF:
        return [f"slot {options['slot']} generation {before} at hop {hop - 1}, {after} at hop {hop}"]
    return []


def ring_gap(case_dir, options):
    """Every slot's ring sample of the listed slow-time samples is a zero gap."""
    dump = ring(case_dir)
    failures = []
    for hop, sample in options["samples"]:
        values = dump.get((hop, sample))
        if values is None:
            failures.append(f"no ring sample at hop {hop} sample {sample}")
            continue
        for slot, (gap, re, im) in enumerate(values):
            if not gap or re or im:
                failures.append(f"hop {hop} sample {sample} slot {slot}: gap {gap}, value {re} {im}")
    return failures


def main():
    if len(sys.argv) != 3:
        print("usage: review.py <case.json> <case_dir>")
        return 2
    spec = json.loads(Path(sys.argv[1]).read_text())
    case_dir = Path(sys.argv[2])
    entries = spec.get("checks", [])
    if not entries:
        print("check: FAIL: the case lists no checks")
        return 1
    failures = []
    try:
        all_records = records(case_dir)
        log(f"{len(all_records)} records from {case_dir}")
        for entry in entries:
            kind = entry["kind"]
            if kind == "neutral_invalid":
                found = neutral_invalid(all_records, entry)
            elif kind == "never":
                found = never(all_records, entry)
            elif kind == "expect":
                found = expect(all_records, entry)
            elif kind == "same_generation":
                found = same_generation(all_records, entry)
            elif kind == "advance":
                found = advance(all_records, entry)
            elif kind == "ring_gap":
                found = ring_gap(case_dir, entry)
            elif kind == "span_gain":
                found = span_gain(spec, case_dir, entry, log)
            elif kind == "angle_step":
                found = angle_step(spec, case_dir, entry, log)
            elif kind == "undetected":
                found = undetected(spec, case_dir, entry, log)
            elif kind == "crossing":
                found = crossing(spec, all_records, entry, log)
            elif kind == "retracked":
                found = retracked(spec, all_records, entry, log)
            elif kind == "tracked":
                found = tracked(spec, all_records, entry, log)
            elif kind == "minimum_range":
                found = minimum_range(case_dir, all_records, dict(entry, build=spec["build"]), log)
            else:
                raise CheckError(f"unknown check {kind}")
            log(f"{kind}: {'ok' if not found else f'{len(found)} findings'}")
            for text in found[:8]:
                log(f"  {text}")
            failures += found
    except CheckError as error:
        print(f"check: FAIL: {error}")
        return 1
    if failures:
        print(f"check: FAIL ({len(failures)} findings)")
        return 1
    print("check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
