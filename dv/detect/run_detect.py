#!/usr/bin/env python3
"""Detection figures of a scenario set through the model"""

import argparse
import fnmatch
import json
import multiprocessing
import os
import sys
import time
import traceback
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import scenario as runner  # noqa: E402
from make_sets import FALLS, NON_FALLS, SEEDS, make_set  # noqa: E402

TARGET_ALARMED = 0.90
TARGET_FALSE_PER_50 = 1.0


def enables_only(build_name):
    """The register writes of software that sets only the enables."""
    shadow = runner.ShadowSet(runner.Build(build_name))
    return [("TRACK", shadow.words[runner.address("TRACK")] | 1)]


def work(job):
    spec, overrides, stop_early, cut, out = job
    try:
        writes = enables_only(spec["build"]) + [tuple(w) for w in overrides]
        result = runner.run(spec, writes, stop_early=stop_early, cut=cut)
        result.update(name=spec["name"], error=None)
    except Exception:
        result = dict(name=spec["name"], error=traceback.format_exc())
    (out / f"{spec['name']}.json").write_text(json.dumps(result) + "\n")
    return result


def judge(spec, result):
    """Alarm outcome of one scenario: (fall alarmed or None, false alarms)."""
    on_subject = [a for a in result["alarms"] if a[2]]
    false_alarms = len(result["alarms"]) - len(on_subject)
    alarmed = bool(on_subject) if spec["fall"] else None
    return alarmed, false_alarms


def percent(part, whole):
    return f"{100.0 * part / whole:5.1f}%" if whole else "   n/a"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("set", choices=sorted(SEEDS))
    parser.add_argument("--jobs", "-j", type=int, default=os.cpu_count())
    parser.add_argument("--registers", type=Path,
                        help="JSON list of [register, value] written after the enables")
    parser.add_argument("--only", default="*", help="run only scenarios matching this pattern")
    parser.add_argument("--whole", action="store_true",
                        help="run every scenario to its end instead of stopping once decided")
    parser.add_argument("--cut", type=float,
                        help="end each scenario this many seconds after its last activity and "
                             "count a slot still in STILL_CHECK as alarmed if its stillness "
                             "can still complete")
    parser.add_argument("--out", type=Path, default=Path("build/detect"))
    parser.add_argument("--report", action="store_true",
                        help="report the results already written instead of running")
    args = parser.parse_args()

    # Write the set and pick the scenarios
    scenarios = make_set(args.set, SEEDS[args.set])
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f"{args.set}.json").write_text(json.dumps(scenarios, indent=1) + "\n")
    scenarios = [s for s in scenarios if fnmatch.fnmatch(s["name"], args.only)]
    if not scenarios:
        print(f"detect: no scenario matches {args.only}")
        return 1
    overrides = json.loads(args.registers.read_text()) if args.registers else []
    results_dir = args.out / args.set
    results_dir.mkdir(parents=True, exist_ok=True)
    print(f"detect: {args.set} set, {len(scenarios)} scenarios on {args.jobs} processes, "
          f"register writes after the enables: {overrides or 'none'}", flush=True)
    if args.cut is not None:
        print(f"detect: each run cut {args.cut} s after its last activity, alarms of slots "
              f"still in STILL_CHECK projected", flush=True)

    # Run the scenarios side by side, one of each class and build in turn
    jobs = [(s, overrides, not args.whole, args.cut, results_dir)
            for s in sorted(scenarios, key=lambda s: (s["name"][-2:], s["build"], s["class"]))]
    by_name = {s["name"]: s for s in scenarios}
    results = {}
    started = time.time()
    pool = None
    missing = 0
    if args.report:
        stream = [json.loads((results_dir / f"{s['name']}.json").read_text()) for s in scenarios
                  if (results_dir / f"{s['name']}.json").exists()]
        missing = len(scenarios) - len(stream)
        scenarios = [s for s in scenarios if (results_dir / f"{s['name']}.json").exists()]
        print(f"detect: report of {len(stream)} results, {missing} scenarios not run",
              flush=True)
    else:
        pool = multiprocessing.Pool(args.jobs)
        stream = pool.imap_unordered(work, jobs)
    for result in stream:
        spec = by_name[result["name"]]
        results[result["name"]] = result
        if result["error"]:
            outcome = "CRASH"
        else:
            alarmed, false_alarms = judge(spec, result)
            outcome = ("fall alarmed" if alarmed else "FALL MISSED") if spec["fall"] else \
                "no alarm"
            if false_alarms:
                outcome += f", {false_alarms} FALSE ALARM(S)"
            if result.get("projected"):
                outcome += f", {result['projected']} alarm(s) projected"
            hops = result["stopped"] + 1 if result["stopped"] is not None else result["hops"]
            outcome += f" ({hops} of {result['hops']} hops, {result['seconds']:.0f} s)"
        print(f"detect: [{len(results)}/{len(jobs)}] {spec['name']}: {outcome}", flush=True)
    if pool:
        pool.close()
        pool.join()

    # Misses, false alarms and crashes with their traces
    failures = 0
    print("\ndetect: misses, false alarms and crashes")
    for spec in scenarios:
        result = results[spec["name"]]
        if result["error"]:
            failures += 1
            print(f"  CRASH {spec['name']} (seed {spec['seed']})\n{result['error']}")
            continue
        alarmed, false_alarms = judge(spec, result)
        if alarmed is False or false_alarms:
            what = "MISS" if alarmed is False else "FALSE ALARM"
            alarms = ", ".join(f"hop {h} slot {i}" for h, i, _ in result["alarms"]) or "none"
            print(f"  {what} {spec['name']} ({spec['class']}, {spec['build']} build, "
                  f"seed {spec['seed']}), alarms: {alarms}")
            print("\n".join(runner.format_trace(result["trace"])))

    # Figures per build and class
    print("\ndetect: figures (falls alarmed; false alarms per 50 non-fall activities)")
    print(f"  {'build':6} {'class':20} {'runs':>5} {'alarmed':>8} {'false alarms':>13}")
    met = True
    for build in ("small", "large", "both"):
        chosen = [s for s in scenarios if build in ("both", s["build"])
                  and not results[s["name"]]["error"]]
        for kind in FALLS + NON_FALLS + ["all"]:
            group = [s for s in chosen if kind in ("all", s["class"])]
            if not group:
                continue
            judged = [judge(s, results[s["name"]]) for s in group]
            falls = [a for a, _ in judged if a is not None]
            false_alarms = sum(f for _, f in judged)
            alarmed = percent(sum(falls), len(falls)) if falls else "     -"
            print(f"  {build:6} {kind:20} {len(group):5} {alarmed:>8} {false_alarms:13}")
        falls = [judge(s, results[s["name"]])[0] for s in chosen if s["fall"]]
        non_falls = [s for s in chosen if not s["fall"]]
        false_alarms = sum(judge(s, results[s["name"]])[1] for s in chosen)
        rate = 50.0 * false_alarms / len(non_falls) if non_falls else float("nan")
        share = sum(falls) / len(falls) if falls else float("nan")
        good = share >= TARGET_ALARMED and rate <= TARGET_FALSE_PER_50
        met = met and good
        print(f"  {build:6} falls alarmed {sum(falls)} of {len(falls)} ({percent(sum(falls), len(falls)).strip()}, "
              f"target at least 90%), false alarms {false_alarms} in {len(non_falls)} non-fall "
              f"activities ({rate:.2f} per 50, target at most 1): {'met' if good else 'NOT MET'}")
    print(f"detect: {len(scenarios)} scenarios in {time.time() - started:.0f} s, "
          f"{failures} crashed")
    if failures:
        print("detect: FAIL, scenarios crashed")
        return 1
    if missing:
        print(f"detect: FAIL, {missing} scenarios of the set have no result")
        return 1
    print("detect: targets " + ("met" if met else "NOT MET"))
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
