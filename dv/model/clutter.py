# Exponential background subtraction and hop power

import numpy as np

from common import sat


class Clutter:
    def __init__(self, build):
        self.build = build
        shape = (build.num_tx, 4, build.bins)
        self.g_re = np.zeros(shape, dtype=np.int64)
        self.g_im = np.zeros(shape, dtype=np.int64)
        self.seeded = [False] * build.num_tx

    def chirp(self, tx, x_re, x_im, shift):
        """One complete chirp of TX tx; x is (4, B). Returns y as (4, B) pairs."""
        if not self.seeded[tx]:
            self.seeded[tx] = True
            self.g_re[tx] = 1024 * x_re
            self.g_im[tx] = 1024 * x_im
            return np.zeros_like(x_re), np.zeros_like(x_im)
        g_re, g_im = self.g_re[tx], self.g_im[tx]
        y_re = sat(x_re - (g_re >> 10), 24)
        y_im = sat(x_im - (g_im >> 10), 24)
        self.g_re[tx] = g_re + ((1024 * x_re - g_re) >> shift)
        self.g_im[tx] = g_im + ((1024 * x_im - g_im) >> shift)
        return y_re, y_im
