#!/usr/bin/env python3
"""Write stimulus and expected hex files for the FFT core and range FFT testbenches."""

import argparse
import math
from pathlib import Path

import numpy as np

import fft_model


def to_hex(values, width):
    # Two's complement field of the given width
    return [int(v) & ((1 << width) - 1) for v in values]


def pack(real, imag, width):
    # {im, re}, each part in `width` bits
    return [(i << width) | r for r, i in zip(to_hex(real, width), to_hex(imag, width))]


def adc_lane(rng, size, kind):
    # One lane of 12-bit ADC samples of the named kind
    n = np.arange(size)
    if kind == "random":
        return rng.integers(-2048, 2048, size)
    if kind == "tone":
        samples = np.zeros(size)
        for _ in range(rng.integers(1, 4)):
            amplitude = rng.uniform(100, 900)
            frequency = rng.uniform(0, size / 2)
            samples += amplitude * np.cos(2 * math.pi * frequency * n / size + rng.uniform(0, 2 * math.pi))
        samples += rng.normal(0, 20, size)
        return np.clip(np.round(samples), -2048, 2047).astype(np.int64)
    if kind == "full":
        frequency = rng.integers(0, size // 2)
        return np.where(np.cos(2 * math.pi * frequency * n / size) >= 0, 2047, -2048)
    if kind == "zero":
        return np.zeros(size, dtype=np.int64)
    raise ValueError(kind)


def sdf_frame(rng, size, index):
    # Input frame of the core: Hann-class data, a tone or an impulse
    kind = ["random", "tone", "impulse", "full", "random", "zero"][index % 6]
    if kind == "impulse":
        real = np.zeros(size, dtype=np.int64)
        imag = np.zeros(size, dtype=np.int64)
        position = rng.integers(0, size)
        real[position] = rng.integers(-32768, 32768)
        imag[position] = rng.integers(-32768, 32768)
        return kind, real, imag
    if size == 128:
        # Column input x(j): any shape, each part within 2^14
        bound = 1 << 14
        n = np.arange(size)
        if kind == "zero":
            lanes = [np.zeros(size, dtype=np.int64)] * 2
        elif kind == "full":
            lanes = [np.where(rng.integers(0, 2, size) == 1, bound, -bound) for _ in range(2)]
        elif kind == "tone":
            phase = 2 * math.pi * rng.uniform(-64, 64) * n / size
            lanes = [np.round(bound * np.cos(phase)).astype(np.int64),
                     np.round(bound * np.sin(phase)).astype(np.int64)]
        elif index % 12 == 4:
            # Both parts at the bound where the first twiddle step turns them by 45 degrees
            lanes = [np.zeros(size, dtype=np.int64) for _ in range(2)]
            for lane in lanes:
                lane[[8, 72]] = bound
                lane[[40, 104]] = -bound
            kind = "rotation"
        else:
            lanes = [rng.integers(-bound, bound + 1, size) for _ in range(2)]
        return kind, lanes[0], lanes[1]
    real = fft_model.ingest_window(adc_lane(rng, size, kind))
    imag = fft_model.ingest_window(adc_lane(rng, size, kind))
    return kind, real, imag


def check_against_float(real, imag, z_real, z_imag, scale):
    # The fixed-point result must stay close to the float DFT
    exact = np.fft.fft(np.asarray(real, float) + 1j * np.asarray(imag, float)) / scale
    error = np.abs(exact - (z_real + 1j * z_imag))
    bound = 1e-3 * max(1.0, np.abs(exact).max()) + 2 * math.log2(real.size) + 2
    if error.max() > bound:
        raise AssertionError(f"model differs from the float DFT by {error.max():.1f}")
    return error.max()


def write_lines(path, words, digits):
    path.write_text("".join(f"{w:0{digits}x}\n" for w in words))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", choices=["sdf", "rfft"], required=True)
    parser.add_argument("--size", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True, help="frames (sdf) or chirps (rfft)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    size = args.size
    scale = 2 if size == 512 else 1
    args.out.mkdir(parents=True, exist_ok=True)
    stimulus, expected = [], []
    worst = 0.0

    if args.mode == "sdf":
        for index in range(args.frames):
            kind, real, imag = sdf_frame(rng, size, index)
            z_real, z_imag = fft_model.fft(real, imag)
            worst = max(worst, check_against_float(real, imag, z_real, z_imag, scale))
            stimulus += pack(real, imag, 16)
            expected += pack(z_real, z_imag, 24)
            print(f"frame {index}: {kind}, peak {int(np.abs(np.concatenate([z_real, z_imag])).max())}")
    else:
        kinds = ["random", "tone", "full", "tone", "zero"]
        for chirp in range(args.frames):
            kind = kinds[chirp % len(kinds)]
            lanes = [fft_model.ingest_window(adc_lane(rng, size, kind)) for _ in range(4)]
            for frame in range(2):
                real, imag = lanes[2 * frame], lanes[2 * frame + 1]
                z_real, z_imag = fft_model.fft(real, imag)
                worst = max(worst, check_against_float(real, imag, z_real, z_imag, scale))
                (a_real, a_imag), (b_real, b_imag) = fft_model.separate(z_real, z_imag)
                stimulus += pack(real, imag, 16)
                for k in range(size // 2):
                    expected += pack([a_real[k], b_real[k]], [a_imag[k], b_imag[k]], 24)
            print(f"chirp {chirp}: {kind}")

    write_lines(args.out / "stimulus.hex", stimulus, 8)
    write_lines(args.out / "expected.hex", expected, 12)
    print(f"wrote {len(stimulus)} input points and {len(expected)} expected words to {args.out}")
    print(f"largest distance from the float DFT: {worst:.2f}")


if __name__ == "__main__":
    main()
