# Float64 checks of the ring against the plant's geometry

import cmath
import math
import sys
from pathlib import Path

import numpy as np

from outputs import CheckError, channel_vectors, records, ring

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "plant"))

from frontend import BIN_METRES, BUILDS, SENSOR_HEIGHT  # noqa: E402


def target_geometry(spec, index):
    """Range in bins and direction cosine of a fixed target of the scene."""
    x, y, z = spec["scene"]["targets"][index]["position"]
    distance = math.sqrt(x * x + y * y + (z - SENSOR_HEIGHT) ** 2)
    return distance / BIN_METRES, x / distance


def hann_bins(position, samples, bins):
    """Positive-frequency range spectrum of a Hann-windowed tone at a fractional bin."""
    n = np.arange(samples)
    window = np.sin(np.pi * n / samples) ** 2
    tone = window * np.exp(2j * np.pi * position * n / samples)
    return {r: complex(np.sum(tone * np.exp(-2j * np.pi * r * n / samples))) for r in bins}


def steering(angle, channels, centre_referenced=True):
    reference = (channels - 1) / 2 if centre_referenced else 0.0
    return np.array([cmath.exp(-2j * math.pi * angle * (n - reference) / channels)
                     for n in range(channels)])


def slot_positions(case_dir, slot):
    """Range start, span and angle of a slot for each hop, from its records."""
    return {r["hop"]: (r["range_start"], r["span"], r["angle"])
            for r in records(case_dir) if r["slot"] == slot}


def span_gain(spec, case_dir, options, log):
    """A target at the centre of a span must reinforce the ring, as the geometry predicts."""
    build = BUILDS[spec["build"]]
    samples, channels = build["samples"], 4 * build["num_tx"]
    slot = options["slot"]
    least = options.get("min_centre", 16)
    position, _ = target_geometry(spec, options.get("target", 0))
    positions = slot_positions(case_dir, slot)
    dump = ring(case_dir)
    vectors = channel_vectors(case_dir, samples // 2)

    # Expected span gain over the centre bin from the plant's geometry
    start, span, angle = positions[min(positions)]
    centre = start + span // 2
    rows = list(range(start, start + span))
    spectrum = hann_bins(position, samples, rows)
    expected = abs(sum((-1) ** r * spectrum[r] for r in rows)) / abs(spectrum[centre])
    plain = abs(sum(spectrum[r] for r in rows)) / abs(spectrum[centre])
    log(f"target at range bin {position:.3f}, slot {slot} bins {rows[0]} to {rows[-1]}: "
        f"float64 gain {expected:.3f} over the centre bin (unsigned sum {plain:.3f})")

    # Ring magnitude against the centre bin alone, sample by sample
    weights = steering(angle, channels)
    ratios = []
    weak = 0
    for (hop, sample), values in sorted(dump.items()):
        if positions.get(hop) != (start, span, angle):
            continue
        gap, q_re, q_im = values[slot]
        vector = vectors.get((hop, sample, 0))
        if gap or vector is None or build["num_tx"] != 1:
            continue
        centre_term = 16384 * sum(weights[n] * vector[(n, centre)] for n in range(channels)) / 2 ** 17
        if abs(centre_term) < least:
            continue
        magnitude = abs(complex(q_re, q_im))
        ratios.append(magnitude / abs(centre_term))
        if magnitude < abs(centre_term):
            weak += 1
    if len(ratios) < 32:
        raise CheckError(f"only {len(ratios)} ring samples with a centre term of {least} or more")
    median = float(np.median(ratios))
    log(f"{len(ratios)} ring samples: median gain {median:.3f}, lowest {min(ratios):.3f}, "
        f"{weak} below the centre bin alone")
    failures = []
    if weak:
        failures.append(f"{weak} ring samples smaller than the centre bin's own contribution")
    if abs(median - expected) > options.get("tolerance", 0.1) * expected:
        failures.append(f"median span gain {median:.3f}, float64 geometry gives {expected:.3f}")
    return failures


def angle_step(spec, case_dir, options, log):
    """A change of angle bin steps the ring phase only as the centre-referenced weights predict."""
    build = BUILDS[spec["build"]]
    channels = 4 * build["num_tx"]
    slot = options["slot"]
    tolerance = math.radians(options.get("tolerance_deg", 25))
    least = options.get("min_magnitude", 64)
    settled = options.get("from_hop", 0)
    _, direction = target_geometry(spec, options.get("target", 0))
    positions = slot_positions(case_dir, slot)
    dump = ring(case_dir)

    # Beam response of every angle bin to the target's direction
    elements = np.array([cmath.exp(1j * math.pi * direction * n) for n in range(channels)])
    response = {a: complex(np.sum(steering(a, channels) * elements))
                for a in range(-channels // 2, channels // 2)}
    channel0 = {a: complex(np.sum(steering(a, channels, False) * elements))
                for a in range(-channels // 2, channels // 2)}

    # Phase steps between consecutive ring samples
    samples = {16 * hop + sample: values[slot] for (hop, sample), values in dump.items()}
    inside, across = [], []
    for m in sorted(samples):
        if m + 1 not in samples:
            continue
        (gap0, re0, im0), (gap1, re1, im1) = samples[m], samples[m + 1]
        first, second = complex(re0, im0), complex(re1, im1)
        if gap0 or gap1 or abs(first) < least or abs(second) < least:
            continue
        step = cmath.phase(second * first.conjugate())
        hop0, hop1 = m // 16, (m + 1) // 16
        if hop0 < settled or hop0 not in positions or hop1 not in positions:
            continue
        angle0, angle1 = positions[hop0][2], positions[hop1][2]
        if angle0 == angle1:
            inside.append(step)
        else:
            across.append((m + 1, angle0, angle1, step))
    if len(inside) < 32 or len(across) < 3:
        raise CheckError(f"{len(inside)} steps inside a hop and {len(across)} angle changes "
                         f"with a usable ring magnitude")
    doppler = cmath.phase(sum(cmath.exp(1j * s) for s in inside))
    spread = max(abs(cmath.phase(cmath.exp(1j * (s - doppler)))) for s in inside)
    log(f"direction cosine {direction:.4f}, {len(inside)} steps inside hops: "
        f"Doppler step {math.degrees(doppler):.2f} deg, spread {math.degrees(spread):.2f} deg")

    # Steps across each change of angle bin
    failures = []
    for m, angle0, angle1, step in across:
        expected = cmath.phase(response[angle1] / response[angle0])
        legacy = cmath.phase(channel0[angle1] / channel0[angle0])
        residual = cmath.phase(cmath.exp(1j * (step - doppler - expected)))
        log(f"sample {m}: angle {angle0} to {angle1}, step {math.degrees(step - doppler):7.2f} deg "
            f"beyond the Doppler step, float64 {math.degrees(expected):7.2f} "
            f"(channel-0 reference {math.degrees(legacy):7.2f})")
        if abs(residual) > tolerance:
            failures.append(f"sample {m}: phase step {math.degrees(step - doppler):.1f} deg at the "
                            f"angle change, expected {math.degrees(expected):.1f}")
    return failures
