"""One detection scenario through the model"""

import sys
import time
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))
sys.path.insert(0, str(HERE.parent / "plant"))

import event  # noqa: E402
import feat  # noqa: E402
import stft  # noqa: E402
import track  # noqa: E402
from bf import Beamformer  # noqa: E402
from clutter import Clutter  # noqa: E402
from common import Build, steering  # noqa: E402
from ingest import ingest  # noqa: E402
from hop_units import Holder, clutter_hop, swap_table  # noqa: E402
from model import SlotState  # noqa: E402
from regs import ShadowSet  # noqa: E402
from rfft import range_profiles  # noqa: E402

from frontend import (ADC_MAX, ADC_MIN, LIGHT_SPEED, SAMPLE_RATE,  # noqa: E402
                      SENSOR_HEIGHT, SWEEP_HZ, WAVELENGTH, FrontEnd, angle_bin, range_bin)
from make_case import Scene  # noqa: E402
from registers import address, encode  # noqa: E402

HOP_SECONDS = 16 * 200e-6
CHUNK_HOPS = 8
STATE_NAMES = ["MONITOR", "MOTION", "CANDIDATE", "STILL_CHECK", "ALARM"]
MODEL_CFAR = track.cfar_peaks


def fast_cfar(power, p):
    """The model's CFAR on int64 arrays, falling back to the model where a sum could overflow."""
    values = np.asarray(power, dtype=np.int64)
    bins = len(values)
    guard, train, reach = p["guard"], p["train"], p["guard"] + p["train"]
    if bins == 0 or int(values.max()) >= 1 << 44:
        return MODEL_CFAR(power, p)

    # Smallest-of test: either training side alone may pass the cell
    margin = max(reach, p["peak"])
    padded = np.concatenate([np.zeros(margin, dtype=np.int64), values,
                             np.zeros(margin, dtype=np.int64)])
    present = np.concatenate([np.zeros(margin, dtype=np.int64), np.ones(bins, dtype=np.int64),
                              np.zeros(margin, dtype=np.int64)])
    passed = np.zeros(bins, dtype=bool)
    for side in (-1, 1):
        total = np.zeros(bins, dtype=np.int64)
        count = np.zeros(bins, dtype=np.int64)
        for d in range(guard + 1, reach + 1):
            total += padded[margin + side * d:margin + side * d + bins]
            count += present[margin + side * d:margin + side * d + bins]
        passed |= (count > 0) & (16 * count * values > p["scale"] * total)

    # Peak over PEAK bins on each side, and the minimum range
    for k in range(1, p["peak"] + 1):
        passed &= values > padded[margin - k:margin - k + bins]
        passed &= values >= padded[margin + k:margin + k + bins]
    passed[:min(p["min_range"], bins)] = False
    detected = [int(r) for r in np.nonzero(passed)[0]]
    detected.sort(key=lambda r: (-int(values[r]), r))
    return detected[:p["max_det"]]


def check_fast_cfar(params, trials=200):
    """Compare the array CFAR with the model's on random profiles before any run."""
    rng = np.random.default_rng(7)
    for trial in range(trials):
        bins = 128 if trial % 2 else 256
        power = rng.integers(0, 1 << int(rng.integers(4, 44)), bins)
        power[rng.integers(0, bins, 6)] *= 40
        p = dict(params, guard=int(rng.integers(0, 8)), train=int(rng.integers(1, 16)),
                 scale=int(rng.integers(0, 256)), max_det=int(rng.integers(1, 9)),
                 min_range=int(rng.integers(0, 40)), peak=int(rng.integers(1, 8)))
        if fast_cfar(power, p) != MODEL_CFAR(power, p):
            raise RuntimeError(f"array CFAR differs from the model on trial {trial}")


def synthesize(front, scene, first_ramp, count, num_tx, leak):
    """ADC codes of count ramps as (ramps, samples, 4), every scatterer in one array step.

    The range rate of each scatterer is taken from its positions at consecutive ramps, and the
    phase over fast time is summed in single precision from its start modulo 2 pi, to save
    time.
    """
    n = np.arange(front.samples)
    fast_time = n / SAMPLE_RATE
    slope = SWEEP_HZ / (front.samples / SAMPLE_RATE)
    positions, amplitudes, phases = [], [], []
    for ramp in range(first_ramp, first_ramp + count + 1):
        points = scene.points(ramp * front.ramp_period)
        positions.append([p[1] for p in points])
        amplitudes.append([p[2] for p in points])
        phases.append([front.scatterer_phase(p[0]) for p in points])
    position = np.array(positions)
    x, y, z = position[..., 0], position[..., 1], position[..., 2]
    distances = np.sqrt(x * x + y * y + (z - SENSOR_HEIGHT) ** 2)
    velocity = np.diff(distances, axis=0) / front.ramp_period
    distance = np.maximum(distances[:-1], 0.05)
    direction = x[:-1] / distance
    amplitude = front.gain * np.array(amplitudes[:-1]) / np.maximum(distance, 0.1) ** 2
    tx = np.arange(first_ramp, first_ramp + count) % num_tx

    # Phase of every scatterer over fast time: constant, linear and square terms
    start = 4 * np.pi * distance / WAVELENGTH + np.array(phases[:-1])
    linear = 4 * np.pi * (velocity / WAVELENGTH + distance * slope / LIGHT_SPEED)
    square = 4 * np.pi * velocity * slope / LIGHT_SPEED
    time32 = fast_time.astype(np.float32)
    theta = (np.mod(start, 2 * np.pi).astype(np.float32)[..., None]
             + linear.astype(np.float32)[..., None] * time32
             + square.astype(np.float32)[..., None] * (time32 * time32))

    # Steer onto the four lanes
    element = 4 * tx[:, None] + np.arange(4)[None, :]
    steer = amplitude[:, None, :] * np.exp(1j * np.pi * element[:, :, None] * direction[:, None, :])
    lanes = (np.matmul(steer.real.astype(np.float32), np.cos(theta))
             - np.matmul(steer.imag.astype(np.float32), np.sin(theta))).astype(np.float64)

    # Leakage, DC, noise and the ADC
    if leak is not None:
        leak_distance, leak_amplitude = leak
        leak_beat = 2 * np.pi * (2 * leak_distance * slope / LIGHT_SPEED) * fast_time
        for lane in range(4):
            lanes[:, lane] += leak_amplitude * np.cos(leak_beat[None, :] + 0.4 * lane
                                                      + 1.1 * tx[:, None])
    lanes += front.dc[None, :, None]
    lanes += front.rng.normal(0.0, front.noise, lanes.shape)
    codes = np.round(lanes * front.adc_gain).astype(np.int64)
    return np.clip(codes, ADC_MIN, ADC_MAX).transpose(0, 2, 1)


def near_body(entry, body, t, channels, other_bodies):
    """Whether a live slot sits on an occupant rather than on another one."""
    def reach(candidate):
        points = [p[1] for p in candidate.points(t)]
        bins = [range_bin(p) for p in points]
        angles = [angle_bin(p, channels) for p in points]
        centre = entry.range_start + entry.span / 2
        range_gap = max(0.0, min(bins) - centre, centre - max(bins))
        angle_gap = min(abs(a - entry.angle) for a in angles)
        return range_gap + 2 * angle_gap
    own = reach(body)
    return own <= 12 and all(own <= reach(other) for other in other_bodies)


def register_set(build, writes):
    shadow = ShadowSet(build)
    for name, value in writes:
        shadow.write(address(name), encode(name, value))
    return shadow


def run(scenario, writes, progress=None, stop_early=True, cut=None):
    """Run a scenario hop by hop. writes: (register, value) pairs applied before the run.

    With stop_early the run ends once its outcome is fixed: at the subject's alarm, or when no
    slot is in CANDIDATE or STILL_CHECK and too few hops remain for another alarm. With cut the
    run ends that many seconds after the last activity, and a slot still in STILL_CHECK is
    taken to alarm if its stillness count can still complete within the whole scenario.
    """
    started = time.time()
    build = Build(scenario["build"])
    shadow = register_set(build, writes)
    params = shadow.per_hop()
    check_fast_cfar(params, trials=20)
    track.cfar_peaks = fast_cfar
    whole_hops = hops = int(round(scenario["seconds"] / HOP_SECONDS))
    if cut is not None:
        hops = min(hops, int(round((scenario["activity_end"] + cut) / HOP_SECONDS)))
        stop_early = False
    seed = scenario["seed"]

    # Plant and model units
    rng = np.random.default_rng(seed)
    scene = Scene(scenario["scene"], rng)
    front = FrontEnd(build.name, seed=seed)
    leak = (0.05, 350.0)
    clutter = Clutter(build)
    beamformer = Beamformer(build)
    steer = steering(build.channels)
    holder = Holder(build)
    state = [SlotState() for _ in range(build.slots)]
    ring_re = np.zeros((build.slots, 128), dtype=np.int64)
    ring_im = np.zeros((build.slots, 128), dtype=np.int64)
    table = None
    alarms, trace, records = [], [[] for _ in range(build.slots)], []
    subject = scenario.get("subject")
    candidate_hop = [0] * build.slots
    stopped = None

    for h in range(hops):
        # Range profiles of a chunk of hops at once
        if h % CHUNK_HOPS == 0:
            count = min(CHUNK_HOPS, hops - h) * build.ramps_per_hop
            codes = synthesize(front, scene, h * build.ramps_per_hop, count, build.num_tx, leak)
            chunk_re, chunk_im = range_profiles(ingest(codes, build.n))
        base = (h % CHUNK_HOPS) * build.ramps_per_hop

        # Clutter filter and hop power, then the table swap
        rows = slice(base, base + build.ramps_per_hop)
        y_re, y_im, power = clutter_hop(clutter, build, chunk_re[rows], chunk_im[rows],
                                        shadow.clutter_shift)
        table, _ = swap_table(holder, table, state, params)

        # Beamform live slots only: a slot that turns live starts a new generation with an
        # empty ring, so the samples of a slot that is not live are never read
        for i, entry in enumerate(table):
            s = state[i]
            if not entry.live:
                continue
            q_re, q_im = beamformer.samples(y_re, y_im, entry.range_start, entry.span,
                                            entry.angle, s.centroid)
            ring_re[i] = np.concatenate([ring_re[i, 16:], q_re])
            ring_im[i] = np.concatenate([ring_im[i, 16:], q_im])
            s.fill = min(128, s.fill + 16)
            if s.fill < 128:
                continue

            # Column, features and decision of a valid column
            column_fft, e, shift, _ = stft.column(ring_re[i], ring_im[i])
            column = stft.velocity_order(column_fft)
            scale = stft.scale(e, shift)
            f = feat.features(column, scale, 1, params)
            envelope = f["env10"]
            if f["below_floor"]:
                envelope = feat.features(column, scale, 1, dict(params, floor=0))["env10"]
            s.history = [f["entry"]] + s.history[:15]
            s.centroid = feat.returned_centroid(f["c16"])
            before = s.state
            s.state, s.timer, s.count = event.step(s.state, s.timer, s.count, f["total"],
                                                   feat.swing(s.history), params)
            records.append((h, i, entry.generation, f["total"], envelope, entry.range_start,
                            entry.span, entry.angle))
            if s.state == event.CANDIDATE and before != event.CANDIDATE:
                candidate_hop[i] = h

            # An alarm lies on the subject when its slot did at the candidate hop or does now
            if s.state == event.ALARM and before != event.ALARM:
                others = [b for k, b in enumerate(scene.bodies) if k != subject]
                on_subject = subject is not None and any(
                    near_body(entry, scene.bodies[subject], (hop + 1) * HOP_SECONDS,
                              build.channels, others) for hop in (candidate_hop[i], h))
                alarms.append((h, i, int(on_subject)))

        # Note each change of a slot's generation, live flag or state
        for i, entry in enumerate(table):
            mark = (entry.generation, entry.live, state[i].state)
            if not trace[i] or tuple(trace[i][-1][1:]) != mark:
                trace[i].append((h,) + mark)

        # Tracker for the next hop's table
        held = [int(s.state in event.HELD_STATES) for s in state]
        tracked = [not cfg["manual"] for cfg in params["slots"]]
        track.track_hop(holder.tracker, tracked, held, power, y_re[-1], y_im[-1], steer, params)

        if progress and h % 500 == 499:
            progress(f"hop {h + 1} of {hops}, {len(alarms)} alarms")

        # An alarm needs a candidate hop, then STILL_HOPS hops of stillness
        if stop_early:
            pending = any(s.state in (event.CANDIDATE, event.STILL_CHECK) for s in state)
            if any(on for _, _, on in alarms) or (not pending
                                                 and hops - 1 - h <= params["still_hops"] + 1):
                stopped = h
                break

    # Alarms that a cut run would raise if the stillness goes on
    projected = 0
    if cut is not None:
        others = [b for k, b in enumerate(scene.bodies) if k != subject]
        for i, entry in enumerate(table):
            remaining = params["still_hops"] - state[i].count
            if state[i].state != event.STILL_CHECK or hops - 1 + remaining >= whole_hops:
                continue
            on_subject = subject is not None and any(
                near_body(entry, scene.bodies[subject], (hop + 1) * HOP_SECONDS, build.channels,
                          others) for hop in (candidate_hop[i], hops - 1))
            alarms.append((hops - 1 + remaining, i, int(on_subject)))
            projected += 1

    track.cfar_peaks = MODEL_CFAR
    return dict(hops=hops, stopped=stopped, alarms=alarms, trace=trace, records=records,
                projected=projected,
                seconds=round(time.time() - started, 1))


def format_trace(trace, limit=40):
    """Each slot's run of generation, live flag and event state, as hop ranges."""
    lines = []
    for slot, changes in enumerate(trace):
        if not any(live for _, _, live, _ in changes):
            continue
        parts = []
        for index, (hop, generation, live, state) in enumerate(changes):
            label = f"g{generation} {STATE_NAMES[state]}" if live else f"g{generation} free"
            parts.append(f"{hop}:{label}")
        if len(parts) > limit:
            parts = parts[:limit // 2] + [f"... {len(parts) - limit} more ..."] + parts[-limit // 2:]
        lines.append(f"    slot {slot}: " + ", ".join(parts))
    return lines
