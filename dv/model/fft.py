# Radix-2^2 fixed-point FFT

import numpy as np

from common import rne, twiddles

_TWIDDLE_CACHE = {}


def _twiddle(m):
    if m not in _TWIDDLE_CACHE:
        _TWIDDLE_CACHE[m] = twiddles(m)
    return _TWIDDLE_CACHE[m]


def _stage(yr, yi, m, scale_last):
    # Leaf radix-2 step
    if m == 1:
        return yr, yi
    if m == 2:
        sr = yr[..., 0] + yr[..., 1]
        si = yi[..., 0] + yi[..., 1]
        dr = yr[..., 0] - yr[..., 1]
        di = yi[..., 0] - yi[..., 1]
        if scale_last:
            sr, si, dr, di = rne(sr, 1), rne(si, 1), rne(dr, 1), rne(di, 1)
        return np.stack([sr, dr], axis=-1), np.stack([si, di], axis=-1)

    # Butterflies of the radix-2^2 step
    q = m // 4
    y0r, y1r, y2r, y3r = (yr[..., i * q:(i + 1) * q] for i in range(4))
    y0i, y1i, y2i, y3i = (yi[..., i * q:(i + 1) * q] for i in range(4))
    ar, ai = y0r + y2r, y0i + y2i
    br, bi = y1r + y3r, y1i + y3i
    cr, ci = y0r - y2r, y0i - y2i
    dr, di = y1r - y3r, y1i - y3i

    # Order j = k1 + 2 k2
    hr = np.stack([ar + br, cr + di, ar - br, cr - di], axis=-2)
    hi = np.stack([ai + bi, ci - dr, ai - bi, ci + dr], axis=-2)

    # Twiddle products
    if m > 4:
        tr_all, ti_all = _twiddle(m)
        index = (np.arange(4)[:, None] * np.arange(q)[None, :]) % m
        tr, ti = tr_all[index], ti_all[index]
        hr, hi = (rne(hr * tr - hi * ti, 14), rne(hr * ti + hi * tr, 14))

    # Four quarter-size transforms, output k = j + 4 k3
    gr, gi = _stage(hr, hi, q, scale_last)
    gr = np.swapaxes(gr, -1, -2).reshape(gr.shape[:-2] + (m,))
    gi = np.swapaxes(gi, -1, -2).reshape(gi.shape[:-2] + (m,))
    return gr, gi


def fft_fixed(yr, yi):
    """F_M over the last axis; the M = 512 transform scales its radix-2 step."""
    yr = np.asarray(yr, dtype=np.int64)
    yi = np.asarray(yi, dtype=np.int64)
    m = yr.shape[-1]
    if m & (m - 1) or m < 2:
        raise ValueError(f"FFT size {m} is not a power of two")
    return _stage(yr, yi, m, m == 512)
