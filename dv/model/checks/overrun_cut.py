#!/usr/bin/env python3
# Channel-vector ownership around a sample with an OVERRUN TX0 and a cut TX1

import json
import sys
from pathlib import Path

CAUSE_CUT_SHORT, CAUSE_OVERRUN = 3, 4

# Large build: N, K_CLUT, S and C of the specification
SAMPLES, K_CLUT, SLOTS, CHANNELS = 512, 45, 8, 8
PASS_CYCLES = SLOTS * (8 * CHANNELS + 8) + 23


def log(text):
    print(f"check: {text}", flush=True)


def read_chirps(case_dir):
    """{(hop, sample, tx): fields} from the model's chirp list."""
    path = Path(case_dir) / "exp_chirps.txt"
    if not path.exists():
        raise FileNotFoundError(f"{path} is missing, so the check cannot run")
    chirps = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 8:
            raise ValueError(f"unparsed chirp line: {line}")
        hop, sample, tx, gap, cause, clip, sample_gap, last = words
        key = (int(hop), int(sample), int(tx))
        if key in chirps:
            raise ValueError(f"chirp {key} listed twice; the check covers one run")
        chirps[key] = {"gap": int(gap), "cause": int(cause), "sample_gap": int(sample_gap),
                       "admitted": int(last) + 2}
    return chirps


def neighbour(hop, sample, step):
    number = 16 * hop + sample + step
    return number // 16, number % 16


def check_sample(chirps, hop, sample):
    """Findings for sample m = (hop, sample) and its neighbours m - 1 and m + 1."""
    before, after = neighbour(hop, sample, -1), neighbour(hop, sample, 1)
    keys = [before + (0,), before + (1,), (hop, sample, 0), (hop, sample, 1), after + (0,), after + (1,)]
    missing = [key for key in keys if key not in chirps]
    if missing:
        return [f"no chirp line for {missing}"]
    first, second, tx0, tx1, next_tx0, next_tx1 = (chirps[key] for key in keys)
    found = []

    # Mark sample m a gap with an OVERRUN TX0 and a cut TX1
    if not tx0["gap"] or tx0["cause"] != CAUSE_OVERRUN:
        found.append(f"hop {hop} sample {sample} TX0: gap {tx0['gap']} cause {tx0['cause']}, "
                     f"expected an OVERRUN gap")
    if not tx1["gap"] or tx1["cause"] != CAUSE_CUT_SHORT:
        found.append(f"hop {hop} sample {sample} TX1: gap {tx1['gap']} cause {tx1['cause']}, "
                     f"expected a CUT_SHORT gap")
    if not tx1["sample_gap"]:
        found.append(f"hop {hop} sample {sample}: not marked a gap sample")

    # Keep both neighbours live
    for name, (h, s), pair in (("m - 1", before, (first, second)), ("m + 1", after, (next_tx0, next_tx1))):
        if any(chirp["gap"] for chirp in pair):
            found.append(f"hop {h} sample {s} ({name}) is not two complete chirps")
    if found:
        return found

    # Admit TX0 of m + 1 no earlier than the release of m - 1
    release = second["admitted"] + 4 * SAMPLES + K_CLUT - 1 + 1 + PASS_CYCLES + 1
    admitted = next_tx0["admitted"]
    if admitted < release:
        found.append(f"hop {hop} sample {sample}: TX0 of m + 1 admitted in cycle {admitted}, "
                     f"before the earliest release of m - 1 in cycle {release}")
    else:
        log(f"hop {hop} sample {sample}: TX0 of m + 1 admitted in cycle {admitted}, "
            f"earliest release of m - 1 in cycle {release}")
    return found


def main():
    if len(sys.argv) != 3:
        print("usage: overrun_cut.py <case.json> <case_dir>")
        return 2
    spec = json.loads(Path(sys.argv[1]).read_text())
    samples = spec.get("overrun_cut_samples", [])
    if not samples:
        print("check: FAIL: the case lists no samples")
        return 1
    try:
        chirps = read_chirps(sys.argv[2])
    except (OSError, ValueError) as error:
        print(f"check: FAIL: {error}")
        return 1
    log(f"{len(chirps)} chirps from the model, {len(samples)} samples to check")
    failures = []
    for hop, sample in samples:
        found = check_sample(chirps, hop, sample)
        for text in found:
            log(f"  {text}")
        failures += found
    if failures:
        print(f"check: FAIL ({len(failures)} findings)")
        return 1
    print("check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
