#!/usr/bin/env python3
"""Check the register header against the interface specification's tables."""

import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

# Header names of each register's fields, in the order the specification
# lists them. A name ending in "*" is a single bit given as a mask, any other
# name is a field with _SHIFT and _MASK (MIN and MAX when the field is clamped).
# A name ending in "~" is a field at bit 0 that the header gives no _SHIFT.
FIELDS = {
    "BUILD": ["BUILD_NUM_TX", "BUILD_NUM_SLOTS", "BUILD_SAMPLES"],
    "CTRL": ["CTRL_ENABLE*"],
    "STATUS": ["STATUS_RUNNING*", "STATUS_BUSY*", "STATUS_ANCHORED*", "STATUS_START_PENDING*"],
    "IRQ_STATUS": ["IRQ_HOP_DONE*", "IRQ_ALARM*", "IRQ_CANDIDATE*", "IRQ_ERROR*"],
    "IRQ_ENABLE": ["IRQ_MASK*"],
    "ERR_STATUS": ["ERR_STATUS_MASK*"],
    "ERR_COUNT": ["ERR_COUNT_MASK*"],
    "RAMP_SPACING": ["RAMP_SPACING_MASK*"],
    "RAMP_TOL": ["RAMP_TOL_MASK*"],
    "REANCHOR": ["REANCHOR~"],
    "CLUTTER": ["CLUTTER~"],
    "TRACK": ["TRACK_EN*", "TRACK_MAX_DET", "TRACK_BIRTH", "TRACK_DEATH", "TRACK_SPAN"],
    "CFAR": ["CFAR_GUARD", "CFAR_TRAIN", "CFAR_SCALE"],
    "GATE": ["GATE_RANGE", "GATE_ANGLE"],
    "BAND": ["BAND_B0_LO", "BAND_B0_HI", "BAND_B1_LO", "BAND_B1_HI"],
    "FLOOR": ["FLOOR_MASK*"],
    "MOTION": ["MOTION_ON", "MOTION_OFF"],
    "STILL": ["STILL_ENTER", "STILL_EXIT"],
    "FALL": ["FALL_SWING", "FALL_CAND_TIMEOUT"],
    "STILL_HOPS": ["STILL_HOPS_MASK*"],
    "GAP_LIMIT": ["GAP_LIMIT_MASK*"],
    "DETECT": ["DETECT_MIN_RANGE", "DETECT_PEAK", "DETECT_SECOND"],
    "SLOT_CFG": ["SLOT_CFG_MANUAL*", "SLOT_CFG_RANGE", "SLOT_CFG_SPAN", "SLOT_CFG_ANGLE"],
    "SLOT_STATE": ["SLOT_STATE_LIVE*", "SLOT_STATE_MANUAL*", "SLOT_STATE_HELD*",
                   "SLOT_STATE_EVENT", "SLOT_STATE_GEN", "SLOT_STATE_RANGE",
                   "SLOT_STATE_ANGLE", "SLOT_STATE_SPAN"],
}

# Header names of the record fields, row by row of the record table. A name
# ending in "@" has a _SHIFT only, because the field is one bit.
RECORD = [
    ["EVT0_HOP"], ["EVT0_SLOT", "EVT0_GEN"], ["EVT0_STATE"],
    ["EVT0_LIVE@", "EVT0_VALID@", "EVT0_FLOOR@"],
    ["EVT0_ALARM@", "EVT0_CANDIDATE@", "EVT0_LATE@", "EVT0_MANUAL@"], ["EVT0_RANGE"],
    ["EVT1_ETOT", "EVT1_EB0", "EVT1_EB1"], ["EVT1_EXP"], ["EVT1_GAPS"],
    ["EVT2_CENT"], ["EVT2_SPREAD"], ["EVT2_ENV10", "EVT2_ENV90"], ["EVT2_SWING"],
    ["EVT2_ANGLE", "EVT2_SPAN"], ["EVT3_COUNT"], ["EVT3_CLIP"],
]

# Width macros shared by several record fields
SHARED_BITS = {"EVT1_ETOT": "EVT1_ENERGY", "EVT1_EB0": "EVT1_ENERGY", "EVT1_EB1": "EVT1_ENERGY",
               "EVT2_ENV10": "EVT2_ENV", "EVT2_ENV90": "EVT2_ENV"}

# Header names of the column header beat fields
COLUMN = ["SPEC1_SLOT", "SPEC1_GEN", "SPEC1_LIVE@", "SPEC1_VALID@", "SPEC1_EXP", "SPEC1_GAPS"]


def list_tables(text, heading):
    """Rows of the list tables in the section under heading, as lists of cells."""
    match = re.search(r"^" + re.escape(heading) + r"\n[-~^=]+\n", text, flags=re.M)
    if not match:
        raise SystemExit(f"section {heading} not found in the specification")
    body = text[match.end():]
    following = re.search(r"^\S.*\n[-~^=]{3,}\n", body, flags=re.M)
    if following:
        body = body[:following.start()]
    tables = []
    for chunk in body.split(".. list-table::")[1:]:
        rows = []
        for line in chunk.splitlines()[1:]:
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - ") and rows:
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
            elif line.strip() and not line.startswith("   :") and not line.startswith("   "):
                break
        tables.append(rows[1:])
    return tables


def bit_ranges(text):
    """(high, low, description) of every [h:l] or [b] group of a field cell."""
    marks = list(re.finditer(r"\[(\w+(?:-1)?)(?::(\d+))?\]", text))
    result = []
    for index, mark in enumerate(marks):
        end = marks[index + 1].start() if index + 1 < len(marks) else len(text)
        high = mark.group(1)
        low = mark.group(2) if mark.group(2) is not None else high
        result.append((high, low, text[mark.end():end]))
    return result


def number(text):
    return int(text.replace(",", ""), 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spec", type=Path, default=Path("doc/interface.rst"))
    parser.add_argument("--header", type=Path, default=Path("sw/brk_rsp_regs.h"))
    parser.add_argument("--out", type=Path, default=Path("build/regs"))
    args = parser.parse_args()
    text = args.spec.read_text()

    # Expected header values: (macro expression, value, what the specification says)
    expect = []

    def want(expression, value, source):
        expect.append((expression, value, source))

    # Builds table
    builds = list_tables(text, "Builds")[0]
    values = [cell.split(",") for cell in builds[0][1:]]
    for name, (tx, samples, slots) in zip(["LARGE", "SMALL"], values):
        want(f"BRK_{name}_NUM_TX", number(tx), "Builds")
        want(f"BRK_{name}_SAMPLES_PER_RAMP", number(samples), "Builds")
        want(f"BRK_{name}_NUM_SLOTS", number(slots), "Builds")
    build_values = {name: (number(tx), number(samples), number(slots))
                    for name, (tx, samples, slots) in zip(["LARGE", "SMALL"], values)}
    print(f"header check: builds {build_values}", flush=True)

    # Register table
    registers = list_tables(text, "Registers")[0]
    if len(registers) < 25:
        raise SystemExit(f"register table has {len(registers)} rows")
    print(f"header check: {len(registers)} register rows in the specification", flush=True)
    for offset, name, access, shadowed, reset, fields in registers:
        name = name.strip("`").split("[")[0]
        source = f"register {name}"
        base = number(offset.split()[0])
        if name == "ERR_COUNT":
            for e in range(12):
                want(f"BRK_REG_ERR_COUNT({e})", base + 4 * e, source)
        elif name in ("SLOT_CFG", "SLOT_STATE"):
            for slot in range(8):
                want(f"BRK_REG_{name}({slot})", base + 4 * slot, source)
        else:
            want(f"BRK_REG_{name}", base, source)

        # Reset values
        if name == "ID":
            want("BRK_ID_VALUE", number(reset), source)
        elif name == "VERSION":
            want("BRK_VERSION_VALUE", number(reset), source)
        elif name == "BUILD":
            if reset != "per build":
                raise SystemExit(f"BUILD reset {reset!r} not understood")
        elif name == "RAMP_SPACING":
            for value, build in re.findall(r"([\d,]+) \((large|small)\)", reset):
                want(f"BRK_RAMP_SPACING_RESET_{build.upper()}", number(value), source)
        else:
            want(f"BRK_{name}_RESET", number(reset), source)

        # Fields
        groups = bit_ranges(fields)
        names = FIELDS.get(name)
        if names is None:
            if name != "ALARM_SLOTS" and groups:
                raise SystemExit(f"no header names listed for the fields of {name}")
            continue
        if len(groups) != len(names):
            raise SystemExit(f"{name}: {len(groups)} fields in the specification, "
                             f"{len(names)} header names")
        for (high, low, description), field in zip(groups, names):
            high, low = int(high), int(low)
            mask = ((1 << (high - low + 1)) - 1) << low
            where = f"{source} [{high}:{low}]"
            if field.endswith("*"):
                want(f"BRK_{field[:-1]}", mask, where)
                continue
            if field.endswith("~"):
                if low != 0:
                    raise SystemExit(f"{where} does not start at bit 0")
                field = field[:-1]
            else:
                want(f"BRK_{field}_SHIFT", low, where)
            if field.startswith("BAND_"):
                want("BRK_BAND_EDGE_MASK", mask >> low, where)
            else:
                want(f"BRK_{field}_MASK", mask, where)
            limits = re.search(r"(\d+) to (\d+)", description)
            if limits:
                want(f"BRK_{field}_MIN", int(limits.group(1)), where + " limit")
                want(f"BRK_{field}_MAX", int(limits.group(2)), where + " limit")

    # BUILD word per build, from its field layout
    for build, (tx, samples, slots) in build_values.items():
        want(f"BRK_BUILD_VALUE({tx}u, {samples}u, {slots}u)", samples << 16 | slots << 8 | tx,
             f"register BUILD, {build.lower()} build")

    # Error bits
    errors = list_tables(text, "Status and errors")[0]
    for bit, name, _ in errors:
        want(f"BRK_ERR_{name}", number(bit), "Status and errors")
    want("BRK_NUM_ERR", len(errors), "Status and errors")

    # Record layout
    record = list_tables(text, "Event records")[0]
    if len(record) != len(RECORD):
        raise SystemExit(f"record table has {len(record)} rows, {len(RECORD)} expected")
    want("BRK_EVT_BEATS", 4, "Event records")
    for (beat, bits, meaning), fields in zip(record, RECORD):
        groups = re.findall(r"\[(\d+)(?::(\d+))?\]", bits)
        if len(groups) != len(fields):
            raise SystemExit(f"record row {bits} {meaning}: {len(groups)} fields")
        for (high, low), field in zip(groups, fields):
            high = int(high)
            low = int(low) if low else high
            where = f"record beat {beat} [{high}:{low}] {meaning}"
            if not field.startswith(f"EVT{beat}_"):
                raise SystemExit(f"{field} listed for beat {beat}")
            if field.endswith("@"):
                if high != low:
                    raise SystemExit(f"{where} is wider than one bit")
                want(f"BRK_{field[:-1]}_SHIFT", low, where)
                continue
            want(f"BRK_{field}_SHIFT", low, where)
            want(f"BRK_{SHARED_BITS.get(field, field)}_BITS", high - low + 1, where)

    # Column layout
    column = list_tables(text, "Spectrogram columns")[0]
    want("BRK_SPEC_BEATS", 130, "Spectrogram columns")
    want("BRK_SPEC_HEADER_BEATS", 2, "Spectrogram columns")
    want("BRK_SPEC_BINS", 128, "Spectrogram columns")
    header_row = [row for row in column if row[0] == "1"]
    if len(header_row) != 1:
        raise SystemExit("column beat 1 not found")
    groups = bit_ranges(header_row[0][1])
    if len(groups) != len(COLUMN):
        raise SystemExit(f"column beat 1 has {len(groups)} fields, {len(COLUMN)} expected")
    for (high, low, meaning), field in zip(groups, COLUMN):
        high, low = int(high), int(low)
        where = f"column beat 1 [{high}:{low}]{meaning.rstrip(', ')}"
        want(f"BRK_{field.rstrip('@')}_SHIFT", low, where)
        if not field.endswith("@"):
            want(f"BRK_{field}_BITS", high - low + 1, where)

    # Print every expression from a program built with the header
    args.out.mkdir(parents=True, exist_ok=True)
    program = ['#include <stdio.h>', '#include "brk_rsp_regs.h"', "int main(void)", "{"]
    for index, (expression, _, _) in enumerate(expect):
        macro = expression.split("(")[0]
        program += [f"#ifdef {macro}",
                    f'  printf("{index} %lld\\n", (long long)({expression}));',
                    "#else", f'  printf("{index} missing\\n");', "#endif"]
    program += ["  return 0;", "}"]
    source = args.out / "header_check.c"
    source.write_text("\n".join(program) + "\n")
    binary = args.out / "header_check"
    subprocess.run(["gcc", "-Wall", "-Werror", f"-I{args.header.parent}", "-o", str(binary),
                    str(source)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    seen = dict(line.split(" ", 1) for line in output.splitlines())
    if len(seen) != len(expect):
        raise SystemExit(f"header program printed {len(seen)} of {len(expect)} values")

    # Compare
    failures = 0
    for index, (expression, value, where) in enumerate(expect):
        got = seen[str(index)]
        if got == "missing":
            print(f"ERROR: {expression} is not defined ({where}: {value:#x})")
            failures += 1
        elif int(got) != value:
            print(f"ERROR: {expression} is {int(got):#x}, the specification gives {value:#x} ({where})")
            failures += 1
    print(f"header check: {len(expect)} values compared, {failures} differ", flush=True)
    if failures:
        print("header check: FAIL")
        return 1
    print("header check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
