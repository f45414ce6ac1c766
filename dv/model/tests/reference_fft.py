# Plain recursion of F_M for cross-checking

import math


def _round_away(x):
    return int(math.copysign(math.floor(abs(x) + 0.5), x))


def _rne(v, k):
    q = v // (1 << k)
    r = v - q * (1 << k)
    half = 1 << (k - 1)
    if r > half or (r == half and q % 2 == 1):
        return q + 1
    return q


def _twiddle(m, e):
    return complex(_round_away(16384 * math.cos(2 * math.pi * e / m)),
                   _round_away(-16384 * math.sin(2 * math.pi * e / m)))


def transform(values, scale_last):
    """values: list of (re, im) integer pairs."""
    m = len(values)
    if m == 1:
        return list(values)
    if m == 2:
        (r0, i0), (r1, i1) = values
        out = [(r0 + r1, i0 + i1), (r0 - r1, i0 - i1)]
        if scale_last:
            out = [(_rne(r, 1), _rne(i, 1)) for r, i in out]
        return out
    quarter = m // 4
    groups = {}
    for k1 in range(2):
        for k2 in range(2):
            groups[(k1, k2)] = []
    for n3 in range(quarter):
        y = [values[n3 + p * quarter] for p in range(4)]
        a = (y[0][0] + y[2][0], y[0][1] + y[2][1])
        b = (y[1][0] + y[3][0], y[1][1] + y[3][1])
        c = (y[0][0] - y[2][0], y[0][1] - y[2][1])
        d = (y[1][0] - y[3][0], y[1][1] - y[3][1])
        h = {
            (0, 0): (a[0] + b[0], a[1] + b[1]),
            (0, 1): (a[0] - b[0], a[1] - b[1]),
            (1, 0): (c[0] + d[1], c[1] - d[0]),
            (1, 1): (c[0] - d[1], c[1] + d[0]),
        }
        for (k1, k2), (hr, hi) in h.items():
            if m > 4:
                t = _twiddle(m, n3 * (k1 + 2 * k2))
                tr, ti = int(t.real), int(t.imag)
                hr, hi = _rne(hr * tr - hi * ti, 14), _rne(hr * ti + hi * tr, 14)
            groups[(k1, k2)].append((hr, hi))
    out = [None] * m
    for (k1, k2), seq in groups.items():
        sub = transform(seq, scale_last)
        for k3, value in enumerate(sub):
            out[k1 + 2 * k2 + 4 * k3] = value
    return out
