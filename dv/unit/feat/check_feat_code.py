#!/usr/bin/env python3
"""Check that the energy codes of brk_feat_code never fall as Q 2^g grows."""

import sys
from pathlib import Path

SCALE_W = 7
SCALE_BIAS = 1 << (SCALE_W - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def main():
    if len(sys.argv) != 2:
        print("usage: check_feat_code.py <vector_dir>")
        return 2
    folder = Path(sys.argv[1])
    driven = [line for line in folder.joinpath("code_in.txt").read_text().splitlines()[1:] if line.strip()]
    seen = folder.joinpath("code_actual.txt").read_text().split()
    if len(seen) != len(driven) or not driven:
        print(f"check_feat_code: FAIL: {len(seen)} codes for {len(driven)} vectors")
        return 1
    rows = []
    for line, code in zip(driven, seen):
        value, scale, _ = (int(word, 16) for word in line.split())
        # Q 2^g as an exact integer, with g moved up by the lowest field value
        rows.append((value << (signed(scale, SCALE_W) + SCALE_BIAS), int(code, 16), value,
                     signed(scale, SCALE_W)))
    rows.sort()
    print(f"check_feat_code: order of {len(rows)} codes from the RTL, sorted by Q 2^g")
    falls = 0
    for (energy, code, value, scale), (next_energy, next_code, next_value, next_scale) in zip(rows, rows[1:]):
        if next_code < code:
            falls += 1
            if falls <= 5:
                print(f"check_feat_code: Q={value:#x} g={scale} gives {code:#06x}, but the larger "
                      f"Q={next_value:#x} g={next_scale} gives {next_code:#06x}")
    if falls:
        print(f"check_feat_code: FAIL ({falls} places where a code falls)")
        return 1
    print("check_feat_code: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
