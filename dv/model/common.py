# Shared arithmetic and build constants

import math

import numpy as np


class ModelError(Exception):
    pass


BUILDS = {
    "large": dict(num_tx=2, n=512, slots=8),
    "small": dict(num_tx=1, n=256, slots=2),
}

K_CLUT_MAX = 100


class Build:
    def __init__(self, name):
        if name not in BUILDS:
            raise ModelError(f"unknown build {name!r}")
        params = BUILDS[name]
        self.name = name
        self.num_tx = params["num_tx"]
        self.n = params["n"]
        self.slots = params["slots"]
        self.channels = 4 * self.num_tx
        self.bins = self.n // 2
        self.ramps_per_hop = 16 * self.num_tx
        self.log2n = self.n.bit_length() - 1
        self.l_dec = 6 * self.n + 192 * self.slots + 512
        self.evt_fifo_beats = 64
        self.spec_fifo_beats = 2048 if name == "large" else 512


# Rounding helpers

def rne(v, k):
    """Convergent rounding of v / 2^k for NumPy integer arrays or ints."""
    if isinstance(v, (int, np.integer)):
        v = int(v)
        q = v >> k
        r = v - (q << k)
        half = 1 << (k - 1)
        return q + 1 if (r > half or (r == half and (q & 1))) else q
    q = v >> k
    r = v - (q << k)
    half = 1 << (k - 1)
    return q + ((r > half) | ((r == half) & ((q & 1) == 1)))


def sat(v, w):
    low, high = -(1 << (w - 1)), (1 << (w - 1)) - 1
    if isinstance(v, (int, np.integer)):
        return min(max(int(v), low), high)
    return np.clip(v, low, high)


def round_away(x):
    """round() of the constant tables: half away from zero."""
    return int(math.copysign(math.floor(abs(x) + 0.5), x))


def bitlen(v):
    return int(v).bit_length()


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def hexw(value, digits):
    return format(int(value) & ((1 << (4 * digits)) - 1), f"0{digits}x")


def pack_complex(re, im, width=24):
    mask = (1 << width) - 1
    return ((int(im) & mask) << width) | (int(re) & mask)


# Constant tables

def range_window(n):
    return np.array([round_away(32768 * math.sin(math.pi * i / n) ** 2)
                     for i in range(n)], dtype=np.int64)


def column_window():
    return range_window(128)


def twiddles(m):
    re = [round_away(16384 * math.cos(2 * math.pi * i / m)) for i in range(m)]
    im = [round_away(-16384 * math.sin(2 * math.pi * i / m)) for i in range(m)]
    return np.array(re, dtype=np.int64), np.array(im, dtype=np.int64)


def steering(channels):
    """A(a, n) for angle bins a = -C/2 .. C/2-1 (row a + C/2)."""
    re = np.zeros((channels, channels), dtype=np.int64)
    im = np.zeros((channels, channels), dtype=np.int64)
    for row, a in enumerate(range(-channels // 2, channels // 2)):
        for n in range(channels):
            phi = -2 * math.pi * a * (n - (channels - 1) / 2) / channels
            re[row, n] = round_away(16384 * math.cos(phi))
            im[row, n] = round_away(16384 * math.sin(phi))
    return re, im


def tx1_correction(v):
    phi = 2 * math.pi * v / 256
    return round_away(16384 * math.cos(phi)), round_away(16384 * math.sin(phi))
