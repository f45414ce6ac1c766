#!/usr/bin/env python3
"""Write energy-code vectors over the whole input range of brk_feat_code."""

import argparse
import random
from pathlib import Path

VALUE_W = 39
SCALE_W = 7


def specified_code(value, scale):
    # Energy code of the specification: 0 for Q = 0 or L < 0, else 512 L + mant
    if value == 0:
        return 0
    position = value.bit_length() - 1
    level = position + scale + 17
    if level < 0:
        return 0
    mantissa = ((value << 9) >> position) & 0x1FF
    return (level << 9) | mantissa


def vectors(rng):
    # Every column scale of the 7-bit field, every leading-one position, and
    # the smallest, largest and random values below each leading one
    cases = []
    for scale in range(-(1 << (SCALE_W - 1)), 1 << (SCALE_W - 1)):
        cases.append((0, scale))
        for position in range(VALUE_W):
            low = 1 << position
            high = (1 << (position + 1)) - 1
            for value in {low, high, rng.randint(low, high), rng.randint(low, high)}:
                cases.append((value, scale))
    rng.shuffle(cases)
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    cases = vectors(random.Random(args.seed))
    lines = [str(len(cases))]
    lines += [f"{value:x} {scale & 0x7F:x} {specified_code(value, scale):x}" for value, scale in cases]
    (args.out / "code_in.txt").write_text("\n".join(lines) + "\n")
    print(f"wrote {len(cases)} energy-code vectors to {args.out}")


if __name__ == "__main__":
    main()
