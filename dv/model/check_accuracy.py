#!/usr/bin/env python3
# Column accuracy against a float64 spectrogram

import math
import sys
from pathlib import Path

import numpy as np
from scipy import fft as sp_fft
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))

import feat  # noqa: E402
import stft  # noqa: E402
from common import ModelError, signed  # noqa: E402

DB_WINDOW = 40.0
DB_TOLERANCE = 0.25
VELOCITIES = np.arange(-64, 64)


def split_runs(keys):
    """Run index of each entry: a new run starts where the key does not grow."""
    runs, run, previous = [], 0, None
    for key in keys:
        if previous is not None and key <= previous:
            run += 1
        runs.append(run)
        previous = key
    return runs


def read_ring(path):
    """{(run, slot, sample number): (re, im, gap)} from a ring file."""
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        fields = line.split()
        if not fields:
            continue
        try:
            hop, sample = int(fields[0]), int(fields[1])
            words = [int(w, 16) for w in fields[2:]]
        except ValueError:
            raise ModelError(f"{path}:{number}: cannot parse the line") from None
        entries.append((16 * hop + sample, words))
    ring = {}
    for run, (sample_number, words) in zip(split_runs([e[0] for e in entries]), entries):
        for slot, word in enumerate(words):
            ring[(run, slot, sample_number)] = (signed(word, 24), signed(word >> 24, 24), word >> 48)
    return ring


def read_columns(path):
    columns = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split()
        if not words:
            continue
        if len(words) != 130:
            raise ModelError(f"{path}:{number}: {len(words)} beats, expected 130")
        beats = [int(w, 16) for w in words]
        header = beats[1]
        columns.append(dict(hop=beats[0], slot=header & 0xF, generation=(header >> 4) & 0xFF,
                            live=(header >> 12) & 1, valid=(header >> 13) & 1,
                            scale=signed(header >> 16, 7), gaps=header >> 24,
                            power=np.array(beats[2:], dtype=np.int64), line=number))
    for run, column in zip(split_runs([(c["hop"], c["slot"]) for c in columns]), columns):
        column["run"] = run
    return columns


def read_records(path):
    """[(run, hop, slot, beats)] in stream order, or None without the file."""
    if not path.exists():
        return None
    rows = []
    for line in path.read_text().splitlines():
        beats = [int(w, 16) for w in line.split()]
        if len(beats) != 4:
            raise ModelError(f"{path}: record line with {len(beats)} beats")
        rows.append((beats[0] & 0xFFFFFFFF, (beats[0] >> 32) & 0xF, beats))
    runs = split_runs([(hop, slot) for hop, slot, _ in rows])
    return [(run, hop, slot, beats) for run, (hop, slot, beats) in zip(runs, rows)]


def read_formed_records(path, ring):
    """Every record the model formed, numbered by run as the ring is, and the dropped keys."""
    if not path.exists():
        return None, set()
    rows = []
    for line in path.read_text().splitlines():
        words = line.split()
        beats = [int(w, 16) for w in words[1:]]
        if len(beats) != 4:
            raise ModelError(f"{path}: record line with {len(beats)} beats")
        rows.append((words[0] == "1", beats[0] & 0xFFFFFFFF, (beats[0] >> 32) & 0xF, beats))
    if not rows:
        return None, set()
    runs = split_runs([(hop, slot) for _, hop, slot, _ in rows])
    offset = max((run for run, _, _ in ring), default=0) - runs[-1]
    formed = [(run + offset, hop, slot, beats) for run, (_, hop, slot, beats) in zip(runs, rows)]
    dropped = {(run + offset, hop, slot) for run, (kept, hop, slot, _) in zip(runs, rows)
               if not kept}
    return formed, dropped


def align_runs(ring, columns, records):
    """Number the runs of the streams from the last one.

    Columns and records held in the FIFOs at a reset never reach the sinks, so
    a stream can start one run later than the ring.
    """
    last = max((run for run, _, _ in ring), default=0)
    offset = last - columns[-1]["run"]
    for column in columns:
        column["run"] += offset
    if records:
        offset = last - records[-1][0]
        records[:] = [(run + offset, hop, slot, beats) for run, hop, slot, beats in records]


def fill_counts(columns, records, ring):
    """Ring fill count of every column: samples of its generation written in its run."""
    generation = {}
    for column in columns:
        generation[(column["run"], column["hop"], column["slot"])] = column["generation"]
    for run, hop, slot, beats in records or []:
        generation[(run, hop, slot)] = (beats[0] >> 36) & 0xFF
    first_sample = {}
    for run, _, sample_number in ring:
        first_sample[run] = min(first_sample.get(run, sample_number), sample_number)
    fills = []
    for column in columns:
        run, hop, slot, gen = column["run"], column["hop"], column["slot"], column["generation"]
        start = hop
        # Walk back while the generation is known to be the same or is unknown (dropped items)
        while start - 1 >= first_sample.get(run, 0) // 16:
            earlier = generation.get((run, start - 1, slot))
            if earlier is not None and earlier != gen:
                break
            start -= 1
        fills.append(min(128, 16 * (hop - start + 1)))
    return fills


def float_features(power):
    total = power.sum()
    centroid = float((VELOCITIES * power).sum() / total)
    cumulative = np.cumsum(power)
    env10 = int(VELOCITIES[np.argmax(cumulative >= 0.1 * total)])
    env90 = int(VELOCITIES[np.argmax(cumulative >= 0.9 * total)])
    return centroid, env10, env90


def check_column(column, fill, ring, hann, failures, records, dropped=(), skipped=None):
    hop, slot, g = column["hop"], column["slot"], column["scale"]
    name = f"hop {hop} slot {slot}"

    # Column input from the ring
    c = np.zeros(128, dtype=complex)
    c_re = np.zeros(128, dtype=np.int64)
    c_im = np.zeros(128, dtype=np.int64)
    for j in range(128 - fill, 128):
        key = (column["run"], slot, 16 * hop - 112 + j)
        if key not in ring:
            raise ModelError(f"{name}: ring sample {key[2]} missing from act_ring.txt")
        c_re[j], c_im[j] = ring[key][0], ring[key][1]
    c = c_re + 1j * c_im

    # Recompute the exponent and the transform input from the ring
    _, e, shift_in, (x_re, x_im) = stft.column(c_re, c_im)
    e_in = int((x_re * x_re + x_im * x_im).sum())
    shift = g - stft.scale(e, 0)
    if shift != shift_in:
        failures.append(f"{name}: column scale {g}, the ring gives 2e + s - 52 = "
                        f"{stft.scale(e, shift_in)} (e={e}, s={shift_in})")

    # Check the Parseval bound with the column's own shift
    if 0 <= shift <= 12:
        lhs = abs((int(column["power"].sum()) << shift) - 128 * e_in)
        bound = (128 * e_in / 1024 + 512 * math.sqrt(128 * e_in) + 2.0 ** (shift + 7)
                 + (1 << 13))
        if lhs > bound:
            failures.append(f"{name}: Parseval error {lhs} above the bound {bound:.0f} (s={shift})")
    else:
        failures.append(f"{name}: column shift g - 2e + 52 = {shift} outside 0 to 12, "
                        f"Parseval not checked")

    # Bins within 40 dB of the peak, on every column
    spectrum = np.abs(sp_fft.fft(c * hann)) ** 2
    reference = spectrum[(-VELOCITIES) % 128]
    measured = column["power"].astype(float) * 2.0 ** g
    peak = reference.max()
    if peak == 0:
        if measured.max() != 0:
            failures.append(f"{name}: zero input but a non-zero column")
        return
    checked = reference >= peak * 10 ** (-DB_WINDOW / 10)
    with np.errstate(divide="ignore"):
        error = np.abs(10 * np.log10(measured[checked]) - 10 * np.log10(reference[checked]))
    if not np.all(error <= DB_TOLERANCE):
        worst = int(VELOCITIES[checked][np.argmax(error)])
        failures.append(f"{name}: bin v={worst} off by {error.max():.3f} dB")

    # Centroid and envelopes, on full columns only because a partly filled column is never
    # valid and reports none
    if fill < 128:
        return
    centroid, env10, env90 = float_features(reference)
    exact = feat.features(column["power"], g, True, dict(band0=(1, 0), band1=(1, 0), floor=0))
    if exact["total"] and column["power"].sum():
        for label, got, want in (("centroid", exact["c16"] / 16, centroid),
                                 ("10% envelope", exact["env10"], env10),
                                 ("90% envelope", exact["env90"], env90)):
            if abs(got - want) > 1:
                failures.append(f"{name}: column {label} {got:.2f} against float64 {want:.2f}")

    # Reported features of a valid column above the floor
    if records is not None and column["valid"]:
        beats = records.get((column["run"], hop, slot))
        if beats is None and (column["run"], hop, slot) in dropped:
            skipped.append(name)
            return
        if beats is None:
            failures.append(f"{name}: no record for a streamed column")
            return
        below = (beats[0] >> 49) & 1
        if not below:
            c16 = signed(beats[2], 12)
            r10, r90 = signed(beats[2] >> 32, 8), signed(beats[2] >> 40, 8)
            for label, got, want in (("record centroid", c16 / 16, centroid),
                                     ("record 10% envelope", r10, env10),
                                     ("record 90% envelope", r90, env90)):
                if abs(got - want) > 1:
                    failures.append(f"{name}: {label} {got:.2f} against float64 {want:.2f}")


def main():
    if len(sys.argv) != 2:
        print("usage: check_accuracy.py <case_dir>")
        return 2
    return main_for(Path(sys.argv[1]))


def main_for(case_dir):
    failures = []
    try:
        for name in ("act_ring.txt", "act_columns.txt"):
            if not (case_dir / name).exists():
                raise ModelError(f"{name} missing in {case_dir}")
        ring = read_ring(case_dir / "act_ring.txt")
        columns = read_columns(case_dir / "act_columns.txt")
        records = read_records(case_dir / "act_records.txt")
        if not columns:
            raise ModelError("act_columns.txt holds no column, nothing to check")
        align_runs(ring, columns, records)
        hann = signal.get_window("hann", 128)
        print(f"accuracy: {len(columns)} columns from {case_dir}", flush=True)

        # Records the model expects the FIFO to drop still give each hop's generations
        formed, dropped = read_formed_records(case_dir / "exp_records_formed.txt", ring)
        fills = fill_counts(columns, formed if formed else records, ring)
        by_key = None if records is None else {(r, h, s): b for r, h, s, b in records}
        skipped = []
        for column, fill in zip(columns, fills):
            check_column(column, fill, ring, hann, failures, by_key, dropped, skipped)
        partial = sum(1 for fill in fills if fill < 128)
        print(f"accuracy: Parseval and spectrum checked on {len(columns)} columns, features "
              f"on the {len(columns) - partial} with a full ring")
        if records is None:
            print("accuracy: act_records.txt absent, reported features not checked")
        elif skipped:
            print(f"accuracy: reported features not checked on {len(skipped)} valid columns "
                  f"whose records the model expects to be dropped")
    except ModelError as error:
        print(f"accuracy: FAIL: {error}")
        return 1
    for failure in failures:
        print(f"accuracy: {failure}")
    if failures:
        print(f"accuracy: FAIL ({len(failures)} findings)")
        return 1
    print("accuracy: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
