"""Bit-exact model of the spectrogram column, written from the specification."""

import math

STFT_N = 128


def rne(value, shift):
    # Convergent rounding of value / 2^shift
    if shift == 0:
        return value
    q = value >> shift
    r = value - (q << shift)
    half = 1 << (shift - 1)
    if r > half or (r == half and q & 1):
        return q + 1
    return q


def round_away(value):
    return int(math.floor(value + 0.5)) if value >= 0 else -int(math.floor(-value + 0.5))


def window(n):
    """Column window in floating form: (G(n), z(n))."""
    if n == 0:
        return 0, 0
    square = math.sin(math.pi * n / STFT_N) ** 2
    shift = 0
    while round_away(2 ** (15 + shift) * square) < 32768:
        shift += 1
    return round_away(2 ** (15 + shift) * square), shift


WINDOW = [window(n) for n in range(STFT_N)]


def width(value):
    # Bits of a two's complement value without its sign
    return value.bit_length() if value >= 0 else (-value - 1).bit_length()


def twiddle(m, size):
    return (round_away(16384 * math.cos(2 * math.pi * m / size)),
            round_away(-16384 * math.sin(2 * math.pi * m / size)))


def fft(points):
    # F_M of the specification on a list of (re, im) integer pairs
    size = len(points)
    if size == 2:
        (ar, ai), (br, bi) = points
        return [(ar + br, ai + bi), (ar - br, ai - bi)]
    quarter = size // 4
    groups = {(0, 0): [], (0, 1): [], (1, 0): [], (1, 1): []}
    for n3 in range(quarter):
        y0, y1, y2, y3 = (points[n3 + q * quarter] for q in range(4))
        a = (y0[0] + y2[0], y0[1] + y2[1])
        b = (y1[0] + y3[0], y1[1] + y3[1])
        c = (y0[0] - y2[0], y0[1] - y2[1])
        d = (y1[0] - y3[0], y1[1] - y3[1])
        h = {
            (0, 0): (a[0] + b[0], a[1] + b[1]),
            (0, 1): (a[0] - b[0], a[1] - b[1]),
            (1, 0): (c[0] + d[1], c[1] - d[0]),
            (1, 1): (c[0] - d[1], c[1] + d[0]),
        }
        for (k1, k2), value in h.items():
            if size > 4:
                tr, ti = twiddle(n3 * (k1 + 2 * k2), size)
                value = (rne(value[0] * tr - value[1] * ti, 14),
                         rne(value[0] * ti + value[1] * tr, 14))
            groups[(k1, k2)].append(value)
    result = [None] * size
    for (k1, k2), group in groups.items():
        for k3, value in enumerate(fft(group)):
            result[k1 + 2 * k2 + 4 * k3] = value
    return result


def bit_length(value):
    return value.bit_length()


def column(samples, gaps, fill):
    """Return (bins, column scale, gap count) for 128 ring samples, oldest first.

    samples is a list of (re, im) pairs and gaps a list of gap flags.
    """
    zero_below = STFT_N - fill
    gap_count = 0
    windowed = []
    for j in range(STFT_N):
        if j < zero_below:
            c = (0, 0)
        else:
            c = samples[j]
            gap_count += gaps[j]
        mantissa, shift = WINDOW[j]
        windowed.append(tuple((part * mantissa) << (11 - shift) for part in c))
    peak = max(width(part) for point in windowed for part in point)
    exponent = max(0, peak - 14)
    points = [tuple(rne(part, exponent) for part in point) for point in windowed]
    assert all(-(1 << 14) <= part <= (1 << 14) for point in points for part in point)
    spectrum = fft(points)
    energy = sum(xr * xr + xi * xi for xr, xi in points)
    shift = max(0, bit_length(energy) - 24)
    bins = [rne(xr * xr + xi * xi, shift) for xr, xi in spectrum]
    assert all(b < (1 << 32) for b in bins), "column bin reaches 2^32"
    check_parseval(bins, energy, shift)
    return bins, 2 * exponent + shift - 52, gap_count


def check_parseval(bins, energy, shift):
    # The bound of the specification on the sum of the column bins
    scaled = STFT_N * energy
    error = abs((sum(bins) << shift) - scaled)
    bound = scaled / 1024 + 512 * math.sqrt(scaled) + (1 << (shift + 7)) + (1 << 13)
    assert error <= bound, f"Parseval bound missed: error {error}, bound {bound:.0f}"


def velocity(k):
    # Velocity bin of FFT bin k
    v = (-k) % STFT_N
    return v - STFT_N if v >= STFT_N // 2 else v


def fft_bin(v):
    return (-v) % STFT_N


if __name__ == "__main__":
    import random
    import numpy as np

    # Check the transform against a floating-point DFT
    rng = random.Random(3)
    worst = 0.0
    for trial in range(20):
        x = [(rng.randint(-20000, 20000), rng.randint(-20000, 20000)) for _ in range(STFT_N)]
        got = np.array([complex(*v) for v in fft(x)])
        want = np.fft.fft(np.array([complex(*v) for v in x]))
        worst = max(worst, float(np.max(np.abs(got - want))))
    print(f"largest deviation from the floating-point DFT: {worst:.1f}")
    assert worst < 64, "transform does not match the DFT"
    print("PASS")
