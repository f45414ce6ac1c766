#!/usr/bin/env python3
"""Beamformer scenario and bit-exact expected ring writes for tb_bf."""

import argparse
import math
import random
from pathlib import Path

BUILDS = {
    "large": {"num_tx": 2, "samples": 512, "slots": 8},
    "small": {"num_tx": 1, "samples": 256, "slots": 2},
}

SAMPLES_PER_HOP = 16
RING = 128
POISON = (1 << 48) - 1


def round_away(value):
    # Round half away from zero
    if value >= 0:
        return int(math.floor(value + 0.5))
    return -int(math.floor(-value + 0.5))


def rne(value, shift):
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        return quotient + 1
    return quotient


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, value))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def steering(channels):
    table = {}
    for angle in range(-channels // 2, channels // 2):
        for channel in range(channels):
            phi = -2 * math.pi * angle * (channel - (channels - 1) / 2) / channels
            table[(angle, channel)] = (round_away(16384 * math.cos(phi)),
                                       round_away(16384 * math.sin(phi)))
    return table


def correction():
    table = {}
    for velocity in range(-64, 64):
        phi = 2 * math.pi * velocity / 256
        table[velocity] = (round_away(16384 * math.cos(phi)),
                           round_away(16384 * math.sin(phi)))
    return table


class Entry:
    def __init__(self, live, manual, gen, start, span, angle):
        self.live = live
        self.manual = manual
        self.gen = gen & 0xFF
        self.start = start
        self.span = span
        self.angle = angle

    def word(self):
        return (self.live | (self.manual << 1) | (self.gen << 2) | (self.start << 10)
                | (self.span << 18) | ((self.angle & 0xF) << 22))


class Model:
    """Beamformer state as the specification describes it."""

    def __init__(self, build):
        self.num_tx = build["num_tx"]
        self.slots = build["slots"]
        self.channels = 4 * self.num_tx
        self.bins = build["samples"] // 2
        self.steer = steering(self.channels)
        self.corr = correction()
        self.stored_gen = [0] * self.slots
        self.run_start()

    def run_start(self):
        self.fill = [0] * self.slots
        self.velocity = [0] * self.slots

    def coefficients(self, angle, velocity):
        weights = []
        for channel in range(self.channels):
            a_re, a_im = self.steer[(angle, channel)]
            if channel >= 4:
                k_re, k_im = self.corr[velocity]
                weights.append((rne(a_re * k_re - a_im * k_im, 14),
                                rne(a_re * k_im + a_im * k_re, 14)))
            else:
                weights.append((a_re, a_im))
        return weights

    def sample(self, entry, slot, vectors, gap):
        new_gen = entry.gen != self.stored_gen[slot]
        velocity = 0 if new_gen else self.velocity[slot]
        if gap:
            return 0, 0, new_gen
        weights = self.coefficients(entry.angle, velocity)
        acc_re = 0
        acc_im = 0
        for offset in range(entry.span):
            rbin = entry.start + offset
            if rbin >= self.bins:
                continue
            sign = -1 if rbin & 1 else 1
            for channel in range(self.channels):
                y_re, y_im = vectors[channel * self.bins + rbin]
                w_re, w_im = weights[channel]
                acc_re += sign * (w_re * y_re - w_im * y_im)
                acc_im += sign * (w_re * y_im + w_im * y_re)
        return sat(rne(acc_re, 17), 24), sat(rne(acc_im, 17), 24), new_gen

    def write(self, entry, slot, new_gen):
        if new_gen:
            self.fill[slot] = 1
            self.velocity[slot] = 0
            self.stored_gen[slot] = entry.gen
        else:
            self.fill[slot] = min(self.fill[slot] + 1, RING)

    def slot_info(self, entry, slot):
        return entry.word() | (self.fill[slot] << 26)

    def centroid(self, slot, gen, value):
        if slot < self.slots and gen == self.stored_gen[slot]:
            self.velocity[slot] = signed(value, 7)


class Scenario:
    """Random tables, channel vectors, descriptors and centroids from one seed."""

    def __init__(self, build, seed):
        self.build = build
        self.rng = random.Random(seed)
        self.num_tx = build["num_tx"]
        self.slots = build["slots"]
        self.channels = 4 * self.num_tx
        self.bins = build["samples"] // 2
        self.model = Model(build)
        self.slot_cycles = 8 * self.channels + 8
        self.desc = []
        self.tables = []
        self.vectors = []
        self.samples = []
        self.ring = []
        self.info = []
        self.cens = []

    def random_entry(self, gen):
        rng = self.rng
        half = self.channels // 2
        start_limit = 255 if rng.random() < 0.2 else self.bins - 1
        return Entry(rng.randrange(2), rng.randrange(2), gen, rng.randint(0, start_limit),
                     rng.randint(1, 8), rng.randint(-half, half - 1))

    def first_table(self, gens):
        table = [self.random_entry(gen) for gen in gens]
        # Cover the first bin and a span running past the last bin
        table[0].start, table[0].span = 0, 1
        table[1].start, table[1].span = self.bins - 3, 8
        return table

    def next_table(self, table, hop):
        rng = self.rng
        result = []
        for slot, entry in enumerate(table):
            # Slot 0 keeps its generation, so its ring wraps and its fill count reaches 128
            choice = 1.0 if slot == 0 else rng.random()
            if hop == 3 and slot == self.slots - 1:
                choice = 0.0
            if choice < 0.2:
                # Rebirth with a new generation
                fresh = self.random_entry(entry.gen + 1)
                result.append(fresh)
            elif choice < 0.45:
                # A tracked slot moves without a new generation
                result.append(Entry(entry.live, entry.manual, entry.gen,
                                    rng.randint(0, self.bins - 1), entry.span,
                                    rng.randint(-self.channels // 2, self.channels // 2 - 1)))
            else:
                result.append(entry)
        return result

    def vector_value(self, kind):
        rng = self.rng
        if kind == "tie":
            return 4 * rng.randint(-16, 16), 4 * rng.randint(-16, 16)
        limit = {"full": (1 << 23) - 1, "mid": 1 << 20, "low": 1 << 14}[kind]
        return rng.randint(-limit - 1, limit), rng.randint(-limit - 1, limit)

    def sample_vectors(self, table, kind):
        vectors = {}
        for entry in table:
            for offset in range(8):
                rbin = entry.start + offset
                if rbin >= self.bins:
                    continue
                for channel in range(self.channels):
                    address = channel * self.bins + rbin
                    if address in vectors:
                        continue
                    if kind == "coherent":
                        level = (1 << 23) - 1
                        value = level if rbin & 1 == 0 else -level
                        vectors[address] = (value, -value // 3)
                    else:
                        vectors[address] = self.vector_value(kind)
        return vectors

    def descriptor(self, hop, index, tx, gap, clip, sample_gap):
        cause = self.rng.randint(1, 5) if gap else 0
        first = int(index == 0 and tx == 0)
        last = int(index == SAMPLES_PER_HOP - 1 and tx == self.num_tx - 1)
        word = hop & 0xFFFFFFFF
        word |= index << 32
        word |= tx << 36
        word |= gap << 37
        word |= cause << 38
        word |= clip << 41
        word |= self.rng.randint(4, 10) << 45
        word |= first << 49
        word |= last << 50
        word |= sample_gap << 51
        return word

    def pick_kind(self, hop):
        # Loud first hops, quieter later ones
        roll = self.rng.random()
        if hop < 2:
            return "coherent" if roll < 0.15 else "full"
        if roll < 0.3:
            return "tie"
        return "mid" if hop < 4 else "low"

    def run(self, hops):
        rng = self.rng
        model = self.model
        # Spread samples a little beyond the beamformer's own sample time
        sample_time = self.slots * self.slot_cycles + 22
        ramp_gap = 11 * sample_time // (10 * self.num_tx)
        gens = [entry.gen + 1 for entry in self.tables[-1]] if self.tables else \
            [rng.randrange(256) for _ in range(self.slots)]
        if self.tables:
            # Keep one generation across the run start, which must still clear the slot
            gens[0] -= 1
        table = self.first_table(gens)
        model.run_start()
        self.desc.append(("R", 40))
        self.tables.append(table)
        for hop in range(hops):
            if hop > 0:
                table = self.next_table(table, hop)
                self.tables.append(table)
            hop_clip = 0
            for index in range(SAMPLES_PER_HOP):
                # Gap ramps, including a single gap ramp and a gap last sample
                ramp_gaps = [0] * self.num_tx
                if rng.random() < 0.12 or (hop == 4 and index == 15) or \
                        (hop == 1 and index == 3):
                    ramp_gaps[rng.randrange(self.num_tx)] = 1
                sample_gap = int(any(ramp_gaps))
                burst = rng.random() < 0.1 or (index == 0 and hop in (2, 5))
                for tx in range(self.num_tx):
                    clip = rng.randrange(16) if rng.random() < 0.15 else 0
                    if not ramp_gaps[tx]:
                        hop_clip |= clip
                    delay = rng.randint(3, 12) if burst else \
                        rng.randint(ramp_gap, ramp_gap + ramp_gap // 2)
                    self.desc.append(("D", delay, self.descriptor(
                        hop, index, tx, ramp_gaps[tx], clip, sample_gap)))
                kind = self.pick_kind(hop)
                vectors = {} if sample_gap else self.sample_vectors(table, kind)
                self.vectors.append(vectors)
                self.samples.append((hop, index, sample_gap))
                for slot, entry in enumerate(table):
                    q_re, q_im, new_gen = model.sample(entry, slot, vectors, sample_gap)
                    address = slot * RING + (SAMPLES_PER_HOP * hop + index) % RING
                    data = (sample_gap << 48) | ((q_im & 0xFFFFFF) << 24) | (q_re & 0xFFFFFF)
                    self.ring.append((address, data))
                    model.write(entry, slot, new_gen)
            self.info.append((hop, hop_clip,
                              [model.slot_info(entry, slot) for slot, entry in enumerate(table)]))
            cens = []
            for slot in range(self.slots):
                roll = rng.random()
                value = rng.randint(-64, 63) & 0xFF
                if roll < 0.6:
                    cens.append((slot, table[slot].gen, value))
                elif roll < 0.75:
                    cens.append((slot, (table[slot].gen - 1) & 0xFF, value))
            if rng.random() < 0.5:
                # A slot number past the last slot, with the generation of the slot it aliases
                slot = self.slots + rng.randrange(16 - self.slots)
                cens.append((slot, table[slot % self.slots].gen, rng.randrange(256)))
            for slot, gen, value in cens:
                model.centroid(slot, gen, value)
            self.cens.append(cens)

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        with (out / "desc.txt").open("w") as handle:
            for item in self.desc:
                if item[0] == "R":
                    handle.write(f"0 {item[1]} 0\n")
                else:
                    handle.write(f"1 {item[1]} {item[2]:013x}\n")
        with (out / "tables.txt").open("w") as handle:
            for table in self.tables:
                handle.write(" ".join(f"{entry.word():07x}" for entry in table) + "\n")
        with (out / "cv.txt").open("w") as handle:
            for vectors in self.vectors:
                handle.write(f"{len(vectors)}\n")
                for address in sorted(vectors):
                    y_re, y_im = vectors[address]
                    word = ((y_im & 0xFFFFFF) << 24) | (y_re & 0xFFFFFF)
                    handle.write(f"{address:x} {word:012x}\n")
        with (out / "samples.txt").open("w") as handle:
            for hop, index, gap in self.samples:
                handle.write(f"{hop:x} {index:x} {gap}\n")
        with (out / "ring.txt").open("w") as handle:
            for address, data in self.ring:
                handle.write(f"{address:x} {data:013x}\n")
        with (out / "info.txt").open("w") as handle:
            for hop, clip, words in self.info:
                handle.write(f"{hop:x} {clip:x}\n")
                for word in words:
                    handle.write(f"{word:09x}\n")
        with (out / "cen.txt").open("w") as handle:
            for cens in self.cens:
                handle.write(f"{len(cens)}\n")
                for slot, gen, value in cens:
                    handle.write(f"{slot:x} {gen:x} {value:x}\n")
        with (out / "counts.txt").open("w") as handle:
            descs = sum(1 for item in self.desc if item[0] == "D")
            handle.write(f"{descs} {len(self.samples)} {len(self.info)} {len(self.ring)}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--hops", type=int, default=10)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    scenario = Scenario(BUILDS[args.build], args.seed)
    print(f"bf model: {args.build} build, seed {args.seed}")
    scenario.run(args.hops)
    scenario.run(2)
    scenario.write(args.out)
    saturated = sum(1 for _, data in scenario.ring
                    if (data & 0xFFFFFF) in (0x7FFFFF, 0x800000)
                    or ((data >> 24) & 0xFFFFFF) in (0x7FFFFF, 0x800000))
    print(f"bf model: {len(scenario.samples)} samples, {len(scenario.info)} hops, "
          f"{len(scenario.ring)} ring writes ({saturated} with a saturated part) in {args.out}")


if __name__ == "__main__":
    main()
