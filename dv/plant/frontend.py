"""FMCW front-end model"""

import numpy as np

LIGHT_SPEED = 299792458.0
CARRIER_HZ = 60e9
SWEEP_HZ = 4e9
SAMPLE_RATE = 20e6
WAVELENGTH = LIGHT_SPEED / CARRIER_HZ
BIN_METRES = LIGHT_SPEED / (2 * SWEEP_HZ)
SENSOR_HEIGHT = 2.0
SLOW_TIME_PERIOD = 200e-6
ADC_MIN = -2048
ADC_MAX = 2047

BUILDS = {
    "large": {"num_tx": 2, "samples": 512, "slots": 8},
    "small": {"num_tx": 1, "samples": 256, "slots": 2},
}


class FrontEnd:
    """Four real RX lanes of beat signal from point scatterers.

    The scene is seen from a wall-mounted sensor at the origin of the floor
    plane, SENSOR_HEIGHT above it, looking along +y. RX l sits at l half
    wavelengths along +x and TX1 shifts the virtual array by four elements.
    """

    def __init__(self, build, gain=400.0, noise=1.5, adc_gain=1.0, dc=(12, -7, 5, -3), seed=1):
        params = BUILDS[build]
        self.num_tx = params["num_tx"]
        self.samples = params["samples"]
        self.gain = gain
        self.adc_gain = adc_gain
        self.noise = noise
        self.dc = np.asarray(dc, dtype=float)
        self.rng = np.random.default_rng(seed)
        self.ramp_period = SLOW_TIME_PERIOD / self.num_tx

        # Fixed per-scatterer phase from the seed
        self.phase_cache = {}

    def ramp_time(self, ramp):
        return ramp * self.ramp_period

    def scatterer_phase(self, key):
        if key not in self.phase_cache:
            self.phase_cache[key] = self.rng.uniform(0, 2 * np.pi)
        return self.phase_cache[key]

    def synthesize(self, tx, points, velocities, leak=None):
        """One ramp: points and velocities are lists of (key, xyz, reflectivity)."""
        n = np.arange(self.samples)
        fast_time = n / SAMPLE_RATE
        slope = SWEEP_HZ / (self.samples / SAMPLE_RATE)
        lanes = np.zeros((4, self.samples))

        # Sum every scatterer on every lane
        for (key, position, reflectivity), velocity in zip(points, velocities):
            x, y, z = position
            distance = np.sqrt(x * x + y * y + (z - SENSOR_HEIGHT) ** 2)
            distance = max(distance, 0.05)
            direction = x / distance
            radial = velocity
            amplitude = self.gain * reflectivity / max(distance, 0.1) ** 2
            track = distance + radial * fast_time
            beat = 2 * np.pi * (2 * track * slope / LIGHT_SPEED) * fast_time
            carrier = 4 * np.pi * track / WAVELENGTH + self.scatterer_phase(key)
            for lane in range(4):
                element = 4 * tx + lane
                lanes[lane] += amplitude * np.cos(beat + carrier + np.pi * element * direction)

        # Add TX leakage at a fixed short range
        if leak is not None:
            distance, amplitude = leak
            beat = 2 * np.pi * (2 * distance * slope / LIGHT_SPEED) * fast_time
            for lane in range(4):
                lanes[lane] += amplitude * np.cos(beat + 0.4 * lane + 1.1 * tx)

        # Add receiver noise, apply the ADC gain and quantize
        lanes += self.dc[:, None]
        lanes += self.rng.normal(0.0, self.noise, lanes.shape)
        codes = np.round(lanes * self.adc_gain).astype(np.int64)
        return np.clip(codes, ADC_MIN, ADC_MAX)


def radial_velocity(before, after, step):
    """Range rate of a point from two positions step seconds apart."""
    def distance(p):
        return np.sqrt(p[0] ** 2 + p[1] ** 2 + (p[2] - SENSOR_HEIGHT) ** 2)
    return (distance(after) - distance(before)) / step


def range_bin(position):
    x, y, z = position
    return np.sqrt(x * x + y * y + (z - SENSOR_HEIGHT) ** 2) / BIN_METRES


def angle_bin(position, channels):
    """Nearest angle bin a with direction cosine 2a / C."""
    x, y, z = position
    distance = np.sqrt(x * x + y * y + (z - SENSOR_HEIGHT) ** 2)
    value = int(np.round(x / distance * channels / 2))
    return max(-channels // 2, min(channels // 2 - 1, value))
