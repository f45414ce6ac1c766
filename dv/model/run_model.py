#!/usr/bin/env python3
# Expected outputs of a case folder

import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from common import ModelError, hexw, pack_complex  # noqa: E402
from model import Model  # noqa: E402
from regs import ERR_NAMES  # noqa: E402
from slot_reads import expected_reads  # noqa: E402
import timed_reads  # noqa: E402


def write_lines(path, lines):
    path.write_text("".join(line + "\n" for line in lines))


def write_outputs(model, out):
    build = model.build
    chirps, cv, hp, ring, timing = [], [], [], [], []
    for run in model.runs:
        # Ramp slots
        for s in run.slots:
            pair = [run.timeline.slots.get(s.k - s.tx + t) for t in range(build.num_tx)]
            last_ramp = s.tx == build.num_tx - 1
            sample_gap = last_ramp and any(p is None or p.gap for p in pair)
            # A paced chirp reports the last sample set implied by its admission
            last = s.last_cycle if s.admitted is None else s.admitted - 2
            chirps.append(f"{s.hop} {s.sample} {s.tx} {int(s.gap)} {s.cause} {s.clip:x} "
                          f"{int(sample_gap)} {last}")

        # Channel vectors and hop power
        for s in run.slots:
            if s.k in run.cv:
                y_re, y_im = run.cv[s.k]
                words = [hexw(pack_complex(re, im), 12)
                         for re_row, im_row in zip(y_re, y_im) for re, im in zip(re_row, im_row)]
                cv.append(f"{s.hop} {s.sample} {s.tx} " + " ".join(words))
        hp += [f"{h} " + " ".join(hexw(p, 14) for p in run.hop_power[h]) for h in sorted(run.hop_power)]

        # Ring samples and hop ends
        for h, sample, values in run.ring_lines:
            words = [hexw(gap << 48 | pack_complex(re, im), 13) for gap, re, im in values]
            ring.append(f"{h} {sample} " + " ".join(words))

    write_lines(out / "exp_chirps.txt", chirps)
    write_lines(out / "exp_cv.txt", cv)
    write_lines(out / "exp_hp.txt", hp)
    write_lines(out / "exp_ring.txt", ring)

    # Hop end of every hop whose records are presented, and the release of a late hop
    presented = list(model.presented_before_reset)
    presented += [(h, t_end, release) for h, release, t_end, beats in model.records]
    presented.sort(key=lambda item: item[2])
    for h, t_end, release in presented:
        line = f"{h} {t_end}" + (f" {release}" if release != t_end + model.build.l_dec else "")
        if not timing or timing[-1] != line:
            timing.append(line)
    write_lines(out / "exp_timing.txt", timing)

    # Streams and status
    write_lines(out / "exp_columns.txt",
                [" ".join(hexw(b, 8) for b in item[-1]) for item in model.columns])
    write_lines(out / "exp_records.txt",
                [" ".join(hexw(b, 16) for b in item[-1]) for item in model.records])

    # Every record formed after the reset, dropped ones marked 0
    write_lines(out / "exp_records_formed.txt",
                [f"{int(kept)} " + " ".join(hexw(b, 16) for b in beats)
                 for beats, kept in model.formed_records])
    lines = [f"ERR_STATUS {model.err_status:08x}"]
    lines += [f"ERR_COUNT {e} {model.err_counts[e]}" for e in range(len(ERR_NAMES))]
    lines.append(f"IRQ_STATUS {model.irq_status:08x}")
    write_lines(out / "exp_status.txt", lines)

    # Periodic reads of the slot registers and reads placed around starts and stops
    reads = []
    if "state_reads" in model.options:
        reads += [(int(line.split()[0]), line) for line in expected_reads(model)]
    if "reads" in model.options:
        reads += timed_reads.expected(model, model.writes)
    if reads:
        reads.sort(key=lambda read: read[0])
        write_lines(out / "exp_reads.txt", [line for _, line in reads])
        model.log(f"{len(reads)} register reads predicted")


def main():
    if len(sys.argv) != 2:
        print("usage: run_model.py <case_dir>")
        return 2
    case_dir = Path(sys.argv[1])
    start = time.time()
    try:
        model = Model(case_dir)
        model.log(f"{case_dir.name}: {model.build.name} build, {model.hops} hops")
        model.run()
        write_outputs(model, case_dir)
    except ModelError as error:
        print(f"model: FAIL: {error}")
        return 1
    model.log(f"status sampled at cycle {model.status_cycle}")
    model.log(f"wrote exp_* files in {case_dir} ({time.time() - start:.1f} s)")
    print("model: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
