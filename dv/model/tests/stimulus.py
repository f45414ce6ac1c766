# Small hand-made case folders for the self-tests

import math
from pathlib import Path

import numpy as np

BUILD_PARAMS = {"large": (2, 512), "small": (1, 256)}


def target_lanes(build, k, n, rng, range_bin=20.0, velocity=5.0, amplitude=600.0, noise=4.0):
    """Real samples of the four lanes for ramp slot k, one moving point target."""
    num_tx = BUILD_PARAMS[build][0]
    m = k // num_tx + 0.5 * (k % num_tx)
    t = np.arange(n)
    lanes = []
    for lane in range(4):
        phase = 2 * math.pi * (velocity * m / 128 + 0.3 * (lane + 4 * (k % num_tx)))
        wave = amplitude * np.cos(2 * math.pi * range_bin * t / n + phase)
        lanes.append(wave + rng.normal(0, noise, n) + 40)
    return np.clip(np.rint(np.stack(lanes, axis=1)), -2048, 2047).astype(int)


def write_case(folder, build, ramps, spacing=2000, interval=1, start=100, hops=None,
               events=None, apb=None, tol=64, seed=1, lanes=None, options=None):
    """events: optional list of (kind, cycle, ...) overriding the regular schedule."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    num_tx, n = BUILD_PARAMS[build]
    rng = np.random.default_rng(seed)
    lines = [f"# brk-adc 1 build={build}"]
    if events is None:
        events = []
        for k in range(ramps):
            cycle = start + k * spacing
            events.append(("S", cycle, k % num_tx))
            data = lanes(k) if lanes else target_lanes(build, k, n, rng)
            for i in range(n):
                events.append(("D", cycle + 1 + i * interval, data[i]))
    events = sorted(events, key=lambda e: (e[1], 0 if e[0] == "S" else 1))
    last = 0
    for event in events:
        if event[0] == "S":
            lines.append(f"S {event[1]} {event[2]}")
        else:
            lines.append(f"D {event[1]} " + " ".join(f"{int(v) & 0xFFF:03x}" for v in event[2]))
        last = event[1]
    lines.append(f"E {last + 1}")
    (folder / "adc.txt").write_text("\n".join(lines) + "\n")
    writes = [f"-1 100 {spacing:08x}", f"-1 104 {tol:08x}"] + list(apb or [])
    (folder / "apb.txt").write_text("\n".join(writes) + "\n")
    hops = hops if hops is not None else ramps // (16 * num_tx)
    case = {"build": build, "hops": hops, "spacing": spacing, "interval": interval,
            "tol": tol, "budget": start + (ramps + 40) * spacing}
    case.update(options or {})
    (folder / "case.txt").write_text("".join(f"{k} {v}\n" for k, v in case.items()))
    return folder
