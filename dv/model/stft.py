# Spectrogram column with block floating point

import numpy as np

from common import column_window, rne, sat
from fft import fft_fixed

WINDOW = column_window()
VELOCITY_ORDER = np.array([(-v) % 128 for v in range(-64, 64)])


def exponent(hop_maxima):
    return max(int(m) for m in hop_maxima).bit_length() - 15


def scale(c_re, c_im, e):
    if e <= 0:
        return c_re << (-e), c_im << (-e)
    return sat(rne(c_re, e), 16), sat(rne(c_im, e), 16)


def column_shift(energy):
    return max(0, int(energy).bit_length() - 24)


def column(c_re, c_im, e):
    """c: (128,) samples with the unfilled ones already zero; returns P in FFT order,
    the column shift s and the windowed input. The column scale is 2e + s."""
    u_re, u_im = scale(np.asarray(c_re, dtype=np.int64), np.asarray(c_im, dtype=np.int64), e)
    x_re = rne(u_re * WINDOW, 15)
    x_im = rne(u_im * WINDOW, 15)

    # Pick the shift from the windowed input energy
    shift = column_shift((x_re * x_re + x_im * x_im).sum())

    big_re, big_im = fft_fixed(x_re, x_im)
    square = big_re * big_re + big_im * big_im
    power = square if shift == 0 else rne(square, shift)
    return power, shift, (x_re, x_im)


def velocity_order(power):
    return np.asarray(power)[..., VELOCITY_ORDER]
