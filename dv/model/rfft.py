# Range FFT and two-for-one lane separation

import numpy as np

from common import rne
from fft import fft_fixed


def range_profiles(x):
    """x: (chirps, N, 4) windowed lanes; returns (re, im) of shape (chirps, 4, B)."""
    n = x.shape[1]
    bins = n // 2

    # Frames 0 and 1 as complex sequences
    zr = np.stack([x[:, :, 0], x[:, :, 2]], axis=1)
    zi = np.stack([x[:, :, 1], x[:, :, 3]], axis=1)
    zr, zi = fft_fixed(zr, zi)

    # Separate each frame into its two lanes
    k = np.arange(bins)
    mirror = (-k) % n
    pr, pi = zr[..., k], zi[..., k]
    mr, mi = zr[..., mirror], zi[..., mirror]
    a_re, a_im = rne(pr + mr, 1), rne(pi - mi, 1)
    b_re, b_im = rne(pi + mi, 1), rne(mr - pr, 1)

    # Channel order: frame 0 lane a, lane b, frame 1 lane a, lane b
    re = np.stack([a_re[:, 0], b_re[:, 0], a_re[:, 1], b_re[:, 1]], axis=1)
    im = np.stack([a_im[:, 0], b_im[:, 0], a_im[:, 1], b_im[:, 1]], axis=1)
    return re, im
