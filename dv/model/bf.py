# Beamformer with TX1 correction and span sum

import numpy as np

from common import rne, sat, steering, tx1_correction


class Beamformer:
    def __init__(self, build):
        self.build = build
        self.a_re, self.a_im = steering(build.channels)

    def weights(self, angle, centroid):
        row = angle + self.build.channels // 2
        w_re = self.a_re[row].copy()
        w_im = self.a_im[row].copy()
        if self.build.num_tx == 2:
            k_re, k_im = tx1_correction(centroid)
            ar, ai = w_re[4:].copy(), w_im[4:].copy()
            w_re[4:] = rne(ar * k_re - ai * k_im, 14)
            w_im[4:] = rne(ar * k_im + ai * k_re, 14)
        return w_re, w_im

    def samples(self, y_re, y_im, range_start, span, angle, centroid):
        """y: (samples, C, B) channel vectors; returns q as two (samples,) arrays."""
        bins = self.build.bins
        w_re, w_im = self.weights(angle, centroid)
        rows = [r for r in range(range_start, range_start + span) if r < bins]
        if not rows:
            zeros = np.zeros(y_re.shape[0], dtype=np.int64)
            return zeros, zeros.copy()
        sign = np.array([1 if r % 2 == 0 else -1 for r in rows], dtype=np.int64)
        yr = y_re[:, :, rows]
        yi = y_im[:, :, rows]
        per_bin_re = np.einsum("n,snr->sr", w_re, yr) - np.einsum("n,snr->sr", w_im, yi)
        per_bin_im = np.einsum("n,snr->sr", w_re, yi) + np.einsum("n,snr->sr", w_im, yr)
        acc_re = per_bin_re @ sign
        acc_im = per_bin_im @ sign
        return sat(rne(acc_re, 17), 24), sat(rne(acc_im, 17), 24)
