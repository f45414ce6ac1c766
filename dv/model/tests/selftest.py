#!/usr/bin/env python3
# Model self-tests

import math
import random
import sys
import tempfile
import time
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import check_accuracy  # noqa: E402
import event  # noqa: E402
import feat  # noqa: E402
import reference_fft  # noqa: E402
import stft  # noqa: E402
import stimulus  # noqa: E402
from common import ModelError, column_window, range_window, rne, round_away, signed, twiddles  # noqa: E402
from fft import fft_fixed  # noqa: E402
from fifo import Sink, run_fifo  # noqa: E402
from ingest import ingest  # noqa: E402
from model import Model  # noqa: E402
from regs import StatusBits  # noqa: E402
from rfft import range_profiles  # noqa: E402
from run_model import write_outputs  # noqa: E402
from timeline import Timeline  # noqa: E402

FAILURES = []


def check(condition, text):
    if not condition:
        FAILURES.append(text)
        print(f"   mismatch: {text}", flush=True)


def step(text):
    print(f"-- {text}", flush=True)


# FFT recursion

def test_fft():
    rng = np.random.default_rng(7)

    step("constant tables: sizes, ranges and symmetry")
    w = range_window(512)
    check(w[0] == 0 and w[256] == 32768 and np.all(w[1:] == w[:0:-1]), "range window shape")
    check(np.array_equal(column_window(), range_window(128)), "column window")
    check(round_away(2.5) == 3 and round_away(-2.5) == -3, "round half away from zero")
    tr, ti = twiddles(8)
    check(list(tr) == [16384, 11585, 0, -11585, -16384, -11585, 0, 11585], "twiddle cosines")
    check(list(ti) == [0, -11585, -16384, -11585, 0, 11585, 16384, 11585], "twiddle sines")

    for m in (4, 16, 64, 128, 256, 512):
        step(f"F_{m}: vectorised recursion against the plain recursion")
        xr = rng.integers(-32768, 32768, (4, m))
        xi = rng.integers(-32768, 32768, (4, m))
        yr, yi = fft_fixed(xr, xi)
        for row in range(4):
            ref = reference_fft.transform(list(zip(xr[row].tolist(), xi[row].tolist())), m == 512)
            check(yr[row].tolist() == [v[0] for v in ref] and yi[row].tolist() == [v[1] for v in ref],
                  f"F_{m} row {row} differs from the plain recursion")

        step(f"F_{m}: against numpy.fft within the rounding")
        exact = np.fft.fft(xr + 1j * xi) * (0.5 if m == 512 else 1.0)
        error = np.abs(exact - (yr + 1j * yi))
        stages = int(round(math.log(m, 4)))
        limit = 2.0 * m ** 0.5 * stages + 1e-4 * np.abs(exact).max()
        check(error.max() <= limit, f"F_{m} error {error.max():.1f} above {limit:.1f}")

    step("ingest and lane separation against a float64 real FFT")
    for n in (256, 512):
        lanes = rng.integers(-2048, 2048, (3, n, 4))
        re, im = range_profiles(ingest(lanes, n))
        window = range_window(n) / 4096.0
        scale = 0.5 if n == 512 else 1.0
        for lane in range(4):
            mean = np.array([rne(int(v), n.bit_length() - 1) for v in lanes[:, :, lane].sum(axis=1)])
            centred = lanes[:, :, lane] - mean[:, None]
            ref = np.fft.fft(centred * window, axis=1)[:, :n // 2] * scale
            got = re[:, lane] + 1j * im[:, lane]
            error = np.abs(got - ref).max()
            limit = 4 * math.sqrt(n) * math.log2(n) + 2e-4 * np.abs(ref).max()
            check(error < limit, f"N={n} lane {lane} error {error:.1f} above {limit:.1f}")


# Parseval bound

def test_parseval():
    rng = np.random.default_rng(11)
    step("window in floating form: 16-bit mantissas and exponents 0 to 11")
    mantissa, exponent = stft.WINDOW_MANTISSA, stft.WINDOW_EXPONENT
    check(mantissa[0] == 0 and exponent[0] == 0, "window entry 0")
    check(np.all((mantissa[1:] >= 32768) & (mantissa[1:] <= 65535)), "mantissa outside 16 bits")
    check(exponent.min() == 0 and exponent.max() == 11, "exponents outside 0 to 11")
    hann = 0.5 - 0.5 * np.cos(2 * np.pi * np.arange(128) / 128)
    relative = np.abs(mantissa[1:] * 2.0 ** -(15 + exponent[1:]) / hann[1:] - 1)
    check(relative.max() < 2.0 ** -15, f"window off by {relative.max():.2e} relative")

    step("Parseval bound on 600 random columns over every reachable shift")
    worst = 0.0
    shifts = set()
    for trial in range(600):
        level = int(rng.integers(0, 24))
        kind = trial % 6
        t = np.arange(128)
        top = (1 << level) - 1
        if kind == 0:
            c = rng.integers(-top - 1, top + 1, (2, 128))
        elif kind == 1:
            amp = 2.0 ** rng.uniform(max(0, level - 1), level)
            phase = 2 * np.pi * rng.uniform(-0.5, 0.5) * t
            c = np.stack([amp * np.cos(phase), amp * np.sin(phase)]).astype(np.int64)
        elif kind == 2:
            c = np.zeros((2, 128), dtype=np.int64)
            c[:, rng.integers(0, 128)] = rng.integers(-top - 1, top + 1, 2)
        elif kind == 3:
            c = rng.integers(-3, 4, (2, 128))
        elif kind == 4:
            # Put the energy under the taper of the window
            amp = 2.0 ** rng.uniform(max(0, level - 1), level)
            edge = np.minimum(t, 127 - t) < 12
            c = np.stack([amp * edge * np.cos(0.7 * t), amp * edge * np.sin(0.7 * t)]).astype(np.int64)
        elif trial % 12 == 5:
            sign = rng.choice([-1, 1], (2, 128))
            c = sign * ((1 << 23) - int(rng.integers(0, 3)))
        else:
            # Flatten the windowed samples, which gives the largest E_in
            taper = np.maximum(np.sin(np.pi * t / 128) ** 2, 1e-9)
            amp = 2.0 ** rng.uniform(8, 14)
            sign = rng.choice([-1, 1], (2, 128))
            c = (sign * np.minimum(amp / taper, (1 << 23) - 1)).astype(np.int64)
        if trial == 0:
            c = np.zeros((2, 128), dtype=np.int64)
        c = np.clip(c, -(1 << 23), (1 << 23) - 1)
        power, e, shift, (x_re, x_im) = stft.column(c[0], c[1])
        shifts.add(shift)
        e_in = int((x_re * x_re + x_im * x_im).sum())
        g = stft.scale(e, shift)
        check(shift == max(0, e_in.bit_length() - 24), f"trial {trial}: shift {shift} for E_in {e_in}")
        check(0 <= e <= 35 and 0 <= shift <= 12 and -52 <= g <= 30,
              f"trial {trial}: exponent {e}, shift {shift} or scale {g} out of range")
        check(max(np.abs(x_re).max(), np.abs(x_im).max()) <= 1 << 14,
              f"trial {trial}: transform input beyond 2^14")
        check(np.all(power >= 0) and np.all(power < (1 << 32)), f"trial {trial}: P outside 32 bits")
        total = int(power.sum())
        if shift:
            check(total >= 1 << 29, f"trial {trial} (s={shift}): sum P {total} lost resolution")
        lhs = abs((total << shift) - 128 * e_in)
        bound = 128 * e_in / 1024 + 512 * math.sqrt(128 * e_in) + 2.0 ** (shift + 7) + (1 << 13)
        worst = max(worst, lhs / bound)
        check(lhs <= bound, f"trial {trial} (e={e}, s={shift}): Parseval error {lhs} above {bound:.0f}")
    print(f"   shifts seen: {sorted(shifts)}")
    print(f"   largest error as a fraction of the bound: {worst:.3f}")
    # A column that is not all zero has a part of at least 2^13 after scaling,
    # so E_in is at least 2^26 and the shift at least 3
    reachable = {0} | set(range(3, 13))
    check(shifts == reachable, f"shifts {sorted(reachable - shifts)} never reached")
    power, e, shift, _ = stft.column(np.full(128, -(1 << 23)), np.full(128, -(1 << 23)))
    check(shift == 11, f"full-scale column has shift {shift}")

    step("column scale 2e + s - 52 against a float64 DFT, 200 random tones")
    worst_db = 0.0
    for trial in range(200):
        level = rng.uniform(2, 23)
        bin_offset = rng.uniform(-64, 64)
        t = np.arange(128)
        tone = 2.0 ** level * np.exp(2j * np.pi * bin_offset * t / 128)
        c_re, c_im = np.round(tone.real).astype(np.int64), np.round(tone.imag).astype(np.int64)
        power, e, shift, _ = stft.column(c_re, c_im)
        reference = np.abs(np.fft.fft((c_re + 1j * c_im) * hann)) ** 2
        peak = int(np.argmax(reference))
        error = abs(10 * math.log10(power[peak] * 2.0 ** stft.scale(e, shift) / reference[peak]))
        worst_db = max(worst_db, error)
        check(error < 0.05, f"trial {trial} (e={e}, s={shift}): peak off by {error:.3f} dB")
    print(f"   largest peak error: {worst_db:.4f} dB")

    step("a burst in the newest samples keeps 0.25 dB against float64, 200 random bursts")
    worst_db = 0.0
    for trial in range(200):
        length = int(rng.integers(2, 24))
        level = rng.uniform(4, 23)
        t = np.arange(128)
        burst = np.where(t >= 128 - length, 2.0 ** level * np.exp(2j * np.pi * rng.uniform(-0.5, 0.5) * t), 0)
        c_re, c_im = np.round(burst.real).astype(np.int64), np.round(burst.imag).astype(np.int64)
        power, e, shift, _ = stft.column(c_re, c_im)
        reference = np.abs(np.fft.fft((c_re + 1j * c_im) * hann)) ** 2
        checked = reference >= reference.max() * 1e-4
        measured = power * 2.0 ** stft.scale(e, shift)
        with np.errstate(divide="ignore"):
            error = np.abs(10 * np.log10(measured[checked] / reference[checked])).max()
        worst_db = max(worst_db, error)
        check(error <= 0.25, f"trial {trial} ({length} samples at 2^{level:.1f}): off by {error:.3f} dB")
    print(f"   largest error within 40 dB of the peak: {worst_db:.4f} dB")


# Energy codes

def test_energy():
    rng = random.Random(5)
    step("energy code of known values")
    check(feat.energy_code(0, 3) == 0, "zero energy")
    check(feat.energy_code(1, -16) == 512 * 1, "Q=1 at g=-16")
    check(feat.energy_code(0b1011, 14) == 512 * 34 + (0b011 << 6), "mantissa zero fill")
    check(feat.energy_code((1 << 20) + 0x1FF * (1 << 11) + 5, 18) == 512 * 55 + 0x1FF,
          "truncated mantissa")
    check(feat.energy_code(0b11, -20) == 0, "code 0 below the lowest level")
    check(feat.energy_code(1, -17) == 0 and feat.energy_code(3, -18) == 1 << 8,
          "lowest level")
    check(feat.energy_code((1 << 38) + 1, 30) == 512 * 85, "largest sum at the largest scale")

    step("codes never decrease with Q 2^g, 20000 random pairs")
    values = []
    while len(values) < 20000:
        g = rng.randint(-52, 30)
        q = rng.choice([0, rng.randint(1, 1 << 10), rng.randint(1, 1 << 39)])
        values.append((q * 2.0 ** g, q, g))
    values.sort()
    codes = [feat.energy_code(q, g) for _, q, g in values]
    bad = sum(1 for a, b in zip(codes, codes[1:]) if b < a)
    check(bad == 0, f"{bad} decreasing steps")
    check(max(codes) < 65536, "code exceeds 16 bits")

    step("codes of one Q grow by 512 per scale step")
    for q in (1, 1000, 123456789):
        check(feat.energy_code(q, 1) - feat.energy_code(q, 0) == 512, f"Q={q}")

    step("moving a factor of two between Q and g keeps the code")
    for _ in range(2000):
        q = rng.randint(1, 1 << 38)
        g = rng.randint(-51, 30)
        check(feat.energy_code(q, g) == feat.energy_code(2 * q, g - 1), f"Q={q} g={g}")


# Envelopes

def test_envelope():
    params = dict(band0=(1, 0), band1=(1, 0), floor=0)
    large, small, near = 1 << 30, (1 << 14) - 1, 119248217

    # Each small bin is below 2^sh (sh = 14), so it only counts in exact sums
    step("10% envelope crosses on small bins after a bin just below the level")
    power = [near] + [small] * 64 + [large] + [0] * 62
    out = feat.features(power, 0, True, params)
    check(out["env10"] == -54, f"10% envelope {out['env10']}, expected -54")
    check(out["env90"] == 1, f"90% envelope {out['env90']}, expected 1")

    step("90% envelope crosses on small bins after a bin just below the level")
    power = [large] + [small] * 64 + [near] + [0] * 62
    out = feat.features(power, 0, True, params)
    check(out["env10"] == -64, f"10% envelope {out['env10']}, expected -64")
    check(out["env90"] == -9, f"90% envelope {out['env90']}, expected -9")

    step("single bins at both edges and the middle")
    for v in (-64, 0, 63):
        power = [0] * 128
        power[v + 64] = 5
        out = feat.features(power, 0, True, params)
        check(out["env10"] == v and out["env90"] == v, f"bin {v}: {out['env10']}, {out['env90']}")

    # A flat column crosses 10% at bin 13 of 128 and 90% at bin 116
    step("flat columns at 200 random levels")
    rng = random.Random(11)
    for _ in range(200):
        level = rng.randint(1, (1 << 32) - 1)
        out = feat.features([level] * 128, 0, True, params)
        check(out["env10"] == -52 and out["env90"] == 51,
              f"flat level {level}: {out['env10']}, {out['env90']}")


# Event table

PARAMS = dict(motion_on=0x6400, motion_off=0x6000, still_enter=0x5C00, still_exit=0x6000,
              fall_swing=20, cand_timeout=625, still_hops=5)


def test_event():
    p = PARAMS
    hi, mid, low = 0x7000, 0x5E00, 0x5000
    rows = [
        ("MONITOR stays below MOTION_ON", (event.MONITOR, 0, 0, 0x63FF, 0), (event.MONITOR, 0, 0)),
        ("MONITOR to MOTION", (event.MONITOR, 0, 0, 0x6400, 0), (event.MOTION, 0, 0)),
        ("MOTION to CANDIDATE on swing", (event.MOTION, 0, 0, low, 20), (event.CANDIDATE, 0, 0)),
        ("MOTION swing wins over low energy", (event.MOTION, 0, 0, 0, 64), (event.CANDIDATE, 0, 0)),
        ("MOTION to MONITOR", (event.MOTION, 0, 0, 0x5FFF, 19), (event.MONITOR, 0, 0)),
        ("MOTION holds", (event.MOTION, 0, 0, 0x6000, 19), (event.MOTION, 0, 0)),
        ("CANDIDATE to STILL_CHECK", (event.CANDIDATE, 7, 0, 0x5BFF, 0), (event.STILL_CHECK, 0, 0)),
        ("CANDIDATE times out", (event.CANDIDATE, 624, 0, hi, 0), (event.MOTION, 0, 0)),
        ("CANDIDATE counts", (event.CANDIDATE, 623, 0, 0x5C00, 0), (event.CANDIDATE, 624, 0)),
        ("STILL_CHECK exits on motion", (event.STILL_CHECK, 0, 3, 0x6000, 0), (event.MOTION, 0, 0)),
        ("STILL_CHECK to ALARM", (event.STILL_CHECK, 0, 4, low, 0), (event.ALARM, 0, 0)),
        ("STILL_CHECK counts", (event.STILL_CHECK, 0, 3, low, 0), (event.STILL_CHECK, 0, 4)),
        ("STILL_CHECK holds the count", (event.STILL_CHECK, 0, 3, mid, 0), (event.STILL_CHECK, 0, 3)),
        ("ALARM stays", (event.ALARM, 0, 0, 0x63FF, 64), (event.ALARM, 0, 0)),
        ("ALARM to MOTION", (event.ALARM, 0, 0, 0x6400, 0), (event.MOTION, 0, 0)),
    ]
    for name, (state, timer, count, energy, swing), expected in rows:
        step(name)
        got = event.step(state, timer, count, energy, swing, p)
        check(got == expected, f"{name}: got {got}, expected {expected}")


def test_release():
    p = PARAMS
    rng = random.Random(3)

    step("scripted fall: motion, swing, stillness, alarm after STILL_HOPS hops")
    state = (event.MONITOR, 0, 0)
    trace = []
    for energy, swing in [(0x6800, 0)] * 2 + [(0x6800, 30)] + [(0x5000, 30)] * 8:
        state = event.step(*state, energy, swing, p)
        trace.append(state[0])
    check(trace[:3] == [event.MOTION, event.MOTION, event.CANDIDATE], f"fall start {trace[:3]}")
    check(trace[3:9] == [event.STILL_CHECK] * 5 + [event.ALARM], f"stillness {trace[3:9]}")

    step("slow slump: swing below FALL_SWING never alarms")
    state = (event.MONITOR, 0, 0)
    for hop in range(5000):
        energy = 0x6800 if hop < 50 else 0x4000
        state = event.step(*state, energy, min(19, hop // 10), p)
        check(state[0] != event.ALARM, f"slump alarm at hop {hop}")
        if state[0] == event.ALARM:
            break

    step("random sequences: every alarm follows a candidate and stillness")
    alarms = 0
    for trial in range(300):
        state = (event.MONITOR, 0, 0)
        seen_candidate = False
        still_hops = 0
        for hop in range(400):
            energy = rng.choice([0x4000, 0x5B00, 0x5D00, 0x6100, 0x6800])
            swing = rng.choice([0, 5, 19, 20, 40]) if rng.random() < 0.3 else 0
            before = state[0]
            state = event.step(*state, energy, swing, p)
            if state[0] == event.CANDIDATE and before != event.CANDIDATE:
                seen_candidate = True
            if before == event.STILL_CHECK and energy < p["still_enter"]:
                still_hops += 1
            if state[0] == event.ALARM and before != event.ALARM:
                alarms += 1
                ok = before == event.STILL_CHECK and seen_candidate and still_hops >= p["still_hops"]
                check(ok, f"trial {trial} hop {hop}: alarm without candidate then stillness")
            if state[0] in (event.MONITOR, event.MOTION):
                seen_candidate = False
                still_hops = 0
            if state[0] == event.CANDIDATE:
                still_hops = 0
    print(f"   {alarms} alarms raised, each after a candidate and stillness")


# Timeline fault rules on hand-made files

N_SMALL = 256
SP, TOL, START = 2000, 64, 100


def schedule(build, ramps, change=None):
    """Regular strobes and sample sets; change(k, strobe, samples) edits one ramp."""
    num_tx, n = stimulus.BUILD_PARAMS[build]
    events = []
    for k in range(ramps):
        strobe = START + k * SP
        entry = {"strobe": strobe, "tx": k % num_tx, "count": n, "first": strobe + 1}
        if change:
            change(k, entry)
        if entry["strobe"] is not None:
            events.append(("S", entry["strobe"], entry["tx"]))
        zero = np.zeros(4, dtype=int)
        for i in range(entry["count"]):
            events.append(("D", entry["first"] + i, zero))
    return events


def pace_feed(build, params, peaks=0):
    """A Pace fed with resolved slots by hand, and a function add(k, cycle, gap)."""
    from common import Build
    from pace import Pace
    from timeline import Slot

    class HopSet:
        def per_hop(self):
            return dict(dict(track_en=0, guard=0, train=0, max_det=0), **params)

    build = Build(build)
    pace = Pace(build, lambda hop: HopSet(), lambda hop: peaks)

    def add(k, cycle, gap):
        slot = Slot(k, build)
        slot.gap = gap
        return pace.add(slot, cycle)
    return pace, add


def run_case(folder, build, ramps, hops, change=None, extra=None, options=None):
    events = schedule(build, ramps, change) + list(extra or [])
    stimulus.write_case(folder, build, ramps, spacing=SP, tol=TOL, hops=hops, events=events,
                        options=options)
    return Model(Path(folder)).run().runs[0]


def counts(model):
    """Error classes raised while ramps were still arriving."""
    until = START + len(model.slots) * SP
    names = ["MISSING", "EARLY", "WRONG_TX", "CUT_SHORT", "OVERRUN", "STRAY", "REANCHOR",
             "PAIR_GAP", "CLIP"]
    out = {}
    for index, name in enumerate(names):
        cycles = [c for c in model.status.err_events.get(index, set()) if c <= until]
        if cycles:
            out[name] = len(cycles)
    return out


def slot_view(model, k):
    s = model.timeline.slots[k]
    return (s.gap, s.cause, s.resolved)


def test_timeline():
    tmp = Path(tempfile.mkdtemp(prefix="model_timeline_"))
    e = lambda k: START + k * SP  # noqa: E731

    step("regular small-build run: every slot complete, T_end at the last sample")
    m = run_case(tmp / "regular", "small", 32, 2)
    check(all(not s.gap for s in m.slots), "gap in a regular run")
    check(m.timeline.t_end == {0: e(15) + N_SMALL, 1: e(31) + N_SMALL}, f"T_end {m.timeline.t_end}")

    step("missing ramp: MISSING in the cycle after the window")
    def missing(k, entry):
        if k == 5:
            entry["strobe"], entry["count"] = None, 0
    m = run_case(tmp / "missing", "small", 32, 2, missing)
    check(slot_view(m, 5) == (True, 1, e(5) + TOL + 1), f"slot 5 {slot_view(m, 5)}")
    check(not m.timeline.slots[6].gap, "slot 6 lost after a missing ramp")
    check(counts(m) == {"MISSING": 1}, f"errors {counts(m)}")

    step("strobe missing, samples present: each sample set is STRAY")
    def no_strobe(k, entry):
        if k == 5:
            entry["strobe"] = None
    m = run_case(tmp / "nostrobe", "small", 32, 2, no_strobe)
    check(counts(m) == {"MISSING": 1, "STRAY": N_SMALL}, f"errors {counts(m)}")

    step("early strobe outside the window: EARLY, STRAY samples, MISSING slot")
    def early(k, entry):
        if k == 5:
            entry["strobe"] = e(5) - TOL - 1
            entry["first"] = entry["strobe"] + 1
    m = run_case(tmp / "early", "small", 32, 2, early)
    check(counts(m) == {"EARLY": 1, "STRAY": N_SMALL, "MISSING": 1}, f"errors {counts(m)}")
    check(slot_view(m, 5)[:2] == (True, 1) and not m.timeline.slots[6].gap, "slots 5 and 6")

    step("strobe at the window edge is accepted")
    def edge(k, entry):
        if k == 5:
            entry["strobe"] = e(5) + TOL
            entry["first"] = entry["strobe"] + 1
    m = run_case(tmp / "edge", "small", 32, 2, edge)
    check(not m.timeline.slots[5].gap and counts(m) == {}, f"edge strobe {counts(m)}")
    check(m.timeline.slots[5].last_cycle == e(5) + TOL + N_SMALL, "last sample of the edge ramp")

    step("wrong TX index (large build): WRONG_TX gap, PAIR_GAP")
    def wrong(k, entry):
        if k == 5:
            entry["tx"] = 0
    m = run_case(tmp / "wrong", "large", 64, 2, wrong)
    check(slot_view(m, 5) == (True, 2, e(5)), f"slot 5 {slot_view(m, 5)}")
    check(counts(m) == {"WRONG_TX": 1, "STRAY": 512, "PAIR_GAP": 1}, f"errors {counts(m)}")

    step("TX sequence restarted on the grid (large build): wrong-TX strobes re-anchor")
    def restarted(k, entry):
        if k >= 5:
            entry["tx"] = (k + 1) % 2
    m = run_case(tmp / "restart", "large", 64, 2, restarted)
    # Strobes 5 to 7 are WRONG_TX gaps and a run of three, so slot 8 takes ramp 7
    for k in (5, 6, 7):
        check(slot_view(m, k) == (True, 2, e(k)), f"slot {k} {slot_view(m, k)}")
    check(slot_view(m, 8) == (False, 0, e(7) + 512), f"slot 8 {slot_view(m, 8)}")
    check(all(not m.timeline.slots[k].gap for k in range(9, 64)), "gap after the re-anchoring")
    check(counts(m) == {"WRONG_TX": 3, "REANCHOR": 1, "STRAY": 1024, "PAIR_GAP": 1},
          f"errors {counts(m)}")

    step("cut-short ramp ended by the next strobe")
    def short(k, entry):
        if k == 5:
            entry["count"] = 100
    m = run_case(tmp / "short", "small", 32, 2, short)
    check(slot_view(m, 5) == (True, 3, e(6)), f"slot 5 {slot_view(m, 5)}")
    check(counts(m) == {"CUT_SHORT": 1}, f"errors {counts(m)}")

    step("cut-short ramp ended by the closing of the next window")
    def short_then_missing(k, entry):
        if k == 5:
            entry["count"] = 100
        if k == 6:
            entry["strobe"], entry["count"] = None, 0
    m = run_case(tmp / "short2", "small", 32, 2, short_then_missing)
    check(slot_view(m, 5) == (True, 3, e(6) + TOL + 1), f"slot 5 {slot_view(m, 5)}")
    check(slot_view(m, 6) == (True, 1, e(6) + TOL + 1), f"slot 6 {slot_view(m, 6)}")

    step("sample set sharing a cycle with the strobe belongs to the earlier ramp")
    def shared(k, entry):
        if k == 5:
            entry["first"] = e(6) - N_SMALL + 1
    m = run_case(tmp / "shared", "small", 32, 2, shared)
    check(not m.timeline.slots[5].gap and m.timeline.slots[5].last_cycle == e(6), "completing set")

    step("stray sample set between ramps")
    m = run_case(tmp / "stray", "small", 32, 2, extra=[("D", e(3) + 1000, np.zeros(4, dtype=int))])
    check(counts(m) == {"STRAY": 1}, f"errors {counts(m)}")

    step("re-anchoring (large build): front end shifted by 500 cycles from ramp 5")
    def shifted(k, entry):
        if k >= 5:
            entry["strobe"] += 500
            entry["first"] += 500
    m = run_case(tmp / "reanchor", "large", 64, 2, shifted)
    # Slots 5 to 7 close empty, the third stray strobe (ramp 7, TX 1) meets slot 8 (TX 0)
    for k in (5, 6, 7):
        check(slot_view(m, k) == (True, 1, e(k) + TOL + 1), f"slot {k} {slot_view(m, k)}")
    check(slot_view(m, 8) == (True, 5, e(7) + 500), f"slot 8 {slot_view(m, 8)}")
    check(not m.timeline.slots[9].gap and m.timeline.slots[9].last_cycle == e(7) + 500 + 512,
          "slot 9 takes the re-anchoring ramp")
    check(not m.timeline.slots[10].gap, "slot 10 follows the new anchor")
    check(counts(m) == {"MISSING": 3, "EARLY": 3, "REANCHOR": 1, "STRAY": 1024, "PAIR_GAP": 2},
          f"errors {counts(m)}")

    step("re-anchoring needs REANCHOR agreeing strobes")
    events = schedule("large", 64, shifted)
    stimulus.write_case(tmp / "reanchor4", "large", 64, spacing=SP, tol=TOL, hops=2, events=events,
                        apb=["-1 108 00000004"])
    m = Model(tmp / "reanchor4").run().runs[0]
    check(slot_view(m, 8)[:2] == (True, 1), f"slot 8 {slot_view(m, 8)}")
    check(slot_view(m, 9) == (True, 5, e(8) + 500), f"slot 9 {slot_view(m, 9)}")
    check(slot_view(m, 10) == (False, 0, e(8) + 500 + 512), f"slot 10 {slot_view(m, 10)}")

    step("queue limit: gaps every 60 cycles wait for five samples ahead in the beamformer")
    events = [("S", START, 0)] + [("D", START + 1 + i, np.zeros(4, dtype=int)) for i in range(N_SMALL)]
    events.append(("D", 1500, np.zeros(4, dtype=int)))
    stimulus.write_case(tmp / "held", "small", 1, spacing=60, tol=2, hops=1, events=events,
                        options={"paced": 1})
    m = Model(tmp / "held").run().runs[0]
    # Sample m starts in the beamformer at 169 + 103 m, so the window of slot 11
    # opens when sample 6 has started, in 169 + 618 + 1, and closes a cycle later
    for k in range(1, 11):
        check(slot_view(m, k) == (True, 1, START + 60 * k + 3), f"slot {k} {slot_view(m, k)}")
    check([slot_view(m, k)[2] for k in (11, 12, 13)] == [789, 892, 995],
          f"held slots {[slot_view(m, k) for k in (11, 12, 13)]}")

    step("overrun: undecided bank read-out time fails, a given one decides")
    def dense(k, entry):
        entry["strobe"] = START + k * 300
        entry["first"] = entry["strobe"] + 1
    events = schedule("small", 8, dense)
    stimulus.write_case(tmp / "overrun", "small", 8, spacing=300, tol=20, hops=0, events=events)
    try:
        Model(tmp / "overrun").run()
        check(False, "an undecidable overrun passed")
    except ModelError as error:
        print(f"   refused as expected: {error}")
    stimulus.write_case(tmp / "overrun", "small", 8, spacing=300, tol=20, hops=0, events=events,
                        options={"bank_free_latency": 500})
    model = Model(tmp / "overrun")
    model.hops = 1
    model.timeline = None
    timeline = Timeline(model.build, model.regs, model.adc, model.status, 500).run_until(1)
    causes = [timeline.slots[k].cause for k in range(8)]
    # Banks free 500 cycles after the last sample: ramps 2 and 5 find both busy
    check(causes == [0, 0, 4, 0, 0, 4, 0, 0], f"overrun causes {causes}")

    step("paced read-out: each chirp waits for the release of the sample before")
    def fast(k, entry):
        entry["strobe"] = START + k * 1000
        entry["first"] = entry["strobe"] + 1
    events = schedule("small", 12, fast)
    stimulus.write_case(tmp / "paced", "small", 12, spacing=1000, tol=20, hops=0, events=events,
                        options={"paced": 1})
    model = Model(tmp / "paced")
    timeline = Timeline(model.build, model.regs, model.adc, model.status, None, True).run_until(1)
    admitted = [timeline.slots[k].admitted for k in range(10)]

    # 4N + K_CLUT - 1 to the beamformer, then a pass of S (8C + 8) + 23 and the release
    period = 4 * N_SMALL + 38 - 1 + 1 + 2 * (8 * 4 + 8) + 23 + 1
    check(admitted == [START + N_SMALL + 2 + period * k for k in range(10)],
          f"admissions {admitted}")

    # A bank is read for 2N cycles after admission, so strobe 10 finds both busy
    causes = [timeline.slots[k].cause for k in range(11)]
    check(causes == [0] * 10 + [4], f"paced causes {causes}")

    step("paced read-out: a group is freed only by the release of the sample that took it")
    # Small build: read-out 2N + 1, chirp to beamformer 4N + K_CLUT - 1 = 1061, pass 103
    pace, add = pace_feed("small", {})
    admitted = [add(0, 100, False), add(1, 400, True), add(2, 700, False), add(3, 1000, False)]
    # Chirp 2 takes the release of sample 0 (1268), the gap sample 1 frees nothing,
    # so chirp 3 waits for the release of sample 2 (2434), not that of sample 1 (1371)
    check(admitted == [102, None, 1268, 2434], f"small admissions {admitted}")
    check([pace.release(m) for m in range(4)] == [1268, 1371, 2434, 3600],
          f"small releases {[pace.release(m) for m in range(4)]}")

    step("paced read-out: a TX1 gap frees the TX0 group of its sample at its issue")
    # Large build: read-out 2N + 1 = 1025, chirp to beamformer 2092, pass 599
    pace, add = pace_feed("large", {})
    admitted = [add(k, 100 + 1500 * k, k == 3) for k in range(6)]
    # The gap of slot 3 is issued at 4602, so TX0 of sample 2 is admitted when
    # it is due (6102) instead of at the release of the gap sample 1 (6989)
    check(admitted == [102, 1602, 4295, None, 6102, 7602], f"large admissions {admitted}")
    check([pace.release(m) for m in range(2)] == [4295, 6989],
          f"large releases {[pace.release(m) for m in range(2)]}")

    step("paced read-out: a gap sample releases the live TX1 ramp of its pair")
    pace, add = pace_feed("large", {})
    admitted = [add(k, 100 + 1200 * k, k == 2) for k in range(6)]
    # TX1 of sample 2 waits for the release of the gap sample 1 (6688)
    check(admitted == [102, 1302, None, 3995, 5020, 6688], f"large admissions {admitted}")
    check([pace.release(m) for m in range(2)] == [3995, 6688],
          f"large releases {[pace.release(m) for m in range(2)]}")

    step("paced read-out: a slot waits for room in the clutter filter")
    pace, add = pace_feed("large", {})
    add(0, 100, False)
    for k in range(1, 10):
        add(k, 199 + k, True)
    issues = [pace.slots[k][1] for k in range(10)]
    # Chirp 0 holds its descriptor until d = 102 + 2092 = 2194 and gap k until
    # 2194 + k, so gap 8 finds eight held until 2195 and gap 9 until 2196.
    # A gap's d then follows the slot before it.
    check(issues == [102] + list(range(202, 209)) + [2195, 2196], f"issues {issues}")
    check([pace.sample_d[m] for m in (3, 4)] == [2201, 2203], f"d {pace.sample_d}")

    step("paced read-out: the tracker's angle reads hold the last sample of a hop")
    tracker = dict(track_en=1, guard=7, train=15, max_det=8)
    for peaks, release in ((3, 46359), (0, 46345)):
        pace, add = pace_feed("small", tracker, peaks)
        for k in range(16):
            add(k, 100 + 3000 * k, False)
        # V = 46267, P = 46174, Q = P + B + max(GUARD + TRAIN, 7) + 18, G = max(V, Q) + 1
        check(pace.release(15) == release, f"{peaks} peaks: release {pace.release(15)}")
        admit = add(16, 46000, False)
        check(admit == release, f"{peaks} peaks: hop 1 admitted at {admit}")
        # Add the three cycles of the swap to the first sample of hop 1
        check(pace.b[16] == admit + 1061 + 4, f"{peaks} peaks: b of hop 1 {pace.b[16]}")
        check(pace.table_ready(0) == pace.features_done(0) + 34 + 40,
              f"table ready {pace.table_ready(0)}")

    # Check F(0), the last feature set of hop 0
    check(pace.features_done(0) == 46267 + 465 + 256, f"features {pace.features_done(0)}")

    step("paced read-out: the channel-vector hold of a hop ending on a gap")
    pace, add = pace_feed("small", tracker, 3)
    for k in range(16):
        add(k, 100 + 3000 * k, k == 15)
    # The gap of slot 15 reaches the beamformer in D = 45105 and chirp 14 in
    # D_c = 43163, so P = max(D + 2, D_c + 11) = 45107 and
    # H = max(P, v(14) = 43267) + 1. The gap sample still waits for the reads.
    check(pace.hold_end(0) == 45108, f"small hold end {pace.hold_end(0)}")
    check([pace.release(m) for m in (14, 15)] == [43268, 45292],
          f"small releases {[pace.release(m) for m in (14, 15)]}")
    admit = add(16, 45100, False)
    check(admit == 45108, f"small hop 1 admitted at {admit}")

    # Large build: sample 15 has a complete TX0 and a TX1 gap, whose issue in
    # 93102 frees the TX0 group, and sample 14 freed the TX1 group in 89795.
    # The gap reaches the beamformer in D = 93105 and chirp 30 in D_c = 92194,
    # so P = max(D + 2, D_c + 11) = 93107 and H = 93108.
    for first_gap, slot in ((False, 32), (True, 33)):
        pace, add = pace_feed("large", tracker, 3)
        for k in range(32):
            add(k, 100 + 3000 * k, k == 31)
        if first_gap:
            add(32, 93100, True)
        admit = add(slot, 93100, False)
        check(admit == 93108, f"large slot {slot} admitted at {admit}")
    check([pace.release(m) for m in (14, 15)] == [89795, 93734],
          f"large releases {[pace.release(m) for m in (14, 15)]}")


# Tracker

def test_tracker():
    import track
    from common import steering
    p = dict(max_det=8, guard=1, train=4, scale=0x60, gate_range=8, gate_angle=1, birth=2,
             death=3, default_span=4, min_range=0, peak=1, second=0)
    bins, channels = 64, 8
    steer = steering(channels)

    def scene(peaks):
        power = np.full(bins, 1000, dtype=np.int64)
        y_re = np.zeros((channels, bins), dtype=np.int64)
        y_im = np.zeros((channels, bins), dtype=np.int64)
        for r, height, angle in peaks:
            power[r] = height
            power[r - 1] = power[r + 1] = height // 4
            add_beam(y_re, y_im, r, angle, 1)
        return power, y_re, y_im

    def add_beam(y_re, y_im, r, angle, weight):
        y_re[:, r] += weight * steer[0][angle + channels // 2]
        y_im[:, r] += -weight * steer[1][angle + channels // 2]

    step("CA-CFAR and peaks: strongest first, lower bin on equal power")
    power, _, _ = scene([(30, 50000, 0), (50, 90000, 0), (10, 50000, 0)])
    check(track.cfar_peaks(power, p) == [50, 10, 30], f"peaks {track.cfar_peaks(power, p)}")
    flat = np.full(bins, 1000, dtype=np.int64)
    check(track.cfar_peaks(flat, p) == [], "detection on a flat profile")
    check(track.cfar_peaks(power, dict(p, max_det=1)) == [50], "MAX_DET limit")

    step("smallest-of CFAR: a strong neighbour on one side does not mask a peak")
    power, _, _ = scene([(30, 8000, 0), (34, 400000, 0)])
    pooled = 16 * 8 * 8000 > 0x60 * sum(int(power[c]) for c in (27, 28, 29, 31, 32, 33, 34, 35))
    check(not pooled and 30 in track.cfar_peaks(power, p), "peak beside a strong one")

    step("MIN_RANGE: no detection below it, lower bins still train")
    power, _, _ = scene([(3, 50000, 0), (12, 50000, 0)])
    check(track.cfar_peaks(power, dict(p, min_range=4)) == [12], "peak below MIN_RANGE")
    check(track.cfar_peaks(power, dict(p, min_range=12)) == [12], "peak at MIN_RANGE")
    power, _, _ = scene([(12, 50000, 0)])
    power[14] = power[15] = 400000
    check(12 in track.cfar_peaks(power, dict(p, min_range=12, train=2)),
          "bins below MIN_RANGE must still count as training cells")

    step("PEAK: the peak test reaches PEAK bins on each side")
    power = np.full(bins, 1000, dtype=np.int64)
    power[20], power[22] = 60000, 50000
    check(track.cfar_peaks(power, p) == [20, 22], "PEAK 1 keeps both")
    check(track.cfar_peaks(power, dict(p, peak=2)) == [20], "PEAK 2 keeps the larger")
    power[22] = 60000
    check(track.cfar_peaks(power, dict(p, peak=2)) == [20], "PEAK 2 on equal power keeps the lower bin")

    step("angle of a detection: the steering row that matches")
    for angle in (-4, -1, 0, 3):
        power, y_re, y_im = scene([(30, 50000, angle)])
        got = track.best_angle(y_re, y_im, 30, steer[0], steer[1])
        check(got == angle, f"angle {angle} found as {got}")

    step("second angle: kept above SECOND sixteenths, and only at a local maximum")
    power, y_re, y_im = scene([(30, 50000, 2)])
    add_beam(y_re, y_im, 30, -3, 1)
    values = track.beam_powers(y_re, y_im, 30, steer[0], steer[1])
    check(track.peak_angles(values, 4) in ([2, -3], [-3, 2]), f"angles {track.peak_angles(values, 4)}")
    check(len(track.peak_angles(values, 0)) == 1, "SECOND 0 keeps one angle")
    power, y_re, y_im = scene([(30, 50000, 2)])
    check(len(track.peak_angles(track.beam_powers(y_re, y_im, 30, steer[0], steer[1]), 15)) == 1,
          "a single occupant's sidelobe below 15/16 kept as a second angle")
    values = [0, 10, 5, 0, 0, 0, 9, 1]
    check(track.peak_angles(values, 4) == [-3, 2], f"local maxima {track.peak_angles(values, 4)}")
    values = [9, 1, 0, 0, 0, 2, 0, 8]
    check(track.peak_angles(values, 1) == [-4, 1], "wrapped neighbours: bin 3 is no maximum")
    check(track.peak_angles([4, 4, 0, 0, 0, 0, 0, 0], 16) == [-4], "equal neighbour is no maximum")

    step("two occupants in one range bin give two detections, first angle first")
    power, y_re, y_im = scene([(30, 50000, 2)])
    add_beam(y_re, y_im, 30, -2, 1)
    got = track.detections_of(power, y_re, y_im, steer, dict(p, second=4))
    check(sorted(got) == [(30, -2), (30, 2)] and len(got) == 2, f"detections {got}")

    step("birth after BIRTH hits, in detection order into the lowest free slots")
    slots = [track.TrackSlot() for _ in range(4)]
    tracked = [False, True, True, True]
    held = [0] * 4
    power, y_re, y_im = scene([(20, 50000, 0), (40, 90000, 1)])
    track.track_hop(slots, tracked, held, power, y_re, y_im, steer, p)
    kinds = [s.kind for s in slots]
    check(kinds == ["free", "tentative", "tentative", "free"], f"after one hop {kinds}")
    check((slots[1].range_start, slots[1].angle, slots[2].range_start) == (38, 1, 18),
          "tentative positions")
    track.track_hop(slots, tracked, held, power, y_re, y_im, steer, p)
    check([s.kind for s in slots][1:3] == ["live", "live"], "live after BIRTH hits")

    step("a moving target is followed, a held slot stays put")
    power, y_re, y_im = scene([(22, 50000, 0), (43, 90000, 1)])
    track.track_hop(slots, tracked, [0, 0, 1, 0], power, y_re, y_im, steer, p)
    check(slots[1].range_start == 41 and slots[2].range_start == 18, "moves and holds")

    step("a detection inside a gate starts no track")
    power, y_re, y_im = scene([(22, 50000, 0), (43, 90000, 1), (48, 40000, 1)])
    track.track_hop(slots, tracked, held, power, y_re, y_im, steer, p)
    check(slots[3].kind == "free", "a second peak of one occupant claimed a slot")

    step("a shadowed slot keeps its position and miss count")
    shadow = [track.TrackSlot() for _ in range(3)]
    for slot, start in zip(shadow, (24, 20)):
        slot.kind, slot.range_start, slot.span, slot.misses = "live", start, 4, 1
    power, y_re, y_im = scene([(23, 50000, 0)])
    track.track_hop(shadow, [True] * 3, [0] * 3, power, y_re, y_im, steer, dict(p, death=2))
    check((shadow[0].kind, shadow[0].range_start, shadow[0].misses) == ("live", 24, 1),
          f"shadowed slot: {shadow[0].kind} at {shadow[0].range_start}, {shadow[0].misses} misses")
    check((shadow[1].range_start, shadow[1].misses) == (21, 0), "the nearer slot takes the detection")
    check(shadow[2].kind == "free", "the shared detection claimed a slot")

    step("a shadowed slot dies after 8 DEATH shadowed runs, counted apart from its misses")
    power, y_re, y_im = scene([(23, 50000, 0)])
    empty = scene([])
    shadow = [track.TrackSlot() for _ in range(2)]
    for slot, start in zip(shadow, (24, 20)):
        slot.kind, slot.range_start, slot.span = "live", start, 4
    rule = dict(p, death=2)
    for run in range(15):
        track.track_hop(shadow, [True] * 2, [0] * 2, power, y_re, y_im, steer, rule)
    check((shadow[0].kind, shadow[0].shadows, shadow[0].misses) == ("live", 15, 0),
          f"after 15 shadowed runs: {shadow[0].kind}, {shadow[0].shadows} shadowed, "
          f"{shadow[0].misses} misses")
    track.track_hop(shadow, [True] * 2, [0] * 2, *empty, steer, rule)
    check((shadow[0].kind, shadow[0].shadows, shadow[0].misses) == ("live", 15, 1),
          "a coasting run adds a miss and keeps the shadow count")
    track.track_hop(shadow, [True] * 2, [1, 0], power, y_re, y_im, steer, rule)
    check((shadow[0].kind, shadow[0].shadows) == ("live", 15), "a held slot counted a shadowed run")
    track.track_hop(shadow, [True] * 2, [0] * 2, power, y_re, y_im, steer, rule)
    check(shadow[0].kind == "free", f"alive after {shadow[0].shadows} shadowed runs at DEATH 2")
    check((shadow[1].kind, shadow[1].range_start) == ("live", 21), "the owner of the detection died")
    shadow[0].kind, shadow[0].range_start, shadow[0].misses, shadow[0].shadows = "live", 24, 1, 9
    power, y_re, y_im = scene([(25, 50000, 0)])
    shadow[1].range_start = 18
    track.track_hop(shadow, [True] * 2, [0] * 2, power, y_re, y_im, steer, rule)
    check((shadow[0].range_start, shadow[0].misses, shadow[0].shadows) == (23, 0, 0),
          "an assigned run clears both counts")
    shadow[0].shadows = 14
    track.track_hop(shadow, [True] * 2, [0] * 2, power, y_re, y_im, steer, dict(p, death=1))
    check(shadow[0].kind == "live" and shadow[0].shadows == 0, "assigned slot counted as shadowed")
    shadow[0].shadows, shadow[0].range_start, shadow[1].range_start = 14, 30, 23
    track.track_hop(shadow, [True] * 2, [0] * 2, power, y_re, y_im, steer, dict(p, death=1))
    check(shadow[0].kind == "free", "a lower DEATH must act at once on a shadow count past 8 DEATH")

    step("a held slot picks only inside its span")
    held_slots = [track.TrackSlot() for _ in range(3)]
    held_slots[0].kind, held_slots[0].range_start, held_slots[0].span = "live", 20, 4
    power, y_re, y_im = scene([(26, 50000, 0)])
    track.track_hop(held_slots, [True] * 3, [1, 0, 0], power, y_re, y_im, steer, p)
    check((held_slots[0].kind, held_slots[0].range_start, held_slots[0].misses) == ("live", 20, 0),
          "held slot took a detection outside its span")
    check(held_slots[1].kind == "free", "a detection in a held slot's gate claimed a slot")
    power, y_re, y_im = scene([(23, 50000, 0)])
    track.track_hop(held_slots, [True] * 3, [0, 0, 0], power, y_re, y_im, steer, dict(p, death=1))
    check(held_slots[0].range_start == 21, "the slot, no longer held, moves to its detection")

    step("a birth is refused within the gates of this run's earlier claims")
    fresh = [track.TrackSlot() for _ in range(4)]
    power, y_re, y_im = scene([(40, 90000, 1), (46, 50000, 1), (52, 40000, -3)])
    track.track_hop(fresh, [True] * 4, [0] * 4, power, y_re, y_im, steer, p)
    centres = sorted(slot.range_start + slot.span // 2 for slot in fresh if slot.kind != "free")
    check(centres == [40, 52], f"claims at {centres}")

    step("coasting live slots die after DEATH misses")
    power, y_re, y_im = scene([])
    for hop in range(3):
        track.track_hop(slots, tracked, held, power, y_re, y_im, steer, p)
        expected = "free" if hop == 2 else "live"
        check(slots[1].kind == expected, f"miss {hop + 1}: {slots[1].kind}")


# End to end

def test_stalls():
    step("drops under sink stall windows, worked by hand")

    def drops(items, capacity, windows, random=False):
        model = Model.__new__(Model)
        model.status = StatusBits()
        model.log = lambda text: None
        kept = model._window_drops(items, capacity, windows, random, "EVT_DROP")
        return kept, len(model.status.err_events.get(10, ()))

    def undecided(items, capacity, windows, random=False):
        try:
            drops(items, capacity, windows, random)
        except ModelError:
            return True
        return False

    # Sixteen records of four beats fill 64 beats exactly, so the next four drop
    records = [(i // 2, 2000 + 40 * (i // 2), 2032 + 40 * (i // 2), 4) for i in range(20)]
    kept, count = drops(records, 64, "1000 100000")
    check(kept == [True] * 16 + [False] * 4 and count == 4,
          f"full record FIFO: kept {kept.count(True)}, {count} drops")

    # The sink drains 64 beats within 64 + 16 cycles after the window
    later = records[:16] + [(9, 50100, 50132, 4)]
    kept, count = drops(later, 64, "1000 50000")
    check(kept == [True] * 17 and count == 0, f"drained FIFO: kept {kept.count(True)}")
    check(undecided(records[:16] + [(9, 50010, 50042, 4)], 64, "1000 50000"),
          "a record entering while a full FIFO drains must be undecided")
    kept, _ = drops(records[:15] + [(9, 50010, 50042, 4)], 64, "1000 50000")
    check(kept == [True] * 16, "a record that fits even without a drain must be kept")

    # Random backpressure needs four cycles a beat and 64 more
    check(undecided(records[:16] + [(9, 50200, 50232, 4)], 64, "1000 50000", True),
          "a random sink must not be taken as drained after 200 cycles")
    kept, _ = drops(records[:16] + [(9, 50400, 50432, 4)], 64, "1000 50000", True)
    check(kept == [True] * 17, "a random sink drains 64 beats within 320 cycles")

    # Three columns of 130 beats fit 512 beats and the fourth and fifth drop
    columns = [(h, 5000 + 3000 * h, 7000 + 3000 * h, 130) for h in range(5)]
    kept, count = drops(columns, 512, "0 30000")
    check(kept == [True] * 3 + [False] * 2 and count == 2, f"column FIFO: kept {kept}")

    # A window edge inside a column's entry with the FIFO near full is undecided
    check(undecided(columns[:4], 512, "0 15000"), "a column around a window end must be undecided")
    check(undecided(columns[:2], 512, "0 6000 5500 9000"), "overlapping windows must be refused")

    step("drops at the entry cycle against a known sink, worked by hand")

    def fates(items, size, delay, windows, reset_at=None):
        return [fate[0] for fate in run_fifo(items, size, delay, Sink(windows), reset_at)]

    # Sixteen records fill 64 beats; the window end decides the seventeenth at 9000
    records = [(2000 + 40 * i, 4) for i in range(16)] + [(9000, 4)]
    check(fates(records, 64, 1, [(0, 8996)])[16] == "kept", "four beats out before entry make room")
    check(fates(records, 64, 1, [(0, 8997)])[16] == "dropped", "three beats out leave no room")
    check(fates(records, 64, 1, [(0, 9000)])[16] == "dropped",
          "a beat taken in the entry cycle makes no room")

    # A window that starts with one record of room keeps exactly one more
    records = [(2000 + 40 * i, 4) for i in range(16)] + [(9000, 4), (9004, 4)]
    kept = fates(records, 64, 1, [(0, 8000), (8004, 20000)])
    check(kept[16:] == ["kept", "dropped"], f"window after four beats out: {kept[16:]}")
    kept = fates(records, 64, 1, [(0, 8000), (8003, 20000)])
    check(kept[16:] == ["dropped", "dropped"], f"window after three beats out: {kept[16:]}")

    # A column's first beat follows its entry by four cycles, then one beat a cycle
    out = run_fifo([(100, 130)], 512, 4, Sink())
    check(out[0][2:] == (104, 233), f"column beats from {out[0][2]} to {out[0][3]}")

    # A reset empties the FIFO, so a part-taken item is lost and the count starts again
    columns = [(100, 130), (300, 130), (500, 130), (700, 130), (30000, 130), (30200, 130)]
    kept = fates(columns, 512, 4, [(110, 40000)], reset_at=20000)
    check(kept == ["lost"] * 3 + ["dropped", "kept", "kept"], f"reset in a stall window: {kept}")


def test_end_to_end():
    tmp = Path(tempfile.mkdtemp(prefix="model_e2e_"))
    for build, hops, slots_apb in (("small", 10, ["-1 200 00041201"]),
                                   ("large", 20, ["-1 200 00041201", "-1 204 00041001"])):
        step(f"{build} build, {hops} hops with manual slots")
        num_tx = stimulus.BUILD_PARAMS[build][0]
        folder = stimulus.write_case(tmp / build, build, 16 * num_tx * hops, spacing=2000,
                                     apb=slots_apb)
        start = time.time()
        model = Model(folder).run()
        write_outputs(model, folder)
        took = time.time() - start
        print(f"   model took {took:.1f} s")
        check(took < 60, f"{build}: model too slow ({took:.1f} s)")
        columns = (folder / "exp_columns.txt").read_text().splitlines()
        records = (folder / "exp_records.txt").read_text().splitlines()
        expected_columns = hops * len(slots_apb)
        check(len(columns) == expected_columns, f"{len(columns)} columns, expected {expected_columns}")
        check(len(records) == hops * (8 if build == "large" else 2), f"{len(records)} records")
        check(len((folder / "exp_ring.txt").read_text().splitlines()) == 16 * hops, "ring lines")
        for name in ("ring", "columns", "records"):
            (folder / f"act_{name}.txt").write_text((folder / f"exp_{name}.txt").read_text())
        step(f"{build} build: accuracy check on the model's own columns")
        check(check_accuracy.main_for(folder) == 0, f"{build}: accuracy check failed")

        step(f"{build} build: accuracy check on a column whose scale is off by one")
        words = columns[-1].split()
        header = int(words[1], 16)
        scale = signed(header >> 16, 7) + 1
        words[1] = f"{(header & ~(0x7F << 16)) | (scale & 0x7F) << 16:08x}"
        (folder / "act_columns.txt").write_text("\n".join(columns[:-1] + [" ".join(words)]) + "\n")
        check(check_accuracy.main_for(folder) == 1, f"{build}: a wrong column scale passed")
        last = [int(w, 16) for w in columns[-1].split()]
        power = np.array(last[2:])
        check(int(np.argmax(power)) - 64 == -5, f"{build}: peak at v={int(np.argmax(power)) - 64}")
        record = [int(w, 16) for w in records[-len(slots_apb) * 0 - (8 if build == 'large' else 2)].split()]
        check((record[0] >> 48) & 1 == 1, f"{build}: last hop's slot 0 column not valid")
        check(abs(signed(record[2], 12) / 16 + 5) < 1, f"{build}: centroid {signed(record[2], 12) / 16}")


GROUPS = {
    "fft": test_fft,
    "parseval": test_parseval,
    "energy": test_energy,
    "envelope": test_envelope,
    "event": test_event,
    "release": test_release,
    "timeline": test_timeline,
    "tracker": test_tracker,
    "stalls": test_stalls,
    "end-to-end": test_end_to_end,
}


def main():
    names = sys.argv[1:] or list(GROUPS)
    for name in names:
        if name not in GROUPS:
            print(f"unknown test group {name}")
            print("FAIL")
            return 1
        print(f"== model self-test {name}", flush=True)
        try:
            GROUPS[name]()
        except Exception as error:  # a crash is a failure, reported as such
            FAILURES.append(f"{name}: {type(error).__name__}: {error}")
            print(f"   crash: {type(error).__name__}: {error}")
    if FAILURES:
        print(f"FAIL ({len(FAILURES)} mismatches)")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
