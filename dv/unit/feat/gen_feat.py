#!/usr/bin/env python3
"""Write columns, per-hop settings and expected features for the feature unit test."""

import argparse
import math
import random
from pathlib import Path

from feat_model import STFT_N, FeatureModel, fft_bin, stream_beats

# Feature set fields: name, lowest bit, width
FT_FIELDS = [
    ("hop", 0, 32), ("slot", 32, 4), ("gen", 36, 8), ("live", 44, 1), ("manual", 45, 1),
    ("valid", 46, 1), ("below", 47, 1), ("scale", 48, 7), ("gaps", 55, 8), ("range", 63, 8),
    ("angle", 71, 4), ("span", 75, 4), ("clip", 79, 4), ("total", 83, 16), ("band0", 99, 16),
    ("band1", 115, 16), ("c16", 131, 12), ("d16", 143, 16), ("env10", 159, 8),
    ("env90", 167, 8), ("swing", 175, 7),
]
BIN_MAX = (1 << 32) - 1


def pack(values):
    word = 0
    for name, low, width in FT_FIELDS:
        word |= (values[name] & ((1 << width) - 1)) << low
    return word


def make_bins(rng, kind):
    # FFT-order bins of one column
    bins = [0] * STFT_N
    if kind == "zero":
        return bins
    if kind == "faint":
        for k in rng.sample(range(STFT_N), 3):
            bins[k] = rng.randint(0, 3)
        return bins
    if kind == "full":
        return [rng.randint(BIN_MAX - 1000, BIN_MAX) for _ in range(STFT_N)]
    if kind in ("lowest", "highest", "single"):
        v = {"lowest": -64, "highest": 63}.get(kind, rng.randint(-64, 63))
        bins[fft_bin(v)] = rng.randint(1, BIN_MAX)
        return bins
    if kind == "tone":
        centre = rng.uniform(-64, 63)
        width = rng.uniform(0.5, 12)
        peak = rng.randint(1 << 8, BIN_MAX)
        for v in range(-64, 64):
            value = peak * math.exp(-((v - centre) ** 2) / (2 * width * width))
            bins[fft_bin(v)] = min(BIN_MAX, int(value) + rng.randint(0, 16))
        return bins
    if kind == "sparse":
        for k in rng.sample(range(STFT_N), rng.randint(1, 6)):
            bins[k] = rng.randint(0, BIN_MAX)
        return bins
    if kind == "near_level":
        return near_level(rng)
    return [rng.randint(0, (1 << rng.randint(0, 32)) - 1) for _ in range(STFT_N)]


def near_level(rng):
    # One bin just short of the 10% or 90% level, then bins below 2^sh that
    # reach it, so that the crossing depends on the low bits of every bin
    count = rng.randint(10, 60)
    reach = rng.randint(1, count)
    small = rng.randint(1, (1 << 14) - 1)
    large = rng.randint(1 << 30, BIN_MAX)
    start = rng.randint(-64, 62 - count)
    power = [0] * STFT_N
    if rng.random() < 0.5:
        near = (large + (count - 10 * reach + 5) * small) // 9
        sequence = [near] + [small] * count + [large]
    else:
        near = (large + (10 * reach - 5 - 9 * count) * small) // 9
        sequence = [large] + [small] * count + [near]
    for offset, value in enumerate(sequence):
        power[start + 64 + offset] = value
    bins = [0] * STFT_N
    for v in range(-64, 64):
        bins[fft_bin(v)] = power[v + 64]
    return bins


def band_setting(rng):
    choice = rng.randint(0, 6)
    if choice == 0:
        return (-8, 8), (-64, -16)
    if choice == 1:
        return (5, -5), (-128, 127)
    if choice == 2:
        return (-64, -64), (63, 63)
    if choice == 3:
        return (-128, -65), (64, 127)
    edges = sorted(rng.randint(-70, 70) for _ in range(2)), sorted(rng.randint(-70, 70) for _ in range(2))
    return tuple(edges[0]), tuple(edges[1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slots", type=int, required=True)
    parser.add_argument("--hops", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    model = FeatureModel(args.slots)
    kinds = ["tone", "tone", "random", "zero", "faint", "full", "lowest", "highest", "single", "sparse",
             "near_level"]
    generation = [rng.randint(0, 255) for _ in range(args.slots)]
    stimulus = [f"{args.hops} {args.slots}"]
    expected, cents, stream = [], [], []
    hop = rng.randint(0, 1 << 31)
    columns = live_columns = 0
    for hop_index in range(args.hops):
        hop = (hop + 1) & 0xFFFFFFFF
        band0, band1 = band_setting(rng)
        floor = rng.choice([0, 0x5000, 0x5000, rng.randint(0, 0xB000)])
        stimulus.append(" ".join(f"{value & 0xFF:x}" for value in (*band0, *band1)) + f" {floor:x}")
        for slot in range(args.slots):
            if rng.random() < 0.12:
                generation[slot] = (generation[slot] + rng.randint(1, 255)) % 256
            kind = kinds[(hop_index * args.slots + slot) % len(kinds)] if hop_index < 4 else rng.choice(kinds)
            info = {
                "hop": hop, "slot": slot, "gen": generation[slot], "live": int(rng.random() < 0.8),
                "manual": rng.randint(0, 1), "valid": int(rng.random() < 0.85),
                "scale": rng.choice([-52, 30, rng.randint(-52, 30), rng.randint(-52, 30)]), "gaps": rng.randint(0, 128),
                "range": rng.randint(0, 255), "angle": rng.randint(0, 15), "span": rng.randint(1, 8),
                "clip": rng.randint(0, 15),
            }
            if not info["live"]:
                info["valid"] = 0
            bins = make_bins(rng, kind)
            stimulus.append(" ".join(f"{info[key] & 0xFFFFFFFF:x}" for key in
                                     ("hop", "slot", "gen", "live", "manual", "valid", "scale", "gaps",
                                      "range", "angle", "span", "clip")))
            stimulus.append(" ".join(f"{value:x}" for value in bins))
            out = model.column(info, bins, band0, band1, floor)
            values = dict(info)
            values.update(out)
            expected.append(f"{pack(values):x}")
            cents.append(f"{out['returned'] & 0xFF:x}" if info["valid"] else "-")
            if info["live"]:
                stream.append(" ".join(f"{beat:x}" for beat in stream_beats(info, bins)))
                live_columns += 1
            columns += 1
    (args.out / "feat_in.txt").write_text("\n".join(stimulus) + "\n")
    (args.out / "feat_expected.txt").write_text("\n".join(expected) + "\n")
    (args.out / "feat_centroid.txt").write_text("\n".join(cents) + "\n")
    (args.out / "feat_stream.txt").write_text("\n".join(stream) + "\n")
    print(f"wrote {columns} columns, {live_columns} live, to {args.out}")


if __name__ == "__main__":
    main()
