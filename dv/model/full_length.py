#!/usr/bin/env python3
"""Full-length falls and crossings through the model"""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "plant"))
sys.path.insert(0, str(HERE / "checks"))

import event  # noqa: E402
import feat  # noqa: E402
import stft  # noqa: E402
from bf import Beamformer  # noqa: E402
from clutter import Clutter  # noqa: E402
from common import Build, steering  # noqa: E402
from ingest import ingest  # noqa: E402
from hop_units import Holder, clutter_hop, swap_table  # noqa: E402
from model import SlotState  # noqa: E402
from regs import ShadowSet  # noqa: E402
from rfft import range_profiles  # noqa: E402
from track import track_hop  # noqa: E402

from frontend import (ADC_MAX, ADC_MIN, LIGHT_SPEED, SAMPLE_RATE,  # noqa: E402
                      SENSOR_HEIGHT, SLOW_TIME_PERIOD, SWEEP_HZ, WAVELENGTH, FrontEnd)
from make_case import Scene  # noqa: E402
from registers import address, encode  # noqa: E402
from tracks import occupant_place  # noqa: E402

HOP_SECONDS = 16 * 200e-6

# Thresholds set for the plant, with the real stillness and candidate timers
REGISTERS = [
    ("TRACK", {"track_en": 1, "max_det": 8, "birth": 3, "death": 8, "default_span": 8}),
    ("CLUTTER", 5),
    ("FLOOR", 0x6000),
    ("MOTION", {"on": 0x7000, "off": 0x6E00}),
    ("STILL", {"enter": 0x6C00, "exit": 0x7000}),
    ("FALL", {"swing": 15, "timeout": 625}),
    ("STILL_HOPS", 3125),
]

STILL_HOPS = 3125

SCENARIOS = {
    "fall_forward": {
        "seconds": 2.0 + STILL_HOPS * HOP_SECONDS + 0.5,
        "room": "bathroom",
        "bodies": [{"name": "resident", "position": [0.1, 1.0], "heading": 90,
                    "breathing": 0.008, "breath_rate": 15.0,
                    "breath_phase": 0.0, "breath_axis": "heading",
                    "activities": [{"kind": "walk", "start": 0.0, "duration": 1.0, "speed": 0.5},
                                   {"kind": "fall", "start": 1.0, "duration": 1.0,
                                    "direction": "forward"}]}],
    },
    "fall_side": {
        "seconds": 2.0 + STILL_HOPS * HOP_SECONDS + 0.5,
        "room": "bathroom",
        "bodies": [{"name": "resident", "position": [0.4, 1.2], "heading": 90,
                    "breathing": 0.008, "breath_rate": 15.0,
                    "breath_phase": 0.0, "breath_axis": "heading",
                    "activities": [{"kind": "walk", "start": 0.0, "duration": 1.0, "speed": 0.5},
                                   {"kind": "fall", "start": 1.0, "duration": 1.0,
                                    "direction": "left"}]}],
    },
    "crossing": {
        "seconds": 3.0,
        "room": "bedroom",
        "bodies": [{"name": "outbound", "position": [1.0, 1.4], "heading": 90,
                    "breathing": 0.008, "breath_rate": 15.0,
                    "breath_phase": 0.0, "breath_axis": "heading",
                    "activities": [{"kind": "walk", "start": 0.0, "duration": 3.0, "speed": 0.8}]},
                   {"name": "inbound", "position": [-1.0, 3.8], "heading": 270,
                    "breathing": 0.008, "breath_rate": 15.0,
                    "breath_phase": 0.0, "breath_axis": "heading",
                    "activities": [{"kind": "walk", "start": 0.0, "duration": 3.0, "speed": 0.8}]}],
    },
}


class FastFrontEnd(FrontEnd):
    """The plant's front end with every scatterer and lane of a ramp in one array step."""

    def synthesize(self, tx, points, velocities, leak=None):
        n = np.arange(self.samples)
        fast_time = n / SAMPLE_RATE
        slope = SWEEP_HZ / (self.samples / SAMPLE_RATE)
        position = np.array([p[1] for p in points])
        reflectivity = np.array([p[2] for p in points])
        phase = np.array([self.scatterer_phase(p[0]) for p in points])
        x, y, z = position[:, 0], position[:, 1], position[:, 2]
        distance = np.maximum(np.sqrt(x * x + y * y + (z - SENSOR_HEIGHT) ** 2), 0.05)
        direction = x / distance
        amplitude = self.gain * reflectivity / np.maximum(distance, 0.1) ** 2
        track = distance[:, None] + np.asarray(velocities)[:, None] * fast_time[None, :]
        beat = 2 * np.pi * (2 * track * slope / LIGHT_SPEED) * fast_time[None, :]
        carrier = 4 * np.pi * track / WAVELENGTH + phase[:, None]
        element = 4 * tx + np.arange(4)
        steer = amplitude[None, :] * np.exp(1j * np.pi * element[:, None] * direction[None, :])
        lanes = (steer @ np.exp(1j * (beat + carrier))).real
        if leak is not None:
            leak_distance, leak_amplitude = leak
            leak_beat = 2 * np.pi * (2 * leak_distance * slope / LIGHT_SPEED) * fast_time
            for lane in range(4):
                lanes[lane] += leak_amplitude * np.cos(leak_beat + 0.4 * lane + 1.1 * tx)
        lanes += self.dc[:, None]
        lanes += self.rng.normal(0.0, self.noise, lanes.shape)
        codes = np.round(lanes * self.adc_gain).astype(np.int64)
        return np.clip(codes, ADC_MIN, ADC_MAX)


def run_scenario(build_name, name, spec, hop_limit, seed):
    build = Build(build_name)
    shadow = ShadowSet(build)
    for register, value in REGISTERS:
        shadow.write(address(register), encode(register, value))
    params = shadow.per_hop()
    hops = int(round(spec["seconds"] / HOP_SECONDS))
    if hop_limit:
        hops = min(hops, hop_limit)

    # Plant and model units
    rng = np.random.default_rng(seed)
    scene = Scene({"room": spec["room"], "bodies": spec["bodies"]}, rng)
    front = FastFrontEnd(build_name, seed=seed)
    leak = (0.05, 350.0)
    clutter = Clutter(build)
    beamformer = Beamformer(build)
    steer = steering(build.channels)
    holder = Holder(build)
    state = [SlotState() for _ in range(build.slots)]
    ring_re = np.zeros((build.slots, 128), dtype=np.int64)
    ring_im = np.zeros((build.slots, 128), dtype=np.int64)
    table = None
    alarms, candidates, births, deaths = [], [], 0, 0
    tracks = {}
    tables = []

    for h in range(hops):
        # Synthesize and range-process the hop's ramps
        ramps = range(h * build.ramps_per_hop, (h + 1) * build.ramps_per_hop)
        codes = []
        for ramp in ramps:
            t = ramp * front.ramp_period
            points = scene.points(t)
            codes.append(front.synthesize(ramp % build.num_tx, points,
                                          scene.velocities(t, points), leak).T)
        x_re, x_im = range_profiles(ingest(np.stack(codes), build.n))
        y_re, y_im, power = clutter_hop(clutter, build, x_re, x_im, shadow.clutter_shift)

        # Swap the track table
        table, changed = swap_table(holder, table, state, params)
        for old, new in changed:
            if new.live:
                births += 1
            elif old.live:
                deaths += 1

        # Beamform, then one column, feature set and decision per slot
        for i, entry in enumerate(table):
            s = state[i]
            q_re, q_im = beamformer.samples(y_re, y_im, entry.range_start, entry.span,
                                            entry.angle, s.centroid)
            ring_re[i] = np.concatenate([ring_re[i, 16:], q_re])
            ring_im[i] = np.concatenate([ring_im[i, 16:], q_im])
            s.fill = min(128, s.fill + 16)
            c_re = ring_re[i].copy()
            c_im = ring_im[i].copy()
            c_re[:128 - s.fill] = 0
            c_im[:128 - s.fill] = 0
            column_fft, e, shift, _ = stft.column(c_re, c_im)
            column = stft.velocity_order(column_fft)
            valid = int(entry.live and s.fill == 128)
            f = feat.features(column, stft.scale(e, shift), valid, params)
            if not valid:
                continue
            s.history = [f["entry"]] + s.history[:15]
            s.centroid = feat.returned_centroid(f["c16"])
            before = s.state
            s.state, s.timer, s.count = event.step(s.state, s.timer, s.count, f["total"],
                                                   feat.swing(s.history), params)
            if s.state == event.ALARM and before != event.ALARM:
                alarms.append((h, i))
            if s.state == event.CANDIDATE and before != event.CANDIDATE:
                candidates.append((h, i))

        # Tracker for the next hop's table
        held = [int(s.state in event.HELD_STATES) for s in state]
        tracked = [not cfg["manual"] for cfg in params["slots"]]
        track_hop(holder.tracker, tracked, held, power, y_re[-1], y_im[-1], steer, params)

        # Note which live tracked slots lie on each occupant, at the time the table was formed
        seconds = (16 * h - 1) * SLOW_TIME_PERIOD
        for body in scene.bodies:
            _, nearest, farthest, angle = occupant_place(body, seconds, build.channels)
            near = {(i, entry.generation) for i, entry in enumerate(table)
                    if entry.live and not entry.manual
                    and nearest - 2 <= entry.range_start + entry.span // 2 <= farthest + 2
                    and abs(entry.angle - angle) <= 1}
            tracks.setdefault(body.key, []).append(near)
        tables.append(({(i, entry.generation) for i, entry in enumerate(table) if entry.live},
                       {i for i, s in enumerate(state) if s.state in event.HELD_STATES}))

        if h % 250 == 249:
            print(f"full-length: {build_name} {name}: hop {h + 1} of {hops}, "
                  f"{len(candidates)} candidates, {len(alarms)} alarms", flush=True)
    return dict(hops=hops, alarms=alarms, candidates=candidates, births=births, deaths=deaths,
                tracks=tracks, tables=tables)


def crossing_outcome(tracks, tables):
    """Failures of a crossing, and the hops at which a live track left its occupant.

    The slot generation that first follows an occupant must stay live to the
    end, the two occupants must start on different slots, and at the end each
    generation must lie on its own occupant unless the slot is held, because a
    held slot keeps its position.
    """
    failures, strays, chosen = [], {}, {}
    for key, history in tracks.items():
        first = next((h for h, near in enumerate(history) if near), None)
        if first is None:
            failures.append(f"{key} never followed")
            continue
        kept = [pair for pair in sorted(history[first])
                if all(pair in live for live, _ in tables[first:])]
        if not kept:
            bare = [h for h in range(first, len(history)) if not history[h]]
            deaths = []
            for slot, gen in sorted(history[first]):
                end = next(h for h in range(first, len(tables)) if (slot, gen) not in tables[h][0])
                deaths.append(f"slot {slot} at hop {end}")
            failures.append(f"{key}: every track on it at hop {first} dies before the end "
                            f"({', '.join(deaths)}); it has no live slot at {len(bare)} later hops")
            continue
        pair = kept[0]
        chosen[key] = pair
        strays[key] = [h for h in range(first, len(history))
                       if pair not in history[h] and pair[0] not in tables[h][1]]
        if strays[key] and strays[key][-1] == len(history) - 1:
            failures.append(f"{key}: slot {pair[0]} is off the occupant at the end")
    slots = [pair[0] for pair in chosen.values()]
    if len(slots) == 2 and slots[0] == slots[1]:
        failures.append(f"both occupants start on slot {slots[0]}")
    return failures, strays, chosen


def hop_ranges(hops):
    """Hop numbers written as runs, such as 443-453, 468."""
    runs = []
    for h in hops:
        if runs and h == runs[-1][1] + 1:
            runs[-1][1] = h
        else:
            runs.append([h, h])
    return ", ".join(f"{a}-{b}" if b > a else f"{a}" for a, b in runs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=["small", "large", "both"], default="both")
    parser.add_argument("--scenario", choices=sorted(SCENARIOS) + ["all"], default="all")
    parser.add_argument("--hops", type=int, default=0, help="stop each scenario after this many hops")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()

    builds = ["small", "large"] if args.build == "both" else [args.build]
    names = sorted(SCENARIOS) if args.scenario == "all" else [args.scenario]
    total = time.time()
    failures = []
    for build_name in builds:
        for name in names:
            start = time.time()
            result = run_scenario(build_name, name, SCENARIOS[name], args.hops, args.seed)
            took = time.time() - start
            summary = (f"{result['hops']} hops in {took:.0f} s, {result['births']} births, "
                       f"{result['deaths']} deaths")
            if name.startswith("fall"):
                first_candidate = result["candidates"][0] if result["candidates"] else None
                first_alarm = result["alarms"][0] if result["alarms"] else None
                outcome = (f"alarm at hop {first_alarm[0]} in slot {first_alarm[1]}" if first_alarm
                           else "no alarm")
                outcome += (f", first candidate at hop {first_candidate[0]}" if first_candidate
                            else ", no candidate")
            else:
                found, strays, chosen = crossing_outcome(result["tracks"], result["tables"])
                for key, hops in strays.items():
                    if hops:
                        print(f"full-length: {build_name} {name}: {key}'s slot {chosen[key][0]} is "
                              f"off {key} and not held at {len(hops)} hops ({hop_ranges(hops)})",
                              flush=True)
                if found:
                    outcome = "FAIL, " + "; ".join(found)
                    failures.append(f"{build_name} {name}")
                else:
                    outcome = "both tracks live from birth to the end"
                outcome += f", {len(result['alarms'])} alarms"
            print(f"full-length: {build_name} {name}: {outcome} ({summary})", flush=True)
    print(f"full-length: done in {time.time() - total:.0f} s")
    if failures:
        print("full-length: FAIL: crossing tracks lost in " + ", ".join(failures))
        return 1
    print("full-length: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
