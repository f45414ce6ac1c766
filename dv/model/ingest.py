# Mean removal and range window

import numpy as np

from common import range_window, rne


def ingest(samples, n):
    """samples: (chirps, N, 4) lanes; returns the windowed lanes x(n)."""
    samples = np.asarray(samples, dtype=np.int64)
    log2n = n.bit_length() - 1
    mean = rne(samples.sum(axis=1), log2n)
    window = range_window(n)
    return rne((samples - mean[:, None, :]) * window[None, :, None], 12)
