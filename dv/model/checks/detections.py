# CA-CFAR detections on the streamed hop power

import sys
from pathlib import Path

from outputs import CheckError, read_lines, records

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))
sys.path.insert(0, str(ROOT / "plant"))

from common import Build  # noqa: E402
from registers import address, encode  # noqa: E402
from regs import ShadowSet  # noqa: E402
from track import cfar_peaks  # noqa: E402


def run_settings(spec):
    """Per-hop parameters of the registers written before the run (later writes are not read)."""
    shadow = ShadowSet(Build(spec["build"]))
    for write in spec.get("registers", []):
        if write.get("at", "pre") == "pre":
            shadow.write(address(write["name"]), encode(write["name"], write["value"]))
    return shadow.per_hop()


def hop_power(case_dir):
    return {int(words[0]): [int(word, 16) for word in words[1:]]
            for words in read_lines(case_dir, "act_hp.txt")}


def undetected(spec, case_dir, options, log):
    """No CFAR peak, of any rank, lies in the range gate of the slot over the hops."""
    power = hop_power(case_dir)
    if not power:
        raise CheckError("act_hp.txt holds no hop power")

    # Keep every peak, not only the MAX_DET that the tracker takes
    params = run_settings(spec)
    params["max_det"] = len(next(iter(power.values())))
    slot = options["slot"]
    low, high = options["hops"]
    positions = {r["hop"]: (r["range_start"], r["span"]) for r in records(case_dir)
                 if r["slot"] == slot and r["live"]}
    failures = []
    for hop in range(low, high + 1):
        if hop not in power or hop not in positions:
            raise CheckError(f"no hop power or live record of slot {slot} at hop {hop}")
        start, span = positions[hop]
        centre = start + span // 2
        peaks = cfar_peaks(power[hop], params)
        inside = [r for r in peaks if abs(r - centre) <= params["gate_range"]]
        log(f"hop {hop}: slot {slot} centre {centre}, peaks {peaks[:6]}")
        if inside:
            failures.append(f"hop {hop}: peaks {inside} in the range gate of slot {slot} "
                            f"(centre {centre})")
    return failures
