# Case folder readers

from pathlib import Path

import numpy as np

from common import ModelError


class AdcStimulus:
    def __init__(self, build, strobes, sample_cycles, samples, end_cycle):
        self.build = build
        self.strobes = strobes
        self.sample_cycles = sample_cycles
        self.samples = samples
        self.end_cycle = end_cycle


def read_adc(path):
    lines = Path(path).read_text().splitlines()
    if not lines or not lines[0].startswith("# brk-adc 1 build="):
        raise ModelError(f"{path}: missing '# brk-adc 1 build=' header")
    build = lines[0].split("build=", 1)[1].strip()

    # Split strobes, sample sets and the end mark
    strobes, cycles, lanes = [], [], []
    end_cycle = None
    last_cycle = None
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        try:
            kind, cycle = fields[0], int(fields[1])
            if kind == "D" and len(fields) == 6:
                cycles.append(cycle)
                lanes.append(fields[2:])
            elif kind == "S" and len(fields) == 3:
                strobes.append((cycle, int(fields[2])))
            elif kind == "E" and len(fields) == 2:
                end_cycle = cycle
            else:
                raise ValueError
        except ValueError:
            raise ModelError(f"{path}:{number}: cannot parse {line!r}") from None
        if last_cycle is not None and cycle < last_cycle:
            raise ModelError(f"{path}:{number}: cycles go backwards")
        last_cycle = cycle
    if end_cycle is None:
        raise ModelError(f"{path}: no end-of-stimulus line")

    # Convert 12-bit lanes to signed integers
    if lanes:
        raw = np.array([int("".join(f), 16) for f in lanes], dtype=np.int64)
        shifts = np.array([0, 12, 24, 36], dtype=np.int64)
        values = (raw[:, None] >> (36 - shifts[None, :])) & 0xFFF
    else:
        values = np.zeros((0, 4), dtype=np.int64)
    values = np.where(values >= 2048, values - 4096, values)
    return AdcStimulus(build, strobes, np.array(cycles, dtype=np.int64), values, end_cycle)


def read_apb(path):
    writes = []
    if not Path(path).exists():
        return writes
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        try:
            cycle, addr, data = int(fields[0]), int(fields[1], 16), int(fields[2], 16)
        except (ValueError, IndexError):
            raise ModelError(f"{path}:{number}: cannot parse {line!r}") from None
        writes.append((cycle, addr, data))
    return writes


def read_case(path):
    options = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        fields = line.split(None, 1)
        if not fields or fields[0].startswith("#"):
            continue
        options[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    for key in ("build", "hops"):
        if key not in options:
            raise ModelError(f"{path}: key {key!r} missing")
    return options
