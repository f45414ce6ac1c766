#!/usr/bin/env python3
"""Generate the ADC, register and case files of one test case"""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from body import Body, room_scatterers  # noqa: E402
from frontend import BUILDS, FrontEnd, angle_bin, radial_velocity, range_bin  # noqa: E402
from registers import address, encode  # noqa: E402

DEFAULT_SPACING = {"small": 2400, "large": 3000}
# First write after a reset, clear of the testbench's ID read that follows it
RESTART_DELAY = 16
VELOCITY_STEP = 1e-4


class Scene:
    """Room clutter, fixed targets and occupants at a physical time."""

    def __init__(self, spec, rng):
        self.statics = room_scatterers(spec.get("room", "none"))
        self.targets = spec.get("targets", [])
        bodies = spec.get("bodies", [])

        # Give every body its own stream, so a body's draws never move the others' or the timeline's
        streams = rng.spawn(len(bodies)) if rng is not None else [None] * len(bodies)
        self.bodies = [Body(dict(body, name=body.get("name", f"body{i}")), stream)
                       for i, (body, stream) in enumerate(zip(bodies, streams))]

    def points(self, t):
        result = list(self.statics)
        for index, target in enumerate(self.targets):
            x, y, z = target["position"]
            amplitude = target.get("vibration", 0.0)
            frequency = target.get("frequency", 1.0)
            speed = target.get("speed", 0.0)
            y += amplitude * math.sin(2 * math.pi * frequency * t) + speed * t
            result.append((f"target{index}", (x, y, z), target.get("reflectivity", 1.0)))
        for body in self.bodies:
            result.extend(body.points(t))
        return result

    def velocities(self, t, points):
        later = self.points(t + VELOCITY_STEP)
        return [radial_velocity(now[1], after[1], VELOCITY_STEP)
                for now, after in zip(points, later)]


def build_schedule(spec, ramps, num_tx, spacing, first, samples, rng):
    """Nominal strobe and sample timing of every ramp, then the faults."""
    jitter = spec.get("jitter", 0)
    changes = {change["ramp"]: change["spacing"] for change in spec.get("spacing_changes", [])}
    schedule = []
    nominal = first
    for ramp in range(ramps):
        if ramp:
            spacing = changes.get(ramp, spacing)
            nominal += spacing
        offset = int(rng.integers(-jitter, jitter + 1)) if jitter else 0
        schedule.append({"ramp": ramp, "cycle": nominal + offset,
                         "tx": ramp % num_tx, "phys_tx": ramp % num_tx,
                         "strobe": True, "keep": samples, "present": True})
    strays = []
    strobes = []

    # Apply the timeline faults in file order
    for fault in spec.get("faults", []):
        kind = fault["type"]
        ramp = fault.get("ramp", 0)
        entry = schedule[ramp] if ramp < len(schedule) else None
        if kind == "missing":
            entry["strobe"] = False
        elif kind == "early":
            entry["cycle"] -= fault["by"]
        elif kind == "wrong_tx":
            entry["tx"] = (entry["tx"] + 1) % 2
        elif kind == "cut_short":
            entry["keep"] = fault["keep"]
        elif kind == "stop":
            entry["keep"] = fault["keep"]
            for later in schedule[ramp + 1:ramp + fault["count"]]:
                later["present"] = False
        elif kind == "restart":
            for later in schedule[ramp:]:
                later["cycle"] += fault["shift"]
                later["tx"] = (later["ramp"] - ramp) % num_tx
                later["phys_tx"] = later["tx"]
        elif kind == "absent":
            # Leave out the ramp, and with every, the same ramp of each later period
            for later in schedule[ramp::fault.get("every", len(schedule))]:
                later["present"] = False
                later["absent"] = True
        elif kind == "stray":
            strays.append((fault["cycle"], fault.get("count", 1)))
        elif kind == "strobe":
            strobes.append((fault["cycle"], fault.get("tx", 0)))
        else:
            raise ValueError(f"unknown fault {kind}")
    return schedule, strays, strobes


def hex12(value):
    return f"{value & 0xFFF:03x}"


def resolve_cycle(at, schedule, spacing, tol, ramps_per_hop):
    """A write time: an integer cycle, 'pre', or a hop-relative position."""
    if at == "pre":
        return -1
    if isinstance(at, int):
        return at
    if "load" in at:
        # The window of the hop's first slot opens SP - TOL after the last strobe
        previous = schedule[at["load"] * ramps_per_hop - 1]
        return previous["cycle"] + spacing - tol + at.get("offset", 0)
    ramp = at["hop"] * ramps_per_hop + at.get("ramp", 0)
    return schedule[ramp]["cycle"] + at.get("offset", 0)


def write_expected_apb(out, writes, moved):
    """Register writes as the model takes them, with some writes moved.

    A write with expect_at reaches the DUT at its own cycle and the model at
    expect_at. A case uses it for a request that the DUT holds back, such as
    a start that waits for the pipeline to go idle.
    """
    path = out / "apb_expect.txt"
    if not moved:
        path.unlink(missing_ok=True)
        return
    shifted = [(moved.get(index, cycle), name, value)
               for index, (cycle, name, value) in enumerate(writes)]
    timed = sorted((w for w in shifted if w[0] >= 0), key=lambda w: w[0])
    with open(path, "w") as handle:
        for cycle, name, value in [w for w in shifted if w[0] < 0] + timed:
            handle.write(f"{cycle} {address(name):03x} {value:08x}\n")
    print(f"plant: {len(moved)} writes moved for the model in {path.name}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", type=Path)
    parser.add_argument("out", type=Path)
    args = parser.parse_args()

    spec = json.loads(args.case.read_text())
    build = spec["build"]
    params = BUILDS[build]
    num_tx, samples, slots = params["num_tx"], params["samples"], params["slots"]
    ramps_per_hop = 16 * num_tx
    channels = 4 * num_tx
    spacing = spec.get("spacing", DEFAULT_SPACING[build])
    interval = spec.get("interval", 1)
    tol = spec.get("tol", 16)
    hops = spec["hops"]
    first = spec.get("first_strobe", 64)
    seed = spec.get("seed", 1)
    ramps = hops * ramps_per_hop + spec.get("extra_ramps", 0)
    decision_latency = 6 * samples + 192 * slots + 512
    rng = np.random.default_rng(seed)
    args.out.mkdir(parents=True, exist_ok=True)
    print(f"plant: {args.case.stem}, {build} build, {hops} hops, {ramps} ramps, "
          f"spacing {spacing}, interval {interval}", flush=True)

    # Lay out the timeline with its faults
    schedule, strays, strobes = build_schedule(spec, ramps, num_tx, spacing, first, samples, rng)

    # Synthesize every ramp from the scene at its physical time
    scene_spec = spec.get("scene", {})
    front = FrontEnd(build, gain=scene_spec.get("gain", 400.0),
                     noise=scene_spec.get("noise", 1.5),
                     adc_gain=scene_spec.get("adc_gain", 1.0), seed=seed)
    scene = Scene(scene_spec, rng)
    leak = tuple(scene_spec.get("leak", [0.05, 350.0])) if scene_spec.get("leak", True) else None
    start_time = scene_spec.get("start_time", 0.0)
    clipped = 0
    events = []
    for entry in schedule:
        if not entry["present"]:
            continue
        t = start_time + entry["ramp"] * front.ramp_period
        points = scene.points(t)
        codes = front.synthesize(entry["phys_tx"], points, scene.velocities(t, points), leak)
        clipped += int(np.any((codes == -2048) | (codes == 2047)))
        if entry["strobe"]:
            events.append((entry["cycle"], 0, f"S {entry['cycle']} {entry['tx']}"))
        for n in range(entry["keep"]):
            cycle = entry["cycle"] + 1 + n * interval
            lanes = " ".join(hex12(int(codes[lane, n])) for lane in range(4))
            events.append((cycle, 1, f"D {cycle} {lanes}"))
        if entry["ramp"] % ramps_per_hop == ramps_per_hop - 1:
            print(f"plant: hop {entry['ramp'] // ramps_per_hop} synthesized", flush=True)

    # Add stray sample sets outside the ramps
    for cycle, count in strays:
        for n in range(count):
            lanes = " ".join(hex12(int(v)) for v in rng.integers(-40, 40, 4))
            events.append((cycle + n, 1, f"D {cycle + n} {lanes}"))

    # Add strobes without sample sets
    for cycle, tx in strobes:
        events.append((cycle, 0, f"S {cycle} {tx}"))

    # Keep one strobe and one sample set per cycle
    events.sort(key=lambda item: (item[0], item[1]))
    lines, seen = [], set()
    for cycle, order, text in events:
        if cycle < 0 or (cycle, order) in seen:
            continue
        seen.add((cycle, order))
        lines.append(text)
    last_strobe = max(entry["cycle"] for entry in schedule if entry["present"] or entry.get("absent"))
    # Stop the run half a spacing after the last ramp, clear of both the
    # last chirp's hand-off to read-out and the next window's closing. An
    # absent last ramp counts, so that its slot is resolved before the stop.
    end = max(events[-1][0] + 1, last_strobe + tol + 2) + spacing // 2
    end = spec.get("end", end)
    lines.append(f"E {end}")
    with open(args.out / "adc.txt", "w") as handle:
        handle.write(f"# brk-adc 1 build={build}\n")
        handle.write("\n".join(lines) + "\n")

    # Place the slots that follow a body at the run start
    writes = [(-1, "RAMP_SPACING", spacing), (-1, "RAMP_TOL", tol), (-1, "IRQ_ENABLE", 0xF)]
    for slot in spec.get("auto_slots", []):
        body = scene.bodies[slot["body"]]
        chest = [p for p in body.points(start_time) if p[0].endswith("chest")][0][1]
        span = slot.get("span", 4)
        start = max(0, int(round(range_bin(chest))) - span // 2)
        angle = slot.get("angle", angle_bin(chest, channels))
        value = {"manual": 1, "range_start": start, "span": span, "angle": angle}
        writes.append((-1, f"SLOT_CFG{slot['slot']}", encode("SLOT_CFG", value)))
        print(f"plant: slot {slot['slot']} follows {body.key}: range start {start}, "
              f"span {span}, angle {angle}", flush=True)

    # Resolve the scenario register writes
    moved = {}
    for write in spec.get("registers", []):
        cycle = resolve_cycle(write.get("at", "pre"), schedule, spacing, tol, ramps_per_hop)
        writes.append((cycle, write["name"], encode(write["name"], write["value"])))
        if "expect_at" in write:
            moved[len(writes) - 1] = resolve_cycle(write["expect_at"], schedule, spacing, tol,
                                                   ramps_per_hop)
    # Configure the block again after a reset and start a new run
    reset_at = None
    if "reset" in spec:
        reset_at = resolve_cycle(spec["reset"], schedule, spacing, tol, ramps_per_hop)
        if spec["reset"].get("restart", False):
            cycle = reset_at + RESTART_DELAY
            for _, name, value in [w for w in writes if w[0] < 0]:
                writes.append((cycle, name, value))
                cycle += 2
            writes.append((cycle, "CTRL", 1))
            print(f"plant: reset at cycle {reset_at}, run enabled again at cycle {cycle}", flush=True)
    if spec.get("stop_at_end", True):
        writes.append((end, "CTRL", 0))
    timed = sorted((w for w in writes if w[0] >= 0), key=lambda w: w[0])
    for before, after in zip(timed, timed[1:]):
        if after[0] - before[0] < 2:
            raise ValueError(f"writes at cycles {before[0]} and {after[0]} are too close")
    with open(args.out / "apb.txt", "w") as handle:
        for cycle, name, value in [w for w in writes if w[0] < 0] + timed:
            handle.write(f"{cycle} {address(name):03x} {value:08x}\n")

    write_expected_apb(args.out, writes, moved)

    # Size the watchdog from the stimulus and the stream drain
    flags = dict(spec.get("flags", {}))
    if reset_at is not None:
        flags["reset_at"] = reset_at
    stall = 0
    for key, value in flags.items():
        if isinstance(value, dict):
            flags[key] = reset_at + value["reset"]
        if key in ("evt_stalls", "spec_stalls"):
            # Resolve each stall window, from its first cycle to the cycle after it
            cycles = [resolve_cycle(at, schedule, spacing, tol, ramps_per_hop)
                      for window in value for at in window]
            stall = max([stall] + cycles)
            flags[key] = " ".join(str(cycle) for cycle in cycles)
    stall = max(stall, int(flags.get("spec_stall_until", 0)), int(flags.get("evt_stall_until", 0)))
    drain = 4 * slots * 130 * (4 if "spec_backpressure" in flags else 1)
    budget = spec.get("budget", max(end, stall) + 2 * decision_latency + drain + 20000)
    with open(args.out / "case.txt", "w") as handle:
        entries = {"build": build, "seed": seed, "hops": hops, "spacing": spacing,
                   "interval": interval, "tol": tol, "first_strobe": first,
                   "end": end, "budget": budget}
        entries.update(flags)

        # Periodic slot register reads, from a hop-relative cycle up to the stop
        if "state_reads" in spec:
            reads = spec["state_reads"]
            first = resolve_cycle(reads["from"], schedule, spacing, tol, ramps_per_hop)
            last = resolve_cycle(reads.get("to", end), schedule, spacing, tol, ramps_per_hop)
            entries["state_reads"] = f"{first} {min(last, end)} {reads.get('every', 150)}"
        # Reads placed around run starts and stops, timed by the model
        plans = []
        for read in spec.get("reads", []):
            ends = [read.get("from", read.get("at")), read.get("to", read.get("at"))]
            points = []
            for point in ends:
                kind = [key for key in point if key != "offset"][0]
                run = 0 if kind == "abs" else point[kind]
                offset = point[kind] if kind == "abs" else point.get("offset", 0)
                points.append(f"{kind}:{run}:{offset}")
            plans.append(f"{address(read['name']):03x}@{'..'.join(points)}")
        if plans:
            entries["reads"] = " ".join(plans)
        for key, value in entries.items():
            handle.write(f"{key} {value}\n")

    # Report what was written
    for body in scene.bodies:
        chest = [p for p in body.points(start_time) if p[0].endswith("chest")][0][1]
        print(f"plant: {body.key} chest at range bin {range_bin(chest):.1f}, "
              f"angle bin {angle_bin(chest, channels)}", flush=True)
    print(f"plant: {len(lines)} ADC lines, {clipped} clipped ramps, end {end}, "
          f"budget {budget}, {len(writes)} register writes", flush=True)


if __name__ == "__main__":
    main()
