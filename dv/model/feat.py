# Column features and energy codes

from common import rne

VELOCITIES = range(-64, 64)


def energy_code(q, g):
    q = int(q)
    if q == 0:
        return 0
    p = q.bit_length() - 1
    level = p + g + 17
    if level < 0:
        return 0
    below = q - (1 << p)
    mant = below >> (p - 9) if p >= 9 else below << (9 - p)
    return 512 * level + mant


def band_sum(power, band):
    low, high = band
    return sum(int(power[v + 64]) for v in VELOCITIES if low <= v <= high)


def features(power, g, valid, params):
    """power: 128 values in velocity order. Returns the feature dict (history entry included)."""
    out = dict(total=0, band0=0, band1=0, below_floor=0, c16=0, d16=0, env10=0, env90=0,
               entry=0)
    if not valid:
        return out
    s0 = sum(int(p) for p in power)
    out["total"] = energy_code(s0, g)
    out["band0"] = energy_code(band_sum(power, params["band0"]), g)
    out["band1"] = energy_code(band_sum(power, params["band1"]), g)
    out["below_floor"] = int(out["total"] < params["floor"])
    if out["below_floor"] or s0 == 0:
        return out

    # Moments on shifted bins
    shift = max(0, s0.bit_length() - 17)
    q = [int(p) >> shift for p in power]
    s0q = sum(q)
    s1 = sum(v * qv for v, qv in zip(VELOCITIES, q))
    s2 = sum(v * v * qv for v, qv in zip(VELOCITIES, q))
    c16 = (16 * abs(s1)) // s0q
    c16 = -c16 if s1 < 0 else c16
    out["c16"] = c16
    out["d16"] = min(65535, max(0, (16 * s2) // s0q - (c16 * c16) // 16))

    # Cumulative envelopes on exact sums
    env10 = env90 = None
    running = 0
    for v, p in zip(VELOCITIES, power):
        running += int(p)
        if env10 is None and 10 * running >= s0:
            env10 = v
        if env90 is None and 10 * running >= 9 * s0:
            env90 = v
    out["env10"] = 63 if env10 is None else env10
    out["env90"] = 63 if env90 is None else env90
    out["entry"] = out["env10"]
    return out


def swing(history):
    return max(0, -min(history))


def returned_centroid(c16):
    return min(max(rne(c16, 4), -64), 63)
