"""Bit-exact model of the column features and the spectrogram stream, written from the specification."""

STFT_N = 128
VELOCITIES = range(-64, 64)
HISTORY = 16


def fft_bin(v):
    return (-v) % STFT_N


def velocity_order(bins):
    # FFT-order bins to velocity order, v = -64 first
    return [bins[fft_bin(v)] for v in VELOCITIES]


def energy_code(value, scale):
    if value == 0:
        return 0
    p = value.bit_length() - 1
    below = value - (1 << p)
    mant = below >> (p - 9) if p >= 9 else below << (9 - p)
    level = p + scale + 17
    return 0 if level < 0 else 512 * level + mant


def rne(value, shift):
    q = value >> shift
    r = value - (q << shift)
    half = 1 << (shift - 1)
    return q + 1 if r > half or (r == half and q & 1) else q


def column_features(power, scale, valid, band0, band1, floor):
    """power in velocity order. Returns the feature dict with the history entry."""
    out = dict(total=0, band0=0, band1=0, below=0, c16=0, d16=0, env10=0, env90=0, entry=0)
    if not valid:
        return out
    s0 = sum(power)
    out["total"] = energy_code(s0, scale)
    for name, (low, high) in (("band0", band0), ("band1", band1)):
        out[name] = energy_code(sum(p for v, p in zip(VELOCITIES, power) if low <= v <= high), scale)
    out["below"] = int(out["total"] < floor)
    if out["below"] or s0 == 0:
        return out
    shift = max(0, s0.bit_length() - 17)
    q = [p >> shift for p in power]
    s0q = sum(q)
    s1 = sum(v * x for v, x in zip(VELOCITIES, q))
    s2 = sum(v * v * x for v, x in zip(VELOCITIES, q))
    c16 = (16 * abs(s1)) // s0q
    c16 = -c16 if s1 < 0 else c16
    out["c16"] = c16
    out["d16"] = min(65535, max(0, (16 * s2) // s0q - (c16 * c16) // 16))
    env10 = env90 = None
    running = 0
    for v, p in zip(VELOCITIES, power):
        running += p
        if env10 is None and 10 * running >= s0:
            env10 = v
        if env90 is None and 10 * running >= 9 * s0:
            env90 = v
    out["env10"] = 63 if env10 is None else env10
    out["env90"] = 63 if env90 is None else env90
    out["entry"] = out["env10"]
    return out


def returned_centroid(c16):
    return min(max(rne(c16, 4), -64), 63)


class FeatureModel:
    """Per-slot history across columns; call column() in column order."""

    def __init__(self, slots):
        self.history = {s: [0] * HISTORY for s in range(slots)}
        self.generation = {s: None for s in range(slots)}

    def column(self, info, bins, band0, band1, floor):
        power = velocity_order(bins)
        out = column_features(power, info["scale"], info["valid"], band0, band1, floor)
        slot = info["slot"]
        if self.generation[slot] != info["gen"]:
            self.history[slot] = [0] * HISTORY
        self.generation[slot] = info["gen"]
        if info["valid"]:
            self.history[slot] = [out["entry"]] + self.history[slot][:-1]
            out["swing"] = max(0, -min(self.history[slot]))
        else:
            out["swing"] = 0
        out["returned"] = returned_centroid(out["c16"]) if info["valid"] else None
        return out


def stream_beats(info, bins):
    header = (info["slot"] | info["gen"] << 4 | info["live"] << 12 | info["valid"] << 13
              | (info["scale"] & 0x7F) << 16 | info["gaps"] << 24)
    return [info["hop"] & 0xFFFFFFFF, header] + velocity_order(bins)
