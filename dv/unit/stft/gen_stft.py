#!/usr/bin/env python3
"""Write ring contents, slot information and expected columns for the column engine test."""

import argparse
import cmath
import random
from pathlib import Path

from stft_model import STFT_N, column

RING_W = 24
RING_MAX = (1 << (RING_W - 1)) - 1

# Directed columns with energy only at one edge of the window, at amplitudes
# from the ring's LSBs to full scale
EDGE_SPANS = (8, 16, 32)
EDGE_AMPLITUDES = (1, 3, 40, 1 << 12, 1 << 20, RING_MAX)


def hex_signed(value, width):
    return format(value & ((1 << width) - 1), "x")


def slot_case(rng, case):
    # Pick the largest part and a fill count for one slot
    if case == "zero":
        return 0, 128
    if case == "largest":
        return 1 << 23, 128
    if case == "edge15":
        return rng.randint(1 << 14, (1 << 15) - 1), 128
    if case == "edge16":
        return rng.randint(1 << 15, (1 << 16) - 1), 128
    if case == "tiny":
        return rng.randint(1, 31), 128
    if case == "faint":
        # Samples far below the largest part keep the input energy under 2^24
        return rng.randint(1 << 16, (1 << 23) - 1), 128
    if case == "loud":
        return rng.randint((1 << 23) - 64, 1 << 23), 128
    if case == "taper":
        return rng.randint(1, (1 << 23) - 1), 128
    if case == "partial":
        return rng.randint(1, (1 << 23) - 1), rng.choice([0, 1, 2, 64, 100, 126, 127])
    return rng.randint(1, (1 << 23) - 1), rng.choice([128, 128, 128, rng.randint(0, 128)])


def edge_samples(rng, side, span, amplitude, kind):
    # Energy in the newest or oldest span samples only, a tone or random values
    samples = [(0, 0)] * STFT_N
    first = STFT_N - span if side == "newest" else 0
    frequency = rng.random()
    phase = rng.random()
    for j in range(first, first + span):
        if kind == "tone":
            value = amplitude * cmath.exp(2j * cmath.pi * (frequency * j + phase))
            samples[j] = (max(-RING_MAX, min(RING_MAX, round(value.real))),
                          max(-RING_MAX, min(RING_MAX, round(value.imag))))
        else:
            samples[j] = (rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))
    if all(sample == (0, 0) for sample in samples):
        samples[first + span // 2] = (amplitude, 0)
    return samples


def oldest_peak_samples(rng, amplitude):
    # A large sample where the window is nearly zero beside a faint column
    samples = [(rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))
               for _ in range(STFT_N)]
    samples[rng.randint(1, 3)] = (RING_MAX if rng.random() < 0.5 else -RING_MAX, 0)
    return samples


def directed_cases():
    cases = [f"{side}{span}:{amplitude}" for side in ("newest", "oldest") for span in EDGE_SPANS
             for amplitude in EDGE_AMPLITUDES]
    return cases + [f"oldpeak:{amplitude}" for amplitude in (1, 40, 1 << 12)]


def make_directed(rng, case, index):
    name, amplitude = case.split(":")
    amplitude = int(amplitude)
    if name == "oldpeak":
        samples = oldest_peak_samples(rng, amplitude)
    else:
        side = name.rstrip("0123456789")
        samples = edge_samples(rng, side, int(name[len(side):]), amplitude,
                               "tone" if index % 2 == 0 else "random")
    info = {"live": 1, "manual": 0, "gen": rng.randint(0, 255), "range": rng.randint(0, 255),
            "span": rng.randint(1, 8), "angle": rng.randint(0, 15), "fill": STFT_N}
    return info, samples, [0] * STFT_N


def make_slot(rng, case, hop):
    maximum, fill = slot_case(rng, case)
    gap_rate = rng.choice([0.0, 0.0, 0.02, 0.1, 0.5])
    edge = rng.randint(2, 16)
    samples, gaps = [], []
    for j in range(STFT_N):
        if j < STFT_N - fill:
            # Stale entries of an older generation must never be seen
            samples.append((rng.randint(-(1 << 23), (1 << 23) - 1),
                            rng.randint(-(1 << 23), (1 << 23) - 1)))
            gaps.append(rng.randint(0, 1))
        elif rng.random() < gap_rate:
            samples.append((0, 0))
            gaps.append(1)
        elif case == "taper" and edge <= j < STFT_N - edge:
            samples.append((0, 0))
            gaps.append(0)
        else:
            high = min(maximum, (1 << 23) - 1)
            if case == "faint":
                high = maximum >> rng.randint(4, 12)
            low = -high if maximum < (1 << 23) else -(1 << 23)
            if case == "loud":
                # A full-scale tone puts the largest energy in one bin
                samples.append((high, low) if rng.random() < 0.8 else (low, high))
            else:
                samples.append((rng.randint(low, high), rng.randint(low, high)))
            gaps.append(0)
    # Put the maximum itself in one live sample
    live_positions = [j for j in range(STFT_N - fill, STFT_N) if not gaps[j]]
    if case == "taper":
        live_positions = [j for j in live_positions if j < edge or j >= STFT_N - edge]
    if maximum and live_positions and case != "faint":
        j = rng.choice(live_positions)
        value = -maximum if rng.random() < 0.5 or maximum > (1 << 23) - 1 else maximum
        samples[j] = (value, samples[j][1]) if rng.random() < 0.5 else (samples[j][0], value)
    info = {
        "live": rng.choice([0, 1, 1, 1]),
        "manual": rng.randint(0, 1),
        "gen": rng.randint(0, 255),
        "range": rng.randint(0, 255),
        "span": rng.randint(1, 8),
        "angle": rng.randint(0, 15),
        "fill": fill,
    }
    return info, samples, gaps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slots", type=int, required=True)
    parser.add_argument("--hops", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    cases = ["zero", "largest", "edge15", "edge16", "tiny", "faint", "taper", "loud", "partial", "random",
             "random"]
    directed = directed_cases()
    directed_hops = -(-len(directed) // args.slots)
    stimulus, expected, labels = [str(args.hops + directed_hops)], [], []
    hop = rng.randint(0, 1 << 20)
    columns = 0
    scales = []
    for hop_count in range(args.hops + directed_hops):
        hop += rng.choice([1, 1, 1, 3, 7])
        clip = rng.randint(0, 15)
        gap_limit = rng.choice([0, 1, 4, 16, 16, 128, 255])
        stimulus.append(f"{hop:x} {clip:x} {gap_limit:x}")
        ring = {}
        slot_lines = []
        for slot in range(args.slots):
            if hop_count >= args.hops:
                index = (hop_count - args.hops) * args.slots + slot
                case = directed[index % len(directed)]
                info, samples, gaps = make_directed(rng, case, index)
            else:
                case = cases[(hop_count * args.slots + slot) % len(cases)]
                if hop_count >= len(cases) // max(1, args.slots):
                    case = rng.choice(cases)
                info, samples, gaps = make_slot(rng, case, hop)
            slot_lines.append(" ".join(f"{info[key]:x}" for key in
                                       ("live", "manual", "gen", "range", "span", "angle", "fill")))
            start = (16 * (hop + 1)) % STFT_N
            for j in range(STFT_N):
                ring[slot * STFT_N + (start + j) % STFT_N] = (gaps[j], samples[j])
            bins, scale, gap_count = column(samples, gaps, info["fill"])
            labels.append(case)
            scales.append(scale)
            valid = int(info["live"] and info["fill"] == STFT_N and gap_count <= gap_limit)
            fields = [hop, slot, info["gen"], info["live"], info["manual"], valid,
                      scale & 0x7F, gap_count, info["range"], info["angle"], info["span"], clip]
            expected.append(" ".join(f"{value:x}" for value in fields))
            expected.append(" ".join(f"{value:x}" for value in bins))
            columns += 1
        stimulus.extend(slot_lines)
        for address in range(args.slots * STFT_N):
            gap, (re, im) = ring[address]
            stimulus.append(f"{gap:x} {hex_signed(re, RING_W)} {hex_signed(im, RING_W)}")
    (args.out / "stft_in.txt").write_text("\n".join(stimulus) + "\n")
    (args.out / "stft_expected.txt").write_text("\n".join(expected) + "\n")
    (args.out / "stft_cases.txt").write_text("\n".join(labels) + "\n")
    print(f"wrote {args.hops + directed_hops} hops and {columns} columns to {args.out}, "
          f"{len(directed)} of them directed edge cases")
    print(f"column scales used: {min(scales)} to {max(scales)}")


if __name__ == "__main__":
    main()
