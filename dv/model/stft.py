# Spectrogram column scaled from its windowed samples

import math

import numpy as np

from common import rne, round_away
from fft import fft_fixed

VELOCITY_ORDER = np.array([(-v) % 128 for v in range(-64, 64)])

# Scale offset of the windowed samples, which are in units of 2^-26
WINDOW_UNITS = 26


def window_table():
    """Column window in floating form: mantissas G(n) of 16 bits and their exponents z(n)."""
    mantissa = [0] * 128
    exponent = [0] * 128
    for n in range(1, 128):
        value = math.sin(math.pi * n / 128) ** 2
        z = 0
        while round_away(2.0 ** (15 + z) * value) < 32768:
            z += 1
        mantissa[n] = round_away(2.0 ** (15 + z) * value)
        exponent[n] = z
    return np.array(mantissa, dtype=np.int64), np.array(exponent, dtype=np.int64)


WINDOW_MANTISSA, WINDOW_EXPONENT = window_table()
WINDOW_WEIGHT = WINDOW_MANTISSA << (11 - WINDOW_EXPONENT)


def width(values):
    """Largest wd() of the parts: bit length of a, or of -a - 1 for negative a."""
    values = np.asarray(values, dtype=np.int64)
    folded = np.where(values < 0, -values - 1, values)
    return max((int(v).bit_length() for v in folded.ravel()), default=0)


def windowed(c_re, c_im):
    """Exact windowed samples v(j) and the column exponent e."""
    v_re = np.asarray(c_re, dtype=np.int64) * WINDOW_WEIGHT
    v_im = np.asarray(c_im, dtype=np.int64) * WINDOW_WEIGHT
    e = max(0, max(width(v_re), width(v_im)) - 14)
    return v_re, v_im, e


def column_shift(energy):
    return max(0, int(energy).bit_length() - 24)


def column(c_re, c_im):
    """c: (128,) samples with the unfilled ones already zero. Returns P in FFT order, the
    column exponent e, the column shift s and the transform input x. The column scale is
    2e + s - 52."""
    v_re, v_im, e = windowed(c_re, c_im)
    x_re = v_re if e == 0 else rne(v_re, e)
    x_im = v_im if e == 0 else rne(v_im, e)

    # Pick the shift from the transform input energy
    shift = column_shift((x_re * x_re + x_im * x_im).sum())

    big_re, big_im = fft_fixed(x_re, x_im)
    square = big_re * big_re + big_im * big_im
    power = square if shift == 0 else rne(square, shift)
    return power, e, shift, (x_re, x_im)


def scale(e, shift):
    return 2 * e + shift - 2 * WINDOW_UNITS


def velocity_order(power):
    return np.asarray(power)[..., VELOCITY_ORDER]
