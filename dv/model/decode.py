#!/usr/bin/env python3
# Readable listing of a records file

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from common import signed  # noqa: E402

STATES = ["MONITOR", "MOTION", "CANDIDATE", "STILL_CHECK", "ALARM"]


def fields(beats):
    b0, b1, b2, b3 = beats
    return dict(
        hop=b0 & 0xFFFFFFFF, slot=(b0 >> 32) & 0xF, gen=(b0 >> 36) & 0xFF,
        state=STATES[(b0 >> 44) & 7] if (b0 >> 44) & 7 < 5 else (b0 >> 44) & 7,
        live=(b0 >> 47) & 1, valid=(b0 >> 48) & 1, floor=(b0 >> 49) & 1, alarm=(b0 >> 50) & 1,
        cand=(b0 >> 51) & 1, late=(b0 >> 52) & 1, manual=(b0 >> 53) & 1, range=(b0 >> 56) & 0xFF,
        energy=b1 & 0xFFFF, band0=(b1 >> 16) & 0xFFFF, band1=(b1 >> 32) & 0xFFFF,
        scale=signed(b1 >> 48, 7), gaps=(b1 >> 56) & 0xFF,
        c16=signed(b2, 12), d16=(b2 >> 16) & 0xFFFF, env10=signed(b2 >> 32, 8),
        env90=signed(b2 >> 40, 8), swing=(b2 >> 48) & 0x7F, angle=signed(b2 >> 56, 4),
        span=(b2 >> 60) & 0xF, timer=b3 & 0xFFF, clip=(b3 >> 12) & 0xF)


def main():
    if len(sys.argv) != 2:
        print("usage: decode.py <records file>")
        return 2
    for line in Path(sys.argv[1]).read_text().splitlines():
        beats = [int(w, 16) for w in line.split()]
        print(" ".join(f"{k}={v}" for k, v in fields(beats).items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
