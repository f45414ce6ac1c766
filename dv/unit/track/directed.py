#!/usr/bin/env python3
"""Directed tracker cases with their expected track tables"""

import argparse
import math
import sys

BUILDS = {"small": (1, 256, 2), "large": (2, 512, 8)}
FLOOR = 60000
FREE, TENTATIVE, LIVE = 0, 1, 2


def round_away(value):
    return int(math.floor(value + 0.5)) if value >= 0 else -int(math.floor(-value + 0.5))


class Tracker:
    """The tracker rules of the specification, on tracked slots with TRACK_EN set."""

    def __init__(self, channels, bins, slots):
        self.channels = channels
        self.bins = bins
        self.slots = [dict(state=FREE, start=0, span=1, angle=0, hits=0, misses=0, shadows=0)
                      for _ in range(slots)]
        self.table = [dict(live=0, gen=0, start=0, span=1, angle=0) for _ in range(slots)]
        self.reborn = [False] * slots
        self.steer = {}
        for a in range(-channels // 2, channels // 2):
            for n in range(channels):
                phi = -2 * math.pi * a * (n - (channels - 1) / 2) / channels
                self.steer[a, n] = (round_away(16384 * math.cos(phi)),
                                    round_away(16384 * math.sin(phi)))

    def beam(self, vector, a):
        re = im = 0
        for n, (y_re, y_im) in enumerate(vector):
            w_re, w_im = self.steer[a, n]
            re += w_re * y_re - w_im * y_im
            im += w_re * y_im + w_im * y_re
        return re * re + im * im

    def detect(self, power, vectors, p):
        bins = self.bins
        peaks = []
        for r in range(bins):
            lead = [power[r - k] for k in range(p["guard"] + 1, p["guard"] + p["train"] + 1)
                    if r - k >= 0]
            lag = [power[r + k] for k in range(p["guard"] + 1, p["guard"] + p["train"] + 1)
                   if r + k < bins]
            detected = any(cells and 16 * len(cells) * power[r] > p["scale"] * sum(cells)
                           for cells in (lead, lag))
            shape = all(power[r] > (power[r - k] if r - k >= 0 else 0) and
                        power[r] >= (power[r + k] if r + k < bins else 0)
                        for k in range(1, p["peak"] + 1))
            if detected and shape and r >= p["min_range"]:
                peaks.append(r)
        peaks.sort(key=lambda r: (-power[r], r))
        detections = []
        for r in peaks[:p["max_det"]]:
            vector = vectors.get(r, [(0, 0)] * self.channels)
            angles = list(range(-self.channels // 2, self.channels // 2))
            d = [self.beam(vector, a) for a in angles]
            first = max(range(len(d)), key=lambda i: (d[i], -i))
            detections.append((r, angles[first]))
            count = len(d)
            maxima = [i for i in range(count) if i != first and
                      d[i] > d[(i - 1) % count] and d[i] >= d[(i + 1) % count]]
            if maxima:
                second = max(maxima, key=lambda i: (d[i], -i))
                if p["second"] and 16 * d[second] >= p["second"] * d[first]:
                    detections.append((r, angles[second]))
        return detections

    def run(self, power, vectors, held, p):
        detections = self.detect(power, vectors, p)
        slots = self.slots
        picks, gated = {}, set()
        for i, slot in enumerate(slots):
            if slot["state"] == FREE:
                continue
            centre = slot["start"] + slot["span"] // 2
            for d, (r, a) in enumerate(detections):
                dr, da = abs(r - centre), abs(a - slot["angle"])
                if dr <= p["gate_range"] and da <= p["gate_angle"]:
                    gated.add(d)
                    inside = slot["start"] <= r <= slot["start"] + slot["span"] - 1
                    if held >> i & 1 and not inside:
                        continue
                    if i not in picks or dr + da < picks[i][0]:
                        picks[i] = (dr + da, d)
        owner = {}
        for i in sorted(picks):
            distance, d = picks[i]
            if d not in owner or distance < picks[owner[d]][0]:
                owner[d] = i
        assigned = {i: d for d, i in owner.items()}
        died = set()
        for i, slot in enumerate(slots):
            if slot["state"] == LIVE:
                if held >> i & 1:
                    continue
                if i in assigned:
                    self.move(slot, *detections[assigned[i]])
                    slot["misses"] = 0
                    slot["shadows"] = 0
                elif i in picks:
                    slot["shadows"] += 1
                    if slot["shadows"] >= 8 * p["death"]:
                        slots[i] = dict(state=FREE, start=0, span=1, angle=0, hits=0, misses=0,
                                        shadows=0)
                        died.add(i)
                else:
                    slot["misses"] += 1
                    if slot["misses"] >= p["death"]:
                        slots[i] = dict(state=FREE, start=0, span=1, angle=0, hits=0, misses=0, shadows=0)
                        died.add(i)
            elif slot["state"] == TENTATIVE:
                if i in assigned:
                    slot["hits"] += 1
                    self.move(slot, *detections[assigned[i]])
                    if slot["hits"] >= p["birth"]:
                        slot["state"] = LIVE
                else:
                    slots[i] = dict(state=FREE, start=0, span=1, angle=0, hits=0, misses=0, shadows=0)
        claims = []
        for d, (r, a) in enumerate(detections):
            if d in owner or d in gated:
                continue
            if any(abs(r - r_c) <= p["gate_range"] and abs(a - a_c) <= p["gate_angle"]
                   for r_c, a_c in claims):
                continue
            free = [i for i, slot in enumerate(slots) if slot["state"] == FREE]
            if not free:
                break
            i = free[0]
            slot = dict(state=LIVE if p["birth"] == 1 else TENTATIVE, start=0,
                        span=p["span"], angle=0, hits=1, misses=0, shadows=0)
            self.move(slot, r, a)
            slots[i] = slot
            claims.append((r, a))
            if p["birth"] == 1 and i in died:
                self.reborn[i] = True
        return detections

    @staticmethod
    def move(slot, r, a):
        slot["start"] = max(0, r - slot["span"] // 2)
        slot["angle"] = a

    def swap(self):
        for i, slot in enumerate(self.slots):
            live = int(slot["state"] == LIVE)
            entry = self.table[i]
            if live != entry["live"] or self.reborn[i]:
                entry["gen"] = (entry["gen"] + 1) % 256
            entry["live"] = live
            entry["start"], entry["span"], entry["angle"] = (
                (slot["start"], slot["span"], slot["angle"]) if live else (0, 1, 0))
            self.reborn[i] = False


def base_params(**changes):
    p = dict(max_det=8, guard=2, train=8, scale=0x60, gate_range=8, gate_angle=1, birth=1,
             death=1, span=4, min_range=4, peak=3, second=4)
    p.update(changes)
    return p


def power_with(bins, targets):
    """Flat floor with a peak and two shoulders for each (bin, shift)."""
    power = [FLOOR] * bins
    for bin_, shift in targets:
        peak = 1 << shift
        power[bin_] += peak
        if bin_ > 0:
            power[bin_ - 1] += peak >> 2
        if bin_ + 1 < bins:
            power[bin_ + 1] += peak >> 2
    return power


def steered(tracker, components):
    """Channel vector of occupants at (angle, scale) in one bin."""
    vector = []
    for n in range(tracker.channels):
        re = sum(tracker.steer[a, n][0] * scale for a, scale in components)
        im = sum(-tracker.steer[a, n][1] * scale for a, scale in components)
        vector.append((re, im))
    return vector


def cases(tracker_args):
    """Each case: a name, its parameters and its hops (power, vectors, held)."""
    channels, bins, slots = tracker_args
    probe = Tracker(*tracker_args)
    half = channels // 2
    out = []

    # Two occupants in one bin at opposite angles stay two live tracks
    hops = []
    for step in range(5):
        r = 40 + step
        hops.append((power_with(bins, [(r, 40)]),
                     {r: steered(probe, [(-half + 1, 200), (half - 1, 200)])}, 0))
    out.append(("two angles in one bin", base_params(death=2), hops))

    # The second angle just at and just above the ratio
    ratio_hops = None
    for scale in range(30, 200):
        vector = steered(probe, [(0, 200), (-half, scale)])
        d = [probe.beam(vector, a) for a in range(-half, half)]
        first, second = max(d), d[0]
        if 0 < second < first and 2 <= (16 * second) // first <= 14:
            limit = (16 * second) // first
            ratio_hops = (vector, limit)
            break
    vector, limit = ratio_hops
    for value, name in ((limit, "second angle at the ratio"),
                        (limit + 1, "second angle above the ratio")):
        hops = [(power_with(bins, [(60, 40)]), {60: vector}, 0)]
        out.append((name, base_params(second=value), hops))
    hops = [(power_with(bins, [(60, 40)]), {60: vector}, 0)]
    out.append(("second angle turned off", base_params(second=0), hops))

    # Minimum range: a target just below it and at it, and one at bin 0
    for minimum in (4, 3):
        hops = [(power_with(bins, [(3, 40)]), {3: steered(probe, [(1, 100)])}, 0)]
        out.append((f"minimum range {minimum}", base_params(min_range=minimum, peak=1), hops))
    hops = [(power_with(bins, [(0, 40)]), {0: steered(probe, [(-1, 100)])}, 0)]
    out.append(("minimum range 0", base_params(min_range=0, peak=1), hops))

    # Peak width: a weaker peak three bins from a strong one
    for width in (1, 2, 3):
        hops = [(power_with(bins, [(70, 40), (73, 39)]),
                 {70: steered(probe, [(0, 100)]), 73: steered(probe, [(-1, 100)])}, 0)]
        out.append((f"peak width {width}",
                    base_params(peak=width, gate_range=0, gate_angle=0), hops))

    # Smallest of: a weak occupant inside the training cells of a strong one
    hops = [(power_with(bins, [(50, 34), (58, 40)]),
             {50: steered(probe, [(1, 100)]), 58: steered(probe, [(-1, 100)])}, 0)]
    out.append(("weak occupant beside a strong one", base_params(gate_range=2), hops))
    power = hops[0][0]
    pooled = [power[r] for r in range(40, 61) if 3 <= abs(r - 50) <= 10]
    assert 16 * len(pooled) * power[50] <= 0x60 * sum(pooled), "pooled CFAR would see it too"


    # Shadowed slot: two live tracks close in until they share one detection
    hops = [(power_with(bins, [(40, 40), (52, 40)]),
             {40: steered(probe, [(0, 100)]), 52: steered(probe, [(0, 100)])}, 0)]
    for r in (44, 46, 46, 46, 47):
        hops.append((power_with(bins, [(r, 40)]), {r: steered(probe, [(0, 100)])}, 0))
    out.append(("shadowed slot", base_params(death=1, gate_range=8, gate_angle=0), hops))

    # A weaker occupant walks into a stronger one's peak and out again. Its
    # slot stays on the stronger detection until 8 DEATH shadowed runs end it,
    # and then the weaker occupant claims the slot again. Extra occupants far
    # away fill the other slots, so no other slot is free.
    extras = [(70 + 12 * k, 39) for k in range(slots - 2)]
    steps = [52, 48, 44, 42, 38, 36, 31, 30, 29, 28, 27, 26, 25]
    hops = []
    for q in steps:
        occupants = [(40, 41), (q, 40)] + extras
        hops.append((power_with(bins, occupants),
                     {r: steered(probe, [(0, 100)]) for r, _ in occupants}, 0))
    out.append(("slot shadowed until it dies", base_params(death=1, gate_range=8, gate_angle=0),
                hops))

    # Births: a second peak inside a live slot's gate claims nothing
    hops = [(power_with(bins, [(80, 40)]), {80: steered(probe, [(0, 100)])}, 0)]
    hops.append((power_with(bins, [(80, 40), (85, 39), (110, 38)]),
                 {80: steered(probe, [(0, 100)]), 85: steered(probe, [(0, 100)]),
                  110: steered(probe, [(0, 100)])}, 0))
    out.append(("birth inside a gate", base_params(gate_range=8, gate_angle=1), hops))

    # A held slot picks only inside its span, so a nearer held slot leaves a
    # detection outside its span to a slot that is not held
    hops = [(power_with(bins, [(30, 40), (36, 40)]),
             {30: steered(probe, [(-1, 100)]), 36: steered(probe, [(-1, 100)])}, 0)]
    hops.append((power_with(bins, [(32, 40)]), {32: steered(probe, [(-1, 100)])}, 1))
    hops.append((power_with(bins, [(30, 40)]), {30: steered(probe, [(-1, 100)])}, 1))
    hops.append((power_with(bins, [(33, 40)]), {33: steered(probe, [(-1, 100)])}, 3))
    hops.append((power_with(bins, [(33, 40)]), {33: steered(probe, [(-1, 100)])}, 0))
    out.append(("held slot picks inside its span", base_params(death=1, gate_range=4), hops))

    # A newcomer's two body peaks start one track
    hops = [(power_with(bins, [(80, 40), (85, 39), (110, 38)]),
             {80: steered(probe, [(0, 100)]), 85: steered(probe, [(0, 100)]),
              110: steered(probe, [(0, 100)])}, 0)] * 3
    out.append(("two peaks of a newcomer", base_params(birth=3), hops))

    return out


FIELDS = ["max_det", "guard", "train", "scale", "gate_range", "gate_angle", "birth", "death",
          "span", "min_range", "peak", "second"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    num_tx, samples, slots = BUILDS[args.build]
    tracker_args = (4 * num_tx, samples // 2, slots)
    runs = cases(tracker_args)
    lines = [str(len(runs))]
    for name, p, hops in runs:
        tracker = Tracker(*tracker_args)
        lines.append(" ".join(str(p[f]) for f in FIELDS) + f" {len(hops)}")
        seen = []
        for power, vectors, held in hops:
            detections = tracker.run(power, vectors, held, p)
            tracker.swap()
            lines.append(str(held))
            lines.append(" ".join(f"{v:x}" for v in power))
            entries = [(r, n, re, im) for r, vector in sorted(vectors.items())
                       for n, (re, im) in enumerate(vector)]
            lines.append(str(len(entries)))
            lines.extend(f"{r} {n} {re} {im}" for r, n, re, im in entries)
            for entry in tracker.table:
                lines.append(f"{entry['live']} {entry['gen']} {entry['start']} {entry['span']} "
                             f"{entry['angle']}")
            live = [(i, e["start"], e["angle"]) for i, e in enumerate(tracker.table) if e["live"]]
            seen.append(f"{detections} -> live {live}")
        print(f"directed: {args.build}: {name}: " + "; ".join(seen), flush=True)
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"directed: {len(runs)} cases written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
