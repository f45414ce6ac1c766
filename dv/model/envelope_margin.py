#!/usr/bin/env python3
# Envelope margins of the committed cases against float64

import subprocess
import sys
from pathlib import Path

import numpy as np
from scipy import fft as sp_fft
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))

import check_accuracy  # noqa: E402
import feat  # noqa: E402
from common import ModelError  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
VELOCITIES = np.arange(-64, 64)
PARAMS = dict(band0=(1, 0), band1=(1, 0), floor=0)


def make_case(case, case_dir):
    # Plant and model as the top-level tests run them
    for command in (["dv/plant/make_case.py", str(case), str(case_dir)],
                    ["dv/model/checks/moved_writes.py", str(case_dir)]):
        result = subprocess.run([sys.executable, *command], cwd=ROOT, capture_output=True, text=True)
        if result.returncode:
            raise ModelError(f"{case.stem}: {command[0]} failed\n{result.stdout}{result.stderr}")


def full_columns(case_dir):
    """(column power, float64 reference) of every full column with power."""
    ring = check_accuracy.read_ring(case_dir / "exp_ring.txt")
    columns = check_accuracy.read_columns(case_dir / "exp_columns.txt")
    records = check_accuracy.read_records(case_dir / "exp_records.txt")
    check_accuracy.align_runs(ring, columns, records)
    hann = signal.get_window("hann", 128)
    fills = check_accuracy.fill_counts(columns, records, ring)
    for column, fill in zip(columns, fills):
        if fill < 128 or column["power"].sum() == 0:
            continue
        samples = np.zeros(128, dtype=complex)
        for j in range(128):
            key = (column["run"], column["slot"], 16 * column["hop"] - 112 + j)
            if key not in ring:
                raise ModelError(f"{case_dir}: ring sample {key[2]} missing")
            samples[j] = ring[key][0] + 1j * ring[key][1]
        reference = (np.abs(sp_fft.fft(samples * hann)) ** 2)[(-VELOCITIES) % 128]
        yield column, reference


def main():
    out_root = ROOT / "build" / "envelope"
    cases = sorted((ROOT / "dv" / "tests" / "cases").glob("*.json"))
    if not cases:
        print("envelope: FAIL: no case files")
        return 1
    count = 0
    offsets = {0: 0, 1: 0, 2: 0}
    worst_error, worst_where = 0.0, ""
    margin, margin_where = 1.0, ""
    try:
        for case in cases:
            case_dir = out_root / case.stem
            make_case(case, case_dir)
            before = count
            for column, reference in full_columns(case_dir):
                count += 1
                where = f"{case.stem} hop {column['hop']} slot {column['slot']}"

                # Cumulative power as a fraction of the total
                exact = np.cumsum(column["power"].astype(float)) / column["power"].sum()
                wanted = np.cumsum(reference) / reference.sum()
                error = float(np.abs(exact - wanted).max())
                if error > worst_error:
                    worst_error, worst_where = error, where

                # Envelopes of the model and of float64, and how far float64 passes its level
                _, env10, env90 = check_accuracy.float_features(reference)
                out = feat.features(column["power"], column["scale"], True, PARAMS)
                for level, got, want in ((0.1, out["env10"], env10), (0.9, out["env90"], env90)):
                    offsets[min(2, abs(got - want))] += 1
                    index = want + 64
                    below = level - wanted[index - 1] if index > 0 else 1.0
                    passed = min(below, wanted[index] - level)
                    if passed < margin:
                        margin, margin_where = passed, f"{where}, {int(level * 100)}%"
            print(f"envelope: {case.stem}: {count - before} full columns", flush=True)
    except ModelError as error:
        print(f"envelope: FAIL: {error}")
        return 1
    if count == 0:
        print("envelope: FAIL: no full column in any case")
        return 1
    print(f"envelope: {count} full columns of {len(cases)} cases, {2 * count} envelopes")
    print(f"envelope: off float64 by 0 bins: {offsets[0]}, by 1: {offsets[1]}, "
          f"by more: {offsets[2]}")
    print(f"envelope: largest error of the cumulative power {worst_error:.2e} of the total "
          f"({worst_where})")
    print(f"envelope: smallest distance of the float64 cumulative power from a level at "
          f"its crossing {margin:.2e} of the total ({margin_where})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
