#!/usr/bin/env python3
"""Hold the streamed columns of the column engine test to float64 SciPy spectra."""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import signal

STFT_N = 128
RING_W = 24
DB_WINDOW = 40.0
DB_TOLERANCE = 0.25


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read_columns(path, slots):
    """Ring input and fill count of every column, in stream order."""
    words = path.read_text().split()
    position = 0

    def take():
        nonlocal position
        position += 1
        return words[position - 1]

    hops = int(take())
    columns = []
    for _ in range(hops):
        hop = int(take(), 16)
        take()
        take()
        infos = [[int(take(), 16) for _ in range(7)] for _ in range(slots)]
        ring = [(int(take(), 16), signed(int(take(), 16), RING_W), signed(int(take(), 16), RING_W))
                for _ in range(slots * STFT_N)]
        start = (16 * (hop + 1)) % STFT_N
        for slot, info in enumerate(infos):
            fill = info[6]
            c = np.zeros(STFT_N, dtype=complex)
            for j in range(STFT_N - fill, STFT_N):
                _, re, im = ring[slot * STFT_N + (start + j) % STFT_N]
                c[j] = complex(re, im)
            columns.append((hop, slot, fill, c))
    return columns


def read_actual(path):
    actual = []
    for line in path.read_text().splitlines():
        fields = [int(word, 16) for word in line.split()]
        if len(fields) != 3 + STFT_N:
            raise ValueError(f"{path}: a line with {len(fields)} fields")
        actual.append((fields[0], fields[1], signed(fields[2], 7), np.array(fields[3:], dtype=float)))
    return actual


def reference(c):
    # SciPy's stft with the periodic Hann window, one segment, unscaled
    window = signal.get_window("hann", STFT_N)
    _, _, spectrum = signal.stft(c, window=window, nperseg=STFT_N, noverlap=0, boundary=None,
                                 padded=False, return_onesided=False, detrend=False)
    return np.abs(spectrum[:, 0] * window.sum()) ** 2


def worst_error(c, power, scale):
    wanted = reference(c)
    peak = wanted.max()
    measured = power * 2.0 ** scale
    if peak == 0:
        return 0.0 if measured.max() == 0 else float("inf")
    checked = wanted >= peak * 10 ** (-DB_WINDOW / 10)
    with np.errstate(divide="ignore"):
        error = np.abs(10 * np.log10(measured[checked]) - 10 * np.log10(wanted[checked]))
    return float(error.max())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slots", type=int, required=True)
    parser.add_argument("vectors", type=Path)
    args = parser.parse_args()

    columns = read_columns(args.vectors / "stft_in.txt", args.slots)
    cases = args.vectors.joinpath("stft_cases.txt").read_text().split()
    actual = read_actual(args.vectors / "stft_actual.txt")
    if len(actual) != len(columns) or len(cases) != len(columns):
        print(f"check_stft: FAIL: {len(actual)} streamed columns, {len(columns)} driven, "
              f"{len(cases)} case names")
        return 1
    print(f"check_stft: {len(columns)} columns against float64, bins within {DB_WINDOW:.0f} dB "
          f"of the peak to {DB_TOLERANCE} dB")

    misses = 0
    partial = 0
    worst_directed = 0.0
    for (hop, slot, fill, c), (got_hop, got_slot, scale, power), case in zip(columns, actual, cases):
        if (got_hop, got_slot) != (hop, slot):
            print(f"check_stft: FAIL: column of hop {got_hop:x} slot {got_slot} where hop {hop:x} "
                  f"slot {slot} was driven")
            return 1
        partial += fill < STFT_N
        error = worst_error(c, power, scale)
        directed = ":" in case
        if directed:
            worst_directed = max(worst_directed, error)
            print(f"check_stft: {case:>18} hop {hop:x} slot {slot} worst {error:.3f} dB")
        if error > DB_TOLERANCE:
            misses += 1
            print(f"check_stft: miss: {case} hop {hop:x} slot {slot} off by {error:.3f} dB")
    print(f"check_stft: {partial} of the columns partly filled, "
          f"worst directed edge column {worst_directed:.3f} dB")
    if misses:
        print(f"check_stft: FAIL ({misses} columns miss)")
        return 1
    print("check_stft: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
