"""Bit-exact reference of the range FFT and the two-for-one separation."""

import math

import numpy as np


def rne(value, shift):
    # Round half to even after an arithmetic shift
    value = np.asarray(value, dtype=np.int64)
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def round_away(value):
    # Round half away from zero
    magnitude = math.floor(abs(value) + 0.5)
    return magnitude if value >= 0 else -magnitude


def check_width(name, values, width):
    # Stop on a value outside the two's complement range
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    values = np.asarray(values)
    if values.size and (values.min() < low or values.max() > high):
        raise OverflowError(f"{name} leaves {width} bits")


def twiddle_table(size):
    # T_M(m) = round(16384 cos(2 pi m / M)) + j round(-16384 sin(2 pi m / M))
    real = [round_away(16384 * math.cos(2 * math.pi * m / size)) for m in range(size)]
    imag = [round_away(-16384 * math.sin(2 * math.pi * m / size)) for m in range(size)]
    return np.array(real, dtype=np.int64), np.array(imag, dtype=np.int64)


def window_table(size):
    # W(n) = round(32768 sin^2(pi n / N))
    return np.array([round_away(32768 * math.sin(math.pi * n / size) ** 2)
                     for n in range(size)], dtype=np.int64)


def transform(real, imag, width, scale_last):
    """Return F_M of (real, imag) at input width `width`, natural order."""
    real = np.asarray(real, dtype=np.int64)
    imag = np.asarray(imag, dtype=np.int64)
    size = real.size
    check_width(f"F_{size} input", np.concatenate([real, imag]), width)

    # One point is its own transform
    if size == 1:
        return real, imag

    # Radix-2 step
    if size == 2:
        out_real = np.array([real[0] + real[1], real[0] - real[1]])
        out_imag = np.array([imag[0] + imag[1], imag[0] - imag[1]])
        if scale_last:
            return rne(out_real, 1), rne(out_imag, 1)
        return out_real, out_imag

    # Radix-2^2 step
    quarter = size // 4
    y_real = real.reshape(4, quarter)
    y_imag = imag.reshape(4, quarter)
    a_real, a_imag = y_real[0] + y_real[2], y_imag[0] + y_imag[2]
    b_real, b_imag = y_real[1] + y_real[3], y_imag[1] + y_imag[3]
    c_real, c_imag = y_real[0] - y_real[2], y_imag[0] - y_imag[2]
    d_real, d_imag = y_real[1] - y_real[3], y_imag[1] - y_imag[3]
    step = {
        (0, 0): (a_real + b_real, a_imag + b_imag),
        (0, 1): (a_real - b_real, a_imag - b_imag),
        (1, 0): (c_real + d_imag, c_imag - d_real),
        (1, 1): (c_real - d_imag, c_imag + d_real),
    }
    tw_real, tw_imag = twiddle_table(size)
    n3 = np.arange(quarter)

    out_real = np.zeros(size, dtype=np.int64)
    out_imag = np.zeros(size, dtype=np.int64)
    for (k1, k2), (h_real, h_imag) in step.items():
        check_width(f"F_{size} butterfly", np.concatenate([h_real, h_imag]), width + 2)
        if size > 4:
            m = n3 * (k1 + 2 * k2)
            g_real = rne(h_real * tw_real[m] - h_imag * tw_imag[m], 14)
            g_imag = rne(h_real * tw_imag[m] + h_imag * tw_real[m], 14)
        else:
            g_real, g_imag = h_real, h_imag
        sub_real, sub_imag = transform(g_real, g_imag, width + 2, scale_last)
        out_real[k1 + 2 * k2::4] = sub_real
        out_imag[k1 + 2 * k2::4] = sub_imag
    return out_real, out_imag


def fft(real, imag, in_width=16):
    """F_N with the halving of the last radix-2 step for N = 512."""
    size = len(real)
    scale_last = size == 512
    out_real, out_imag = transform(real, imag, in_width, scale_last)
    out_width = in_width + int(math.log2(size)) - (1 if scale_last else 0)
    check_width(f"F_{size} output", np.concatenate([out_real, out_imag]), out_width)
    return out_real, out_imag


def separate(z_real, z_imag):
    """Lanes a and b of one frame, bins 0 to N/2 - 1."""
    size = len(z_real)
    k = np.arange(size // 2)
    mirror = (size - k) % size
    a_real = rne(z_real[k] + z_real[mirror], 1)
    a_imag = rne(z_imag[k] - z_imag[mirror], 1)
    b_real = rne(z_imag[k] + z_imag[mirror], 1)
    b_imag = rne(z_real[mirror] - z_real[k], 1)
    return (a_real, a_imag), (b_real, b_imag)


def ingest_window(samples):
    """Windowed samples x(n) of one lane of 12-bit ADC samples."""
    samples = np.asarray(samples, dtype=np.int64)
    size = samples.size
    mean = int(rne(samples.sum(), int(math.log2(size))))
    window = window_table(size)
    windowed = rne((samples - mean) * window, 12)
    check_width("windowed sample", windowed, 16)
    return windowed
